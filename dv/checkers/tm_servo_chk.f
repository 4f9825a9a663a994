tm_servo_chk.sv
