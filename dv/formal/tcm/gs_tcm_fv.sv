// Formal harness of the TCM wrapper over stand-ins that keep one watched word.
module gs_tcm_fv
  import gs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      req,
    input logic      we,
    input tcm_addr_t addr,
    input code_t     wdata
);

  localparam int unsigned BANK_SEL_W = TCM_ADDR_W - TCM_BANK_ADDR_W;

  tcm_addr_t watch_addr;  // free at the start, then held

  logic [BANK_SEL_W-1:0]      watch_bank;
  logic [TCM_BANK_ADDR_W-1:0] watch_offset;
  logic [BANK_SEL_W-1:0]      request_bank;

  assign watch_bank   = watch_addr[TCM_ADDR_W-1:TCM_BANK_ADDR_W];
  assign watch_offset = watch_addr[TCM_BANK_ADDR_W-1:0];
  assign request_bank = addr[TCM_ADDR_W-1:TCM_BANK_ADDR_W];

  // ---------------------------------------------------------------------------
  // WRAPPER
  // ---------------------------------------------------------------------------
  gs_tcm_if port ();
  logic tmr_err;

  assign port.req   = req;
  assign port.we    = we;
  assign port.addr  = addr;
  assign port.wdata = wdata;

  gs_tcm dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tmr_err_o(tmr_err),
      .port     (port)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  logic                  started_q = 1'b0;
  logic                  known_q = 1'b0;  // the watched word has been written
  code_t                 shadow_q;
  logic                  watch_read_q;  // the last cycle read the watched word
  code_t                 expected_q;
  logic [BANK_SEL_W-1:0] last_bank_q;

  always @(*) if (!started_q) assume (!rst_ni);

  // The arrays have no reset, so the shadow word follows every write. A read
  // in a reset cycle is not checked, because that edge returns the select to
  // bank 0.
  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    watch_addr   <= watch_addr;
    watch_read_q <= rst_ni && req && (addr == watch_addr) && known_q;
    expected_q   <= shadow_q;

    if (req && we && (addr == watch_addr)) begin
      known_q  <= 1'b1;
      shadow_q <= wdata;
    end

    if (!rst_ni) last_bank_q <= '0;
    else if (req) last_bank_q <= request_bank;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Last written value on every read
  always @(*) if (started_q && watch_read_q) assert (port.rdata == expected_q);

  // Enables, read select and stored word per bank
  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_bank
    always @(*) assume (dut.g_bank[bank].u_ram.watch_addr == watch_offset);

    always @(*) begin
      if (started_q) begin
        assert (dut.g_bank[bank].u_ram.ce_in == (req && (request_bank == BANK_SEL_W'(bank))));
        if (last_bank_q == BANK_SEL_W'(bank)) assert (port.rdata == dut.g_bank[bank].u_ram.rd_out);
        if (known_q && (watch_bank == BANK_SEL_W'(bank)))
          assert (dut.g_bank[bank].u_ram.word_q == shadow_q);
      end
    end
  end

  // No disagreement without upsets
  always @(*) if (started_q) assert (!tmr_err);

endmodule
