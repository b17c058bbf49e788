// Foligno-RX top level

module fol_top
  import fol_pkg::*;
  import fol_ingress_pkg::ingress_cfg_t;
  import fol_acq_pkg::acq_cfg_t;
  import fol_sync_pkg::sync_cfg_t;
  import fol_fade_pkg::fade_cfg_t;
  import fol_mf_pkg::mf_cfg_t;
  import fol_spill_pkg::spill_cfg_t;
  import fol_jobq_pkg::jobq_cfg_t;
  import fol_siso_pkg::siso_cfg_t;
  import fol_out_pkg::out_cfg_t;
#(
    parameter bit FADE_EN = 1'b1,
    parameter bit MAXSTAR_EN = 1'b1,
    parameter int M_AXI_ADDR_W = 40
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Sample stream from the channelizer
    input  logic                    i_s_axis_tvalid,
    output logic                    o_s_axis_tready,
    input  logic [            31:0] i_s_axis_tdata,
    input  logic [        CH_W-1:0] i_s_axis_tuser,
    // AXI4 manager, write address
    output logic [    AXI_ID_W-1:0] o_m_axi_awid,
    output logic [M_AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [             2:0] o_m_axi_awsize,
    output logic [             1:0] o_m_axi_awburst,
    output logic [             3:0] o_m_axi_awcache,
    output logic [             2:0] o_m_axi_awprot,
    output logic                    o_m_axi_awvalid,
    input  logic                    i_m_axi_awready,
    // AXI4 manager, write data
    output logic [  AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    // AXI4 manager, write response
    input  logic [    AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [             1:0] i_m_axi_bresp,
    input  logic                    i_m_axi_bvalid,
    output logic                    o_m_axi_bready,
    // AXI4 manager, read address
    output logic [    AXI_ID_W-1:0] o_m_axi_arid,
    output logic [M_AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [             2:0] o_m_axi_arsize,
    output logic [             1:0] o_m_axi_arburst,
    output logic [             3:0] o_m_axi_arcache,
    output logic [             2:0] o_m_axi_arprot,
    output logic                    o_m_axi_arvalid,
    input  logic                    i_m_axi_arready,
    // AXI4 manager, read data
    input  logic [    AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [             1:0] i_m_axi_rresp,
    input  logic                    i_m_axi_rlast,
    input  logic                    i_m_axi_rvalid,
    output logic                    o_m_axi_rready,
    // APB4 subordinate
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [             3:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,
    // Interrupt
    output logic                    o_irq
);

  localparam int FE_STAGES = FADE_EN ? 5 : 4;

  // Port readies, held low in reset
  logic                               tready;
  logic                               pready;
  logic                               bready;
  logic                               rready;

  // Configuration and control
  // The lean build leaves the fade fields unread
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                               cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    NUM_CH-1:0]      ch_reset;
  evt_t                               evt;
  logic                               init_done;
  logic                               idle;

  // Unit configuration
  ingress_cfg_t                       ingress_cfg;
  acq_cfg_t                           acq_cfg;
  sync_cfg_t                          sync_cfg;
  mf_cfg_t                            mf_cfg;
  spill_cfg_t                         spill_cfg;
  jobq_cfg_t                          jobq_cfg;
  siso_cfg_t                          siso_cfg;
  out_cfg_t                           out_cfg;

  // Slot pipeline
  logic                               slot;
  fe_tok_t                            tok_ingress;
  fe_tok_t                            tok_acq;
  fe_tok_t                            tok_sync;
  fe_tok_t                            tok_fade;
  fe_tok_t                            tok_mf;
  fe_tok_t                            tok_spill;

  // Profile copy holders
  logic                               hold_acq_valid;
  logic         [    PROF_W-1:0]      hold_acq_prof;
  logic                               hold_acq_copy;
  logic                               hold_rel_valid;
  logic         [    PROF_W-1:0]      hold_rel_prof;
  logic                               hold_rel_copy;
  logic         [      CH_W-1:0]      overflow_ch;

  // Write arbiter sources: 0 spill, 1 out
  logic         [           1:0]      wr_aw_valid;
  logic         [           1:0]      wr_aw_ready;
  axi_a_t       [           1:0]      wr_aw;
  logic         [           1:0]      wr_w_valid;
  logic         [           1:0]      wr_w_ready;
  axi_w_t       [           1:0]      wr_w;
  logic         [           1:0]      wr_b_valid;
  logic         [           1:0]      wr_b_ready;
  logic         [           1:0][1:0] wr_b_resp;
  axi_a_t                             m_aw;
  axi_w_t                             m_w;
  axi_a_t                             m_ar;
  axi_r_t                             m_r;
  logic                               arb_idle;
  logic                               spill_priority;

  // Jobs
  logic                               job_valid;
  logic                               job_ready;
  job_entry_t                         job;
  logic                               free_valid;
  logic                               free_ready;
  ring_free_t                         free;
  logic                               abort_valid;
  logic         [      CH_W-1:0]      abort_ch;
  logic                               ingress_idle;
  logic                               spill_idle;
  logic                               jobq_idle;
  logic                               out_idle;

  // Decoder
  dec_job_t                           dec_job;
  logic                               half_start;
  logic                               half_outer;
  logic         [    ITER_W-1:0]      iter;
  logic                               half_done;
  logic                               outer_done;
  logic                               crc_ok;
  logic                               dec_same;
  logic                               llr_rd_en;
  logic         [     SYM_W-1:0]      llr_rd_addr;
  logic         [     LLR_W-1:0]      llr_rd_data;
  logic                               apri_rd_en;
  logic         [   CODED_W-1:0]      apri_rd_idx;
  logic         [     EXT_W-1:0]      apri_rd_data;
  logic                               ext_wr_en;
  logic         [   CODED_W-1:0]      ext_wr_idx;
  logic         [     EXT_W-1:0]      ext_wr_data;
  logic                               dec_wr_en;
  logic         [       K_W-1:0]      dec_wr_idx;
  logic                               dec_wr_bit;
  logic                               stat_busy;
  logic                               stat_iter_done;
  logic         [       K_W-1:0]      stat_k;
  logic                               chk_start;
  prof_t                              chk_prof;
  logic                               chk_done;
  logic                               chk_ok;

  // Results
  logic                               res_valid;
  logic                               res_ready;
  res_t                               res;
  logic                               dec_rd_en;
  logic         [           6:0]      dec_rd_addr;
  logic                               dec_rd_valid;
  logic         [           7:0]      dec_rd_data;
  logic                               bank_released;
  logic         [COMP_IDX_W-1:0]      comp_head;

  // Registers
  fol_regs #(
      .FADE_EN   (FADE_EN),
      .MAXSTAR_EN(MAXSTAR_EN)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .i_apb_pstrb     (i_apb_pstrb),
      .i_apb_pprot     (i_apb_pprot),
      .o_apb_pready    (pready),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_cfg           (cfg),
      .o_ch_reset      (ch_reset),
      .i_hold_acq_valid(hold_acq_valid),
      .i_hold_acq_prof (hold_acq_prof),
      .i_hold_acq_copy (hold_acq_copy),
      .i_hold_rel_valid(hold_rel_valid),
      .i_hold_rel_prof (hold_rel_prof),
      .i_hold_rel_copy (hold_rel_copy),
      .o_chk_start     (chk_start),
      .o_chk_prof      (chk_prof),
      .i_chk_done      (chk_done),
      .i_chk_ok        (chk_ok),
      .i_init_done     (init_done),
      .i_idle          (idle),
      .i_evt           (evt),
      .i_overflow_ch   (overflow_ch),
      .i_comp_head     (comp_head),
      .i_stat_busy     (stat_busy),
      .i_stat_iter_done(stat_iter_done),
      .i_stat_k        (stat_k),
      .o_irq           (o_irq)
  );

  assign idle = ingress_idle && spill_idle && jobq_idle && out_idle && arb_idle;

  // Pick each unit's fields out of the register set
  always_comb begin
    ingress_cfg.enable        = cfg.enable;
    ingress_cfg.quiesce       = cfg.quiesce;
    ingress_cfg.ch_enable     = cfg.ch_enable;
    ingress_cfg.ch_profile    = cfg.ch_profile;

    acq_cfg.acq_ref           = cfg.acq_ref;
    acq_cfg.acq_thr           = cfg.acq_thr;
    acq_cfg.noise_shift       = cfg.noise_shift;
    acq_cfg.prof_cur          = cfg.prof_cur;

    sync_cfg.carrier_kp       = cfg.carrier_kp;
    sync_cfg.carrier_ki       = cfg.carrier_ki;
    sync_cfg.carrier_kr       = cfg.carrier_kr;
    sync_cfg.timing_kp        = cfg.timing_kp;
    sync_cfg.timing_ki        = cfg.timing_ki;
    sync_cfg.doppler_rate_max = cfg.doppler_rate_max;

    mf_cfg.mf_coef            = cfg.mf_coef;
    mf_cfg.snr_shift          = cfg.snr_shift;
    mf_cfg.llr_scale_max      = cfg.llr_scale_max;

    spill_cfg.ring_base       = cfg.ring_base;
    spill_cfg.ring_size       = cfg.ring_size;

    jobq_cfg.ring_base        = cfg.ring_base;
    jobq_cfg.ring_size        = cfg.ring_size;

    siso_cfg.maxstar          = cfg.maxstar;

    out_cfg.payload_base      = cfg.payload_base;
    out_cfg.status_base       = cfg.status_base;
    out_cfg.comp_base         = cfg.comp_base;
    out_cfg.comp_log2         = cfg.comp_log2;
    out_cfg.comp_tail         = cfg.comp_tail;

    for (int index = 0; index < NUM_PROFILES; index++) begin
      for (int copy = 0; copy < 2; copy++) begin
        mf_cfg.prof[index][copy].k             = cfg.prof[index][copy].k;
        mf_cfg.prof[index][copy].d             = cfg.prof[index][copy].d;
        mf_cfg.prof[index][copy].p             = cfg.prof[index][copy].p;
        mf_cfg.prof[index][copy].lead_len      = cfg.prof[index][copy].lead_len;
        mf_cfg.prof[index][copy].lead_pat      = cfg.prof[index][copy].lead_pat;
        mf_cfg.prof[index][copy].pilot_pat     = cfg.prof[index][copy].pilot_pat;
        mf_cfg.prof[index][copy].verify_thr    = cfg.prof[index][copy].verify_thr;

        spill_cfg.prof[index][copy].k          = cfg.prof[index][copy].k;
        spill_cfg.prof[index][copy].d          = cfg.prof[index][copy].d;
        spill_cfg.prof[index][copy].p          = cfg.prof[index][copy].p;
        spill_cfg.prof[index][copy].lead_len   = cfg.prof[index][copy].lead_len;
        spill_cfg.prof[index][copy].lead_pat   = cfg.prof[index][copy].lead_pat;
        spill_cfg.prof[index][copy].pilot_pat  = cfg.prof[index][copy].pilot_pat;
        spill_cfg.prof[index][copy].gen0       = cfg.prof[index][copy].gen0;
        spill_cfg.prof[index][copy].gen1       = cfg.prof[index][copy].gen1;
        spill_cfg.prof[index][copy].f1         = cfg.prof[index][copy].f1;
        spill_cfg.prof[index][copy].f2         = cfg.prof[index][copy].f2;
        spill_cfg.prof[index][copy].iter_limit = cfg.prof[index][copy].iter_limit;
      end
    end
  end

  // Front end
  fol_ingress #(
      .FE_STAGES(FE_STAGES)
  ) u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (ingress_cfg),
      .i_s_axis_tvalid  (i_s_axis_tvalid),
      .o_s_axis_tready  (tready),
      .i_s_axis_tdata   (i_s_axis_tdata),
      .i_s_axis_tuser   (i_s_axis_tuser),
      .i_ch_reset       (ch_reset),
      .o_slot           (slot),
      .o_tok            (tok_ingress),
      .i_wb_tok         (tok_spill),
      .o_hold_rel_valid (hold_rel_valid),
      .o_hold_rel_prof  (hold_rel_prof),
      .o_hold_rel_copy  (hold_rel_copy),
      .o_evt_overflow   (evt.overflow),
      .o_evt_overflow_ch(overflow_ch),
      .o_init_done      (init_done),
      .o_idle           (ingress_idle)
  );

  fol_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (acq_cfg),
      .i_slot          (slot),
      .i_tok           (tok_ingress),
      .o_tok           (tok_acq),
      .o_hold_acq_valid(hold_acq_valid),
      .o_hold_acq_prof (hold_acq_prof),
      .o_hold_acq_copy (hold_acq_copy),
      .o_evt_detect    (evt.detect)
  );

  fol_sync u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (sync_cfg),
      .i_slot (slot),
      .i_tok  (tok_acq),
      .o_tok  (tok_sync)
  );

  if (FADE_EN) begin : g_fade
    fade_cfg_t fade_cfg;

    // Pick the fade fields out of the register set
    always_comb begin
      fade_cfg.fade_shift     = cfg.fade_shift;
      fade_cfg.fade_slope_max = cfg.fade_slope_max;
      for (int index = 0; index < NUM_PROFILES; index++) begin
        for (int copy = 0; copy < 2; copy++) begin
          fade_cfg.prof[index][copy].k         = cfg.prof[index][copy].k;
          fade_cfg.prof[index][copy].d         = cfg.prof[index][copy].d;
          fade_cfg.prof[index][copy].p         = cfg.prof[index][copy].p;
          fade_cfg.prof[index][copy].lead_len  = cfg.prof[index][copy].lead_len;
          fade_cfg.prof[index][copy].lead_pat  = cfg.prof[index][copy].lead_pat;
          fade_cfg.prof[index][copy].pilot_pat = cfg.prof[index][copy].pilot_pat;
        end
      end
    end

    fol_fade u_fade (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cfg  (fade_cfg),
        .i_slot (slot),
        .i_tok  (tok_sync),
        .o_tok  (tok_fade)
    );
  end else begin : g_no_fade
    assign tok_fade = tok_sync;
  end

  fol_mf u_mf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (mf_cfg),
      .i_slot           (slot),
      .i_tok            (tok_fade),
      .o_tok            (tok_mf),
      .o_evt_false_alarm(evt.false_alarm)
  );

  fol_spill u_spill (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (spill_cfg),
      .i_slot           (slot),
      .i_tok            (tok_mf),
      .o_tok            (tok_spill),
      .o_aw_valid       (wr_aw_valid[0]),
      .i_aw_ready       (wr_aw_ready[0]),
      .o_aw             (wr_aw[0]),
      .o_w_valid        (wr_w_valid[0]),
      .i_w_ready        (wr_w_ready[0]),
      .o_w              (wr_w[0]),
      .o_wr_priority    (spill_priority),
      .i_b_valid        (wr_b_valid[0]),
      .o_b_ready        (wr_b_ready[0]),
      .i_b_resp         (wr_b_resp[0]),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .i_free_valid     (free_valid),
      .o_free_ready     (free_ready),
      .i_free           (free),
      .o_abort_valid    (abort_valid),
      .o_abort_ch       (abort_ch),
      .i_quiesce        (cfg.quiesce),
      .o_idle           (spill_idle),
      .o_evt_ring_full  (evt.ring_full),
      .o_evt_pend_drop  (evt.pend_drop),
      .o_evt_spill_err  (evt.spill_err),
      .o_evt_job_created(evt.job_created)
  );

  // Decoder
  fol_jobq u_jobq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (jobq_cfg),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .i_abort_valid    (abort_valid),
      .i_abort_ch       (abort_ch),
      .o_free_valid     (free_valid),
      .i_free_ready     (free_ready),
      .o_free           (free),
      .o_ar_valid       (o_m_axi_arvalid),
      .i_ar_ready       (i_m_axi_arready),
      .o_ar             (m_ar),
      .i_r_valid        (i_m_axi_rvalid),
      .o_r_ready        (rready),
      .i_r              (m_r),
      .o_dec_job        (dec_job),
      .o_half_start     (half_start),
      .o_half_outer     (half_outer),
      .o_iter           (iter),
      .i_half_done      (half_done),
      .i_outer_done     (outer_done),
      .i_crc_ok         (crc_ok),
      .i_dec_same       (dec_same),
      .i_llr_rd_en      (llr_rd_en),
      .i_llr_rd_addr    (llr_rd_addr),
      .o_llr_rd_data    (llr_rd_data),
      .o_res_valid      (res_valid),
      .i_res_ready      (res_ready),
      .o_res            (res),
      .i_bank_released  (bank_released),
      .i_quiesce        (cfg.quiesce),
      .o_idle           (jobq_idle),
      .o_evt_job_aborted(evt.job_aborted),
      .o_evt_fetch_err  (evt.fetch_err)
  );

  fol_siso #(
      .MAXSTAR_EN(MAXSTAR_EN)
  ) u_siso (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (siso_cfg),
      .i_job           (dec_job),
      .i_half_start    (half_start),
      .i_half_outer    (half_outer),
      .i_iter          (iter),
      .o_half_done     (half_done),
      .o_llr_rd_en     (llr_rd_en),
      .o_llr_rd_addr   (llr_rd_addr),
      .i_llr_rd_data   (llr_rd_data),
      .o_apri_rd_en    (apri_rd_en),
      .o_apri_rd_idx   (apri_rd_idx),
      .i_apri_rd_data  (apri_rd_data),
      .o_ext_wr_en     (ext_wr_en),
      .o_ext_wr_idx    (ext_wr_idx),
      .o_ext_wr_data   (ext_wr_data),
      .o_dec_wr_en     (dec_wr_en),
      .o_dec_wr_idx    (dec_wr_idx),
      .o_dec_wr_bit    (dec_wr_bit),
      .o_stat_busy     (stat_busy),
      .o_stat_iter_done(stat_iter_done),
      .o_stat_k        (stat_k)
  );

  fol_ilv u_ilv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (dec_job),
      .i_half_start  (half_start),
      .i_half_outer  (half_outer),
      .i_iter        (iter),
      .i_half_done   (half_done),
      .i_apri_rd_en  (apri_rd_en),
      .i_apri_rd_idx (apri_rd_idx),
      .o_apri_rd_data(apri_rd_data),
      .i_ext_wr_en   (ext_wr_en),
      .i_ext_wr_idx  (ext_wr_idx),
      .i_ext_wr_data (ext_wr_data),
      .i_dec_wr_en   (dec_wr_en),
      .i_dec_wr_idx  (dec_wr_idx),
      .i_dec_wr_bit  (dec_wr_bit),
      .o_outer_done  (outer_done),
      .o_crc_ok      (crc_ok),
      .o_dec_same    (dec_same),
      .i_dec_rd_en   (dec_rd_en),
      .i_dec_rd_addr (dec_rd_addr),
      .o_dec_rd_valid(dec_rd_valid),
      .o_dec_rd_data (dec_rd_data),
      .i_chk_start   (chk_start),
      .i_chk_prof    (chk_prof),
      .o_chk_done    (chk_done),
      .o_chk_ok      (chk_ok)
  );

  fol_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (out_cfg),
      .i_res_valid     (res_valid),
      .o_res_ready     (res_ready),
      .i_res           (res),
      .o_dec_rd_en     (dec_rd_en),
      .o_dec_rd_addr   (dec_rd_addr),
      .i_dec_rd_valid  (dec_rd_valid),
      .i_dec_rd_data   (dec_rd_data),
      .o_bank_released (bank_released),
      .o_aw_valid      (wr_aw_valid[1]),
      .i_aw_ready      (wr_aw_ready[1]),
      .o_aw            (wr_aw[1]),
      .o_w_valid       (wr_w_valid[1]),
      .i_w_ready       (wr_w_ready[1]),
      .o_w             (wr_w[1]),
      .i_b_valid       (wr_b_valid[1]),
      .o_b_ready       (wr_b_ready[1]),
      .i_b_resp        (wr_b_resp[1]),
      .o_comp_head     (comp_head),
      .i_quiesce       (cfg.quiesce),
      .o_idle          (out_idle),
      .o_evt_job_done  (evt.job_done),
      .o_evt_out_err   (evt.out_err),
      .o_evt_early_stop(evt.early_stop),
      .o_evt_crc_fail  (evt.crc_fail)
  );

  // AXI write arbiter and manager port
  fol_axi_wr_arb u_wr_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_aw_valid  (wr_aw_valid),
      .o_aw_ready  (wr_aw_ready),
      .i_aw        (wr_aw),
      .i_w_valid   (wr_w_valid),
      .o_w_ready   (wr_w_ready),
      .i_w         (wr_w),
      .o_b_valid   (wr_b_valid),
      .i_b_ready   (wr_b_ready),
      .o_b_resp    (wr_b_resp),
      .i_hold_out  (spill_priority),
      .o_m_aw_valid(o_m_axi_awvalid),
      .i_m_aw_ready(i_m_axi_awready),
      .o_m_aw      (m_aw),
      .o_m_aw_id   (o_m_axi_awid),
      .o_m_w_valid (o_m_axi_wvalid),
      .i_m_w_ready (i_m_axi_wready),
      .o_m_w       (m_w),
      .i_m_b_valid (i_m_axi_bvalid),
      .o_m_b_ready (bready),
      .i_m_b_id    (i_m_axi_bid),
      .i_m_b_resp  (i_m_axi_bresp),
      .o_idle      (arb_idle)
  );

  // Gate the readies with reset, because the units' registered readies only
  // fall at the first reset edge and no port may accept a transfer in reset
  assign o_s_axis_tready = tready && i_rst_n;
  assign o_apb_pready = pready && i_rst_n;
  assign o_m_axi_bready = bready && i_rst_n;
  assign o_m_axi_rready = rready && i_rst_n;

  // Fixed attributes: 8-byte beats, incrementing, normal non-cacheable
  assign o_m_axi_awaddr = M_AXI_ADDR_W'(m_aw.addr);
  assign o_m_axi_awlen = m_aw.len;
  assign o_m_axi_awsize = 3'd3;
  assign o_m_axi_awburst = 2'b01;
  assign o_m_axi_awcache = 4'b0011;
  assign o_m_axi_awprot = 3'b000;
  assign o_m_axi_wdata = m_w.data;
  assign o_m_axi_wstrb = m_w.strb;
  assign o_m_axi_wlast = m_w.last;
  assign o_m_axi_arid = AXI_ID_FETCH;
  assign o_m_axi_araddr = M_AXI_ADDR_W'(m_ar.addr);
  assign o_m_axi_arlen = m_ar.len;
  assign o_m_axi_arsize = 3'd3;
  assign o_m_axi_arburst = 2'b01;
  assign o_m_axi_arcache = 4'b0011;
  assign o_m_axi_arprot = 3'b000;
  assign m_r.data = i_m_axi_rdata;
  assign m_r.resp = i_m_axi_rresp;
  assign m_r.last = i_m_axi_rlast;

`ifndef SYNTHESIS
  a_addr_width :
  assert final (M_AXI_ADDR_W >= 32 && M_AXI_ADDR_W <= AXI_ADDR_W);

  a_no_4k_cross_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_arvalid |-> ({1'b0, m_ar.addr[11:0]} +
                                        13'((32'(m_ar.len) + 1) * AXI_STRB_W)) <= 13'd4096)
  else $error("fol_top: read burst crosses 4 KB");

  a_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_m_axi_rvalid |-> i_m_axi_rid == AXI_ID_FETCH)
  else $error("fol_top: read data with an ID that was never issued");

  a_ready_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_s_axis_tready && !o_apb_pready && !o_m_axi_bready && !o_m_axi_rready)
  else $error("fol_top: a port is ready while in reset");
`endif

endmodule
