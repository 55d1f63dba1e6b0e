# =============================================================================
# dv/top/tests_servo_late.mk : servo marks in the first searched word
# =============================================================================

SERVO_LATE_TESTS := top_servo_late

TESTS += $(SERVO_LATE_TESTS)

$(foreach t,$(SERVO_LATE_TESTS),$(eval $(t)_BIN := top_bench))
$(foreach t,$(SERVO_LATE_TESTS),$(eval $(t)_ARGS := +test=$(t)))

top_servo_late_SEEDS := 1
