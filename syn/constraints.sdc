# 425 MHz core clock, picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT REFERENCE
# Every port delay counts from the clock at one register of the unit
# (port_reference), which after CTS sees the unit's own insertion delay at
# each corner. The neighbour on the other side of a port is assumed to see the
# edge at its own reference register at the same time, which is what a
# top-level tree balanced at each corner gives, so a unit is charged only for
# the skew of its own tree. With the delays on clk_i at the root, the
# propagated clock took the insertion delay from every output and gave it to
# every input. With a virtual port clock fixed at 230 ps (the insertion delay
# of the gs_execute layout), a shallow unit lost the difference on its inputs
# (-12.4 ps in the gs_decode layout at 96b5f02, with a 116 ps tree) and on
# its output hold at the fast corner, and a deep unit lost it on its outputs.
# Before CTS the clock is ideal with no latency, because OpenSTA gives a
# reference pin no ideal latency, so the reference register and every other
# register see the edge at zero.
# Figures below that were read from a routed netlist before the port budgets
# left the clock root count from clk_i and include the insertion delay of that
# unit. They are taken 230 ps (clock_insertion, the tree of the gs_execute
# layout) earlier for an output and 230 ps later for an input.
set clock_insertion 230
set port_reference [lindex [all_registers -clock_pins] 0]

# PORT BUDGETS
# The SoC fabric registers both sides of every port, the straps, irq_i and
# the reset included, and takes 40% of the cycle at the slow corner. The
# minimum figures credit no wire delay: an input can change 30 ps after the
# edge (clock-to-Q of the fastest ASAP7 flop at the fast corner), and an
# output must hold for 20 ps after it (hold time of the receiving flop).
set fabric_share [expr {0.40 * $clock_period}]
set input_hold 30
set output_hold 20

set_input_delay  -clock clk -reference_pin $port_reference -max $fabric_share [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $port_reference -max $fabric_share [all_outputs]

# ASYNCHRONOUS INPUT
# pps_i has no phase relation to clk_i, so its paths into the three first
# flops of gs_sync (meta_q) get no clocked check. They are held instead
# between the port's minimum arrival and its maximum arrival plus pps_spread,
# which keeps the instants at which the three flops sample pps_i within
# pps_spread of each other. A change that splits them at one edge then
# reaches all three at the next edge, and the error flag of gs_sync relies
# on that to tell a change of pps_i from an upset. Every other load of pps_i
# stays timed against the budget above, so logic that bypasses the
# synchronizer shows up as a failing path.
set pps_spread 300
set pps_first_flops [get_cells -hierarchical -quiet *meta_q*]
if {[llength $pps_first_flops] > 0} {
  set_max_delay -from [get_ports pps_i] -to $pps_first_flops [expr {$fabric_share + $pps_spread}] \
      -comment "pps_i spread over the gs_sync first flops"
  set_min_delay -from [get_ports pps_i] -to $pps_first_flops $input_hold \
      -comment "pps_i spread over the gs_sync first flops"
}

# REGISTER FILE READ PORTS
# The read ports of gs_regfile are combinational from address to data, and
# gs_decode drives the address and takes the data within one cycle, so the
# block budget on both sides left only 470 ps for the array read and the
# SEC-DED correction. gs_decode forms the addresses from the fetch packet
# (262.2 ps in its synthesized netlist after the X-stage rework, make pnr-sta
# UNIT=gs_decode) and needs the data and error flags about 190 ps before the
# edge for its operand select. Both sides split the cycle so: the addresses
# arrive by 500 ps and the data must arrive 350 ps before the edge, which
# leaves the register file 1,503 ps for the array read and the correction.
# corr_a and corr_b have no load in gs_decode and are held to the data figure.
set regfile_address_arrival 500
set regfile_data_required 350
if {[current_design] eq "gs_regfile"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $regfile_address_arrival [get_ports {rf.raddr_a* rf.raddr_b*}]
  set_output_delay -clock clk -reference_pin $port_reference -max $regfile_data_required \
      [get_ports {rf.rdata_a* rf.rdata_b* rf.uncorr_a rf.uncorr_b rf.corr_a rf.corr_b}]
}

# FRONT END FETCH PACKET
# The fetch packet and its valid bit leave voted registers of gs_frontend
# (d_pkt_q, d_valid_q) at 140.8 ps in its synthesized netlist (make pnr-ports
# UNIT=gs_frontend PNR_STAGE=synth), and gs_decode turns the packet into the
# register file read addresses and its stall within the cycle. Both sides
# take that figure plus 100 ps for the front end's placement.
set fetch_packet_share [expr {140.8 + 100}]
if {[current_design] eq "gs_frontend"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $fetch_packet_share}] \
      [get_ports {fetch.pkt* fetch.valid}]
}
if {[current_design] eq "gs_decode"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $fetch_packet_share [get_ports {fetch.pkt* fetch.valid}]
}

