# Bounded proof of the safety manager APB slave. The unstable_transfer task
# must fail, which shows that the properties can.
.PHONY: test-formal-safety
formal: test-formal-safety

test-formal-safety:
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/safety dv/formal/safety/gs_safety_apb.sby
