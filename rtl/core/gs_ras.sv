// Circular return-address stack with pointer repair.
module gs_ras #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned PTR_W  = $clog2(DEPTH),
    parameter int unsigned ADDR_W = 15
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [ADDR_W-1:0] top_o,
    output logic [ PTR_W-1:0] ptr_o,

    // Pointer restore, ahead of any push or pop
    input logic             repair_valid_i,
    input logic [PTR_W-1:0] repair_ptr_i,

    // Push or pop relative to a given pointer
    input logic              push_i,
    input logic              pop_i,
    input logic [ PTR_W-1:0] base_ptr_i,
    input logic [ADDR_W-1:0] push_addr_i,

    output logic err_o
);

  logic [ PTR_W-1:0] ptr_q;
  logic [ PTR_W-1:0] ptr_d;
  logic              ptr_en;
  logic              ptr_err;
  logic [ PTR_W-1:0] push_ptr;
  logic [ADDR_W-1:0] entry_q   [DEPTH];
  logic [ DEPTH-1:0] entry_err;

  assign push_ptr = base_ptr_i + PTR_W'(1);

  // POINTER
  always_comb begin
    ptr_en = 1'b1;
    ptr_d  = ptr_q;
    if (repair_valid_i) ptr_d = repair_ptr_i;
    else if (push_i) ptr_d = push_ptr;
    else if (pop_i) ptr_d = base_ptr_i - PTR_W'(1);
    else ptr_en = 1'b0;
  end

  gs_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (ptr_en),
      .d_i   (ptr_d),
      .q_o   (ptr_q),
      .err_o (ptr_err)
  );

  // ENTRIES
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    gs_tmr_reg #(
        .WIDTH(ADDR_W)
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (!repair_valid_i && push_i && (push_ptr == PTR_W'(index))),
        .d_i   (push_addr_i),
        .q_o   (entry_q[index]),
        .err_o (entry_err[index])
    );
  end

  assign top_o = entry_q[ptr_q];
  assign ptr_o = ptr_q;
  assign err_o = ptr_err || (|entry_err);

endmodule