# DECODE SIDE OF ITS NEIGHBOUR BUDGETS
# gs_decode is held to the register file split above, and to the figures of
# its routed netlists that the execute and writeback budgets below take: the
# issue packet out by 221.3 ps, the forwarded X and W values in 648.8 ps and
# 646.6 ps before the edge.
set decode_issue_arrival [expr {201.3 + 20}]
if {[current_design] eq "gs_decode"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $regfile_address_arrival}] \
      [get_ports {rf.raddr_a* rf.raddr_b*}]
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $regfile_data_required}] \
      [get_ports {rf.rdata_a* rf.rdata_b* rf.uncorr_a rf.uncorr_b rf.corr_a rf.corr_b}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $decode_issue_arrival}] \
      [get_ports {issue.valid issue.pkt*}]
  set decode_forward_x {}
  set decode_forward_w {}
  for {set bit 0} {$bit < 32} {incr bit} {
    lappend decode_forward_x [get_ports "fwd.x\[$bit\]"]
    lappend decode_forward_w [get_ports "fwd.w\[$bit\]"]
  }
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - (418.8 + $clock_insertion + 50)}] $decode_forward_x
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - (416.6 + $clock_insertion + 50)}] $decode_forward_w
}

# EXECUTE STAGE
# The D-to-X register sits in gs_decode, so the whole X stage of gs_execute
# hangs between its issue inputs and its outputs. The issue packet takes
# gs_decode's routed arrival (201.3 ps after its own clock at the slow corner,
# in its layout at 96b5f02 timed with the port reference) plus 20 ps for a
# new layout of gs_decode. That packet leaves a voted register whose replicas
# each drive three voters and the port, so the clock-to-output of the
# register alone takes 109 ps there.
# The forwarded X value (fwd.x bits 31 to 0) goes straight into the operand
# select in front of the D-to-X register, and takes gs_decode's figure for
# that input (418.8 ps before the edge of clk_i) plus the same margin. The
# valid, rd and ready bits of fwd.x feed the stall logic and keep the block
# budget.
if {[current_design] eq "gs_execute"} {
  set decode_forward_required [expr {418.8 + $clock_insertion}]
  set neighbour_margin 50

  set_input_delay -clock clk -reference_pin $port_reference -max $decode_issue_arrival [get_ports {issue.valid issue.pkt*}]

  set forward_value {}
  for {set bit 0} {$bit < 32} {incr bit} {
    lappend forward_value [get_ports "fwd.x\[$bit\]"]
  }
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$decode_forward_required + $neighbour_margin}] $forward_value
}

# M FORWARDING
# fwd.m carries no load data. Its valid, rd, ready and value come from
# the X-to-M register of gs_execute, and fwd.m_dtcm_load from lsu.m_region,
# 238.2 ps and 299.3 ps in its synthesized netlist (make pnr-ports
# UNIT=gs_execute PNR_STAGE=synth). Both take the later figure plus 100 ps for
# its placement, so gs_decode gets the rest of the cycle for its operand
# select and stall, and both sides use the same split.
set m_forward_arrival [expr {299.3 + 100}]
if {[current_design] eq "gs_execute"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_forward_arrival}] [get_ports {fwd.m*}]
}
if {[current_design] eq "gs_decode"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $m_forward_arrival [get_ports {fwd.m*}]
}

# X REQUEST
# gs_lsu checks the X address against its regions and drives the DTCM request
# from it within the cycle, and at the block budget its DTCM port paths were
# up to 127.6 ps short before placement. The two units need their time on
# different bits of the address, so the request is split in two groups. The
# adder of gs_execute (rs1 + imm and the select against the bypass sum)
# delivers the region bits last, while gs_lsu runs the word address on
# through the held-load compare to the port address and only compares the
# region bits with the DTCM base.
# - The word and byte address (x_addr bits 15 to 0) and the request controls
#   leave gs_execute by 628.5 ps, and gs_lsu needs 555.7 ps from them.
# - The region bits (x_addr bits 31 to 16) leave by 694.9 ps, and gs_lsu needs
#   456.2 ps from them. x_store_data leaves by 632.0 ps and only enters
#   registers of gs_lsu, so it goes with this group.
# Each group takes the gs_execute figure plus 100 ps for its placement (make
# pnr-sta UNIT=gs_execute, with the issue packet at its split above), and
# gs_lsu takes the same split, which leaves it 127.6 ps and 160.7 ps before
# placement (make pnr-sta UNIT=gs_lsu). One split for the whole request does
# not fit, because it adds the latest bits of gs_execute to the longest paths
# of gs_lsu, which start at other bits. At 794.9 ps for every port, gs_lsu
# would keep only 61.2 ps.
set x_word_arrival [expr {628.5 + 100}]
set x_region_arrival [expr {694.9 + 100}]
if {[current_design] in {gs_execute gs_lsu}} {
  set x_word_ports [get_ports {lsu.x_valid lsu.x_load lsu.x_store lsu.x_size* lsu.x_unsigned lsu.x_uncorr}]
  set x_region_ports [get_ports {lsu.x_store_data*}]
  for {set bit 0} {$bit < 32} {incr bit} {
    if {$bit < 16} {
      lappend x_word_ports [get_ports "lsu.x_addr\[$bit\]"]
    } else {
      lappend x_region_ports [get_ports "lsu.x_addr\[$bit\]"]
    }
  }
}
if {[current_design] eq "gs_execute"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $x_word_arrival}] $x_word_ports
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $x_region_arrival}] $x_region_ports
}
if {[current_design] eq "gs_lsu"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $x_word_arrival $x_word_ports
  set_input_delay -clock clk -reference_pin $port_reference -max $x_region_arrival $x_region_ports
}

