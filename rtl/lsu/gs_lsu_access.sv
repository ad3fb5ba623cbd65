// X-stage access checks of the load-store unit and the access register into M.
module gs_lsu_access (
    input  logic                             clk_i,
    input  logic                             rst_ni,              // system or controlled reset
    input  logic                             flush_i,
    input  logic                             hold_x_i,
    input  logic                             hold_m_i,
    input  logic                             bubble_m_i,
    input  logic                             x_valid_i,
    input  logic                             x_load_i,
    input  logic                             x_store_i,
    input  gs_pkg::word_t                    x_addr_i,
    input  gs_pkg::mem_size_e                x_size_i,
    input  logic                             x_unsigned_i,
    input  gs_pkg::word_t                    x_store_data_i,
    input  logic                             x_uncorr_i,
           gs_pmp_if.checker_port            pmp,
    input  logic                             load_gnt_i,
    input  gs_pkg::code_t                    port_code_i,         // DTCM read data
    input  logic                             store_write_i,
    input  logic                             window_write_i,
    input  gs_pkg::tcm_addr_t                write_addr_i,        // DTCM write address
    output logic                             load_req_o,
    output gs_pkg::tcm_addr_t                load_addr_o,
    output logic                             held_valid_o,
    output gs_pkg::code_t                    held_code_o,
    output logic                             m_valid_o,
    output logic                             m_load_o,
    output logic                             m_store_o,
    output gs_pkg::word_t                    m_addr_o,
    output gs_pkg::mem_size_e                m_size_o,
    output logic                             m_zero_extend_o,
    output gs_pkg::word_t                    m_store_data_o,
    output logic                             m_uncorr_o,
    output logic                             m_first_o,           // first cycle in M
    output logic                             m_port_o,            // DTCM word is on the port
    output gs_pkg::region_e                  m_region_o,
    output logic                             m_misaligned_o,
    output logic                             m_fault_o,           // misaligned, PMA or PMP
    output gs_pkg::priv_e                    m_priv_o,
    output logic                  [3:0][3:0] m_select_o,          // lane of each result byte
    output logic                  [2:0]      m_extend_o,          // result bytes 3 to 1 signed
    output logic                  [3:0]      m_sign_lane_o,
    output logic                             held_err_o,
    output logic                             access_err_o
);
  import gs_pkg::*;

  typedef struct packed {
    logic [3:0][3:0] select;     // one-hot lane of each result byte
    logic [2:0]      extend;     // result bytes 3 to 1 take the sign
    logic [3:0]      sign_lane;  // one-hot lane of the sign bit
  } align_t;

  // ---------------------------------------------------------------------------
  // ACCESS HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic misaligned(input logic [1:0] offset, input mem_size_e size);
    case (size)
      MEM_HALF: return offset[0];
      MEM_WORD: return offset != 2'b00;
      default:  return 1'b0;
    endcase
  endfunction

  // Byte k of the loaded value comes from the lane of select[k] or, where
  // extend[k] is set, from the sign bit of the lane in sign_lane
  function automatic align_t align_controls(input logic [1:0] offset, input mem_size_e size,
                                            input logic zero_extend);
    align_t controls;
    controls = '0;
    for (int k = 0; k < 4; k++) begin
      if (int'(offset) + k < 4) controls.select[k] = 4'b0001 << (int'(offset) + k);
    end
    case (size)
      MEM_BYTE: begin
        controls.select[3:1] = '0;
        controls.extend      = zero_extend ? 3'b000 : 3'b111;
        controls.sign_lane   = zero_extend ? 4'b0000 : controls.select[0];
      end
      MEM_HALF: begin
        controls.select[3:2] = '0;
        controls.extend      = zero_extend ? 3'b000 : 3'b110;
        controls.sign_lane   = zero_extend ? 4'b0000 : controls.select[1];
      end
      default: ;
    endcase
    return controls;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE TYPES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;
    logic      capture;  // a held load was granted last cycle, its word is on the port
    tcm_addr_t addr;
    code_t     code;
  } xbuf_t;

  typedef struct packed {
    logic      valid;
    logic      load;
    logic      store;
    word_t     addr;
    mem_size_e size;
    logic      zero_extend;
    word_t     store_data;
    logic      uncorr;
    logic      first;
    logic      port;
    region_e   region;
    logic      misaligned;
    logic      fault;
    priv_e     priv;
    align_t    align;
  } m_op_t;

  xbuf_t     xbuf_q;
  xbuf_t     xbuf_d;
  m_op_t     m_op_q;
  m_op_t     m_op_d;

  // ---------------------------------------------------------------------------
  // X: DTCM REQUEST
  // ---------------------------------------------------------------------------
  region_e   x_region;
  logic      x_misaligned;
  logic      x_in_dtcm;
  logic      x_pmp_allow;
  logic      x_fault;
  logic      x_dtcm_load;
  tcm_addr_t x_word;
  logic      x_hit;

  assign x_region = addr_region(x_addr_i);
  assign x_misaligned = misaligned(x_addr_i[1:0], x_size_i);
  // Synthesis does not see that x_addr_i arrives late and builds these
  // compares as long chains. Kept wires of four address bits each keep them
  // two gates deep.
  (* keep *)logic [3:0] x_region_match;
  (* keep *)logic [3:0] x_word_match;

  for (genvar group = 0; group < 4; group++) begin : g_match
    localparam int unsigned LOW = 4 * group;
    localparam int unsigned HIGH = (LOW + 3 < TCM_ADDR_W) ? LOW + 3 : TCM_ADDR_W - 1;

    assign x_region_match[group] = x_addr_i[16+LOW+:4] == DTCM_BASE[16+LOW+:4];
    assign x_word_match[group]   = xbuf_q.addr[HIGH:LOW] == x_word[HIGH:LOW];
  end

  assign x_in_dtcm   = &x_region_match;
  assign x_dtcm_load = x_valid_i && x_load_i && x_in_dtcm && !x_misaligned;

  // The PMP configuration and the data privilege change only with a redirect
  // that flushes every younger access, so X checks with the values M would see.
  // The kept copy of the address gives the comparators a buffer tree of their
  // own, off the DTCM request path.
  (* keep *) word_t x_pmp_addr;

  assign x_pmp_addr = x_addr_i;

  gs_pmp u_pmp (
      .pmp    (pmp),
      .addr_i (x_pmp_addr),
      .priv_i (pmp.data_priv),
      .read_i (x_load_i),
      .write_i(x_store_i),
      .exec_i (1'b0),
      .allow_o(x_pmp_allow)
  );

  assign x_fault = x_misaligned || (x_region == REGION_NONE) || (x_region == REGION_ITCM)
      || !x_pmp_allow;
  assign x_word = x_addr_i[TCM_ADDR_W+1:2];

  // A load held in X keeps the word it read in a buffer, so it does not take
  // the port every cycle and starve the store drain that W may be waiting on.
  assign x_hit = (xbuf_q.valid || xbuf_q.capture) && (&x_word_match);
  assign load_req_o = x_dtcm_load && !x_hit;
  assign load_addr_o = x_word;

  always_comb begin
    xbuf_d         = xbuf_q;
    xbuf_d.capture = 1'b0;
    if (xbuf_q.capture) begin
      xbuf_d.code  = port_code_i;
      xbuf_d.valid = 1'b1;
    end
    if (load_gnt_i && hold_x_i && !flush_i) begin
      xbuf_d.capture = 1'b1;
      xbuf_d.valid   = 1'b0;
      xbuf_d.addr    = x_word;
    end
    // Only store drains and window writes bring new data, so only they clear
    // the buffer. Correction and walk write-backs keep the data, and clearing
    // on them would let a single-bit error move a later port cycle.
    if ((store_write_i || window_write_i) && (write_addr_i == xbuf_q.addr)) xbuf_d.valid = 1'b0;

    // A flush kills the held load, so its copy goes too. After a rollback on
    // an uncorrectable word the replayed load must read the port again, which
    // by then may hold the repaired word.
    if (flush_i) begin
      xbuf_d.valid   = 1'b0;
      xbuf_d.capture = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ACCESS INTO M
  // ---------------------------------------------------------------------------
  logic m_take;

  assign m_take = !flush_i && !hold_m_i && !bubble_m_i;

  always_comb begin
    m_op_d       = m_op_q;
    m_op_d.first = 1'b0;
    if (flush_i || (!hold_m_i && bubble_m_i)) begin
      m_op_d.valid = 1'b0;
    end else if (m_take) begin
      m_op_d.valid       = x_valid_i;
      m_op_d.load        = x_load_i;
      m_op_d.store       = x_store_i;
      m_op_d.addr        = x_addr_i;
      m_op_d.size        = x_size_i;
      m_op_d.zero_extend = x_unsigned_i;
      m_op_d.store_data  = x_store_data_i;
      m_op_d.uncorr      = x_uncorr_i;
      m_op_d.first       = 1'b1;
      m_op_d.port        = load_gnt_i;
      m_op_d.region      = x_region;
      m_op_d.misaligned  = x_misaligned;
      m_op_d.fault       = x_fault;
      m_op_d.priv        = pmp.data_priv;
      m_op_d.align       = align_controls(x_addr_i[1:0], x_size_i, x_unsigned_i);
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  gs_tmr_reg #(
      .WIDTH($bits(xbuf_t))
  ) u_xbuf_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (xbuf_d),
      .q_o   (xbuf_q),
      .err_o (held_err_o)
  );

  gs_tmr_reg #(
      .WIDTH($bits(m_op_t))
  ) u_m_op_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (m_op_d),
      .q_o   (m_op_q),
      .err_o (access_err_o)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign held_valid_o    = xbuf_q.valid;
  assign held_code_o     = xbuf_q.code;

  assign m_valid_o       = m_op_q.valid;
  assign m_load_o        = m_op_q.load;
  assign m_store_o       = m_op_q.store;
  assign m_addr_o        = m_op_q.addr;
  assign m_size_o        = m_op_q.size;
  assign m_zero_extend_o = m_op_q.zero_extend;
  assign m_store_data_o  = m_op_q.store_data;
  assign m_uncorr_o      = m_op_q.uncorr;
  assign m_first_o       = m_op_q.first;
  assign m_port_o        = m_op_q.port;
  assign m_region_o      = m_op_q.region;
  assign m_misaligned_o  = m_op_q.misaligned;
  assign m_fault_o       = m_op_q.fault;
  assign m_priv_o        = m_op_q.priv;
  assign m_select_o      = m_op_q.align.select;
  assign m_extend_o      = m_op_q.align.extend;
  assign m_sign_lane_o   = m_op_q.align.sign_lane;

endmodule
