// Parcel queue between F2 and F3, two in and two out per cycle.
module gs_fe_queue #(
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned PTR_W   = $clog2(DEPTH),
    parameter int unsigned COUNT_W = PTR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [      1:0] push_count_i,
    input logic [WIDTH-1:0] push_data_i [2],
    input logic [      1:0] pop_count_i,

    output logic [  WIDTH-1:0] head_o [2],
    output logic [COUNT_W-1:0] count_o,
    output logic               err_o
);

  logic [  PTR_W-1:0] read_ptr_q;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [  PTR_W-1:0] read_ptr_d;
  logic [  PTR_W-1:0] write_ptr_d;
  logic [COUNT_W-1:0] count_d;
  logic [  PTR_W-1:0] write_next;
  logic [  WIDTH-1:0] entry_q     [DEPTH];
  logic [  DEPTH-1:0] entry_err;
  logic [        2:0] ptr_err;

  assign write_next = write_ptr_q + PTR_W'(1);

  // POINTERS
  always_comb begin
    if (flush_i) begin
      read_ptr_d  = '0;
      write_ptr_d = '0;
      count_d     = '0;
    end else begin
      read_ptr_d  = read_ptr_q + PTR_W'(pop_count_i);
      write_ptr_d = write_ptr_q + PTR_W'(push_count_i);
      count_d     = count_q + COUNT_W'(push_count_i) - COUNT_W'(pop_count_i);
    end
  end

  gs_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_read_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (read_ptr_d),
      .q_o   (read_ptr_q),
      .err_o (ptr_err[0])
  );

  gs_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_write_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (write_ptr_d),
      .q_o   (write_ptr_q),
      .err_o (ptr_err[1])
  );

  gs_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_d),
      .q_o   (count_q),
      .err_o (ptr_err[2])
  );

  // ENTRIES
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    logic first_slot;
    logic second_slot;

    assign first_slot  = (push_count_i != 2'd0) && (write_ptr_q == PTR_W'(index));
    assign second_slot = (push_count_i == 2'd2) && (write_next == PTR_W'(index));

    gs_tmr_reg #(
        .WIDTH(WIDTH)
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (first_slot || second_slot),
        .d_i   (second_slot ? push_data_i[1] : push_data_i[0]),
        .q_o   (entry_q[index]),
        .err_o (entry_err[index])
    );
  end

  // HEAD
  assign head_o[0] = entry_q[read_ptr_q];
  assign head_o[1] = entry_q[read_ptr_q+PTR_W'(1)];
  assign count_o   = count_q;
  assign err_o     = (|ptr_err) || (|entry_err);

endmodule