# REDIRECT PC
# gs_execute and gs_writeback compute the redirect PC in the cycle it is
# taken, and gs_frontend loads it straight into its PC registers behind a
# select in gs_core. The ITCM address comes from those registers, not from the
# redirect PC. The front end needs the PC 125.5 ps before the edge in its
# synthesized netlist at the slow corner (make pnr-ports UNIT=gs_frontend
# PNR_STAGE=synth, before placement), and gets 100 ps more for its placement
# and the select.
# Both sides of the port use the same split, so the front end layout checks
# the share given to it.
set redirect_pc_share [expr {125.5 + 100}]
if {[current_design] eq "gs_execute" || [current_design] eq "gs_writeback"} {
  set_output_delay -clock clk -reference_pin $port_reference -max $redirect_pc_share [get_ports {redirect_pc_o*}]
}
if {[current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $redirect_pc_share}] [get_ports {ctrl.redirect_pc*}]
}

# BTB TRAINING
# gs_execute forms the BTB training request in X, and gs_frontend captures it
# in a voted register and writes the BTB from there in the next cycle, so
# within the cycle the request only reaches that register. Each field takes its
# arrival in the synthesized gs_execute (make pnr-ports UNIT=gs_execute
# PNR_STAGE=synth) plus 100 ps for its placement, and both sides use the same
# split. update_pc and update_compressed come from the issue packet, and
# update_taken waits for the branch compare. The figures were read with the
# issue packet at 178.5 ps, so each takes the later packet arrival above on
# top. update_valid keeps the split of the W stall below, and update_bp_meta
# has no load in the front end.
set update_arrivals {update_pc 199.9 update_compressed 199.9 update_kind 355.6
                     update_target 716.0 update_taken 1172.9}
set update_packet_shift [expr {$decode_issue_arrival - 178.5}]
foreach {field arrival} $update_arrivals {
  set update_share [expr {$arrival + $update_packet_shift + 100}]
  if {[current_design] eq "gs_execute"} {
    set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $update_share}] \
        [get_ports "fe.$field*"]
  }
  if {[current_design] eq "gs_frontend"} {
    set_input_delay -clock clk -reference_pin $port_reference -max $update_share [get_ports "ctrl.$field*"]
  }
}

# COMMIT TRACE
# The trace port of gs_writeback is read only by the commit monitor that the
# testbench binds into the core. Nothing in gs_core loads it, so in the block
# no flop captures these outputs, and they are not timed in the unit layout.
if {[current_design] eq "gs_writeback"} {
  set_false_path -to [get_ports {trace.*}] -comment "trace port has no load in gs_core, testbench monitor only"
}

# WRITEBACK RESULTS
# gs_writeback forms the committed result from the M-to-W packet within the
# cycle and hands it to gs_decode, gs_regfile and gs_checkpoint, which all
# capture it in flops. Each port is split between the two units, and both
# sides use the same split.
# - The forwarded W value (fwd.w bits 31 to 0) takes gs_decode's routed figure
#   of 416.6 ps before the edge of clk_i (make pnr-ports UNIT=gs_decode) plus
#   the 50 ps neighbour margin.
# - The register file write port ends on the D pins of the write-behind
#   register of gs_regfile, 47.2 ps before the edge in its synthesized netlist
#   (the reset gate and the setup time), plus 100 ps for its placement. The
#   encode and the array write follow in the next cycle, because with them in
#   the W cycle the gs_writeback layout at d1c8e37 missed by -132.2 ps on
#   rf.wdata (irq_i and the CSR read into the result).
# - The commit ports of gs_checkpoint take 527.6 ps, the worst of them in its
#   synthesized netlist (make pnr-ports UNIT=gs_checkpoint PNR_STAGE=synth),
#   plus 100 ps for its placement.
set writeback_forward_share [expr {416.6 + $clock_insertion + 50}]
set writeback_regfile_share [expr {47.2 + 100}]
set writeback_commit_share [expr {527.6 + 100}]
set writeback_commit_ports {ckpt.commit ckpt.commit_close ckpt.commit_dev_load ckpt.commit_dev_rd
                            ckpt.commit_rd* ckpt.commit_rd_data* ckpt.commit_rd_we}

if {[current_design] eq "gs_writeback"} {
  set forward_value {}
  for {set bit 0} {$bit < 32} {incr bit} {
    lappend forward_value [get_ports "fwd.w\[$bit\]"]
  }
  set_output_delay -clock clk -reference_pin $port_reference -max $writeback_forward_share $forward_value
  set_output_delay -clock clk -reference_pin $port_reference -max $writeback_regfile_share [get_ports {rf.wen rf.waddr* rf.wdata*}]
  set_output_delay -clock clk -reference_pin $port_reference -max $writeback_commit_share [get_ports $writeback_commit_ports]
}
if {[current_design] eq "gs_regfile"} {
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $writeback_regfile_share}] \
      [get_ports {rf.wen rf.waddr* rf.wdata*}]
}
if {[current_design] eq "gs_checkpoint"} {
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $writeback_commit_share}] \
      [get_ports $writeback_commit_ports]
}

