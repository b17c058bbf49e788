// Soft-symbol spill to per-channel rings

module fol_spill
  import fol_pkg::*;
  import fol_spill_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  spill_cfg_t            i_cfg,
    // Slot pipeline
    input  logic                  i_slot,
    input  fe_tok_t               i_tok,
    output fe_tok_t               o_tok,
    // AXI write, ID 0
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output axi_a_t                o_aw,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output axi_w_t                o_w,
    output logic                  o_wr_priority,
    input  logic                  i_b_valid,
    output logic                  o_b_ready,
    // Bit 1 alone marks SLVERR and DECERR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [     1:0] i_b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Job entries
    output logic                  o_job_valid,
    input  logic                  i_job_ready,
    output job_entry_t            o_job,
    // Ring space returns
    input  logic                  i_free_valid,
    output logic                  o_free_ready,
    input  ring_free_t            i_free,
    // Channel aborts
    output logic                  o_abort_valid,
    output logic       [CH_W-1:0] o_abort_ch,
    // Quiesce
    input  logic                  i_quiesce,
    output logic                  o_idle,
    // Events
    output logic                  o_evt_ring_full,
    output logic                  o_evt_pend_drop,
    output logic                  o_evt_spill_err,
    output logic                  o_evt_job_created
);

  localparam int REM_W = 8;
  localparam int DIV_STEPS = SYM_W;
  localparam logic [SLOT_CNT_W-1:0] PH_PROF = SLOT_CNT_W'(0);
  localparam logic [SLOT_CNT_W-1:0] PH_DIV_INIT = SLOT_CNT_W'(1);
  localparam logic [SLOT_CNT_W-1:0] PH_DIV_LAST = SLOT_CNT_W'(1 + DIV_STEPS);
  localparam logic [SLOT_CNT_W-1:0] PH_SYMS = SLOT_CNT_W'(2 + DIV_STEPS);
  // The ring word is valid only in the cycle after its read at PH_READ
  localparam logic [SLOT_CNT_W-1:0] PH_LOAD = PH_READ + 1'b1;
  localparam logic [SLOT_CNT_W-1:0] PH_CALC = SLOT_CNT_W'(16);
  localparam logic [SLOT_CNT_W-1:0] PH_NEXT = SLOT_CNT_W'(17);
  localparam logic [SLOT_CNT_W-1:0] PH_HDR = SLOT_CNT_W'(19);

  // Slot phase and token
  logic        [  SLOT_CNT_W-1:0] phase_r;
  fe_tok_t                        tok_r;
  // The verify threshold belongs to fol_mf
  /* verilator lint_off UNUSEDSIGNAL */
  spill_prof_t                    prof_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  RING_OFF_W-1:0] ring_units;

  // Burst size
  logic        [       SYM_W-1:0] n_r;
  logic        [       SYM_W-1:0] dividend_r;
  logic        [       REM_W-1:0] rem_r;
  logic        [       SYM_W-1:0] quo_r;
  logic        [         REM_W:0] rem_shift;
  logic                           rem_ge;
  logic        [       SYM_W-1:0] syms_r;
  logic        [       RSV_W-1:0] need_r;

  // Token ring-state update
  ring_state_t                    rs_r;
  logic                           busy;
  logic        [    RING_OFF_W:0] wr_adv_raw;
  logic        [    RING_OFF_W:0] wr_back_raw;
  logic                           a_active_r;
  logic                           a_reserve_r;
  logic                           a_ring_full_r;
  logic        [  RING_OFF_W-1:0] a_hdr_off;
  logic        [  RING_OFF_W-1:0] a_wr_adv_r;
  logic        [  RING_OFF_W-1:0] a_wr_back_r;
  logic        [       RSV_W-1:0] a_size_r;
  logic                           tok_reset;
  logic                           tok_store;
  logic                           tok_sym_ok;
  logic        [    RING_OFF_W:0] unit_raw;
  ring_state_t                    word_nxt;
  logic                           b_valid_r;
  logic                           b_reset_r;
  logic                           b_reserve_r;
  logic                           b_ring_full_r;
  logic                           b_put_r;
  logic                           b_bad_r;
  logic                           b_full_half_r;
  logic                           b_half_push_r;
  logic                           b_final_r;
  logic        [  RING_OFF_W-1:0] b_unit_r;
  logic        [  RING_OFF_W-1:0] b_hdr_off_r;
  logic        [       RSV_W-1:0] b_size_r;
  ring_state_t                    b_word_r;
  logic                           commit;
  logic                           overrun;
  logic                           room_half;
  logic                           room_final;
  logic                           push_half;
  logic                           push_final;
  logic                           lost_half;
  logic                           lost_final;
  logic                           err_set_tok;
  logic                           err_now;
  logic                           hdr_req_r;
  // The reserved word of the header is zero and is not buffered
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                           hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error flags and lost-final job
  logic        [      NUM_CH-1:0] err_r;
  logic                           tokjob_valid_r;
  job_entry_t                     tokjob_r;

  // Staging RAM
  logic                           stage_en;
  logic                           stage_we;
  logic        [STAGE_ADDR_W-1:0] stage_addr;
  logic        [     STAGE_W-1:0] stage_wdata;
  logic        [     STAGE_W-1:0] stage_rdata;
  logic                           stage_put_r;
  logic        [             3:0] stage_pos_r;
  logic        [       LLR_W-1:0] stage_llr_r;
  logic        [STAGE_ADDR_W-1:0] stage_addr_r;
  logic                           eng_stage_rd;
  logic        [STAGE_ADDR_W-1:0] eng_stage_addr;

  // Write engine
  wr_req_t                        req;
  logic                           req_valid;
  hdr_buf_t                       hdr_buf;
  logic        [             4:0] req_free;
  logic                           hdr_free;
  logic                           wr_busy;
  logic                           wr_wait;
  logic                           done_valid;
  logic                           done_ready;
  wr_trk_t                        done;
  logic                           done_err;
  logic                           b_err_valid;
  logic        [        CH_W-1:0] b_err_ch;

  // Ring state and placement
  ring_state_t                    ring_rd;
  logic                           place_busy;
  logic                           pend_occupied;
  logic                           place_idle;
  logic                           abort_now;

  // ---------------------------------------------------------------------------
  // Slot phase and token
  // ---------------------------------------------------------------------------

  // Step the slot phase and take the token
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_LAST;
      tok_r   <= '0;
    end else begin
      if (i_slot) begin
        phase_r <= '0;
        tok_r   <= i_tok;
      end else if (phase_r != PHASE_LAST) begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  assign o_tok = tok_r;
  assign ring_units = {i_cfg.ring_size, RING_PAGE_UNITS_LOG2'(0)};

  // Look up the profile and size the burst by restoring division
  assign rem_shift = {rem_r, dividend_r[SYM_W-1]};
  assign rem_ge = (rem_shift >= (REM_W + 1)'(prof_r.d));

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_PROF) begin
      prof_r <= i_cfg.prof[tok_r.rec.common.prof_idx][tok_r.rec.common.prof_copy];
    end
    if (phase_r == PH_DIV_INIT) begin
      n_r        <= SYM_W'({prof_r.k, 1'b0}) + SYM_W'(2 * (CRC_BITS + TAIL_BITS));
      dividend_r <= SYM_W'({prof_r.k, 1'b0}) + SYM_W'(2 * (CRC_BITS + TAIL_BITS) - 1);
      rem_r      <= '0;
      quo_r      <= '0;
    end else if (phase_r > PH_DIV_INIT && phase_r <= PH_DIV_LAST) begin
      dividend_r <= dividend_r << 1;
      rem_r      <= rem_ge ? REM_W'(rem_shift - (REM_W + 1)'(prof_r.d)) : REM_W'(rem_shift);
      quo_r      <= {quo_r[SYM_W-2:0], rem_ge};
    end
    if (phase_r == PH_SYMS) begin
      syms_r <= (prof_r.p == '0) ? n_r : n_r + SYM_W'(prof_r.p * quo_r);
    end
    if (phase_r == PH_LOAD) begin
      need_r <= RSV_W'(((syms_r + SYM_W'(STAGE_SYMS - 1)) >> 5) + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Token update of the ring state
  // ---------------------------------------------------------------------------

  assign busy = wr_busy || place_busy || (tokjob_valid_r && tokjob_r.ch == tok_r.ch);
  assign wr_adv_raw = {1'b0, rs_r.wr_pos} + (RING_OFF_W + 1)'(need_r);
  assign wr_back_raw = {1'b0, rs_r.wr_pos} - (RING_OFF_W + 1)'(rs_r.cur_size);

  // Apply a reset carried by a sample token as one carried by a reset token
  assign tok_reset = tok_r.is_reset || tok_r.reset_ahead;

  // Decide the reservation and the header position
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_LOAD) begin
      rs_r <= ring_rd;
    end
    if (phase_r == PH_CALC) begin
      a_active_r    <= (rs_r.cur_size != '0);
      a_reserve_r   <= 1'b0;
      a_ring_full_r <= 1'b0;
      if (tok_r.verify_pass && !tok_reset && rs_r.cur_size == '0) begin
        if (!busy && i_cfg.ring_size != '0
            && (RING_OFF_W + 1)'(need_r) <= {1'b0, ring_units} - {1'b0, rs_r.used}) begin
          a_reserve_r <= 1'b1;
        end else begin
          a_ring_full_r <= 1'b1;
        end
      end
      a_wr_adv_r <= (wr_adv_raw >= {1'b0, ring_units}) ?
          RING_OFF_W'(wr_adv_raw - {1'b0, ring_units}) : RING_OFF_W'(wr_adv_raw);
      a_wr_back_r <= wr_back_raw[RING_OFF_W] ?
          RING_OFF_W'(wr_back_raw + {1'b0, ring_units}) : RING_OFF_W'(wr_back_raw);
      a_size_r <= (rs_r.cur_size == '0) ? need_r : rs_r.cur_size;
    end
  end

  assign a_hdr_off  = a_reserve_r ? rs_r.wr_pos : a_wr_back_r;

  // Place the symbol and form the new ring state
  assign tok_store  = tok_r.valid && !tok_reset && tok_r.sym_valid && (a_active_r || a_reserve_r);
  assign tok_sym_ok = (tok_r.sym_idx < syms_r);
  assign unit_raw   = {1'b0, a_hdr_off} + (RING_OFF_W + 1)'(tok_r.sym_idx[SYM_W-1:5]) + 1'b1;

  always_comb begin
    word_nxt = rs_r;
    if (tok_reset) begin
      if (a_active_r) begin
        word_nxt.wr_pos   = a_wr_back_r;
        word_nxt.used     = rs_r.used - RING_OFF_W'(rs_r.cur_size);
        word_nxt.cur_size = '0;
      end
      if (pend_occupied) begin
        word_nxt.pend_aborted = 1'b1;
      end
    end else begin
      if (a_reserve_r) begin
        word_nxt.wr_pos   = a_wr_adv_r;
        word_nxt.used     = rs_r.used + RING_OFF_W'(need_r);
        word_nxt.cur_size = need_r;
      end
      if (tok_store && tok_r.sym_last) begin
        word_nxt.cur_size = '0;
      end
    end
  end

  // Carry the token into the commit phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (phase_r == PH_NEXT) begin
      b_valid_r <= tok_r.valid;
    end else if (phase_r == PH_COMMIT) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_NEXT) begin
      b_reset_r <= tok_reset;
      b_reserve_r <= a_reserve_r;
      b_ring_full_r <= a_ring_full_r;
      b_put_r <= tok_store && tok_sym_ok;
      b_bad_r <= tok_store && !tok_sym_ok;
      b_full_half_r <= tok_store && tok_sym_ok && (tok_r.sym_idx[3:0] == 4'hF);
      b_half_push_r <= tok_store && tok_sym_ok && (tok_r.sym_idx[3:0] == 4'hF || tok_r.sym_last);
      b_final_r <= tok_store && tok_r.sym_last;
      b_unit_r      <= (unit_raw >= {1'b0, ring_units}) ?
          RING_OFF_W'(unit_raw - {1'b0, ring_units}) : RING_OFF_W'(unit_raw);
      b_hdr_off_r <= a_hdr_off;
      b_size_r <= a_size_r;
      b_word_r <= word_nxt;
    end
  end

  // Commit: write queue, header, error flag and events
  assign commit = b_valid_r && (phase_r == PH_COMMIT);
  assign overrun = b_full_half_r && wr_wait;
  assign room_half = (req_free != '0);
  assign room_final = (req_free >= 5'd2) && hdr_free;
  assign push_half = commit && b_half_push_r && (b_final_r ? room_final : room_half);
  assign push_final = commit && b_final_r && room_final;
  assign lost_half = commit && b_half_push_r && !b_final_r && !room_half;
  assign lost_final = commit && b_final_r && !room_final;
  assign err_set_tok = b_bad_r || overrun || lost_half || lost_final;
  assign err_now = (!b_reserve_r && err_r[tok_r.ch]) || err_set_tok;

  // Form the job header
  always_comb begin
    hdr                           = '0;
    hdr.flags[HDR_FLAG_SPILL_ERR] = err_now;
    hdr.ch                        = 8'(tok_r.ch);
    hdr.seq                       = tok_r.rec.common.seq;
    hdr.num_syms                  = 16'(syms_r);
    hdr.k                         = 16'(prof_r.k);
    hdr.d                         = prof_r.d;
    hdr.p                         = 8'(prof_r.p);
    hdr.lead_len                  = 8'(prof_r.lead_len);
    hdr.iter_state[3:0]           = prof_r.iter_limit;
    hdr.iter_state[4]             = prof_r.lead_pat[5'(prof_r.lead_len-6'd1)];
    hdr.iter_state[5]             = prof_r.lead_pat[5'(prof_r.lead_len-6'd2)];
    hdr.gen0                      = 8'(prof_r.gen0);
    hdr.gen1                      = 8'(prof_r.gen1);
    hdr.f1                        = 16'(prof_r.f1);
    hdr.f2                        = 16'(prof_r.f2);
    hdr.pilot_pat                 = prof_r.pilot_pat;
    hdr.snr                       = tok_r.snr_est;
    hdr.isi_w                     = tok_r.isi_w;
    hdr.llr_scale                 = tok_r.llr_scale;
    hdr.freq                      = tok_r.freq_est;
    hdr.timing                    = tok_r.timing_est;
  end

  assign hdr_buf.body = hdr[HDR_BODY_W-1:0];
  assign hdr_buf.size = b_size_r;

  // Request the header write after the final half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_req_r <= 1'b0;
    end else begin
      hdr_req_r <= push_final;
    end
  end

  // Queue the half at commit and the header one cycle later
  always_comb begin
    req_valid   = push_half || hdr_req_r;
    req.ch      = tok_r.ch;
    req.is_hdr  = hdr_req_r;
    req.aborted = 1'b0;
    req.pos     = hdr_req_r ? b_hdr_off_r : b_unit_r;
    req.sub     = hdr_req_r ? 1'b0 : tok_r.sym_idx[4];
  end

  // Keep the error flags and the job entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r          <= '0;
      tokjob_valid_r <= 1'b0;
      tokjob_r       <= '0;
    end else begin
      if (commit && b_reserve_r) begin
        err_r[tok_r.ch] <= err_set_tok;
      end else if (commit && err_set_tok) begin
        err_r[tok_r.ch] <= 1'b1;
      end
      if (b_err_valid) begin
        err_r[b_err_ch] <= 1'b1;
      end
      if (lost_final) begin
        tokjob_valid_r   <= 1'b1;
        tokjob_r.ch      <= tok_r.ch;
        tokjob_r.seq     <= tok_r.rec.common.seq;
        tokjob_r.hdr_off <= b_hdr_off_r;
        tokjob_r.size    <= b_size_r;
        tokjob_r.err     <= 1'b1;
        tokjob_r.aborted <= 1'b0;
      end else if (place_idle) begin
        tokjob_valid_r <= 1'b0;
      end
    end
  end

  assign o_abort_valid = commit && b_reset_r;
  assign o_abort_ch = tok_r.ch;
  assign o_evt_ring_full = commit && b_ring_full_r;
  assign abort_now = o_abort_valid;

  // ---------------------------------------------------------------------------
  // Staging buffer
  // ---------------------------------------------------------------------------

  // Start a half with zeros so that the last half is padded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_put_r <= 1'b0;
    end else begin
      stage_put_r <= commit && b_put_r;
    end
  end

  // Hold the symbol for the staging merge
  always_ff @(posedge i_clk) begin
    if (commit) begin
      stage_pos_r  <= tok_r.sym_idx[3:0];
      stage_llr_r  <= tok_r.llr;
      stage_addr_r <= {tok_r.ch, tok_r.sym_idx[4]};
    end
  end

  // Merge the symbol into the staging word
  always_comb begin
    stage_wdata = (stage_pos_r == '0) ? '0 : stage_rdata;
    stage_wdata[int'(stage_pos_r)*LLR_W+:LLR_W] = stage_llr_r;
    stage_en = 1'b0;
    stage_we = 1'b0;
    stage_addr = eng_stage_addr;
    if (commit && b_put_r) begin
      stage_en   = 1'b1;
      stage_addr = {tok_r.ch, tok_r.sym_idx[4]};
    end else if (stage_put_r) begin
      stage_en   = 1'b1;
      stage_we   = 1'b1;
      stage_addr = stage_addr_r;
    end else if (eng_stage_rd) begin
      stage_en = 1'b1;
    end
  end

  fol_ram_sp #(
      .DEPTH(STAGE_WORDS),
      .WIDTH(STAGE_W)
  ) u_stage_ram (
      .i_clk  (i_clk),
      .i_en   (stage_en),
      .i_we   (stage_we),
      .i_addr (stage_addr),
      .i_wdata(stage_wdata),
      .o_rdata(stage_rdata)
  );

  fol_spill_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ring_page  (i_cfg.ring_base[AXI_ADDR_W-1:12]),
      .i_ring_size  (i_cfg.ring_size),
      .i_quiesce    (i_quiesce),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .i_hdr_valid  (push_final),
      .i_hdr        (hdr_buf),
      .o_req_free   (req_free),
      .o_hdr_free   (hdr_free),
      .i_busy_ch    (tok_r.ch),
      .o_busy       (wr_busy),
      .i_wait_ch    (tok_r.ch),
      .i_wait_sub   (!tok_r.sym_idx[4]),
      .o_wait       (wr_wait),
      .i_abort_valid(abort_now),
      .i_abort_ch   (tok_r.ch),
      .i_stage_ok   (phase_r != PH_COMMIT && phase_r != PH_HDR && !stage_put_r),
      .o_stage_rd   (eng_stage_rd),
      .o_stage_addr (eng_stage_addr),
      .i_stage_data (stage_rdata),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w),
      .o_wr_priority(o_wr_priority),
      .i_b_valid    (i_b_valid),
      .o_b_ready    (o_b_ready),
      .i_b_err      (i_b_resp[1]),
      .o_err_valid  (b_err_valid),
      .o_err_ch     (b_err_ch),
      .o_done_valid (done_valid),
      .i_done_ready (done_ready),
      .o_done       (done),
      .o_done_err   (done_err),
      .o_idle       (o_idle)
  );

  // ---------------------------------------------------------------------------
  // Ring state, job placement and returns
  // ---------------------------------------------------------------------------

  fol_spill_ring u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ring_units     (ring_units),
      .i_phase          (phase_r),
      .i_tok_valid      (tok_r.valid),
      .i_tok_ch         (tok_r.ch),
      .i_commit         (commit),
      .i_commit_word    (b_word_r),
      .o_ring_rd        (ring_rd),
      .o_busy           (place_busy),
      .o_occupied       (pend_occupied),
      .i_abort_valid    (abort_now),
      .i_abort_ch       (tok_r.ch),
      .i_done_valid     (done_valid),
      .o_done_ready     (done_ready),
      .i_done           (done),
      .i_done_err       (err_r[done.ch] || done_err),
      .i_lost_valid     (tokjob_valid_r),
      .i_lost           (tokjob_r),
      .o_place_idle     (place_idle),
      .o_job_valid      (o_job_valid),
      .i_job_ready      (i_job_ready),
      .o_job            (o_job),
      .i_free_valid     (i_free_valid),
      .o_free_ready     (o_free_ready),
      .i_free           (i_free),
      .o_evt_pend_drop  (o_evt_pend_drop),
      .o_evt_spill_err  (o_evt_spill_err),
      .o_evt_job_created(o_evt_job_created)
  );

`ifndef SYNTHESIS
  a_no_negative_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r == PH_NEXT && tok_r.valid && tok_reset && a_active_r
                   |-> rs_r.used >= RING_OFF_W'(rs_r.cur_size))
  else $error("fol_spill: ring %0d occupancy would go negative", tok_r.ch);

  a_ahead_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r == PH_NEXT && tok_r.valid && tok_r.reset_ahead
                   |-> !tok_r.sym_valid && !tok_r.verify_pass && !tok_r.rec.common.hold)
  else $error("fol_spill: reset of channel %0d came with a symbol or a capture", tok_r.ch);

  a_used_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> b_word_r.used <= ring_units)
  else $error("fol_spill: ring %0d occupancy above the ring size", tok_r.ch);

  a_half_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_half |-> b_unit_r < ring_units)
  else $error("fol_spill: half outside ring %0d", tok_r.ch);

  a_no_verify_while_storing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r == PH_CALC && tok_r.valid && tok_r.verify_pass |-> rs_r.cur_size == '0)
  else $error("fol_spill: verify_pass for channel %0d while a burst is stored", tok_r.ch);

  a_busy_lookup_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_LOAD |-> !req_valid)
  else $error("fol_spill: write request in the cycle of the registered busy lookup");

  a_tokjob_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_final |-> !tokjob_valid_r)
  else $error("fol_spill: lost-final job overwritten");

  // Check that staging words are merged in the cycle after their read, and
  // that the write engine gets the port when it reads
  logic stage_read_r;

  always_ff @(posedge i_clk) begin
    stage_read_r <= stage_en && !stage_we;
  end

  a_stage_merge_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stage_put_r && stage_pos_r != '0 |-> stage_read_r)
  else $error("fol_spill: staging word of channel %0d merged without its read", tok_r.ch);

  a_stage_engine_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   eng_stage_rd |-> stage_en && !stage_we && stage_addr == eng_stage_addr)
  else $error("fol_spill: staging read of the write engine lost the port");
`endif

endmodule
