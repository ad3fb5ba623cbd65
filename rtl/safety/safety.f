rtl/safety/gs_safety_intake.sv
rtl/safety/gs_safety_counters.sv
rtl/safety/gs_safety_log.sv
rtl/safety/gs_safety_wdt.sv
rtl/safety/gs_safety_reset.sv
rtl/safety/gs_safety_apb.sv
rtl/safety/gs_safety.sv
rtl/safety/gs_safety_checker.sv
