// Derotated sample hold of fol_sync

module sync_round_hold #(
    parameter int               CYC_W    = 5,
    parameter int               DROT_W   = 10,
    parameter logic [CYC_W-1:0] CYC_COEF = '0,
    parameter logic [CYC_W-1:0] CYC_LAST = '0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_slot,
    input logic [ CYC_W-1:0] cyc_r,
    input logic [DROT_W-1:0] d_re,
    input logic [DROT_W-1:0] d_im,
    input logic [DROT_W-1:0] round_re,
    input logic [DROT_W-1:0] round_im
);

  logic armed = 1'b0;

  // Start from reset
  always_ff @(posedge i_clk) begin
    armed <= 1'b1;
  end

  // Take slots only on the last cycle, as fol_ingress issues them
  always_comb begin
    if (!armed) begin
      assume (!i_rst_n);
    end else if (i_rst_n && i_slot) begin
      assume (cyc_r == CYC_LAST);
    end
  end

  // From the Farrow coefficients to the next slot's cycle 0, which covers
  // every cycle that reads it, the register holds the rounded products
  always_comb begin
    if (armed && i_rst_n && ((cyc_r >= CYC_COEF) || (cyc_r == '0))) begin
      assert (d_re == round_re);
      assert (d_im == round_im);
    end
  end

endmodule

bind fol_sync sync_round_hold #(
    .CYC_W   (CYC_W),
    .DROT_W  (DROT_W),
    .CYC_COEF(CYC_COEF),
    .CYC_LAST(CYC_LAST)
) u_round_hold (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_slot  (i_slot),
    .cyc_r   (cyc_r),
    .d_re    (d_r.re),
    .d_im    (d_r.im),
    .round_re(drot_round(rot_re, gain_octave_r)),
    .round_im(drot_round(rot_im, gain_octave_r))
);
