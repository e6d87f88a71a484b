# REGISTER PERIPHERY TESTS
TESTS += regs_reset_values@1 regs_access@1 regs_header@1 irq_sources@1 irq_clear_same_cycle@1 \
	counters@1 status_registers@1 first_access_after_reset@1
