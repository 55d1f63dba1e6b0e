# =============================================================================
# dv/servo/tests.mk : servo demodulator unit bench
# =============================================================================

TESTS += servo_unit

servo_unit_TOP   := tb_flw_servo
servo_unit_F     := rtl/servo/flw_servo.f dv/servo/tb_flw_servo.f
servo_unit_C     :=
servo_unit_ARGS  :=
servo_unit_SEEDS := 1 2 3
