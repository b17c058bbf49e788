// fol_out harness with flat ports

module fol_out_tb
  import fol_pkg::*;
  import fol_out_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Configuration fields
    input  logic [ AXI_ADDR_W-1:0] payload_base,
    input  logic [ AXI_ADDR_W-1:0] status_base,
    input  logic [ AXI_ADDR_W-1:0] comp_base,
    input  logic [COMP_LOG2_W-1:0] comp_log2,
    input  logic [ COMP_IDX_W-1:0] comp_tail,
    input  logic                   quiesce,
    // Result
    input  logic                   res_valid,
    output logic                   res_ready,
    input  logic [       CH_W-1:0] res_ch,
    input  logic [      SEQ_W-1:0] res_seq,
    input  logic [            3:0] res_status,
    input  logic [     ITER_W-1:0] res_iterations,
    input  logic                   res_crc_ok,
    input  logic                   res_early_stop,
    input  logic                   res_decoded,
    input  logic [        K_W-1:0] res_k,
    input  logic [      SYM_W-1:0] res_num_syms,
    input  logic [           15:0] res_snr,
    input  logic [           15:0] res_freq,
    input  logic [           15:0] res_timing,
    // Decision bank
    output logic                   dec_rd_en,
    output logic [            6:0] dec_rd_addr,
    input  logic                   dec_rd_valid,
    input  logic [            7:0] dec_rd_data,
    output logic                   bank_released,
    // AXI write
    output logic                   awvalid,
    input  logic                   awready,
    output logic [ AXI_ADDR_W-1:0] awaddr,
    output logic [  AXI_LEN_W-1:0] awlen,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [ AXI_DATA_W-1:0] wdata,
    output logic [ AXI_STRB_W-1:0] wstrb,
    output logic                   wlast,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    // Status
    output logic [ COMP_IDX_W-1:0] comp_head,
    output logic                   idle,
    output logic                   evt_job_done,
    output logic                   evt_out_err,
    output logic                   evt_early_stop,
    output logic                   evt_crc_fail
);

  out_cfg_t cfg;
  res_t res;
  axi_a_t aw;
  axi_w_t w;

  always_comb begin
    cfg              = '0;
    cfg.payload_base = payload_base;
    cfg.status_base  = status_base;
    cfg.comp_base    = comp_base;
    cfg.comp_log2    = comp_log2;
    cfg.comp_tail    = comp_tail;
  end

  always_comb begin
    res            = '0;
    res.ch         = res_ch;
    res.seq        = res_seq;
    res.status     = status_e'(res_status);
    res.iterations = res_iterations;
    res.crc_ok     = res_crc_ok;
    res.early_stop = res_early_stop;
    res.decoded    = res_decoded;
    res.k          = res_k;
    res.num_syms   = res_num_syms;
    res.snr        = res_snr;
    res.freq       = res_freq;
    res.timing     = res_timing;
  end

  fol_out u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_res_valid     (res_valid),
      .o_res_ready     (res_ready),
      .i_res           (res),
      .o_dec_rd_en     (dec_rd_en),
      .o_dec_rd_addr   (dec_rd_addr),
      .i_dec_rd_valid  (dec_rd_valid),
      .i_dec_rd_data   (dec_rd_data),
      .o_bank_released (bank_released),
      .o_aw_valid      (awvalid),
      .i_aw_ready      (awready),
      .o_aw            (aw),
      .o_w_valid       (wvalid),
      .i_w_ready       (wready),
      .o_w             (w),
      .i_b_valid       (bvalid),
      .o_b_ready       (bready),
      .i_b_resp        (bresp),
      .o_comp_head     (comp_head),
      .i_quiesce       (quiesce),
      .o_idle          (idle),
      .o_evt_job_done  (evt_job_done),
      .o_evt_out_err   (evt_out_err),
      .o_evt_early_stop(evt_early_stop),
      .o_evt_crc_fail  (evt_crc_fail)
  );

  assign awaddr = aw.addr;
  assign awlen  = aw.len;
  assign wdata  = w.data;
  assign wstrb  = w.strb;
  assign wlast  = w.last;

endmodule
