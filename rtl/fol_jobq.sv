// Job queue, fetch and iteration control

module fol_jobq
  import fol_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  cfg_t                    i_cfg,
    // Job entries from fol_spill
    input  logic                    i_job_valid,
    output logic                    o_job_ready,
    input  job_entry_t              i_job,
    // Channel aborts
    input  logic                    i_abort_valid,
    input  logic       [  CH_W-1:0] i_abort_ch,
    // Ring space returns
    output logic                    o_free_valid,
    input  logic                    i_free_ready,
    output ring_free_t              o_free,
    // AXI read
    output logic                    o_ar_valid,
    input  logic                    i_ar_ready,
    output axi_a_t                  o_ar,
    input  logic                    i_r_valid,
    output logic                    o_r_ready,
    input  axi_r_t                  i_r,
    // Decoder control
    output dec_job_t                o_dec_job,
    output logic                    o_half_start,
    output logic                    o_half_outer,
    output logic       [ITER_W-1:0] o_iter,
    input  logic                    i_half_done,
    input  logic                    i_outer_done,
    input  logic                    i_crc_ok,
    input  logic                    i_dec_same,
    // Working bank read port for fol_siso
    input  logic                    i_llr_rd_en,
    input  logic       [ SYM_W-1:0] i_llr_rd_addr,
    output logic       [ LLR_W-1:0] o_llr_rd_data,
    // Results to fol_out
    output logic                    o_res_valid,
    input  logic                    i_res_ready,
    output res_t                    o_res,
    input  logic                    i_bank_released,
    // Quiesce
    input  logic                    i_quiesce,
    output logic                    o_idle,
    // Events
    output logic                    o_evt_job_aborted,
    output logic                    o_evt_fetch_err
);

  // Stub body
  assign o_job_ready = 1'b0;
  assign o_free_valid = 1'b0;
  assign o_free = '0;
  assign o_ar_valid = 1'b0;
  assign o_ar = '0;
  assign o_r_ready = 1'b1;
  assign o_dec_job = '0;
  assign o_half_start = 1'b0;
  assign o_half_outer = 1'b0;
  assign o_iter = '0;
  assign o_llr_rd_data = '0;
  assign o_res_valid = 1'b0;
  assign o_res = '0;
  assign o_idle = 1'b1;
  assign o_evt_job_aborted = 1'b0;
  assign o_evt_fetch_err = 1'b0;

endmodule
