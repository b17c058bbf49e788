// Spilled-symbol guard of the profile checker

module ilv_chk_spill_guard
  import fol_pkg::*;
  import fol_ilv_pkg::*;
#(
    parameter int PROF_W  = 64,
    parameter int SPILL_W = SYM_W + 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input chk_state_e               state_r,
    input logic       [ PROF_W-1:0] prof_r,
    input logic       [CODED_W-1:0] n_r,
    input logic       [CODED_W-1:0] seg_left_r,
    input logic       [SPILL_W-1:0] spilled_r,
    input logic                     seg_done_r,
    input logic                     range_ok
);

  logic [K_W-1:0] k;
  logic [    7:0] d;
  logic [    4:0] p;
  logic           armed = 1'b0;
  logic           sweep;
  logic           counting;
  logic [   15:0] data_sum_r;
  logic [   15:0] pilot_sum_r;

  // Slice K, D and P, the leading fields of the profile
  assign k = prof_r[PROF_W-1-:K_W];
  assign d = prof_r[PROF_W-1-K_W-:8];
  assign p = prof_r[PROF_W-1-K_W-8-:5];

  // Start from reset
  always_ff @(posedge i_clk) begin
    armed <= 1'b1;
  end

  always_comb begin
    if (!armed) begin
      assume (!i_rst_n);
    end
  end

  // Sum the data and pilot symbols of the segments already swept
  assign sweep = (state_r == CHK_SWEEP);
  assign counting = sweep && !seg_done_r;

  always_ff @(posedge i_clk) begin
    if (state_r == CHK_RANGE) begin
      data_sum_r  <= '0;
      pilot_sum_r <= '0;
    end else if (counting && (seg_left_r > CODED_W'(d))) begin
      data_sum_r  <= data_sum_r + 16'(d);
      pilot_sum_r <= pilot_sum_r + 16'(p);
    end
  end

  // Hold the count to the sums, which keeps every step linear
  always_comb begin
    if (armed && i_rst_n) begin
      if ((state_r == CHK_RANGE) || sweep) begin
        assert (n_r == coded_len(k));
      end
      if (sweep) begin
        assert (range_ok);
      end
      if (counting) begin
        assert (seg_left_r != '0);
        assert (seg_left_r <= n_r);
        assert (16'(n_r - seg_left_r) == data_sum_r);
        assert (16'(spilled_r) == data_sum_r + pilot_sum_r);
        assert ({pilot_sum_r, 3'b000} <= 19'(data_sum_r));
      end

      // Rule out the overflow branch of the verdict, and with GUARD_STRICT
      // also a count of exactly MAX_SYMS
      if (sweep && seg_done_r) begin
`ifdef GUARD_STRICT
        assert (spilled_r < SPILL_W'(MAX_SYMS));
`else
        assert (spilled_r <= SPILL_W'(MAX_SYMS));
`endif
      end
    end
  end

endmodule

bind fol_ilv_chk ilv_chk_spill_guard #(
    .PROF_W($bits(prof_r))
) u_spill_guard (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .state_r   (state_r),
    .prof_r    (prof_r),
    .n_r       (n_r),
    .seg_left_r(seg_left_r),
    .spilled_r (spilled_r),
    .seg_done_r(seg_done_r),
    .range_ok  (range_ok)
);
