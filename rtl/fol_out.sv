// Payload, status and completion writer

module fol_out
  import fol_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  cfg_t                    i_cfg,
    // Results from fol_jobq
    input  logic                    i_res_valid,
    output logic                    o_res_ready,
    input  res_t                    i_res,
    // Decision bank reads
    output logic                    o_dec_rd_en,
    output logic   [           6:0] o_dec_rd_addr,
    input  logic                    i_dec_rd_valid,
    input  logic   [           7:0] i_dec_rd_data,
    output logic                    o_bank_released,
    // AXI write, ID 1
    output logic                    o_aw_valid,
    input  logic                    i_aw_ready,
    output axi_a_t                  o_aw,
    output logic                    o_w_valid,
    input  logic                    i_w_ready,
    output axi_w_t                  o_w,
    input  logic                    i_b_valid,
    output logic                    o_b_ready,
    input  logic   [           1:0] i_b_resp,
    // Completion ring
    output logic   [COMP_IDX_W-1:0] o_comp_head,
    // Quiesce
    input  logic                    i_quiesce,
    output logic                    o_idle,
    // Events
    output logic                    o_evt_job_done,
    output logic                    o_evt_out_err,
    output logic                    o_evt_early_stop,
    output logic                    o_evt_crc_fail
);

  // Stub body
  assign o_res_ready = 1'b0;
  assign o_dec_rd_en = 1'b0;
  assign o_dec_rd_addr = '0;
  assign o_bank_released = 1'b0;
  assign o_aw_valid = 1'b0;
  assign o_aw = '0;
  assign o_w_valid = 1'b0;
  assign o_w = '0;
  assign o_b_ready = 1'b1;
  assign o_comp_head = '0;
  assign o_idle = 1'b1;
  assign o_evt_job_done = 1'b0;
  assign o_evt_out_err = 1'b0;
  assign o_evt_early_stop = 1'b0;
  assign o_evt_crc_fail = 1'b0;

endmodule
