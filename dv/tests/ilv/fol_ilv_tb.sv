// fol_ilv with the job and profile fields as plain ports

module fol_ilv_tb
  import fol_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [    K_W-1:0] i_k,
    input  logic [  QPP_W-1:0] i_f1,
    input  logic [  QPP_W-1:0] i_f2,
    input  logic               i_half_start,
    input  logic               i_half_outer,
    input  logic [ ITER_W-1:0] i_iter,
    input  logic               i_half_done,
    input  logic               i_apri_rd_en,
    input  logic [CODED_W-1:0] i_apri_rd_idx,
    output logic [  EXT_W-1:0] o_apri_rd_data,
    input  logic               i_ext_wr_en,
    input  logic [CODED_W-1:0] i_ext_wr_idx,
    input  logic [  EXT_W-1:0] i_ext_wr_data,
    input  logic               i_dec_wr_en,
    input  logic [    K_W-1:0] i_dec_wr_idx,
    input  logic               i_dec_wr_bit,
    output logic               o_outer_done,
    output logic               o_crc_ok,
    output logic               o_dec_same,
    input  logic               i_dec_rd_en,
    input  logic [        6:0] i_dec_rd_addr,
    output logic               o_dec_rd_valid,
    output logic [        7:0] o_dec_rd_data,
    input  logic               i_chk_start,
    input  logic [    K_W-1:0] i_chk_k,
    input  logic [        7:0] i_chk_d,
    input  logic [        4:0] i_chk_p,
    input  logic [        5:0] i_chk_lead_len,
    input  logic [  QPP_W-1:0] i_chk_f1,
    input  logic [  QPP_W-1:0] i_chk_f2,
    input  logic [ ITER_W-1:0] i_chk_iter_limit,
    output logic               o_chk_done,
    output logic               o_chk_ok
);

  dec_job_t job;
  prof_t    prof;

  always_comb begin
    job             = '0;
    job.k           = i_k;
    job.f1          = i_f1;
    job.f2          = i_f2;
    job.iter_limit  = 4'd6;
    prof            = '0;
    prof.k          = i_chk_k;
    prof.d          = i_chk_d;
    prof.p          = i_chk_p;
    prof.lead_len   = i_chk_lead_len;
    prof.f1         = i_chk_f1;
    prof.f2         = i_chk_f2;
    prof.iter_limit = i_chk_iter_limit;
    prof.gen0       = 5'o23;
    prof.gen1       = 5'o35;
  end

  fol_ilv u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (job),
      .i_half_start  (i_half_start),
      .i_half_outer  (i_half_outer),
      .i_iter        (i_iter),
      .i_half_done   (i_half_done),
      .i_apri_rd_en  (i_apri_rd_en),
      .i_apri_rd_idx (i_apri_rd_idx),
      .o_apri_rd_data(o_apri_rd_data),
      .i_ext_wr_en   (i_ext_wr_en),
      .i_ext_wr_idx  (i_ext_wr_idx),
      .i_ext_wr_data (i_ext_wr_data),
      .i_dec_wr_en   (i_dec_wr_en),
      .i_dec_wr_idx  (i_dec_wr_idx),
      .i_dec_wr_bit  (i_dec_wr_bit),
      .o_outer_done  (o_outer_done),
      .o_crc_ok      (o_crc_ok),
      .o_dec_same    (o_dec_same),
      .i_dec_rd_en   (i_dec_rd_en),
      .i_dec_rd_addr (i_dec_rd_addr),
      .o_dec_rd_valid(o_dec_rd_valid),
      .o_dec_rd_data (o_dec_rd_data),
      .i_chk_start   (i_chk_start),
      .i_chk_prof    (prof),
      .o_chk_done    (o_chk_done),
      .o_chk_ok      (o_chk_ok)
  );

endmodule
