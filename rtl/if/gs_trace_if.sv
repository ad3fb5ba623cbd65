// Commit trace observed by the testbench monitors.
interface gs_trace_if;
  import gs_pkg::*;

  logic      commit;       // an instruction retires this cycle
  word_t     pc;
  word_t     instr;        // as fetched: 16-bit parcel zero-extended when compressed
  logic      rd_we;
  reg_addr_t rd;
  word_t     rd_data;
  priv_e     priv;         // mode it ran in
  logic      mem_we;       // committed store
  word_t     mem_addr;
  word_t     mem_wdata;
  logic [3:0] mem_strb;
  logic      dev_load;     // device load issued; value follows on dev_ret
  logic      dev_ret;      // device load value written
  reg_addr_t dev_ret_rd;
  word_t     dev_ret_data;
  logic      trap;         // trap taken this cycle
  logic      trap_interrupt;
  word_t     trap_cause;
  word_t     trap_epc;
  word_t     trap_tval;
  logic      rollback;     // rollback starts this cycle
  word_t     rollback_pc;
  logic      ckpt_stall;   // W waits only for the checkpoint unit this cycle

  modport source(
      output commit, pc, instr, rd_we, rd, rd_data, priv, mem_we, mem_addr, mem_wdata, mem_strb,
      output dev_load, dev_ret, dev_ret_rd, dev_ret_data,
      output trap, trap_interrupt, trap_cause, trap_epc, trap_tval, rollback, rollback_pc, ckpt_stall
  );
  modport monitor(
      input commit, pc, instr, rd_we, rd, rd_data, priv, mem_we, mem_addr, mem_wdata, mem_strb,
      input dev_load, dev_ret, dev_ret_rd, dev_ret_data,
      input trap, trap_interrupt, trap_cause, trap_epc, trap_tval, rollback, rollback_pc, ckpt_stall
  );
endinterface
