# SymbiYosys proofs of the store buffer and the bus side of the load-store unit.
# The buffer_overrun and bus_stray_reset tasks must fail: they show that the properties can.
.PHONY: test-formal-lsu
formal: test-formal-lsu

test-formal-lsu:
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/lsu dv/formal/lsu/gs_lsu_formal.sby
