// DTCM port arbiter with sub-word read-modify-write and correction write-back.
module gs_lsu_dtcm (
    input  logic                     clk_i,
    input  logic                     rst_ni,              // system reset
    input  logic                     core_rst_ni,         // system or controlled reset
    input  logic                     load_req_i,
    input  gs_pkg::tcm_addr_t        load_addr_i,
    output logic                     load_gnt_o,
    input  logic                     drain_valid_i,
    input  gs_pkg::tcm_addr_t        drain_addr_i,
    input  logic               [3:0] drain_strb_i,
    input  gs_pkg::word_t            drain_data_i,
    output logic                     drain_issue_o,
    input  logic                     fix_valid_i,
    input  gs_pkg::tcm_addr_t        fix_addr_i,
    input  gs_pkg::code_t            fix_code_i,
    input  logic                     rmw_known_i,         // a load has reported the drained word
    output logic                     store_write_o,       // new data, from a store drain
    output logic                     window_write_o,      // new data, from the APB window
    output gs_pkg::tcm_addr_t        write_addr_o,
    output logic                     rmw_corrected_o,
    output logic                     rmw_uncorr_o,
    output gs_pkg::tcm_addr_t        rmw_addr_o,
    output logic                     fix_pending_o,       // a correction waits for its slot
    output gs_pkg::tcm_addr_t        fix_pending_addr_o,
           gs_scrub_if.owner         scrub,
           gs_tcm_if.requester       dtcm,
    output logic                     tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned SCRUB_WAIT_W = 2;
  localparam logic [SCRUB_WAIT_W-1:0] SCRUB_URGENT = '1;  // waited cycles before it beats a load

  // Two check bits flipped give an even syndrome, so the word reads back as
  // uncorrectable.
  localparam code_t POISON = {2'b11, {(CODE_W - 2) {1'b0}}};

  typedef struct packed {
    logic      valid;
    tcm_addr_t addr;
    code_t     code;
  } fix_t;

  typedef struct packed {
    logic valid;  // merged word waits for its write cycle
    logic corrected;
    logic uncorr;
    logic known;  // the upset was reported by a load
    code_t code;
  } rmw_t;

  typedef struct packed {
    logic      valid;  // the scrubber read this word
    logic      dirty;  // and it was written since
    tcm_addr_t addr;
  } scrub_seen_t;

  logic                           rmw_read_q;
  logic                           rmw_read_d;
  rmw_t                           rmw_q;
  rmw_t                           rmw_d;
  fix_t                           fix_q;
  fix_t                           fix_d;
  scrub_seen_t                    seen_q;
  scrub_seen_t                    seen_d;
  logic        [SCRUB_WAIT_W-1:0] wait_q;
  logic        [SCRUB_WAIT_W-1:0] wait_d;

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    GRANT_NONE,
    GRANT_RMW_WRITE,
    GRANT_SCRUB,
    GRANT_LOAD,
    GRANT_DRAIN,
    GRANT_FIX
  } grant_e;

  grant_e grant;
  grant_e other_grant;  // the grant if no load asks
  logic   load_first;  // a load would beat every other request
  logic   load_win;
  logic   drain_sub_word;

  assign drain_sub_word = (drain_strb_i != 4'hF);

  // The load request comes late from the X address, so it only picks between
  // the load and a grant decided without it
  always_comb begin
    if (!scrub.init_done) other_grant = scrub.req ? GRANT_SCRUB : GRANT_NONE;
    else if (rmw_q.valid) other_grant = GRANT_RMW_WRITE;
    else if (scrub.req) other_grant = GRANT_SCRUB;
    else if (drain_valid_i && !rmw_read_q) other_grant = GRANT_DRAIN;
    else if (fix_q.valid) other_grant = GRANT_FIX;
    else other_grant = GRANT_NONE;
  end

  assign load_first = scrub.init_done && !rmw_q.valid && !(scrub.req && (wait_q == SCRUB_URGENT));
  assign load_win   = load_first && load_req_i;
  assign grant      = load_win ? GRANT_LOAD : other_grant;

  assign load_gnt_o = load_win;
  assign scrub.gnt  = (other_grant == GRANT_SCRUB) && !load_win;

  // ---------------------------------------------------------------------------
  // READ-MODIFY-WRITE
  // ---------------------------------------------------------------------------
  // The read word is decoded, merged and encoded in the cycle after the read
  // and written from a register one cycle later. The port serves other
  // requests in between, but not the drain, whose entry stays at the head.
  word_t rmw_data;
  // The merge re-encodes the word, so the corrected codeword is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  code_t rmw_code;
  /* verilator lint_on UNUSEDSIGNAL */
  code_t rmw_clean;
  logic  rmw_single;
  logic  rmw_double;
  word_t merged;

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_rmw_dec (
      .code_i  (dtcm.rdata),
      .data_o  (rmw_data),
      .code_o  (rmw_code),
      .single_o(rmw_single),
      .double_o(rmw_double)
  );

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = drain_strb_i[lane] ? drain_data_i[lane*8+:8] : rmw_data[lane*8+:8];
    end
  end

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_rmw_enc (
      .data_i(merged),
      .code_o(rmw_clean)
  );

  always_comb begin
    rmw_d           = '0;
    rmw_d.valid     = rmw_read_q;
    rmw_d.corrected = rmw_single;
    rmw_d.uncorr    = rmw_double;
    rmw_d.known     = rmw_known_i;
    rmw_d.code      = rmw_double ? (rmw_clean ^ POISON) : rmw_clean;
  end

  assign rmw_corrected_o = rmw_q.valid && rmw_q.corrected && !rmw_q.known && !rmw_known_i;
  assign rmw_uncorr_o    = rmw_q.valid && rmw_q.uncorr;
  assign rmw_addr_o      = drain_addr_i;

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
  code_t drain_code;
  logic  scrub_blocked;
  logic  write;

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_drain_enc (
      .data_i(drain_data_i),
      .code_o(drain_code)
  );

  // A scrubber write-back of a word written since the scrubber read it is
  // granted but not performed, because it would restore the older value.
  // Window writes carry new data and are always performed.
  assign scrub_blocked = scrub.we && !scrub.window && seen_q.valid && seen_q.dirty
      && (seen_q.addr == scrub.addr);

  logic      other_req;
  logic      other_we;
  tcm_addr_t other_addr;
  code_t     other_wdata;

  always_comb begin
    other_req   = 1'b0;
    other_we    = 1'b0;
    other_addr  = drain_addr_i;
    other_wdata = drain_code;
    case (other_grant)
      GRANT_RMW_WRITE: begin
        other_req   = 1'b1;
        other_we    = 1'b1;
        other_wdata = rmw_q.code;
      end
      GRANT_SCRUB: begin
        other_req   = !scrub_blocked;
        other_we    = scrub.we;
        other_addr  = scrub.addr;
        other_wdata = scrub.wdata;
      end
      GRANT_DRAIN: begin
        other_req = 1'b1;
        other_we  = !drain_sub_word;
      end
      GRANT_FIX: begin
        other_req   = 1'b1;
        other_we    = 1'b1;
        other_addr  = fix_q.addr;
        other_wdata = fix_q.code;
      end
      default: ;
    endcase
  end

  // A load never writes, so the write data ignores it
  assign dtcm.req      = load_win || other_req;
  assign dtcm.we       = !load_win && other_we;
  assign dtcm.addr     = load_win ? load_addr_i : other_addr;
  assign dtcm.wdata    = other_wdata;

  assign scrub.rdata   = dtcm.rdata;
  assign drain_issue_o = (grant == GRANT_RMW_WRITE) || ((grant == GRANT_DRAIN) && !drain_sub_word);
  assign write         = dtcm.req && dtcm.we;
  assign store_write_o = (grant == GRANT_RMW_WRITE) || ((grant == GRANT_DRAIN) && dtcm.we);
  assign window_write_o = (grant == GRANT_SCRUB) && write && scrub.window;
  assign write_addr_o  = other_addr;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  assign rmw_read_d    = (grant == GRANT_DRAIN) && drain_sub_word;

  // The pending correction is dropped once any write reaches its word
  always_comb begin
    fix_d = fix_q;
    if (grant == GRANT_FIX) fix_d.valid = 1'b0;
    if (fix_valid_i) begin
      fix_d.valid = 1'b1;
      fix_d.addr  = fix_addr_i;
      fix_d.code  = fix_code_i;
    end
    if (write && (write_addr_o == fix_d.addr)) fix_d.valid = 1'b0;
  end

  assign fix_pending_o = fix_q.valid;
  assign fix_pending_addr_o = fix_q.addr;

  always_comb begin
    seen_d = seen_q;
    if (write && (write_addr_o == seen_q.addr) && ((grant != GRANT_SCRUB) || scrub.window)) begin
      seen_d.dirty = 1'b1;
    end
    if ((grant == GRANT_SCRUB) && !scrub.we) begin
      seen_d.valid = 1'b1;
      seen_d.dirty = 1'b0;
      seen_d.addr  = scrub.addr;
    end
  end

  always_comb begin
    wait_d = '0;
    if (scrub.req && !scrub.gnt && (wait_q != SCRUB_URGENT)) wait_d = wait_q + 1'b1;
    else if (scrub.req && !scrub.gnt) wait_d = wait_q;
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [4:0] err;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_rmw_read_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (rmw_read_d),
      .q_o   (rmw_read_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(rmw_t))
  ) u_rmw_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (rmw_d),
      .q_o   (rmw_q),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(fix_t))
  ) u_fix_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (fix_d),
      .q_o   (fix_q),
      .err_o (err[1])
  );

  // The scrubber runs through a controlled reset, so its bookkeeping does too
  gs_tmr_reg #(
      .WIDTH($bits(scrub_seen_t))
  ) u_seen_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (seen_d),
      .q_o   (seen_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(SCRUB_WAIT_W)
  ) u_wait_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wait_d),
      .q_o   (wait_q),
      .err_o (err[3])
  );

  assign tmr_err_o = |err;

endmodule