# REGISTER FILE RESTORE PORT
# A rollback copies the committed bank of gs_checkpoint into gs_regfile, one
# register a cycle, straight from the bank read. The port takes 611.6 ps, the
# worst of rf.restore_en, rf.restore_addr and rf.restore_data in the first
# routed gs_regfile (8ae739e, from clk_i), plus the 50 ps neighbour margin, and
# both sides use the same split.
set restore_share [expr {611.6 + $clock_insertion + 50}]
if {[current_design] eq "gs_checkpoint"} {
  set_output_delay -clock clk -reference_pin $port_reference -max $restore_share [get_ports {rf.restore_en rf.restore_addr* rf.restore_data*}]
}
if {[current_design] eq "gs_regfile"} {
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $restore_share}] \
      [get_ports {rf.restore_en rf.restore_addr* rf.restore_data*}]
}

# TCM READ DATA
# The read data of both TCMs leaves the RAM macros and the bank select of
# gs_tcm and goes on through the SEC-DED checks of gs_lsu and gs_frontend
# within the cycle. Both readers take gs_tcm's routed arrival (972.7 ps from
# clk_i, make pnr-ports UNIT=gs_tcm) plus the 50 ps neighbour margin, and
# gs_tcm is held to the same split.
set tcm_read_share [expr {972.7 - $clock_insertion + 50}]
if {[current_design] eq "gs_tcm"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $tcm_read_share}] [get_ports {port.rdata*}]
}
if {[current_design] eq "gs_lsu"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $tcm_read_share [get_ports {dtcm.rdata*}]
}
if {[current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $tcm_read_share [get_ports {itcm.rdata*}]
}

# PMP CONFIGURATION
# The PMP entries and the privilege levels come straight from CSR registers in
# gs_writeback, and gs_lsu and gs_frontend check every access against them
# within the cycle. The latest of these outputs is pmp.addr at 410.3 ps in the
# synthesized gs_writeback (make pnr-ports UNIT=gs_writeback PNR_STAGE=synth),
# where a PMP write that takes effect passes one select, and the split adds
# 100 ps for its placement. Before placement gs_lsu keeps 806.5 ps on these
# inputs and gs_frontend 940.1 ps.
set pmp_share [expr {410.3 + 100}]
if {[current_design] eq "gs_writeback"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $pmp_share}] [get_ports {pmp.*}]
}
if {[current_design] eq "gs_lsu" || [current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $pmp_share [get_ports {pmp.*}]
}

# M STAGE FLAGS
# The exception, region and uncorrectable flags of the access in M go from
# gs_lsu into the M-to-W register of gs_execute and on through wb.m_pkt into
# the W flags of gs_writeback, all before the same edge. lsu.m_region leaves
# a voted register and takes its arrival in the synthesized gs_lsu (149.3 ps
# when measured for this budget, make pnr-ports UNIT=gs_lsu PNR_STAGE=synth)
# plus 100 ps for its placement. The valid bit of lsu.m_exc and
# lsu.m_dtcm_uncorr wait for the double-error flag of the DTCM read. Their
# arrivals in the synthesized gs_lsu (1652.5 ps and 1652.3 ps) grew by 141 ps
# and 134 ps in the routed unit of 53c9a4c (1793.9 ps and 1786.6 ps), so they
# take 200 ps for placement. The routed gs_execute of 53c9a4c takes the
# exception into its registers up to 1932.3 ps.
# The load data (lsu.m_load_data) and its select (lsu.m_data_ready) end in
# the M-to-W register too, because a DTCM load is not forwarded from M into
# gs_decode. Its consumer takes the value from that register in X. The load
# data runs from dtcm.rdata through the correction, the store buffer merge
# and the alignment. The routed gs_lsu of 53c9a4c delivers it at 1724.6 ps
# and the routed gs_execute of 53c9a4c takes it up to 1964.9 ps, so the split
# lies halfway between. The select takes its arrival in the synthesized
# gs_lsu (975.5 ps after the store buffer compare of an AXI memory load) plus
# 100 ps.
set m_region_arrival [expr {149.3 + 100}]
set m_exc_arrival [expr {1652.5 + 200}]
set m_uncorr_arrival [expr {1652.3 + 200}]
set m_load_data_arrival [expr {(1724.6 + 1964.9) / 2}]
set m_data_ready_arrival [expr {975.5 + 100}]
if {[current_design] eq "gs_lsu"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_exc_arrival}] [get_ports {lsu.m_exc*}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_uncorr_arrival}] [get_ports {lsu.m_dtcm_uncorr}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_region_arrival}] [get_ports {lsu.m_region*}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_load_data_arrival}] [get_ports {lsu.m_load_data*}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_data_ready_arrival}] [get_ports {lsu.m_data_ready}]
}
if {[current_design] eq "gs_execute"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $m_exc_arrival [get_ports {lsu.m_exc*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $m_uncorr_arrival [get_ports {lsu.m_dtcm_uncorr}]
  set_input_delay -clock clk -reference_pin $port_reference -max $m_region_arrival [get_ports {lsu.m_region*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $m_load_data_arrival [get_ports {lsu.m_load_data*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $m_data_ready_arrival [get_ports {lsu.m_data_ready}]
}

# W STAGE INPUTS
# gs_writeback works out its stall, redirect and commit from the packet
# entering W and from status that other units hold in registers, all within
# the cycle. Each of these ports takes the latest arrival of its group in the
# driving unit's synthesized netlist (make pnr-ports UNIT=<unit>
# PNR_STAGE=synth) plus 100 ps for its placement, and the driver is held to
# the same split.
# - The M-to-W register of gs_execute (wb.pkt, wb.valid): 331.1 ps, plus
#   200 ps rather than 100 ps. The gs_execute layout at ddae796 reached wb.pkt
#   625.1 ps after the edge of clk_i at CTS, about 230 ps of it in the clock
#   tree, and gs_writeback keeps 748.6 ps before placement on its paths from
#   wb.pkt even so (make pnr-sta UNIT=gs_writeback). wb.valid has no load in
#   gs_writeback.
# - The W results of gs_lsu (lsu.w_*, device return, bus error, stores_idle):
#   542.6 ps. lsu.w_wait runs on through gs_writeback into lsu.w_commit. The
#   routed gs_lsu of 53c9a4c delivers it at 657.6 ps and the routed
#   gs_writeback of 53c9a4c takes it up to 685.8 ps, so its split lies
#   halfway between.
# - The journal and interval status of gs_checkpoint (journal_full,
#   quiesced): 302.3 ps.
# - The architectural state of gs_writeback (ckpt.arch_state) in the other
#   direction: 719.5 ps from its CSR event register. gs_checkpoint passes it
#   straight on to the restore target (ckpt.target) in 77.8 ps, which takes
#   that path plus another 100 ps because it is later than the 377.1 ps of
#   the capture register of gs_checkpoint (make pnr-sta UNIT=gs_checkpoint).
# - The quiesce request of gs_safety (330.6 ps), which gs_core passes on
#   without logic to gs_lsu and gs_checkpoint. gs_writeback takes it through
#   the wfi hold of gs_core (see the run control below).
set wb_packet_share [expr {331.1 + 200}]
set lsu_w_share [expr {542.6 + 100}]
set w_wait_share [expr {(657.6 + 685.8) / 2}]
set ckpt_status_share [expr {302.3 + 100}]
set quiesce_share [expr {330.6 + 100}]
set arch_state_share [expr {719.5 + 100}]
set ckpt_target_share [expr {$arch_state_share + 77.8 + 100}]
set lsu_w_ports {lsu.w_load_data* lsu.w_exc* lsu.dev_ret_valid lsu.dev_ret_rd* lsu.dev_ret_data*
                 lsu.bus_error_irq lsu.bus_error_addr* lsu.stores_idle}

if {[current_design] eq "gs_writeback"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $wb_packet_share [get_ports {wb.valid wb.pkt*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $lsu_w_share [get_ports $lsu_w_ports]
  set_input_delay -clock clk -reference_pin $port_reference -max $w_wait_share [get_ports lsu.w_wait]
  set_input_delay -clock clk -reference_pin $port_reference -max $ckpt_status_share [get_ports {ckpt.journal_full ckpt.quiesced}]
  set_input_delay -clock clk -reference_pin $port_reference -max $ckpt_target_share [get_ports {ckpt.target*}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $arch_state_share}] [get_ports {ckpt.arch_state*}]
}
if {[current_design] in {gs_lsu gs_checkpoint}} {
  set_input_delay -clock clk -reference_pin $port_reference -max $quiesce_share [get_ports quiesce_i]
}
if {[current_design] eq "gs_execute"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $wb_packet_share}] [get_ports {wb.valid wb.pkt*}]
}
if {[current_design] eq "gs_lsu"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $lsu_w_share}] [get_ports $lsu_w_ports]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $w_wait_share}] [get_ports lsu.w_wait]
}
if {[current_design] eq "gs_checkpoint"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $ckpt_status_share}] \
      [get_ports {ckpt.journal_full ckpt.quiesced}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $ckpt_target_share}] [get_ports {ckpt.target*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $arch_state_share [get_ports {ckpt.arch_state*}]
}
if {[current_design] eq "gs_safety"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $quiesce_share}] [get_ports {safety.quiesce}]
}

