// Matched-filter LLR scale

module fol_mf_scale
  import fol_pkg::*;
  import fol_mf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [SLOT_CNT_W-1:0] i_cyc,
    input  logic signed [  MF_AMP_W-1:0] i_amp,
    input  logic        [  MF_POW_W-1:0] i_pow,
    input  logic        [           7:0] i_cap,
    input  logic signed [    MF_Y_W-1:0] i_y,
    output logic        [MF_SCALE_W-1:0] o_inv,
    output logic signed [     LLR_W-1:0] o_llr,
    output logic        [           7:0] o_llr_scale,
    output logic        [          15:0] o_snr,
    output logic        [     ISI_W-1:0] o_isi_w
);

  localparam int INV_NUM_W = MF_INV_SHIFT + 1;
  localparam int M1_NUM_W = MF_AMP_W - 1 + MF_M1_SHIFT;
  localparam int LLR_PROD_W = MF_Y_W + MF_SCALE_W + 1;
  localparam int AMP_PROD_W = MF_SCALE_W + MF_AMP_W;
  localparam int ISI_PROD_W = 16;

  logic [MF_AMP_W-2:0] amp_mag_r;
  logic amp_pos_r;
  logic [MF_VAR_W-1:0] var_r;

  // ---------------------------------------------------------------------------
  // Cycle 0: variance V = max(16 pow - amp^2, 1)
  // ---------------------------------------------------------------------------

  logic signed [2*MF_AMP_W-1:0] amp_sq;
  logic signed [2*MF_AMP_W:0] var_diff;
  logic amp_pos;

  assign amp_sq   = i_amp * i_amp;
  assign var_diff = (2 * MF_AMP_W + 1)'({i_pow, 4'b0000}) - (2 * MF_AMP_W + 1)'(amp_sq);
  assign amp_pos  = i_amp > 0;

  always_ff @(posedge i_clk) begin
    if (i_cyc == MF_CYC_LOAD) begin
      amp_mag_r <= (MF_AMP_W - 1)'(i_amp);
      amp_pos_r <= amp_pos;
      var_r     <= (var_diff < 1) ? MF_VAR_W'(1) : MF_VAR_W'(var_diff);
    end
  end

  // ---------------------------------------------------------------------------
  // Dividers: inverse amplitude and uncapped scale
  // ---------------------------------------------------------------------------

  logic [MF_SCALE_W-1:0] inv_quo;
  logic [MF_SCALE_W-1:0] m1_quo;
  logic [MF_AMP_W-2:0] inv_rem_unused;
  logic [MF_VAR_W-1:0] m1_rem_unused;
  logic inv_busy;
  logic m1_busy;

  fol_div #(
      .NUM_W(INV_NUM_W),
      .DEN_W(MF_AMP_W - 1),
      .QUO_W(MF_SCALE_W)
  ) u_div_inv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_cyc == MF_CYC_LOAD),
      .i_num  (INV_NUM_W'(1 << MF_INV_SHIFT)),
      .i_den  (amp_pos ? (MF_AMP_W - 1)'(i_amp) : '1),
      .o_quo  (inv_quo),
      .o_rem  (inv_rem_unused),
      .o_busy (inv_busy)
  );

  fol_div #(
      .NUM_W(M1_NUM_W),
      .DEN_W(MF_VAR_W),
      .QUO_W(MF_SCALE_W)
  ) u_div_m1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_cyc == MF_CYC_MAC_FIRST),
      .i_num  ({amp_mag_r, {MF_M1_SHIFT{1'b0}}}),
      .i_den  (var_r),
      .o_quo  (m1_quo),
      .o_rem  (m1_rem_unused),
      .o_busy (m1_busy)
  );

  assign o_inv = amp_pos_r ? inv_quo : '0;

  // ---------------------------------------------------------------------------
  // Cycle 9: capped scale M2 = (C I) >> 8
  // ---------------------------------------------------------------------------

  logic [MF_SCALE_W+7:0] m2_prod;
  logic [MF_SCALE_W-1:0] m2_r;

  assign m2_prod = (MF_SCALE_W + 8)'(i_cap) * (MF_SCALE_W + 8)'(o_inv);

  always_ff @(posedge i_clk) begin
    if (i_cyc == MF_CYC_INV) begin
      m2_r <= MF_SCALE_W'(m2_prod >> MF_CAP_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: scale M = min(M1, M2) and SNR estimate
  // ---------------------------------------------------------------------------

  logic [MF_SCALE_W-1:0] m1;
  logic [AMP_PROD_W-1:0] snr_prod;
  logic [AMP_PROD_W-1:0] snr_shift;
  logic [MF_SCALE_W-1:0] scale_r;

  assign m1 = amp_pos_r ? m1_quo : '0;
  assign snr_prod = AMP_PROD_W'(m1) * AMP_PROD_W'(amp_mag_r);
  assign snr_shift = snr_prod >> MF_SNR_SHIFT;

  always_ff @(posedge i_clk) begin
    if (i_cyc == MF_CYC_SCALE) begin
      scale_r <= (m1 < m2_r) ? m1 : m2_r;
      o_snr   <= (snr_shift > AMP_PROD_W'(16'hFFFF)) ? 16'hFFFF : 16'(snr_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 11 and 12: LLR, nominal amplitude and ISI weight
  // ---------------------------------------------------------------------------

  logic signed [LLR_PROD_W-1:0] llr_prod;
  logic signed [LLR_PROD_W-1:0] llr_shift;
  logic [AMP_PROD_W-1:0] amp_prod;
  logic [AMP_PROD_W-1:0] amp_shift;

  assign llr_prod = LLR_PROD_W'(i_y) * LLR_PROD_W'({1'b0, scale_r}) +
      LLR_PROD_W'(1 << (MF_SCALE_FRAC - 1));
  assign llr_shift = llr_prod >>> MF_SCALE_FRAC;
  assign amp_prod = AMP_PROD_W'(scale_r) * AMP_PROD_W'(amp_mag_r) +
      AMP_PROD_W'(1 << (MF_SCALE_FRAC - 1));
  assign amp_shift = amp_prod >> MF_SCALE_FRAC;

  always_ff @(posedge i_clk) begin
    if (i_cyc == MF_CYC_LLR) begin
      if (llr_shift > LLR_PROD_W'(MF_LLR_MAX)) begin
        o_llr <= LLR_W'(MF_LLR_MAX);
      end else if (llr_shift < -LLR_PROD_W'(MF_LLR_MAX)) begin
        o_llr <= LLR_W'(-MF_LLR_MAX);
      end else begin
        o_llr <= LLR_W'(llr_shift);
      end
      o_llr_scale <= (amp_shift > AMP_PROD_W'(255)) ? 8'd255 : 8'(amp_shift);
    end
    if (i_cyc == MF_CYC_ISI) begin
      o_isi_w <= ISI_W'((ISI_PROD_W'(o_llr_scale) * ISI_PROD_W'(MF_ISI_MUL) +
                         ISI_PROD_W'(1 << (MF_ISI_SHIFT - 1))) >> MF_ISI_SHIFT);
    end
  end

`ifndef SYNTHESIS
  a_dividers_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_cyc == MF_CYC_SCALE) |-> !(inv_busy || m1_busy))
  else $error("fol_mf_scale: a divider was still busy when its result was used");
`endif

endmodule
