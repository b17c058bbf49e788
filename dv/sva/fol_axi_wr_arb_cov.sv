// Write arbiter cover points

module fol_axi_wr_arb_cov (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_busy,
    input logic       i_hold_out,
    input logic [1:0] i_aw_valid
);

  // A result write waits while spill writes have priority
  c_result_write_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_busy && i_hold_out && i_aw_valid[1]);

endmodule

bind fol_axi_wr_arb fol_axi_wr_arb_cov u_cov (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_busy    (busy_r),
    .i_hold_out(i_hold_out),
    .i_aw_valid(i_aw_valid)
);
