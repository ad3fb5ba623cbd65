// Physical memory protection check of one access against the 16 PMP regions.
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

  localparam int unsigned PMP_ADDR_W = 32;  // pmpaddr holds address bits 33:2

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;

  pmp_cfg_t  [NUM_PMP-1:0] cfg;
  pmp_addr_t               word_addr;
  logic      [NUM_PMP-1:0] match;
  logic                    hit;
  logic                    hit_lock;
  logic                    hit_read;
  logic                    hit_write;
  logic                    hit_exec;

  assign cfg = pmp.cfg;
  // The byte offset never splits a 4-byte granule, so it takes no part
  /* verilator lint_off UNUSEDSIGNAL */
  word_t byte_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign byte_addr = addr_i;
  assign word_addr = {2'b00, byte_addr[XLEN-1:2]};

  // REGION MATCH
  // For NAPOT, pmpaddr ^ (pmpaddr + 1) sets the trailing ones and the zero
  // above them, which are the bits that vary within the region.
  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      pmp_addr_t lower;
      pmp_addr_t in_region;

      lower = (i == 0) ? '0 : pmp.addr[(i==0)?0 : i-1];
      in_region = pmp.addr[i] ^ (pmp.addr[i] + pmp_addr_t'(1));

      case (cfg[i].mode)
        PMP_TOR:   match[i] = (word_addr >= lower) && (word_addr < pmp.addr[i]);
        PMP_NA4:   match[i] = (word_addr == pmp.addr[i]);
        PMP_NAPOT: match[i] = ((word_addr ^ pmp.addr[i]) & ~in_region) == '0;
        default:   match[i] = 1'b0;
      endcase
    end
  end

  // LOWEST INDEX WINS
  always_comb begin
    hit       = 1'b0;
    hit_lock  = 1'b0;
    hit_read  = 1'b0;
    hit_write = 1'b0;
    hit_exec  = 1'b0;
    for (int i = NUM_PMP - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit       = 1'b1;
        hit_lock  = cfg[i].lock;
        hit_read  = cfg[i].read;
        hit_write = cfg[i].write;
        hit_exec  = cfg[i].exec;
      end
    end
  end

  // PERMISSION
  always_comb begin
    if (!hit) begin
      allow_o = (priv_i == PRIV_M);
    end else if ((priv_i == PRIV_M) && !hit_lock) begin
      allow_o = 1'b1;
    end else begin
      allow_o = (!read_i || hit_read) && (!write_i || hit_write) && (!exec_i || hit_exec);
    end
  end

endmodule
