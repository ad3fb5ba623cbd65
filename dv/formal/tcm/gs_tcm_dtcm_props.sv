// Port-use properties of the DTCM owner, bound into gs_lsu_dtcm for the proof.
module gs_tcm_dtcm_props (
    input logic clk_i,
    input logic rst_ni,
    input logic load_gnt,
    input logic scrub_gnt,
    input logic drain_gnt,
    input logic fix_gnt,
    input logic rmw_write,
    input logic dtcm_req
);

  logic [4:0] users;

  assign users = {load_gnt, scrub_gnt, drain_gnt, fix_gnt, rmw_write};

  // One access per cycle, and only for a granted request
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((users & (users - 1'b1)) == '0);
      assert (!dtcm_req || load_gnt || scrub_gnt || drain_gnt || fix_gnt || rmw_write);
    end
  end

endmodule

bind gs_lsu_dtcm gs_tcm_dtcm_props u_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .load_gnt (load_gnt_o),
    .scrub_gnt(scrub.gnt),
    .drain_gnt(grant == GRANT_DRAIN),
    .fix_gnt  (grant == GRANT_FIX),
    .rmw_write(grant == GRANT_RMW_WRITE),
    .dtcm_req (dtcm.req)
);
