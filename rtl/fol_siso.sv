// Sliding-window max-log-MAP engine

module fol_siso
  import fol_pkg::*;
#(
    parameter bit MAXSTAR_EN = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_t                   i_cfg,
    // Half-iteration control
    input  dec_job_t               i_job,
    input  logic                   i_half_start,
    input  logic                   i_half_outer,
    input  logic     [ ITER_W-1:0] i_iter,
    output logic                   o_half_done,
    // Channel LLRs from the working bank, one cycle latency
    output logic                   o_llr_rd_en,
    output logic     [  SYM_W-1:0] o_llr_rd_addr,
    input  logic     [  LLR_W-1:0] i_llr_rd_data,
    // A priori reads from fol_ilv, one cycle latency
    output logic                   o_apri_rd_en,
    output logic     [CODED_W-1:0] o_apri_rd_idx,
    input  logic     [  EXT_W-1:0] i_apri_rd_data,
    // Extrinsic writes to fol_ilv
    output logic                   o_ext_wr_en,
    output logic     [CODED_W-1:0] o_ext_wr_idx,
    output logic     [  EXT_W-1:0] o_ext_wr_data,
    // Outer hard decisions
    output logic                   o_dec_wr_en,
    output logic     [    K_W-1:0] o_dec_wr_idx,
    output logic                   o_dec_wr_bit,
    // Cycle counters
    output logic                   o_stat_busy,
    output logic                   o_stat_iter_done,
    output logic     [    K_W-1:0] o_stat_k
);

  // Stub body
  assign o_half_done = 1'b0;
  assign o_llr_rd_en = 1'b0;
  assign o_llr_rd_addr = '0;
  assign o_apri_rd_en = 1'b0;
  assign o_apri_rd_idx = '0;
  assign o_ext_wr_en = 1'b0;
  assign o_ext_wr_idx = '0;
  assign o_ext_wr_data = '0;
  assign o_dec_wr_en = 1'b0;
  assign o_dec_wr_idx = '0;
  assign o_dec_wr_bit = 1'b0;
  assign o_stat_busy = 1'b0;
  assign o_stat_iter_done = 1'b0;
  assign o_stat_k = '0;

endmodule
