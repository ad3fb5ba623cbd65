[gold]
read_slang rtl/pkg/gs_pkg.sv rtl/if/gs_scrub_if.sv rtl/if/gs_window_if.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_secded_enc.sv rtl/common/gs_secded_dec.sv rtl/scrub/gs_scrub_lane.sv --top gs_scrub_lane --allow-toplevel-iface-ports
prep -flatten -top gs_scrub_lane
sim -q -clock clk_i -resetn rst_ni -rstlen 4 -n 3 -w gs_scrub_lane

[gate]
read_slang rtl/pkg/gs_pkg.sv rtl/if/gs_scrub_if.sv rtl/if/gs_window_if.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_secded_enc.sv rtl/common/gs_secded_dec.sv build/mutants/eqy/M42/gate.sv --top gs_scrub_lane --allow-toplevel-iface-ports
prep -flatten -top gs_scrub_lane
sim -q -clock clk_i -resetn rst_ni -rstlen 4 -n 3 -w gs_scrub_lane
add -wire perm_list_a 60
connect -set perm_list_a[59:45] u_uncorr_q.rep_a_q[29:15]
connect -set perm_list_a[44:30] u_uncorr_q.rep_a_q[44:30]
connect -set perm_list_a[29:15] u_uncorr_q.rep_a_q[59:45]
connect -set perm_list_a[14:0] u_uncorr_q.rep_a_q[14:0]
add -wire perm_list_b 60
connect -set perm_list_b[59:45] u_uncorr_q.rep_b_q[29:15]
connect -set perm_list_b[44:30] u_uncorr_q.rep_b_q[44:30]
connect -set perm_list_b[29:15] u_uncorr_q.rep_b_q[59:45]
connect -set perm_list_b[14:0] u_uncorr_q.rep_b_q[14:0]
add -wire perm_list_c 60
connect -set perm_list_c[59:45] u_uncorr_q.rep_c_q[29:15]
connect -set perm_list_c[44:30] u_uncorr_q.rep_c_q[44:30]
connect -set perm_list_c[29:15] u_uncorr_q.rep_c_q[59:45]
connect -set perm_list_c[14:0] u_uncorr_q.rep_c_q[14:0]

[match *]
final-gold-match u_uncorr_q.rep_a_q perm_list_a
final-gold-match u_uncorr_q.rep_b_q perm_list_b
final-gold-match u_uncorr_q.rep_c_q perm_list_c
gold-nomatch *uncorr*
gate-nomatch *uncorr*

[strategy sat]
use sat
depth 5
noapply gs_scrub_lane.u_uncorr_q.rep_a_q
noapply gs_scrub_lane.u_uncorr_q.rep_b_q
noapply gs_scrub_lane.u_uncorr_q.rep_c_q

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
