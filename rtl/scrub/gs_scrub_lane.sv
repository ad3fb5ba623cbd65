// Scrub walk, write-back buffer and load window path of one TCM.
module gs_scrub_lane
  import gs_pkg::*;
#(
    parameter word_t      BASE         = ITCM_BASE,
    parameter err_class_e UNCORR_CLASS = ERR_FATAL
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                init_done_i,   // from cycle 16,384 on
    input  tcm_addr_t           init_addr_i,   // word zeroed this cycle
    input  logic                slot_start_i,  // last cycle before a scrub window
    input  logic                issue_open_i,  // window accesses may be loaded
           gs_scrub_if.scrubber scrub,
           gs_window_if.slave   window,
    output err_event_t          event_o,
    output logic                tmr_err_o
);

  localparam int unsigned UNCORR_ENTRIES = 4;
  localparam int unsigned UNCORR_PTR_W = $clog2(UNCORR_ENTRIES);
  localparam int unsigned SINCE_W = 2;
  localparam logic [SINCE_W-1:0] SINCE_FULL = 2'd2;  // a write-back may follow

  typedef enum logic [1:0] {
    SLOT_READ,
    SLOT_WRITE_BACK,
    SLOT_WINDOW
  } slot_kind_e;

  typedef struct packed {
    logic       req;
    logic       we;
    slot_kind_e kind;
    tcm_addr_t  addr;
    code_t      wdata;
  } port_t;

  typedef struct packed {
    logic      valid;
    tcm_addr_t addr;
    code_t     code;
  } write_back_t;

  typedef struct packed {
    logic      walk;    // read data of a walk slot arrives this cycle
    logic      window;  // read data of a window read arrives this cycle
    tcm_addr_t addr;
  } read_t;

  typedef struct packed {
    logic      valid;
    tcm_addr_t addr;
  } uncorr_entry_t;

  typedef struct packed {
    logic  valid;
    word_t data;
    logic  err;
  } window_read_t;

  port_t                              port_q;
  port_t                              port_d;
  write_back_t                        write_back_q;
  write_back_t                        write_back_d;
  read_t                              read_q;
  read_t                              read_d;
  tcm_addr_t                          walk_addr_q;
  tcm_addr_t                          walk_addr_d;
  logic          [       SINCE_W-1:0] since_q;  // walk reads since the last write-back
  logic          [       SINCE_W-1:0] since_d;
  uncorr_entry_t [UNCORR_ENTRIES-1:0] uncorr_q;
  uncorr_entry_t [UNCORR_ENTRIES-1:0] uncorr_d;
  logic          [  UNCORR_PTR_W-1:0] uncorr_ptr_q;
  logic          [  UNCORR_PTR_W-1:0] uncorr_ptr_d;
  err_event_t                         event_q;
  err_event_t                         event_d;
  window_read_t                       window_read_q;
  window_read_t                       window_read_d;

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
  logic                               init_active;
  logic                               port_gnt;
  logic                               port_free;
  logic                               holds_window;

  assign init_active     = rst_ni && !init_done_i;
  assign port_gnt        = port_q.req && scrub.gnt;
  assign port_free       = !port_q.req || scrub.gnt;
  assign holds_window    = port_q.req && (port_q.kind == SLOT_WINDOW);

  assign scrub.req       = init_active || port_q.req;
  assign scrub.we        = init_active || port_q.we;
  assign scrub.window    = !init_active && holds_window;
  assign scrub.addr      = init_active ? init_addr_i : port_q.addr;
  assign scrub.wdata     = init_active ? ZERO_CODEWORD : port_q.wdata;
  assign scrub.init_done = init_done_i;

  // ---------------------------------------------------------------------------
  // READ CHECK
  // ---------------------------------------------------------------------------
  word_t read_data;
  code_t read_code;
  logic  read_single;
  logic  read_double;

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_dec (
      .code_i  (scrub.rdata),
      .data_o  (read_data),
      .code_o  (read_code),
      .single_o(read_single),
      .double_o(read_double)
  );

  // ---------------------------------------------------------------------------
  // SLOT CHOICE
  // ---------------------------------------------------------------------------
  code_t window_code;
  logic  window_write_gnt;
  logic  window_write_hit;
  logic  take_write_back;
  logic  walk_load;
  logic  read_busy;
  logic  window_load;

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_enc (
      .data_i(window.wdata),
      .code_o(window_code)
  );

  assign window_write_gnt = holds_window && port_q.we && scrub.gnt;
  assign window_write_hit = window_write_gnt && (port_q.addr == write_back_q.addr);
  assign take_write_back = write_back_q.valid && !window_write_hit;

  // A slot that finds the port still taken is skipped, so no window ever
  // carries two walk slots. The owners' grant bounds keep this from happening.
  assign walk_load = slot_start_i && port_free;

  // Window reads wait while a walk read or its write-back is in flight,
  // because the DTCM owner keys its write-back drop on the last scrub read.
  assign read_busy = write_back_q.valid || read_q.walk
      || (port_q.req && (port_q.kind == SLOT_READ));

  assign window_load = window.req && issue_open_i && !holds_window && port_free && !walk_load
      && (window.we || !read_busy);

  always_comb begin
    port_d = port_q;
    if (walk_load) begin
      port_d.req   = 1'b1;
      port_d.we    = take_write_back;
      port_d.kind  = take_write_back ? SLOT_WRITE_BACK : SLOT_READ;
      port_d.addr  = take_write_back ? write_back_q.addr : walk_addr_q;
      port_d.wdata = take_write_back ? write_back_q.code : ZERO_CODEWORD;
    end else if (window_load) begin
      port_d.req   = 1'b1;
      port_d.we    = window.we;
      port_d.kind  = SLOT_WINDOW;
      port_d.addr  = window.addr;
      port_d.wdata = window.we ? window_code : ZERO_CODEWORD;
    end else if (port_free) begin
      port_d = '0;
    end
  end

  always_comb begin
    walk_addr_d = walk_addr_q;
    since_d     = since_q;
    if (walk_load && take_write_back) begin
      since_d = '0;
    end else if (walk_load) begin
      walk_addr_d = walk_addr_q + 1'b1;
      if (since_q != SINCE_FULL) since_d = since_q + 1'b1;
    end
  end

  always_comb begin
    read_d.walk   = port_gnt && !port_q.we && (port_q.kind == SLOT_READ);
    read_d.window = port_gnt && !port_q.we && (port_q.kind == SLOT_WINDOW);
    read_d.addr   = port_q.addr;
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK BUFFER
  // ---------------------------------------------------------------------------
  logic load_write_back;

  // A read right after a write-back slot leaves its correction to the next
  // pass, which holds write-backs to one slot in three and the revisit
  // interval under 2^19. A window write granted as the data arrives is newer.
  assign load_write_back = read_q.walk && read_single && !write_back_q.valid
      && (since_q == SINCE_FULL) && !(window_write_gnt && (port_q.addr == read_q.addr));

  always_comb begin
    write_back_d = write_back_q;
    if (window_write_hit || (walk_load && take_write_back)) write_back_d.valid = 1'b0;
    if (load_write_back) begin
      write_back_d.valid = 1'b1;
      write_back_d.addr  = read_q.addr;
      write_back_d.code  = read_code;
    end
  end

  // ---------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------
  logic [UNCORR_ENTRIES-1:0] uncorr_hit;
  logic                      uncorr_listed;

  always_comb begin
    for (int entry = 0; entry < UNCORR_ENTRIES; entry++) begin
      uncorr_hit[entry] = uncorr_q[entry].valid && (uncorr_q[entry].addr == read_q.addr);
    end
  end

  assign uncorr_listed = |uncorr_hit;

  always_comb begin
    uncorr_d     = uncorr_q;
    uncorr_ptr_d = uncorr_ptr_q;
    if (read_q.walk && read_double && !uncorr_listed) begin
      uncorr_d[uncorr_ptr_q].valid = 1'b1;
      uncorr_d[uncorr_ptr_q].addr  = read_q.addr;
      uncorr_ptr_d                 = uncorr_ptr_q + 1'b1;
    end else if (read_q.walk && !read_double) begin
      for (int entry = 0; entry < UNCORR_ENTRIES; entry++) begin
        if (uncorr_hit[entry]) uncorr_d[entry].valid = 1'b0;
      end
    end
  end

  always_comb begin
    event_d           = '0;
    event_d.unit      = UNIT_SCRUBBER;
    event_d.addr      = BASE | {16'd0, read_q.addr, 2'b00};
    event_d.err_class = read_double ? UNCORR_CLASS : ERR_CORRECTED;
    event_d.valid     = read_q.walk && (read_single || (read_double && !uncorr_listed));
  end

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  always_comb begin
    window_read_d.valid = read_q.window;
    window_read_d.data  = read_data;
    window_read_d.err   = read_double;
  end

  assign window.gnt       = holds_window && scrub.gnt;
  assign window.rvalid    = window_read_q.valid;
  assign window.rdata     = window_read_q.data;
  assign window.rerr      = window_read_q.err;
  assign window.init_done = init_done_i;

  assign event_o          = event_q;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [8:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(port_t))
  ) u_port_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (port_d),
      .q_o   (port_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(write_back_t))
  ) u_write_back_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (write_back_d),
      .q_o   (write_back_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH($bits(read_t))
  ) u_read_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (read_d),
      .q_o   (read_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(TCM_ADDR_W)
  ) u_walk_addr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (walk_addr_d),
      .q_o   (walk_addr_q),
      .err_o (err[3])
  );

  // Reset to full so that the first corrected word is written back at once
  gs_tmr_reg #(
      .WIDTH(SINCE_W),
      .RESET_VALUE(SINCE_FULL)
  ) u_since_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (since_d),
      .q_o   (since_q),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(uncorr_q))
  ) u_uncorr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (uncorr_d),
      .q_o   (uncorr_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH(UNCORR_PTR_W)
  ) u_uncorr_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (uncorr_ptr_d),
      .q_o   (uncorr_ptr_q),
      .err_o (err[6])
  );

  gs_tmr_reg #(
      .WIDTH($bits(err_event_t))
  ) u_event_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (event_d),
      .q_o   (event_q),
      .err_o (err[7])
  );

  gs_tmr_reg #(
      .WIDTH($bits(window_read_t))
  ) u_window_read_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (window_read_d),
      .q_o   (window_read_q),
      .err_o (err[8])
  );

  assign tmr_err_o = |err;

endmodule
