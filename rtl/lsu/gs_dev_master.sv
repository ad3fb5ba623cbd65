// Local device port requester, one access at a time.
module gs_dev_master (
    input  logic                      clk_i,
    input  logic                      rst_ni,        // system reset
    input  logic                      core_rst_ni,   // turns an owed response stale
    output logic                      free_o,
    input  logic                      push_i,
    input  logic                      push_write_i,
    input  logic               [15:0] push_addr_i,
    input  gs_pkg::word_t             push_wdata_i,
    input  logic               [ 3:0] push_strb_i,
    input  logic               [ 3:0] push_slot_i,
    output logic                      busy_o,
    output logic                      done_o,
    output logic                      done_write_o,
    output gs_pkg::word_t             done_rdata_o,
    output logic                      done_err_o,
    output logic               [ 3:0] done_slot_o,
           gs_dev_if.requester        dev,
    output logic                      tmr_err_o
);
  import gs_pkg::*;

  typedef struct packed {
    logic        req_valid;
    logic        owed;       // accepted, response not yet back
    logic        stale;
    logic        write;
    logic [15:0] addr;
    word_t       wdata;
    logic [3:0]  strb;
    logic [3:0]  slot;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic   accept;
  logic   response;

  assign accept   = dev.req_valid && dev.req_ready;
  assign response = dev.rsp_valid && (state_q.owed || accept);

  assign free_o   = !state_q.req_valid && !state_q.owed;
  assign busy_o   = !free_o;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    if (accept) begin
      state_d.req_valid = 1'b0;
      state_d.owed      = 1'b1;
    end
    if (response) state_d.owed = 1'b0;
    if (push_i && free_o) begin
      state_d.req_valid = 1'b1;
      state_d.stale     = 1'b0;
      state_d.write     = push_write_i;
      state_d.addr      = push_addr_i;
      state_d.wdata     = push_wdata_i;
      state_d.strb      = push_strb_i;
      state_d.slot      = push_slot_i;
    end
    if (!core_rst_ni) state_d.stale = 1'b1;
  end

  // PORT
  assign dev.req_valid = state_q.req_valid && rst_ni;
  assign dev.req_write = state_q.write;
  assign dev.req_addr  = state_q.addr;
  assign dev.req_wdata = state_q.wdata;
  assign dev.req_strb  = state_q.strb;

  assign done_o        = response && !state_q.stale;
  assign done_write_o  = state_q.write;
  assign done_rdata_o  = dev.rsp_rdata;
  assign done_err_o    = dev.rsp_err;
  assign done_slot_o   = state_q.slot;

  // STATE
  gs_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (tmr_err_o)
  );

endmodule
