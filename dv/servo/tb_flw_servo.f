dv/servo/tb_flw_servo.sv
