rtl/core/gs_decoder.sv
rtl/core/gs_decode.sv
rtl/core/gs_regfile.sv
rtl/core/gs_decode_checker.sv
rtl/core/gs_regfile_checker.sv