# CHECKPOINT ROLLBACK
# gs_writeback raises ckpt.rollback_req from its voted W flags, and
# gs_checkpoint ORs it with the rollback bit of its drain slot register into
# ckpt.rollback and ckpt.discard, which gs_writeback fans out into its commit,
# stall and redirect, and gs_decode and gs_lsu into their flushes, within the
# same cycle. The journal decode sits a cycle earlier, in front of the slot
# register, so only the request and one gate lie ahead of the port.
# - ckpt.rollback_req leaves gs_writeback at 181.0 ps (make
#   pnr-ports UNIT=gs_writeback PNR_STAGE=synth), plus 100 ps for its
#   placement.
# - gs_checkpoint passes it on to ckpt.rollback and ckpt.discard in 56.5 ps
#   (make pnr-ports UNIT=gs_checkpoint PNR_STAGE=synth, with the request at
#   the block budget), plus another 100 ps for its placement.
# ckpt.release_valid, ckpt.release_seq and ckpt.dev_slot_committed leave
# registers of gs_checkpoint and keep the block budget.
set rollback_req_share [expr {181.0 + 100}]
set rollback_share [expr {$rollback_req_share + 56.5 + 100}]
if {[current_design] eq "gs_writeback"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $rollback_req_share}] [get_ports {ckpt.rollback_req}]
  set_input_delay -clock clk -reference_pin $port_reference -max $rollback_share [get_ports {ckpt.rollback}]
}
if {[current_design] eq "gs_checkpoint"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $rollback_req_share [get_ports {ckpt.rollback_req}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $rollback_share}] \
      [get_ports {ckpt.rollback ckpt.discard}]
}
if {[current_design] eq "gs_decode"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $rollback_share [get_ports {ckpt.rollback}]
}
if {[current_design] eq "gs_lsu"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $rollback_share [get_ports {ckpt.rollback ckpt.discard}]
}

