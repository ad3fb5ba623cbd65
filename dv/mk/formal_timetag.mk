# Time-tag channel proof. The timebase_skips task must fail.
.PHONY: test-formal-timetag
formal: test-formal-timetag

test-formal-timetag:
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/timetag dv/formal/timetag/gs_tt_channel.sby
