// Bijection check bound into fol_ilv_chk

module fol_ilv_chk_sva
  import fol_pkg::*;
  import fol_ilv_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_sweep,
    input logic               i_gen_rd,
    input logic [  QPP_W-1:0] i_pi,
    input logic [CODED_W-1:0] i_n,
    input logic               i_ok
);

  logic        [MAP_DEPTH-1:0] seen_r;
  logic                        twice_r;
  int unsigned                 count_r;

  // Mark every emitted position in a map of the testbench's own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sweep) begin
      seen_r  <= '0;
      twice_r <= 1'b0;
      count_r <= 0;
    end else if (i_gen_rd && i_pi < QPP_W'(MAP_DEPTH)) begin
      seen_r[i_pi] <= 1'b1;
      twice_r      <= twice_r || seen_r[i_pi];
      count_r      <= count_r + 1;
    end
  end

  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_rd |-> i_pi < i_n)
  else $error("fol_ilv_chk: generator emitted %0d, N = %0d", i_pi, i_n);

  a_accepted_bijection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ok |-> !twice_r && count_r == 32'(i_n))
  else
    $error(
        "fol_ilv_chk: accepted a set with %0d positions over N = %0d, repeat %0d",
        count_r,
        i_n,
        twice_r
    );

endmodule

bind fol_ilv_chk fol_ilv_chk_sva u_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_sweep (state_r == CHK_SWEEP),
    .i_gen_rd(gen_rd),
    .i_pi    (pi_r),
    .i_n     (n_r),
    .i_ok    (o_ok)
);
