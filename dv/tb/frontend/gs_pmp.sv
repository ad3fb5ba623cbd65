// Testbench stand-in for the PMP checker, TOR and NAPOT regions only.
module gs_pmp (
           gs_pmp_if.checker_port pmp,
    input  gs_pkg::word_t         addr_i,
    input  gs_pkg::priv_e         priv_i,
    input  logic                  read_i,
    input  logic                  write_i,
    input  logic                  exec_i,
    output logic                  allow_o
);
  import gs_pkg::*;

  localparam logic [1:0] MODE_TOR = 2'b01;
  localparam logic [1:0] MODE_NAPOT = 2'b11;

  always_comb begin
    logic        found;
    logic [33:0] low;
    logic [33:0] high;
    logic [33:0] mask;
    logic [33:0] address;

    address = {2'b00, addr_i};
    low     = '0;
    high    = '0;
    mask    = '0;
    found   = 1'b0;
    allow_o = (priv_i == PRIV_M);
    for (int region = 0; region < NUM_PMP; region++) begin
      logic hit;
      hit = 1'b0;
      if (pmp.cfg[region][4:3] == MODE_TOR) begin
        low  = (region == 0) ? 34'd0 : {pmp.addr[region-1], 2'b00};
        high = {pmp.addr[region], 2'b00};
        hit  = (address >= low) && (address < high);
      end else if (pmp.cfg[region][4:3] == MODE_NAPOT) begin
        mask = ~(({pmp.addr[region], 2'b11} + 34'd1) ^{pmp.addr[region], 2'b11});
        mask = mask & ~34'd0;
        hit  = ((address ^ {pmp.addr[region], 2'b00}) & mask & ~34'h3) == 34'd0;
      end
      if (hit && !found) begin
        found = 1'b1;
        if ((priv_i != PRIV_M) || pmp.cfg[region][7]) begin
          allow_o = !((read_i && !pmp.cfg[region][0]) || (write_i && !pmp.cfg[region][1])
              || (exec_i && !pmp.cfg[region][2]));
        end else begin
          allow_o = 1'b1;
        end
      end
    end
  end

endmodule