# PACKET LEAVING M
# gs_writeback decodes its W flags from wb.m_pkt and loads them with wb.m_take
# at the edge where gs_execute loads the same packet into its M-to-W register.
# gs_execute forms most of the packet from its X-to-M register and the region
# bits from lsu.m_region, 276.1 ps at most in its synthesized netlist (make
# pnr-ports UNIT=gs_execute PNR_STAGE=synth, with the M flags at their split
# above), and the packet takes that figure plus 100 ps. The exception valid
# bit and dtcm_uncorr follow the late M flags of gs_lsu through gs_execute
# (1786.9 ps with the M flags 100 ps earlier than now) and take that figure
# plus 200 ps, the 100 ps by which the M flags moved included. The routed
# gs_writeback of 53c9a4c takes them into its W flags up to 2103.3 ps.
# wb.m_take follows pipe.hold_w through gs_execute (1500.8 ps) and also takes
# 100 ps more.
# The result, the exception cause and the exception value have no load in
# gs_writeback, and the load data and the exception select reach them late, so
# gs_execute may take the whole cycle for them. Should gs_writeback load them
# later, its own input paths will fail.
set m_packet_arrival [expr {276.1 + 100}]
set m_flag_arrival [expr {1786.9 + 200}]
set m_take_arrival [expr {1500.8 + 100}]

# Fields of exec_pkt_t in wb.m_pkt from bit 0 up. The list must follow
# gs_pkg, and the width check stops the SDC when it does not.
set m_packet_fields {
  parcel 16 dtcm_uncorr 1 rf_uncorr 1 itcm_fatal 1 exc_value 32 exc_cause 5 exc_valid 1 mem_region 3
  mem_addr 32 store_data 32 rs1_val 32 result 32 ctrl 87 compressed 1 instr 32 npc 32 pc 32
}

proc m_packet_ports {fields names} {
  set ports {}
  set low 0
  foreach {field width} $fields {
    if {$field in $names} {
      for {set bit $low} {$bit < $low + $width} {incr bit} {
        lappend ports [get_ports "wb.m_pkt\[$bit\]"]
      }
    }
    incr low $width
  }
  return $ports
}

if {[current_design] in {gs_execute gs_writeback}} {
  set m_packet_width 0
  foreach {field width} $m_packet_fields {
    incr m_packet_width $width
  }
  if {[llength [get_ports {wb.m_pkt*}]] != $m_packet_width} {
    error "wb.m_pkt is not $m_packet_width bits wide, so the field list no longer follows exec_pkt_t"
  }
  set m_flag_ports [m_packet_ports $m_packet_fields {exc_valid dtcm_uncorr}]
  set m_unloaded_ports [m_packet_ports $m_packet_fields {result exc_cause exc_value}]
}
if {[current_design] eq "gs_execute"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_packet_arrival}] [get_ports {wb.m_pkt*}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_flag_arrival}] $m_flag_ports
  set_output_delay -clock clk -reference_pin $port_reference -max 0 $m_unloaded_ports
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $m_take_arrival}] [get_ports {wb.m_take}]
}
if {[current_design] eq "gs_writeback"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $m_packet_arrival [get_ports {wb.m_pkt*}]
  set_input_delay -clock clk -reference_pin $port_reference -max $m_flag_arrival $m_flag_ports
  set_input_delay -clock clk -reference_pin $port_reference -max $clock_period $m_unloaded_ports
  set_input_delay -clock clk -reference_pin $port_reference -max $m_take_arrival [get_ports {wb.m_take}]
}

