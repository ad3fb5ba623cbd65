rtl/scrub/gs_scrub_lane.sv
rtl/scrub/gs_scrubber.sv
rtl/scrub/gs_scrubber_checker.sv
