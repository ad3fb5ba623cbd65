.PHONY: test-formal-lsu
formal: test-formal-lsu

# The overrun and stray reset tasks are expected to fail, which shows that the properties can
test-formal-lsu:
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/lsu dv/formal/lsu/gs_lsu_formal.sby