# W STALL AND REDIRECT
# gs_pipe_ctrl and gs_core form the hold, bubble and flush decisions of the
# stage registers and the front end redirect from the stall and redirect
# requests of D, X and W, in the cycle of the requests. This glue is not laid
# out and gets 100 ps for its gates and wire. A decision that combines
# several requests waits for the latest of them, so each decision port takes
# its latest request plus the glue, even where the W stall is not the late
# one. The requests leave their units at these splits:
# - stall_o and redirect_o of gs_writeback at 1200 ps.
# - lsu.x_stall at 1160.1 ps after the DTCM region check of the X address in
#   the synthesized gs_lsu (make pnr-ports UNIT=gs_lsu PNR_STAGE=synth, with
#   the X request at its split above), plus 100 ps for its placement.
# - stall_o of gs_execute at 446.7 ps from the divider's state register,
#   plus 100 ps.
# - redirect_o of gs_execute at 1223.9 ps after the branch compare (make
#   pnr-ports UNIT=gs_execute PNR_STAGE=synth), plus 100 ps.
# - stall_o of gs_decode, under the decode stall below.
# The decisions then arrive as follows:
# - pipe.hold_w, pipe.hold_m and pipe.flush follow W alone, at 1300 ps.
# - pipe.hold_x and pipe.bubble_m follow the W and X stalls, at 1360.1 ps.
# - pipe.redirect_x_taken and ctrl.redirect_valid also follow the X redirect,
#   at 1423.9 ps.
# - pipe.hold_d and pipe.bubble_x also follow the D stall, under the decode
#   stall below.
# ctrl.redirect_from_x is the inverted W redirect, but it takes the arrival
# of ctrl.redirect_valid, because gs_frontend uses it only together with that
# bit and the glue reaches it through the buffer tree of the W redirect
# (113.0 ps in the synthesized block, make block-sta BLOCK_STAGE=synth). In
# the same run the glue took at most 95.4 ps from a request to pipe.hold_x
# and ctrl.redirect_valid, and up to 149.4 ps to pipe.hold_d, which the later
# D stall covers.
# The redirect PC select of gs_core follows redirect_o of gs_writeback too,
# well ahead of the redirect PC split above. gs_writeback also loads its W
# register with pipe.hold_w and pipe.flush. It is held to 1200 ps for its two
# requests and reaches them by 844.7 ps before placement (make pnr-ports
# UNIT=gs_writeback PNR_STAGE=synth).
# Two receivers run the decisions on to other units in the same cycle:
# gs_decode through its stall (below), and gs_execute from pipe.hold_w and
# pipe.flush to wb.m_take (the packet leaving M) and from pipe.hold_x and
# pipe.flush to fe.update_valid. fe.update_valid ends in the BTB write
# register of gs_frontend and is split like the other training fields. It
# leaves gs_execute 162.9 ps after pipe.hold_x in its synthesized netlist
# (make pnr-sta UNIT=gs_execute) and takes 100 ps more for its placement.
set wb_stall_arrival 1200
set x_stall_arrival [expr {1160.1 + 100}]
set divider_stall_arrival [expr {446.7 + 100}]
set x_redirect_arrival [expr {1223.9 + 100}]
set pipe_glue 100
set w_decision_arrival [expr {$wb_stall_arrival + $pipe_glue}]
set x_hold_arrival [expr {max($wb_stall_arrival, $x_stall_arrival, $divider_stall_arrival) + $pipe_glue}]
set x_redirect_taken_arrival [expr {max($wb_stall_arrival, $x_stall_arrival, $x_redirect_arrival) + $pipe_glue}]
set update_valid_arrival [expr {$x_hold_arrival + 162.9 + 100}]
if {[current_design] eq "gs_writeback"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $wb_stall_arrival}] [get_ports {stall_o redirect_o}]
}
if {[current_design] eq "gs_execute"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $divider_stall_arrival}] [get_ports {stall_o}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $x_redirect_arrival}] [get_ports {redirect_o}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $update_valid_arrival}] [get_ports {fe.update_valid}]
}
if {[current_design] eq "gs_lsu"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $x_stall_arrival}] [get_ports {lsu.x_stall}]
}
if {[current_design] in {gs_decode gs_execute gs_lsu gs_writeback}} {
  set_input_delay -clock clk -reference_pin $port_reference -max $w_decision_arrival [get_ports {pipe.hold_w pipe.hold_m pipe.flush}]
  set_input_delay -clock clk -reference_pin $port_reference -max $x_hold_arrival [get_ports {pipe.hold_x pipe.bubble_m}]
  set_input_delay -clock clk -reference_pin $port_reference -max $x_redirect_taken_arrival [get_ports {pipe.redirect_x_taken}]
}
if {[current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $x_redirect_taken_arrival [get_ports {ctrl.redirect_valid ctrl.redirect_from_x}]
  set_input_delay -clock clk -reference_pin $port_reference -max $update_valid_arrival [get_ports {ctrl.update_valid}]
}

# W COMMIT
# lsu.w_commit comes from the commit decision of gs_writeback, beside its
# stall, and gs_lsu pushes the store buffer and issues a device load from it
# in the same cycle. It leaves gs_writeback at 855.7 ps (make pnr-ports
# UNIT=gs_writeback PNR_STAGE=synth), and both sides take that figure plus
# 100 ps for its placement.
set w_commit_arrival [expr {855.7 + 100}]
if {[current_design] eq "gs_writeback"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $w_commit_arrival}] [get_ports {lsu.w_commit}]
}
if {[current_design] eq "gs_lsu"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $w_commit_arrival [get_ports {lsu.w_commit}]
}

