# BOTTOM ROW
place_macro -macro_name {g_bank\[0\].u_ram} -location {11.022 7.152} -orientation MY
place_macro -macro_name {g_bank\[1\].u_ram} -location {43.352 7.152} -orientation R0
place_macro -macro_name {g_bank\[2\].u_ram} -location {75.682 7.152} -orientation MY
place_macro -macro_name {g_bank\[3\].u_ram} -location {108.012 7.152} -orientation R0

# TOP ROW
# Flipped upside down against the bottom row, so that the clock, address and
# control pins of all eight macros sit at the channel and the read data pins
# at the far ends.
place_macro -macro_name {g_bank\[4\].u_ram} -location {11.022 203.744} -orientation R180
place_macro -macro_name {g_bank\[5\].u_ram} -location {43.352 203.744} -orientation MX
place_macro -macro_name {g_bank\[6\].u_ram} -location {75.682 203.744} -orientation R180
place_macro -macro_name {g_bank\[7\].u_ram} -location {108.012 203.744} -orientation MX
