// Register file ports.
interface gs_rf_if;
  import gs_pkg::*;

  // Read, corrected in line
  reg_addr_t raddr_a;
  reg_addr_t raddr_b;
  word_t     rdata_a;
  word_t     rdata_b;
  logic      uncorr_a;   // uncorrectable error on port A
  logic      uncorr_b;
  logic      corr_a;     // single-bit error corrected on port A
  logic      corr_b;

  // Architectural write (commit or device load return)
  logic      wen;
  reg_addr_t waddr;
  word_t     wdata;

  // Rollback copy from the committed checkpoint bank
  logic      restore_en;
  reg_addr_t restore_addr;
  word_t     restore_data;

  modport regfile(
      input raddr_a, raddr_b, wen, waddr, wdata, restore_en, restore_addr, restore_data,
      output rdata_a, rdata_b, uncorr_a, uncorr_b, corr_a, corr_b
  );
  modport reader(output raddr_a, raddr_b, input rdata_a, rdata_b, uncorr_a, uncorr_b, corr_a, corr_b);
  modport writer(output wen, waddr, wdata);
  modport restorer(output restore_en, restore_addr, restore_data);
endinterface
