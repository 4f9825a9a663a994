tm_cover_servo.sv
