// Profile copy cover points bound into fol_regs_prof

module fol_regs_prof_cov
  import fol_pkg::*;
  import fol_regs_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_hold_rel_valid,
    input logic [      PROF_W-1:0]                  i_hold_rel_prof,
    input logic [NUM_PROFILES-1:0][1:0][HOLD_W-1:0] i_hold_cnt,
    input logic [NUM_PROFILES-1:0]                  i_cur,
    input logic [NUM_PROFILES-1:0]                  i_cur_nxt
);

  logic both_held;

  // Find a profile whose two copies both have holders
  always_comb begin
    both_held = 1'b0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (i_hold_cnt[p][0] != '0 && i_hold_cnt[p][1] != '0) begin
        both_held = 1'b1;
      end
    end
  end

  c_both_copies_in_use :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both_held);

  // A burst gives its copy back in the cycle its profile is committed
  c_reprofile_at_burst_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_hold_rel_valid && i_cur_nxt[i_hold_rel_prof] != i_cur[i_hold_rel_prof]);

endmodule

bind fol_regs_prof fol_regs_prof_cov u_cov (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hold_rel_valid(i_hold_rel_valid),
    .i_hold_rel_prof (i_hold_rel_prof),
    .i_hold_cnt      (o_hold_cnt),
    .i_cur           (cur_r),
    .i_cur_nxt       (cur_nxt)
);
