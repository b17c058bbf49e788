// fol_jobq with its record ports split into plain fields

module fol_jobq_tb
  import fol_pkg::*;
  import fol_jobq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [ AXI_ADDR_W-1:0] i_ring_base,
    input  logic [RING_SIZE_W-1:0] i_ring_size,
    input  logic                   i_quiesce,
    // Job entries
    input  logic                   i_job_valid,
    output logic                   o_job_ready,
    input  logic [       CH_W-1:0] i_job_ch,
    input  logic [      SEQ_W-1:0] i_job_seq,
    input  logic [ RING_OFF_W-1:0] i_job_hdr_off,
    input  logic [      RSV_W-1:0] i_job_size,
    input  logic                   i_job_err,
    input  logic                   i_job_aborted,
    // Aborts and returns
    input  logic                   i_abort_valid,
    input  logic [       CH_W-1:0] i_abort_ch,
    output logic                   o_free_valid,
    input  logic                   i_free_ready,
    output logic [       CH_W-1:0] o_free_ch,
    output logic [      RSV_W-1:0] o_free_size,
    // AXI read
    output logic                   o_ar_valid,
    input  logic                   i_ar_ready,
    output logic [ AXI_ADDR_W-1:0] o_ar_addr,
    output logic [  AXI_LEN_W-1:0] o_ar_len,
    input  logic                   i_r_valid,
    output logic                   o_r_ready,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic [            1:0] i_r_resp,
    input  logic                   i_r_last,
    // Decoder job
    output logic [        K_W-1:0] o_dec_k,
    output logic [      SYM_W-1:0] o_dec_num_syms,
    output logic [            7:0] o_dec_d,
    output logic [            4:0] o_dec_p,
    output logic [  PILOT_MAX-1:0] o_dec_pilot_pat,
    output logic [            1:0] o_dec_start_state,
    output logic [      GEN_W-1:0] o_dec_gen0,
    output logic [      GEN_W-1:0] o_dec_gen1,
    output logic [      QPP_W-1:0] o_dec_f1,
    output logic [      QPP_W-1:0] o_dec_f2,
    output logic [     ITER_W-1:0] o_dec_iter_limit,
    output logic [      ISI_W-1:0] o_dec_isi_w,
    output logic                   o_half_start,
    output logic                   o_half_outer,
    output logic [     ITER_W-1:0] o_iter,
    input  logic                   i_half_done,
    input  logic                   i_outer_done,
    input  logic                   i_crc_ok,
    input  logic                   i_dec_same,
    input  logic                   i_llr_rd_en,
    input  logic [      SYM_W-1:0] i_llr_rd_addr,
    output logic [      LLR_W-1:0] o_llr_rd_data,
    // Results
    output logic                   o_res_valid,
    input  logic                   i_res_ready,
    output logic [       CH_W-1:0] o_res_ch,
    output logic [      SEQ_W-1:0] o_res_seq,
    output logic [            3:0] o_res_status,
    output logic [     ITER_W-1:0] o_res_iterations,
    output logic                   o_res_crc_ok,
    output logic                   o_res_early_stop,
    output logic                   o_res_decoded,
    output logic [        K_W-1:0] o_res_k,
    output logic [      SYM_W-1:0] o_res_num_syms,
    output logic [           15:0] o_res_snr,
    output logic [           15:0] o_res_freq,
    output logic [           15:0] o_res_timing,
    input  logic                   i_bank_released,
    output logic                   o_idle,
    output logic                   o_evt_job_aborted,
    output logic                   o_evt_fetch_err
);

  jobq_cfg_t  cfg;
  job_entry_t job;
  ring_free_t free;
  axi_a_t     ar;
  axi_r_t     r;
  dec_job_t   dec_job;
  res_t       res;

  always_comb begin
    cfg           = '0;
    cfg.ring_base = i_ring_base;
    cfg.ring_size = i_ring_size;
  end

  assign job = '{
          ch: i_job_ch,
          seq: i_job_seq,
          hdr_off: i_job_hdr_off,
          size: i_job_size,
          err: i_job_err,
          aborted: i_job_aborted
      };
  assign r = '{data: i_r_data, resp: i_r_resp, last: i_r_last};

  assign o_free_ch = free.ch;
  assign o_free_size = free.size;
  assign o_ar_addr = ar.addr;
  assign o_ar_len = ar.len;
  assign o_dec_k = dec_job.k;
  assign o_dec_num_syms = dec_job.num_syms;
  assign o_dec_d = dec_job.d;
  assign o_dec_p = dec_job.p;
  assign o_dec_pilot_pat = dec_job.pilot_pat;
  assign o_dec_start_state = dec_job.start_state;
  assign o_dec_gen0 = dec_job.gen0;
  assign o_dec_gen1 = dec_job.gen1;
  assign o_dec_f1 = dec_job.f1;
  assign o_dec_f2 = dec_job.f2;
  assign o_dec_iter_limit = dec_job.iter_limit;
  assign o_dec_isi_w = dec_job.isi_w;
  assign o_res_ch = res.ch;
  assign o_res_seq = res.seq;
  assign o_res_status = res.status;
  assign o_res_iterations = res.iterations;
  assign o_res_crc_ok = res.crc_ok;
  assign o_res_early_stop = res.early_stop;
  assign o_res_decoded = res.decoded;
  assign o_res_k = res.k;
  assign o_res_num_syms = res.num_syms;
  assign o_res_snr = res.snr;
  assign o_res_freq = res.freq;
  assign o_res_timing = res.timing;

  fol_jobq u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .i_job            (job),
      .i_abort_valid    (i_abort_valid),
      .i_abort_ch       (i_abort_ch),
      .o_free_valid     (o_free_valid),
      .i_free_ready     (i_free_ready),
      .o_free           (free),
      .o_ar_valid       (o_ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (ar),
      .i_r_valid        (i_r_valid),
      .o_r_ready        (o_r_ready),
      .i_r              (r),
      .o_dec_job        (dec_job),
      .o_half_start     (o_half_start),
      .o_half_outer     (o_half_outer),
      .o_iter           (o_iter),
      .i_half_done      (i_half_done),
      .i_outer_done     (i_outer_done),
      .i_crc_ok         (i_crc_ok),
      .i_dec_same       (i_dec_same),
      .i_llr_rd_en      (i_llr_rd_en),
      .i_llr_rd_addr    (i_llr_rd_addr),
      .o_llr_rd_data    (o_llr_rd_data),
      .o_res_valid      (o_res_valid),
      .i_res_ready      (i_res_ready),
      .o_res            (res),
      .i_bank_released  (i_bank_released),
      .i_quiesce        (i_quiesce),
      .o_idle           (o_idle),
      .o_evt_job_aborted(o_evt_job_aborted),
      .o_evt_fetch_err  (o_evt_fetch_err)
  );

endmodule
