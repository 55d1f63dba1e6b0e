rtl/flw_pkg.sv
rtl/regs/flw_regs_pkg.sv
rtl/servo/flw_servo_pkg.sv
rtl/servo/flw_servo_dft.sv
rtl/servo/flw_servo_mark.sv
rtl/servo/flw_servo_cordic.sv
rtl/servo/flw_servo_divider.sv
rtl/servo/flw_servo.sv