# DECODE STALL
# A consumer of a DTCM load waits in D while M or W holds, so stall_o of
# gs_decode runs on from pipe.hold_m and pipe.hold_w in the same cycle.
# gs_pipe_ctrl turns it into pipe.hold_d and pipe.bubble_x, which return to
# gs_decode for its D-to-X register and fetch.ready, and fetch.ready runs on
# to the fetch packet register of gs_frontend. With the block budget on
# stall_o, gs_decode kept 44.0 ps on that path before placement and lost it to
# its port buffers at placement (-7.8 ps in its layout at bca19da). The chain
# is split instead: gs_decode gets 200 ps after the W decisions for stall_o,
# the glue 100 ps after the latest request of pipe.hold_d and pipe.bubble_x
# (the D stall), gs_decode another 100 ps from pipe.hold_d to fetch.ready, and
# the receivers take the rest of the cycle.
set decode_stall_arrival [expr {$w_decision_arrival + 200}]
set decode_hold_arrival [expr {max($decode_stall_arrival, $wb_stall_arrival, $x_stall_arrival, $divider_stall_arrival, $x_redirect_arrival) + $pipe_glue}]
set fetch_ready_arrival [expr {$decode_hold_arrival + 100}]
if {[current_design] eq "gs_decode"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $decode_stall_arrival}] [get_ports {stall_o}]
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $fetch_ready_arrival}] [get_ports {fetch.ready}]
}
if {[current_design] in {gs_decode gs_execute gs_lsu gs_writeback}} {
  set_input_delay -clock clk -reference_pin $port_reference -max $decode_hold_arrival [get_ports {pipe.hold_d pipe.bubble_x}]
}
if {[current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $fetch_ready_arrival [get_ports {fetch.ready}]
}

# SCRUBBER INIT DONE
# init_done leaves a voted register of gs_scrubber and steers the TCM port
# owners in gs_frontend and gs_lsu and the APB answers of gs_safety within the
# cycle. Every reader takes the scrubber's routed arrival (407.8 ps from clk_i,
# make pnr-ports UNIT=gs_scrubber) plus the 50 ps neighbour margin, and the
# scrubber is held to the same split.
set init_done_share [expr {407.8 - $clock_insertion + 50}]
if {[current_design] eq "gs_scrubber"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $init_done_share}] \
      [get_ports {itcm_scrub.init_done dtcm_scrub.init_done itcm_window.init_done dtcm_window.init_done}]
}
if {[current_design] eq "gs_frontend" || [current_design] eq "gs_lsu"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $init_done_share [get_ports {scrub.init_done}]
}
if {[current_design] eq "gs_safety"} {
  set_input_delay -clock clk -reference_pin $port_reference -max $init_done_share \
      [get_ports {safety.init_done itcm_window.init_done dtcm_window.init_done}]
}

# RUN CONTROL
# core_run of gs_safety is formed from its own registers and init_done, and
# gs_core ANDs it with the quiesce request into ctrl.fetch_enable of
# gs_frontend, which gates its ITCM request and address with it within the
# cycle. The boot_run_i strap is registered in gs_safety before core_run,
# because at the fabric's share the chain from the strap to the ITCM address
# did not fit in one cycle. core_run takes its arrival in the synthesized
# gs_safety (489.4 ps from init_done, make pnr-sta UNIT=gs_safety) plus 100 ps
# for its placement. gs_frontend takes the later of core_run and the quiesce
# request plus the 100 ps allowed for the gates of gs_core.
set core_run_share [expr {489.4 + 100}]
if {[current_design] eq "gs_safety"} {
  set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period - $core_run_share}] [get_ports {safety.core_run}]
}
if {[current_design] eq "gs_frontend"} {
  set_input_delay -clock clk -reference_pin $port_reference -max [expr {max($core_run_share, $quiesce_share) + $pipe_glue}] \
      [get_ports {ctrl.fetch_enable}]
}

# gs_core also holds a wfi in W while fetch is stopped, through quiesce_i of
# gs_writeback, so that input follows core_run, the M-to-W register and the
# quiesce request, plus the gates of gs_core. Before placement gs_writeback
# keeps 310.3 ps from quiesce_i at 700 ps (make pnr-sta UNIT=gs_writeback).
if {[current_design] eq "gs_writeback"} {
  set_input_delay -clock clk -reference_pin $port_reference \
      -max [expr {max($core_run_share, $wb_packet_share, $quiesce_share) + $pipe_glue}] [get_ports quiesce_i]
}

# MINIMUM PORT DELAYS
# The hold figures count from the same reference register, so at the fast
# corner a unit's outputs hold against its own short tree. They are set last
# and added, because a set_input_delay or set_output_delay without -add_delay
# removes the delays of every clock on its ports.
set_input_delay  -clock clk -reference_pin $port_reference -min $input_hold -add_delay [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $port_reference -min [expr {-$output_hold}] -add_delay [all_outputs]
