// Event cover points bound into fol_top

module fol_top_cov
  import fol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input evt_t i_evt
);

  // Preamble-like noise that acquisition takes and verification drops
  c_false_alarm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.false_alarm);

endmodule

bind fol_top fol_top_cov u_cov (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_evt  (evt)
);
