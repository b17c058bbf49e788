// Interleaver, extrinsic store and decision bank

module fol_ilv
  import fol_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Half-iteration control
    input  dec_job_t               i_job,
    input  logic                   i_half_start,
    input  logic                   i_half_outer,
    input  logic     [ ITER_W-1:0] i_iter,
    input  logic                   i_half_done,
    // Engine side
    input  logic                   i_apri_rd_en,
    input  logic     [CODED_W-1:0] i_apri_rd_idx,
    output logic     [  EXT_W-1:0] o_apri_rd_data,
    input  logic                   i_ext_wr_en,
    input  logic     [CODED_W-1:0] i_ext_wr_idx,
    input  logic     [  EXT_W-1:0] i_ext_wr_data,
    input  logic                   i_dec_wr_en,
    input  logic     [    K_W-1:0] i_dec_wr_idx,
    input  logic                   i_dec_wr_bit,
    // Outer half outcome
    output logic                   o_outer_done,
    output logic                   o_crc_ok,
    output logic                   o_dec_same,
    // Payload reads by fol_out
    input  logic                   i_dec_rd_en,
    input  logic     [        6:0] i_dec_rd_addr,
    output logic                   o_dec_rd_valid,
    output logic     [        7:0] o_dec_rd_data,
    // Profile checker
    input  logic                   i_chk_start,
    input  prof_t                  i_chk_prof,
    output logic                   o_chk_done,
    output logic                   o_chk_ok
);

  // Stub body
  assign o_apri_rd_data = '0;
  assign o_outer_done = 1'b0;
  assign o_crc_ok = 1'b0;
  assign o_dec_same = 1'b0;
  assign o_dec_rd_valid = 1'b0;
  assign o_dec_rd_data = '0;
  assign o_chk_done = 1'b0;
  assign o_chk_ok = 1'b0;

endmodule
