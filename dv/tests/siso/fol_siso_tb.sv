// fol_siso test wrapper with flat job and table ports

module fol_siso_tb
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter bit MAXSTAR_EN = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [MAXSTAR_ENTRIES*MAXSTAR_W-1:0] i_maxstar,
    input  logic [                      K_W-1:0] i_job_k,
    input  logic [                    SYM_W-1:0] i_job_num_syms,
    input  logic [                          7:0] i_job_d,
    input  logic [                          4:0] i_job_p,
    input  logic [                PILOT_MAX-1:0] i_job_pilot_pat,
    input  logic [                          1:0] i_job_start_state,
    input  logic [                    GEN_W-1:0] i_job_gen0,
    input  logic [                    GEN_W-1:0] i_job_gen1,
    input  logic [                    ISI_W-1:0] i_job_isi_w,
    input  logic                                 i_half_start,
    input  logic                                 i_half_outer,
    input  logic [                   ITER_W-1:0] i_iter,
    output logic                                 o_half_done,
    output logic                                 o_llr_rd_en,
    output logic [                    SYM_W-1:0] o_llr_rd_addr,
    input  logic [                    LLR_W-1:0] i_llr_rd_data,
    output logic                                 o_apri_rd_en,
    output logic [                  CODED_W-1:0] o_apri_rd_idx,
    input  logic [                    EXT_W-1:0] i_apri_rd_data,
    output logic                                 o_ext_wr_en,
    output logic [                  CODED_W-1:0] o_ext_wr_idx,
    output logic [                    EXT_W-1:0] o_ext_wr_data,
    output logic                                 o_dec_wr_en,
    output logic [                      K_W-1:0] o_dec_wr_idx,
    output logic                                 o_dec_wr_bit,
    output logic                                 o_stat_busy,
    output logic                                 o_stat_iter_done,
    output logic [                      K_W-1:0] o_stat_k
);

  siso_cfg_t cfg;
  dec_job_t  job;

  // Fill the fields the engine uses
  always_comb begin
    cfg             = '0;
    cfg.maxstar     = i_maxstar;
    job             = '0;
    job.k           = i_job_k;
    job.num_syms    = i_job_num_syms;
    job.d           = i_job_d;
    job.p           = i_job_p;
    job.pilot_pat   = i_job_pilot_pat;
    job.start_state = i_job_start_state;
    job.gen0        = i_job_gen0;
    job.gen1        = i_job_gen1;
    job.isi_w       = i_job_isi_w;
    job.iter_limit  = 4'd1;
  end

  fol_siso #(
      .MAXSTAR_EN(MAXSTAR_EN)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_job           (job),
      .i_half_start    (i_half_start),
      .i_half_outer    (i_half_outer),
      .i_iter          (i_iter),
      .o_half_done     (o_half_done),
      .o_llr_rd_en     (o_llr_rd_en),
      .o_llr_rd_addr   (o_llr_rd_addr),
      .i_llr_rd_data   (i_llr_rd_data),
      .o_apri_rd_en    (o_apri_rd_en),
      .o_apri_rd_idx   (o_apri_rd_idx),
      .i_apri_rd_data  (i_apri_rd_data),
      .o_ext_wr_en     (o_ext_wr_en),
      .o_ext_wr_idx    (o_ext_wr_idx),
      .o_ext_wr_data   (o_ext_wr_data),
      .o_dec_wr_en     (o_dec_wr_en),
      .o_dec_wr_idx    (o_dec_wr_idx),
      .o_dec_wr_bit    (o_dec_wr_bit),
      .o_stat_busy     (o_stat_busy),
      .o_stat_iter_done(o_stat_iter_done),
      .o_stat_k        (o_stat_k)
  );

endmodule
