// fol_regs harness with flat ports

module fol_regs_tb
  import fol_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // APB4
    input  logic                                    apb_psel,
    input  logic                                    apb_penable,
    input  logic                                    apb_pwrite,
    input  logic [                  APB_ADDR_W-1:0] apb_paddr,
    input  logic [                  APB_DATA_W-1:0] apb_pwdata,
    input  logic [                             3:0] apb_pstrb,
    input  logic [                             2:0] apb_pprot,
    output logic                                    apb_pready,
    output logic [                  APB_DATA_W-1:0] apb_prdata,
    output logic                                    apb_pslverr,
    // Configuration fields
    output logic                                    cfg_enable,
    output logic                                    cfg_quiesce,
    output logic [                      NUM_CH-1:0] cfg_ch_enable,
    output logic [               NUM_CH*PROF_W-1:0] cfg_ch_profile,
    output logic [        ACQ_HIST*2*ACQ_REF_W-1:0] cfg_acq_ref,
    output logic [                            15:0] cfg_acq_thr,
    output logic [                             3:0] cfg_noise_shift,
    output logic [              MF_TAPS*COEF_W-1:0] cfg_mf_coef,
    output logic [   MAXSTAR_ENTRIES*MAXSTAR_W-1:0] cfg_maxstar,
    output logic [                            19:0] cfg_loop_gains,
    output logic [                            15:0] cfg_doppler_rate_max,
    output logic [                             3:0] cfg_fade_shift,
    output logic [                            15:0] cfg_fade_slope_max,
    output logic [                             3:0] cfg_snr_shift,
    output logic [                             7:0] cfg_llr_scale_max,
    output logic [                  AXI_ADDR_W-1:0] cfg_ring_base,
    output logic [                 RING_SIZE_W-1:0] cfg_ring_size,
    output logic [                  AXI_ADDR_W-1:0] cfg_payload_base,
    output logic [                  AXI_ADDR_W-1:0] cfg_status_base,
    output logic [                  AXI_ADDR_W-1:0] cfg_comp_base,
    output logic [                 COMP_LOG2_W-1:0] cfg_comp_log2,
    output logic [                  COMP_IDX_W-1:0] cfg_comp_tail,
    output logic [NUM_PROFILES*2*$bits(prof_t)-1:0] cfg_prof,
    output logic [                NUM_PROFILES-1:0] cfg_prof_cur,
    output logic [                      NUM_CH-1:0] ch_reset,
    // Holders
    input  logic                                    hold_acq_valid,
    input  logic [                      PROF_W-1:0] hold_acq_prof,
    input  logic                                    hold_acq_copy,
    input  logic                                    hold_rel_valid,
    input  logic [                      PROF_W-1:0] hold_rel_prof,
    input  logic                                    hold_rel_copy,
    // Checker
    output logic                                    chk_start,
    output logic [               $bits(prof_t)-1:0] chk_prof,
    input  logic                                    chk_done,
    input  logic                                    chk_ok,
    // Status and counters
    input  logic                                    init_done,
    input  logic                                    idle,
    input  logic [                $bits(evt_t)-1:0] evt,
    input  logic [                        CH_W-1:0] overflow_ch,
    input  logic [                  COMP_IDX_W-1:0] comp_head,
    input  logic                                    stat_busy,
    input  logic                                    stat_iter_done,
    input  logic [                         K_W-1:0] stat_k,
    output logic                                    irq
);

  cfg_t  cfg;
  prof_t chk_prof_s;

  fol_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (apb_psel),
      .i_apb_penable   (apb_penable),
      .i_apb_pwrite    (apb_pwrite),
      .i_apb_paddr     (apb_paddr),
      .i_apb_pwdata    (apb_pwdata),
      .i_apb_pstrb     (apb_pstrb),
      .i_apb_pprot     (apb_pprot),
      .o_apb_pready    (apb_pready),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pslverr   (apb_pslverr),
      .o_cfg           (cfg),
      .o_ch_reset      (ch_reset),
      .i_hold_acq_valid(hold_acq_valid),
      .i_hold_acq_prof (hold_acq_prof),
      .i_hold_acq_copy (hold_acq_copy),
      .i_hold_rel_valid(hold_rel_valid),
      .i_hold_rel_prof (hold_rel_prof),
      .i_hold_rel_copy (hold_rel_copy),
      .o_chk_start     (chk_start),
      .o_chk_prof      (chk_prof_s),
      .i_chk_done      (chk_done),
      .i_chk_ok        (chk_ok),
      .i_init_done     (init_done),
      .i_idle          (idle),
      .i_evt           (evt_t'(evt)),
      .i_overflow_ch   (overflow_ch),
      .i_comp_head     (comp_head),
      .i_stat_busy     (stat_busy),
      .i_stat_iter_done(stat_iter_done),
      .i_stat_k        (stat_k),
      .o_irq           (irq)
  );

  assign chk_prof = chk_prof_s;
  assign cfg_enable = cfg.enable;
  assign cfg_quiesce = cfg.quiesce;
  assign cfg_ch_enable = cfg.ch_enable;
  assign cfg_ch_profile = cfg.ch_profile;
  assign cfg_acq_ref = cfg.acq_ref;
  assign cfg_acq_thr = cfg.acq_thr;
  assign cfg_noise_shift = cfg.noise_shift;
  assign cfg_mf_coef = cfg.mf_coef;
  assign cfg_maxstar = cfg.maxstar;
  assign cfg_loop_gains = {
    cfg.timing_ki, cfg.timing_kp, cfg.carrier_kr, cfg.carrier_ki, cfg.carrier_kp
  };
  assign cfg_doppler_rate_max = cfg.doppler_rate_max;
  assign cfg_fade_shift = cfg.fade_shift;
  assign cfg_fade_slope_max = cfg.fade_slope_max;
  assign cfg_snr_shift = cfg.snr_shift;
  assign cfg_llr_scale_max = cfg.llr_scale_max;
  assign cfg_ring_base = cfg.ring_base;
  assign cfg_ring_size = cfg.ring_size;
  assign cfg_payload_base = cfg.payload_base;
  assign cfg_status_base = cfg.status_base;
  assign cfg_comp_base = cfg.comp_base;
  assign cfg_comp_log2 = cfg.comp_log2;
  assign cfg_comp_tail = cfg.comp_tail;
  assign cfg_prof = cfg.prof;
  assign cfg_prof_cur = cfg.prof_cur;

endmodule
