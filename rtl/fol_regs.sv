// APB4 register file

module fol_regs
  import fol_pkg::*;
  import fol_regs_pkg::*;
#(
    parameter bit FADE_EN = 1'b1,
    parameter bit MAXSTAR_EN = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // APB4
    input  logic                   i_apb_psel,
    input  logic                   i_apb_penable,
    input  logic                   i_apb_pwrite,
    input  logic  [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic  [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic  [           3:0] i_apb_pstrb,
    // PPROT is ignored because every register accepts every access type
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_apb_pready,
    output logic  [APB_DATA_W-1:0] o_apb_prdata,
    output logic                   o_apb_pslverr,
    // Configuration
    output cfg_t                   o_cfg,
    output logic  [    NUM_CH-1:0] o_ch_reset,
    // Profile copy holders
    input  logic                   i_hold_acq_valid,
    input  logic  [    PROF_W-1:0] i_hold_acq_prof,
    input  logic                   i_hold_acq_copy,
    input  logic                   i_hold_rel_valid,
    input  logic  [    PROF_W-1:0] i_hold_rel_prof,
    input  logic                   i_hold_rel_copy,
    // Profile checker in fol_ilv
    output logic                   o_chk_start,
    output prof_t                  o_chk_prof,
    input  logic                   i_chk_done,
    input  logic                   i_chk_ok,
    // Status and counters
    input  logic                   i_init_done,
    input  logic                   i_idle,
    input  evt_t                   i_evt,
    input  logic  [      CH_W-1:0] i_overflow_ch,
    input  logic  [COMP_IDX_W-1:0] i_comp_head,
    input  logic                   i_stat_busy,
    input  logic                   i_stat_iter_done,
    input  logic  [       K_W-1:0] i_stat_k,
    // Interrupt
    output logic                   o_irq
);

  localparam int WA_W = APB_ADDR_W - 2;

  // Word address inside a block of registers
  function automatic logic in_block(logic [WA_W-1:0] word_addr, int base, int count);
    return int'(word_addr) >= base / 4 && int'(word_addr) < base / 4 + count;
  endfunction

  // APB phase tracking
  logic                                          seen_r;
  logic                                          seen_nxt;
  logic                                          capture;
  logic                                          access;
  logic                                          wr_access;
  logic                                          rd_capture;
  logic     [        WA_W-1:0]                   word;
  logic     [            31:0]                   wmask;

  // Captured response
  logic     [  APB_DATA_W-1:0]                   prdata_r;
  logic     [  APB_DATA_W-1:0]                   prdata_nxt;
  logic                                          pslverr_r;
  logic                                          pslverr_nxt;
  logic                                          rd_hit;
  logic                                          wr_refuse;
  logic     [            31:0]                   merged;
  logic     [            31:0]                   written;

  // Software-written registers
  rw_regs_t                                      rw_r;
  rw_regs_t                                      rw_nxt;
  rw_regs_t                                      rw_reset;

  // Sticky and pulse registers
  logic     [     NUM_INT-1:0]                   int_status_r;
  logic     [     NUM_INT-1:0]                   int_status_nxt;
  logic     [     NUM_INT-1:0]                   int_set;
  logic     [     NUM_INT-1:0]                   int_clr;
  logic     [      NUM_CH-1:0]                   overflow_r;
  logic     [      NUM_CH-1:0]                   overflow_nxt;
  logic     [      NUM_CH-1:0]                   ch_reset_r;
  logic     [      NUM_CH-1:0]                   ch_reset_nxt;
  logic     [  COMP_IDX_W-1:0]                   out_err_idx_r;
  logic     [  COMP_IDX_W-1:0]                   out_err_idx_nxt;
  logic                                          irq_r;

  // Counters
  logic     [     NUM_EVT-1:0]                   clr_evt;
  logic                                          clr_busy;
  logic                                          clr_iter_bits;
  logic     [     NUM_EVT-1:0][31:0]             evt_cnt;
  logic     [  WIDE_CNT_W-1:0]                   busy_cnt;
  logic     [  WIDE_CNT_W-1:0]                   iter_bits_cnt;
  logic     [ WIDE_CNT_W-33:0]                   busy_hi_r;
  logic     [ WIDE_CNT_W-33:0]                   busy_hi_nxt;
  logic     [ WIDE_CNT_W-33:0]                   iter_bits_hi_r;
  logic     [ WIDE_CNT_W-33:0]                   iter_bits_hi_nxt;

  // Profiles
  logic                                          commit_req;
  logic                                          commit_pending;
  commit_e                                       commit_result;
  logic     [      PROF_W-1:0]                   commit_prof;
  logic                                          commit_event;
  logic     [NUM_PROFILES-1:0][ 1:0][HOLD_W-1:0] hold_cnt;
  prof_t    [NUM_PROFILES-1:0][ 1:0]             prof;
  logic     [NUM_PROFILES-1:0]                   prof_cur;

  // Track the APB phases. The setup cycle captures the response, so a
  // transfer whose setup fell inside reset gets one wait state instead.
  assign word = i_apb_paddr[APB_ADDR_W-1:2];
  assign capture = i_apb_psel && (!i_apb_penable || !seen_r);
  assign access = i_apb_psel && i_apb_penable && seen_r;
  assign wr_access = access && i_apb_pwrite && !pslverr_r;
  assign rd_capture = capture && !i_apb_pwrite;

  // Expand the byte strobes
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  // Note a captured transfer until its access
  always_comb begin
    seen_nxt = seen_r;
    if (capture) begin
      seen_nxt = 1'b1;
    end else if (access || !i_apb_psel) begin
      seen_nxt = 1'b0;
    end
  end

  // Select the read value
  always_comb begin
    prdata_nxt = '0;
    rd_hit = 1'b1;
    if (in_block(word, REG_PROF_COPY, 128)) begin
      rd_hit = word[2:0] != 3'd7;
      prdata_nxt = prof_read(prof[word[6:4]][word[3]], word[2:0]);
    end else if (in_block(word, REG_PROF_SHADOW, PROF_WORDS)) begin
      prdata_nxt = prof_read(rw_r.shadow, word[2:0]);
    end else if (in_block(word, REG_PROF_HOLD, PROF_HOLD_WORDS)) begin
      prdata_nxt = hold_cnt[2*word[1:0]+:2];
    end else if (in_block(word, REG_CH_ENABLE, CH_WORDS)) begin
      prdata_nxt = rw_r.ch_enable[32*word[1:0]+:32];
    end else if (in_block(word, REG_CH_RESET, CH_WORDS)) begin
      prdata_nxt = '0;
    end else if (in_block(word, REG_CH_OVERFLOW, CH_WORDS)) begin
      prdata_nxt = overflow_r[32*word[1:0]+:32];
    end else if (in_block(word, REG_CH_PROFILE, CH_PROFILE_WORDS)) begin
      for (int i = 0; i < 8; i++) begin
        prdata_nxt[4*i+:PROF_W] = rw_r.ch_profile[8*word[3:0]+i];
      end
    end else if (in_block(word, REG_MF_COEF, MF_TAPS)) begin
      prdata_nxt[COEF_W-1:0] = rw_r.mf_coef[word[3:0]];
    end else if (in_block(word, REG_ACQ_REF, ACQ_REF_WORDS)) begin
      prdata_nxt = rw_r.acq_ref[4*word[3:0]+:4];
    end else if (in_block(word, REG_CNT_EVT, NUM_EVT)) begin
      prdata_nxt = evt_cnt[word[3:0]];
    end else begin
      case (word)
        WA_W'(REG_ID / 4): prdata_nxt = ID_VALUE;
        WA_W'(REG_FEATURE / 4):
        prdata_nxt = {8'd0, VERSION_MAJOR, VERSION_MINOR, 6'd0, MAXSTAR_EN, FADE_EN};
        WA_W'(REG_CTRL / 4): begin
          prdata_nxt[CTRL_ENABLE]  = rw_r.enable;
          prdata_nxt[CTRL_QUIESCE] = rw_r.quiesce;
        end
        WA_W'(REG_STATUS / 4): begin
          prdata_nxt[STATUS_IDLE] = rw_r.quiesce && i_idle;
          prdata_nxt[STATUS_INIT_DONE] = i_init_done;
          prdata_nxt[STATUS_COMMIT_PENDING] = commit_pending;
          prdata_nxt[STATUS_COMMIT_RESULT+:2] = commit_result;
          prdata_nxt[STATUS_COMMIT_PROF+:PROF_W] = commit_prof;
        end
        WA_W'(REG_COMMIT / 4): prdata_nxt = '0;
        WA_W'(REG_INT_STATUS / 4): prdata_nxt[NUM_INT-1:0] = int_status_r;
        WA_W'(REG_INT_ENABLE / 4): prdata_nxt[NUM_INT-1:0] = rw_r.int_enable;
        WA_W'(REG_OUT_ERR_IDX / 4): prdata_nxt[COMP_IDX_W-1:0] = out_err_idx_r;
        WA_W'(REG_ACQ_THR / 4): prdata_nxt[15:0] = rw_r.acq_thr;
        WA_W'(REG_NOISE_SHIFT / 4): prdata_nxt[3:0] = rw_r.noise_shift;
        WA_W'(REG_LOOP_GAIN / 4): begin
          prdata_nxt[3:0]   = rw_r.carrier_kp;
          prdata_nxt[7:4]   = rw_r.carrier_ki;
          prdata_nxt[11:8]  = rw_r.carrier_kr;
          prdata_nxt[19:16] = rw_r.timing_kp;
          prdata_nxt[23:20] = rw_r.timing_ki;
        end
        WA_W'(REG_DOPPLER_RATE_MAX / 4): prdata_nxt[15:0] = rw_r.doppler_rate_max;
        WA_W'(REG_FADE_SHIFT / 4): prdata_nxt[3:0] = rw_r.fade_shift;
        WA_W'(REG_FADE_SLOPE_MAX / 4): prdata_nxt[15:0] = rw_r.fade_slope_max;
        WA_W'(REG_SNR_SHIFT / 4): prdata_nxt[3:0] = rw_r.snr_shift;
        WA_W'(REG_LLR_SCALE_MAX / 4): prdata_nxt[7:0] = rw_r.llr_scale_max;
        WA_W'(REG_MAXSTAR / 4): prdata_nxt = rw_r.maxstar;
        WA_W'(REG_RING_BASE_LO / 4): prdata_nxt = rw_r.ring_base[31:0];
        WA_W'(REG_RING_BASE_HI / 4): prdata_nxt[7:0] = rw_r.ring_base[39:32];
        WA_W'(REG_RING_SIZE / 4): prdata_nxt[RING_SIZE_W-1:0] = rw_r.ring_size;
        WA_W'(REG_PAYLOAD_BASE_LO / 4): prdata_nxt = rw_r.payload_base[31:0];
        WA_W'(REG_PAYLOAD_BASE_HI / 4): prdata_nxt[7:0] = rw_r.payload_base[39:32];
        WA_W'(REG_STATUS_BASE_LO / 4): prdata_nxt = rw_r.status_base[31:0];
        WA_W'(REG_STATUS_BASE_HI / 4): prdata_nxt[7:0] = rw_r.status_base[39:32];
        WA_W'(REG_COMP_BASE_LO / 4): prdata_nxt = rw_r.comp_base[31:0];
        WA_W'(REG_COMP_BASE_HI / 4): prdata_nxt[7:0] = rw_r.comp_base[39:32];
        WA_W'(REG_COMP_LOG2 / 4): prdata_nxt[COMP_LOG2_W-1:0] = rw_r.comp_log2;
        WA_W'(REG_COMP_HEAD / 4): prdata_nxt[COMP_IDX_W-1:0] = i_comp_head;
        WA_W'(REG_COMP_TAIL / 4): prdata_nxt[COMP_IDX_W-1:0] = rw_r.comp_tail;
        WA_W'(REG_CNT_BUSY_LO / 4): prdata_nxt = busy_cnt[31:0];
        WA_W'(REG_CNT_BUSY_HI / 4): prdata_nxt[WIDE_CNT_W-33:0] = busy_hi_r;
        WA_W'(REG_CNT_ITER_BITS_LO / 4): prdata_nxt = iter_bits_cnt[31:0];
        WA_W'(REG_CNT_ITER_BITS_HI / 4): prdata_nxt[WIDE_CNT_W-33:0] = iter_bits_hi_r;
        default: rd_hit = 1'b0;
      endcase
    end
  end

  // Merge the written bytes into the current value of the addressed word
  assign merged  = apb_merge(prdata_nxt, i_apb_pwdata, i_apb_pstrb);
  assign written = i_apb_pwdata & wmask;

  // Refuse writes that would break an invariant
  always_comb begin
    wr_refuse = 1'b0;
    if (in_block(word, REG_PROF_SHADOW, PROF_WORDS) || word == WA_W'(REG_COMMIT / 4)) begin
      wr_refuse = commit_pending;
    end else if (word == WA_W'(REG_RING_SIZE / 4)) begin
      wr_refuse = merged[RING_SIZE_W-1:0] == '0 || merged[RING_SIZE_W-1:0] > RING_SIZE_W'(RING_SIZE_MAX);
    end else if (word == WA_W'(REG_COMP_LOG2 / 4)) begin
      wr_refuse = merged[COMP_LOG2_W-1:0] == '0;
    end
  end

  assign pslverr_nxt = !rd_hit || (i_apb_pwrite && wr_refuse);

  // Apply writes
  always_comb begin
    rw_nxt = rw_r;
    ch_reset_nxt = '0;
    int_clr = '0;
    clr_evt = '0;
    clr_busy = 1'b0;
    clr_iter_bits = 1'b0;
    commit_req = 1'b0;
    overflow_nxt = overflow_r;
    busy_hi_nxt = busy_hi_r;
    iter_bits_hi_nxt = iter_bits_hi_r;

    // Latch the high counter words on a low-word read
    if (rd_capture && word == WA_W'(REG_CNT_BUSY_LO / 4)) begin
      busy_hi_nxt = busy_cnt[WIDE_CNT_W-1:32];
    end
    if (rd_capture && word == WA_W'(REG_CNT_ITER_BITS_LO / 4)) begin
      iter_bits_hi_nxt = iter_bits_cnt[WIDE_CNT_W-1:32];
    end

    if (wr_access) begin
      if (in_block(word, REG_PROF_SHADOW, PROF_WORDS)) begin
        rw_nxt.shadow = prof_write(rw_r.shadow, word[2:0], merged);
      end else if (in_block(word, REG_CH_ENABLE, CH_WORDS)) begin
        rw_nxt.ch_enable[32*word[1:0]+:32] = merged;
        ch_reset_nxt[32*word[1:0]+:32] = merged ^ rw_r.ch_enable[32*word[1:0]+:32];
      end else if (in_block(word, REG_CH_RESET, CH_WORDS)) begin
        ch_reset_nxt[32*word[1:0]+:32] = written;
      end else if (in_block(word, REG_CH_OVERFLOW, CH_WORDS)) begin
        overflow_nxt[32*word[1:0]+:32] = overflow_r[32*word[1:0]+:32] & ~written;
      end else if (in_block(word, REG_CH_PROFILE, CH_PROFILE_WORDS)) begin
        for (int i = 0; i < 8; i++) begin
          rw_nxt.ch_profile[8*word[3:0]+i] = merged[4*i+:PROF_W];
        end
      end else if (in_block(word, REG_MF_COEF, MF_TAPS)) begin
        rw_nxt.mf_coef[word[3:0]] = merged[COEF_W-1:0];
      end else if (in_block(word, REG_ACQ_REF, ACQ_REF_WORDS)) begin
        rw_nxt.acq_ref[4*word[3:0]+:4] = merged;
      end else if (in_block(word, REG_CNT_EVT, NUM_EVT)) begin
        clr_evt[word[3:0]] = 1'b1;
      end else begin
        case (word)
          WA_W'(REG_CTRL / 4): begin
            rw_nxt.enable  = merged[CTRL_ENABLE];
            rw_nxt.quiesce = merged[CTRL_QUIESCE];
          end
          WA_W'(REG_COMMIT / 4): commit_req = 1'b1;
          WA_W'(REG_INT_STATUS / 4): int_clr = written[NUM_INT-1:0];
          WA_W'(REG_INT_ENABLE / 4): rw_nxt.int_enable = merged[NUM_INT-1:0];
          WA_W'(REG_ACQ_THR / 4): rw_nxt.acq_thr = merged[15:0];
          WA_W'(REG_NOISE_SHIFT / 4): rw_nxt.noise_shift = merged[3:0];
          WA_W'(REG_LOOP_GAIN / 4): begin
            rw_nxt.carrier_kp = merged[3:0];
            rw_nxt.carrier_ki = merged[7:4];
            rw_nxt.carrier_kr = merged[11:8];
            rw_nxt.timing_kp  = merged[19:16];
            rw_nxt.timing_ki  = merged[23:20];
          end
          WA_W'(REG_DOPPLER_RATE_MAX / 4): rw_nxt.doppler_rate_max = merged[15:0];
          WA_W'(REG_FADE_SHIFT / 4): rw_nxt.fade_shift = merged[3:0];
          WA_W'(REG_FADE_SLOPE_MAX / 4): rw_nxt.fade_slope_max = merged[15:0];
          WA_W'(REG_SNR_SHIFT / 4): rw_nxt.snr_shift = merged[3:0];
          WA_W'(REG_LLR_SCALE_MAX / 4): rw_nxt.llr_scale_max = merged[7:0];
          WA_W'(REG_MAXSTAR / 4): rw_nxt.maxstar = merged;
          WA_W'(REG_RING_BASE_LO / 4):
          rw_nxt.ring_base[31:0] = {merged[31:RING_BASE_ALIGN], RING_BASE_ALIGN'(0)};
          WA_W'(REG_RING_BASE_HI / 4): rw_nxt.ring_base[39:32] = merged[7:0];
          WA_W'(REG_RING_SIZE / 4): rw_nxt.ring_size = merged[RING_SIZE_W-1:0];
          WA_W'(REG_PAYLOAD_BASE_LO / 4):
          rw_nxt.payload_base[31:0] = {merged[31:PAYLOAD_BASE_ALIGN], PAYLOAD_BASE_ALIGN'(0)};
          WA_W'(REG_PAYLOAD_BASE_HI / 4): rw_nxt.payload_base[39:32] = merged[7:0];
          WA_W'(REG_STATUS_BASE_LO / 4):
          rw_nxt.status_base[31:0] = {merged[31:STATUS_BASE_ALIGN], STATUS_BASE_ALIGN'(0)};
          WA_W'(REG_STATUS_BASE_HI / 4): rw_nxt.status_base[39:32] = merged[7:0];
          WA_W'(REG_COMP_BASE_LO / 4):
          rw_nxt.comp_base[31:0] = {merged[31:COMP_BASE_ALIGN], COMP_BASE_ALIGN'(0)};
          WA_W'(REG_COMP_BASE_HI / 4): rw_nxt.comp_base[39:32] = merged[7:0];
          WA_W'(REG_COMP_LOG2 / 4): rw_nxt.comp_log2 = merged[COMP_LOG2_W-1:0];
          WA_W'(REG_COMP_TAIL / 4): rw_nxt.comp_tail = merged[COMP_IDX_W-1:0];
          WA_W'(REG_CNT_BUSY_LO / 4), WA_W'(REG_CNT_BUSY_HI / 4): begin
            clr_busy    = 1'b1;
            busy_hi_nxt = '0;
          end
          WA_W'(REG_CNT_ITER_BITS_LO / 4), WA_W'(REG_CNT_ITER_BITS_HI / 4): begin
            clr_iter_bits    = 1'b1;
            iter_bits_hi_nxt = '0;
          end
          default: ;
        endcase
      end
    end

    // Set overflow bits after the clear so that a new event wins
    if (i_evt.overflow) begin
      overflow_nxt[i_overflow_ch] = 1'b1;
    end
  end

  // Collect interrupt sources
  always_comb begin
    int_set = '0;
    int_set[INT_JOB_DONE] = i_evt.job_done;
    int_set[INT_OVERFLOW] = i_evt.overflow;
    int_set[INT_RING_FULL] = i_evt.ring_full;
    int_set[INT_PEND_DROP] = i_evt.pend_drop;
    int_set[INT_SPILL_ERR] = i_evt.spill_err;
    int_set[INT_OUT_ERR] = i_evt.out_err;
    int_set[INT_FETCH_ERR] = i_evt.fetch_err;
    int_set[INT_COMMIT] = commit_event;
    int_set[INT_JOB_ABORTED] = i_evt.job_aborted;
  end

  assign int_status_nxt  = (int_status_r & ~int_clr) | int_set;
  assign out_err_idx_nxt = i_evt.out_err ? i_comp_head : out_err_idx_r;

  // Reset values of the software registers
  always_comb begin
    rw_reset                  = '0;
    rw_reset.ring_size        = RING_SIZE_W'(1);
    rw_reset.comp_log2        = COMP_LOG2_W'(1);
    rw_reset.shadow           = PROF_DEFAULT;
    rw_reset.acq_thr          = 16'd49;
    rw_reset.noise_shift      = 4'd8;
    rw_reset.carrier_kp       = 4'd4;
    rw_reset.carrier_ki       = 4'd10;
    rw_reset.carrier_kr       = 4'd14;
    rw_reset.timing_kp        = 4'd6;
    rw_reset.timing_ki        = 4'd10;
    rw_reset.doppler_rate_max = 16'd64;
    rw_reset.fade_shift       = 4'd10;
    rw_reset.fade_slope_max   = 16'h0300;
    rw_reset.snr_shift        = 4'd6;
    rw_reset.llr_scale_max    = 8'd96;
    rw_reset.maxstar          = 32'h1222_3445;
  end

  // Register the response and the software registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r         <= 1'b0;
      prdata_r       <= '0;
      pslverr_r      <= 1'b0;
      rw_r           <= rw_reset;
      int_status_r   <= '0;
      overflow_r     <= '0;
      ch_reset_r     <= '0;
      out_err_idx_r  <= '0;
      busy_hi_r      <= '0;
      iter_bits_hi_r <= '0;
      irq_r          <= 1'b0;
    end else begin
      seen_r         <= seen_nxt;
      rw_r           <= rw_nxt;
      int_status_r   <= int_status_nxt;
      overflow_r     <= overflow_nxt;
      ch_reset_r     <= ch_reset_nxt;
      out_err_idx_r  <= out_err_idx_nxt;
      busy_hi_r      <= busy_hi_nxt;
      iter_bits_hi_r <= iter_bits_hi_nxt;
      irq_r          <= |(int_status_nxt & rw_nxt.int_enable);
      if (capture) begin
        prdata_r  <= prdata_nxt;
        pslverr_r <= pslverr_nxt;
      end
    end
  end

  // Profiles and commit
  fol_regs_prof u_prof (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_shadow        (rw_r.shadow),
      .i_commit_req    (commit_req),
      .i_commit_prof   (i_apb_pwdata[PROF_W-1:0]),
      .o_pending       (commit_pending),
      .o_result        (commit_result),
      .o_result_prof   (commit_prof),
      .o_commit_event  (commit_event),
      .o_chk_start     (o_chk_start),
      .o_chk_prof      (o_chk_prof),
      .i_chk_done      (i_chk_done),
      .i_chk_ok        (i_chk_ok),
      .i_hold_acq_valid(i_hold_acq_valid),
      .i_hold_acq_prof (i_hold_acq_prof),
      .i_hold_acq_copy (i_hold_acq_copy),
      .i_hold_rel_valid(i_hold_rel_valid),
      .i_hold_rel_prof (i_hold_rel_prof),
      .i_hold_rel_copy (i_hold_rel_copy),
      .o_hold_cnt      (hold_cnt),
      .o_prof          (prof),
      .o_prof_cur      (prof_cur)
  );

  // Counters
  fol_regs_cnt u_cnt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_evt           (i_evt),
      .i_stat_busy     (i_stat_busy),
      .i_stat_iter_done(i_stat_iter_done),
      .i_stat_k        (i_stat_k),
      .i_clr_evt       (clr_evt),
      .i_clr_busy      (clr_busy),
      .i_clr_iter_bits (clr_iter_bits),
      .o_evt_cnt       (evt_cnt),
      .o_busy_cnt      (busy_cnt),
      .o_iter_bits_cnt (iter_bits_cnt)
  );

  // Drive the configuration
  always_comb begin
    o_cfg                  = '0;
    o_cfg.enable           = rw_r.enable;
    o_cfg.quiesce          = rw_r.quiesce;
    o_cfg.ch_enable        = rw_r.ch_enable;
    o_cfg.ch_profile       = rw_r.ch_profile;
    o_cfg.acq_ref          = rw_r.acq_ref;
    o_cfg.acq_thr          = rw_r.acq_thr;
    o_cfg.noise_shift      = rw_r.noise_shift;
    o_cfg.mf_coef          = rw_r.mf_coef;
    o_cfg.maxstar          = rw_r.maxstar;
    o_cfg.carrier_kp       = rw_r.carrier_kp;
    o_cfg.carrier_ki       = rw_r.carrier_ki;
    o_cfg.carrier_kr       = rw_r.carrier_kr;
    o_cfg.timing_kp        = rw_r.timing_kp;
    o_cfg.timing_ki        = rw_r.timing_ki;
    o_cfg.doppler_rate_max = rw_r.doppler_rate_max;
    o_cfg.fade_shift       = rw_r.fade_shift;
    o_cfg.fade_slope_max   = rw_r.fade_slope_max;
    o_cfg.snr_shift        = rw_r.snr_shift;
    o_cfg.llr_scale_max    = rw_r.llr_scale_max;
    o_cfg.ring_base        = rw_r.ring_base;
    o_cfg.ring_size        = rw_r.ring_size;
    o_cfg.payload_base     = rw_r.payload_base;
    o_cfg.status_base      = rw_r.status_base;
    o_cfg.comp_base        = rw_r.comp_base;
    o_cfg.comp_log2        = rw_r.comp_log2;
    o_cfg.comp_tail        = rw_r.comp_tail;
    o_cfg.prof             = prof;
    o_cfg.prof_cur         = prof_cur;
  end

  assign o_apb_pready = seen_r;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_ch_reset = ch_reset_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  a_penable_after_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_apb_psel && i_apb_penable && seen_r |-> $past(
      i_apb_psel
  ))
  else $error("fol_regs: PENABLE without a setup phase");

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("fol_regs: address or direction changed in the access phase");

  a_ready_only_when_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r |-> $past(i_apb_psel))
  else $error("fol_regs: PREADY without a transfer");

  a_ring_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rw_r.ring_size != '0 && rw_r.ring_size <= RING_SIZE_W'(RING_SIZE_MAX))
  else $error("fol_regs: RING_SIZE outside 1 to 256");

  a_comp_log2_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rw_r.comp_log2 != '0)
  else $error("fol_regs: COMP_LOG2 is zero");

  a_bases_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rw_r.ring_base[RING_BASE_ALIGN-1:0] == '0 &&
                   rw_r.payload_base[PAYLOAD_BASE_ALIGN-1:0] == '0 &&
                   rw_r.status_base[STATUS_BASE_ALIGN-1:0] == '0 &&
                   rw_r.comp_base[COMP_BASE_ALIGN-1:0] == '0)
  else $error("fol_regs: base address not aligned");
`endif

endmodule
