servo/tm_servo_add.v
servo/tm_servo_rx.v
servo/tm_servo_sample.v
servo/tm_servo_round.v
servo/tm_servo_vote.v
servo/tm_servo_mul.v
servo/tm_servo_pi.v
servo/tm_servo_state.v
servo/tm_servo_regs.v
servo/tm_servo.v
