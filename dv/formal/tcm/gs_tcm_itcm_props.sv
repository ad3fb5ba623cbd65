// Port-use properties of the ITCM owner, bound into gs_frontend for the proof.
module gs_tcm_itcm_props (
    input logic clk_i,
    input logic rst_ni,
    input logic fetch_port,
    input logic scrub_gnt,
    input logic wb_fire,
    input logic itcm_req
);

  logic [2:0] users;

  assign users = {fetch_port, scrub_gnt, wb_fire};

  // One access per cycle, and only for a granted request
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((users & (users - 1'b1)) == '0);
      assert (!itcm_req || fetch_port || scrub_gnt || wb_fire);
    end
  end

endmodule

bind gs_frontend gs_tcm_itcm_props u_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fetch_port(fetch_port),
    .scrub_gnt (scrub_gnt),
    .wb_fire   (wb_fire),
    .itcm_req  (itcm.req)
);
