// Decoder engine schedule and input loader

module fol_siso_ctrl
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Half-iteration control
    // The interleaver coefficients and the iteration limit are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_job_t                               i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_half_start,
    input  logic                                   i_half_outer,
    input  logic      [    ITER_W-1:0]             i_iter,
    output logic                                   o_half_done,
    output logic                                   o_busy,
    output half_cfg_t                              o_cfg,
    // Channel LLR and a priori reads
    output logic                                   o_llr_rd_en,
    output logic      [     SYM_W-1:0]             o_llr_rd_addr,
    input  logic      [     LLR_W-1:0]             i_llr_rd_data,
    output logic                                   o_apri_rd_en,
    output logic      [   CODED_W-1:0]             o_apri_rd_idx,
    input  logic      [     EXT_W-1:0]             i_apri_rd_data,
    // Input buffer write
    output logic                                   o_buf_wr_en,
    output logic                                   o_buf_wr_half,
    output logic      [    STEP_W-1:0]             o_buf_wr_addr,
    output entry_t                                 o_buf_wr_data,
    // Issued steps and window memory reads
    output tag_t      [ NUM_LANES-1:0]             o_tag,
    output logic      [BUF_HALVES-1:0]             o_buf_rd_en,
    output logic      [BUF_HALVES-1:0][STEP_W-1:0] o_buf_rd_addr,
    output logic      [ALPHA_RAMS-1:0]             o_alpha_rd_en,
    output logic      [     ROW_W-1:0]             o_alpha_rd_addr,
    // Completions from the datapath
    input  logic                                   i_fwd_done,
    input  logic                                   i_warm_done,
    input  logic                                   i_bwd_done
);

  // A pilot period D + P reaches 271 symbols
  localparam int SEG_W = 9;

  half_e                                        state_r;
  half_cfg_t                                    cfg_r;
  logic        [     SEG_W-1:0]                 seg_len_r;
  logic        [     SEG_W-1:0]                 data_len_r;
  logic        [ PILOT_MAX-1:0]                 pilot_pat_r;

  // Window counters: started, fully issued and completed
  logic        [ WIN_IDX_W-1:0]                 fwd_next_r;
  logic        [ WIN_IDX_W-1:0]                 warm_next_r;
  logic        [ WIN_IDX_W-1:0]                 bwd_next_r;
  logic        [ WIN_IDX_W-1:0]                 fwd_iss_r;
  logic        [ WIN_IDX_W-1:0]                 warm_iss_r;
  logic        [ WIN_IDX_W-1:0]                 bwd_iss_r;
  logic        [ WIN_IDX_W-1:0]                 fwd_iss_now;
  logic        [ WIN_IDX_W-1:0]                 warm_iss_now;
  logic        [ WIN_IDX_W-1:0]                 bwd_iss_now;
  logic        [ WIN_IDX_W-1:0]                 fwd_done_r;
  logic        [ WIN_IDX_W-1:0]                 warm_done_r;
  logic        [ WIN_IDX_W-1:0]                 bwd_done_r;
  logic        [BANK_IDX_W-1:0]                 fwd_bank_r;
  logic        [BANK_IDX_W-1:0]                 bwd_bank_r;

  // Loader
  logic                                         ld_active_r;
  logic        [ WIN_IDX_W-1:0]                 ld_win_r;
  logic        [    STEP_W-1:0]                 ld_step_r;
  logic                                         ld_beat_r;
  logic        [     SYM_W-1:0]                 ld_sym_r;
  logic        [   CODED_W-1:0]                 ld_idx_r;
  logic        [     SEG_W-1:0]                 ld_seg_r;
  logic                                         ld_free_r;
  logic                                         ld_store_r;
  logic                                         ld_inner_r;
  logic                                         ld_active_nxt;
  logic        [ WIN_IDX_W-1:0]                 ld_win_nxt;
  logic        [    STEP_W-1:0]                 ld_step_nxt;
  logic                                         ld_beat_nxt;
  logic        [     SYM_W-1:0]                 ld_sym_nxt;
  logic        [   CODED_W-1:0]                 ld_idx_nxt;
  logic        [     SEG_W-1:0]                 ld_seg_nxt;
  logic                                         ld_free_nxt;
  logic                                         ld_store_nxt;
  logic                                         ld_issue;
  logic                                         ld_pilot;
  logic                                         lq_store_r;
  logic                                         ld_win_end;
  logic                                         lq_write_r;
  logic                                         lq_hold_r;
  logic                                         lq_pilot_r;
  logic                                         lq_sign_r;
  logic                                         lq_half_r;
  logic        [    STEP_W-1:0]                 lq_row_r;
  logic                                         lq_win_end_r;
  logic signed [     LLR_W-1:0]                 lq_a0_r;
  logic        [ WIN_IDX_W-1:0]                 wr_full_r;
  logic        [      STEP_W:0]                 wr_cnt_r;

  // Lanes
  logic        [ NUM_LANES-1:0]                 lane_busy_r;
  rec_e        [ NUM_LANES-1:0]                 lane_rec_r;
  logic        [ NUM_LANES-1:0][ WIN_IDX_W-1:0] lane_win_r;
  logic        [ NUM_LANES-1:0][    STEP_W-1:0] lane_step_r;
  logic        [ NUM_LANES-1:0][    STEP_W-1:0] lane_end_r;
  logic        [ NUM_LANES-1:0]                 lane_beat_r;
  logic        [ NUM_LANES-1:0]                 lane_first_r;
  logic        [ NUM_LANES-1:0]                 lane_buf_r;
  logic        [ NUM_LANES-1:0][BANK_IDX_W-1:0] lane_bank_r;
  logic        [ NUM_LANES-1:0]                 lane_init_r;
  logic        [ NUM_LANES-1:0]                 lane_chain_r;
  logic        [ NUM_LANES-1:0]                 lane_issue;
  logic        [ NUM_LANES-1:0]                 lane_last;
  logic        [ NUM_LANES-1:0]                 lane_free;
  logic        [ NUM_LANES-1:0]                 lane_start;

  logic                                         merge;
  logic        [ WIN_IDX_W-1:0]                 bwd_win;
  logic                                         bwd_end;
  logic                                         bwd_chain;
  logic                                         bwd_ok;

  logic                                         fwd_idle;

  logic                                         warm_idle;
  logic                                         warm_ok;
  logic                                         fwd_ok;
  rec_e                                         pick;
  logic        [ WIN_IDX_W-1:0]                 pick_win;
  logic        [    STEP_W-1:0]                 pick_end;
  logic                                         pick_init;
  logic                                         pick_chain;
  logic                                         fwd_iss_inc;
  logic                                         warm_iss_inc;
  logic                                         bwd_iss_inc;
  logic        [     CODED_W:0]                 steps;
  logic        [   CODED_W-1:0]                 coded_start;

  // ---------------------------------------------------------------------------
  // Half state and job fields
  // ---------------------------------------------------------------------------

  assign steps = i_half_outer ? (CODED_W + 1)'(i_job.k) + (CODED_W + 1)'(CRC_BITS + TAIL_BITS) :
      (CODED_W + 1)'(i_job.num_syms);
  assign coded_start = {i_job.k + K_W'(CRC_BITS + TAIL_BITS), 1'b0};

  // Run the half and hold its job fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= HALF_IDLE;
      cfg_r       <= '0;
      seg_len_r   <= '0;
      data_len_r  <= '0;
      pilot_pat_r <= '0;
    end else if (i_half_start) begin
      state_r           <= HALF_RUN;
      cfg_r.outer       <= i_half_outer;
      cfg_r.iter0       <= (i_iter == '0);
      cfg_r.k           <= i_job.k;
      cfg_r.last_win    <= WIN_IDX_W'((steps - 1'b1) >> STEP_W);
      cfg_r.last_step   <= STEP_W'(steps - 1'b1);
      cfg_r.gen0        <= i_job.gen0;
      cfg_r.gen1        <= i_job.gen1;
      cfg_r.isi_w       <= i_job.isi_w;
      cfg_r.start_state <= i_job.start_state;
      seg_len_r         <= SEG_W'(i_job.d) + SEG_W'(i_job.p);
      data_len_r        <= SEG_W'(i_job.d);
      pilot_pat_r       <= i_job.pilot_pat;
      cfg_r.coded       <= coded_start;
    end else if (state_r == HALF_RUN && bwd_done_r == cfg_r.last_win + 1'b1) begin
      state_r <= HALF_DONE;
    end else if (state_r == HALF_DONE) begin
      state_r <= HALF_IDLE;
    end
  end

  assign o_cfg = cfg_r;
  assign o_half_done = (state_r == HALF_DONE);
  assign o_busy = (state_r != HALF_IDLE) || i_half_start;

  // ---------------------------------------------------------------------------
  // Input loader
  // ---------------------------------------------------------------------------

  // A buffer half is free once every reader of the window two back is done
  function automatic logic win_free(
      input logic outer, input logic [WIN_IDX_W-1:0] win, input logic [WIN_IDX_W-1:0] fwd_iss,
      input logic [WIN_IDX_W-1:0] warm_iss, input logic [WIN_IDX_W-1:0] bwd_iss);
    if (outer) begin
      return (win < 2) || (bwd_iss + 1'b1 >= win);
    end
    return ((win < 2) || (fwd_iss + 1'b1 >= win)) &&
        ((win < 3) || (warm_iss + WIN_IDX_W'(2) >= win));
  endfunction

  // A data step past N (only an inconsistent header has one) has no store
  // position, so it is neither read nor written
  function automatic logic step_store(input logic pilot, input logic [CODED_W-1:0] idx,
                                      input logic [CODED_W-1:0] coded);
    return !pilot && (idx < coded);
  endfunction

  assign ld_issue = ld_active_r && ld_free_r;
  assign ld_pilot = !cfg_r.outer && (ld_seg_r >= data_len_r);
  assign ld_win_end = (ld_step_r == ((ld_win_r == cfg_r.last_win) ? cfg_r.last_step :
                                     STEP_W'(WIN - 1)));

  // Advance the loader
  always_comb begin
    ld_active_nxt = ld_active_r;
    ld_win_nxt    = ld_win_r;
    ld_step_nxt   = ld_step_r;
    ld_beat_nxt   = ld_beat_r;
    ld_sym_nxt    = ld_sym_r;
    ld_idx_nxt    = ld_idx_r;
    ld_seg_nxt    = ld_seg_r;
    if (ld_issue) begin
      if (cfg_r.outer) begin
        ld_idx_nxt  = ld_idx_r + 1'b1;
        ld_beat_nxt = !ld_beat_r;
      end else begin
        ld_sym_nxt = ld_sym_r + 1'b1;
        if (!ld_pilot) begin
          ld_idx_nxt = ld_idx_r + 1'b1;
        end
        ld_seg_nxt = (ld_seg_r == seg_len_r - 1'b1) ? '0 : ld_seg_r + 1'b1;
      end

      // Advance the step after its last read
      if (!cfg_r.outer || ld_beat_r) begin
        if (ld_win_end) begin
          ld_step_nxt = '0;
          ld_win_nxt  = ld_win_r + 1'b1;
          if (ld_win_r == cfg_r.last_win) begin
            ld_active_nxt = 1'b0;
          end
        end else begin
          ld_step_nxt = ld_step_r + 1'b1;
        end
      end
    end
  end

  // Take the free and store tests one cycle ahead, from the window counts as
  // they will be registered, so the read enables leave the unit one gate
  // behind registers. A half is refilled one cycle after it frees, because
  // the test sees the counts of the last cycle. Window 0 is always free.
  assign ld_free_nxt = win_free(cfg_r.outer, ld_win_nxt, fwd_iss_now, warm_iss_now, bwd_iss_now);
  assign ld_store_nxt = step_store(
      !cfg_r.outer && (ld_seg_nxt >= data_len_r), ld_idx_nxt, cfg_r.coded
  );

  // Register the loader state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_active_r <= 1'b0;
      ld_win_r    <= '0;
      ld_step_r   <= '0;
      ld_beat_r   <= 1'b0;
      ld_sym_r    <= '0;
      ld_idx_r    <= '0;
      ld_seg_r    <= '0;
      ld_free_r   <= 1'b1;
      ld_store_r  <= 1'b0;
      ld_inner_r  <= 1'b1;
    end else if (i_half_start) begin
      ld_active_r <= 1'b1;
      ld_win_r    <= '0;
      ld_step_r   <= '0;
      ld_beat_r   <= 1'b0;
      ld_sym_r    <= '0;
      ld_idx_r    <= '0;
      ld_seg_r    <= '0;
      ld_free_r   <= 1'b1;
      ld_store_r  <= step_store(!i_half_outer && (i_job.d == '0), '0, coded_start);
      ld_inner_r  <= !i_half_outer;
    end else begin
      ld_active_r <= ld_active_nxt;
      ld_win_r    <= ld_win_nxt;
      ld_step_r   <= ld_step_nxt;
      ld_beat_r   <= ld_beat_nxt;
      ld_sym_r    <= ld_sym_nxt;
      ld_idx_r    <= ld_idx_nxt;
      ld_seg_r    <= ld_seg_nxt;
      ld_free_r   <= ld_free_nxt;
      ld_store_r  <= ld_store_nxt;
    end
  end

  // Gate the LLR reads with a copy of the half type, because cfg_r.outer
  // fans out across the unit and its buffer tree would lengthen the path
  assign o_llr_rd_en   = ld_issue && ld_inner_r;
  assign o_llr_rd_addr = ld_sym_r;
  assign o_apri_rd_en  = ld_issue && ld_store_r;
  assign o_apri_rd_idx = ld_idx_r;

  // Assemble the entry when its last read returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lq_write_r   <= 1'b0;
      lq_hold_r    <= 1'b0;
      lq_pilot_r   <= 1'b0;
      lq_store_r   <= 1'b0;
      lq_sign_r    <= 1'b0;
      lq_half_r    <= 1'b0;
      lq_row_r     <= '0;
      lq_win_end_r <= 1'b0;
      lq_a0_r      <= '0;
    end else begin
      lq_write_r   <= ld_issue && (!cfg_r.outer || ld_beat_r);
      lq_hold_r    <= ld_issue && cfg_r.outer && !ld_beat_r;
      lq_pilot_r   <= ld_pilot;
      lq_store_r   <= ld_store_r;
      lq_sign_r    <= pilot_pat_r[4'(ld_seg_r-data_len_r)];
      lq_half_r    <= ld_win_r[0];
      lq_row_r     <= ld_step_r;
      lq_win_end_r <= ld_win_end;
      if (lq_hold_r) begin
        lq_a0_r <= i_apri_rd_data;
      end
    end
  end

  // Form the buffer entry
  always_comb begin
    o_buf_wr_data = '0;
    if (cfg_r.outer) begin
      o_buf_wr_data.llr = lq_a0_r;
      o_buf_wr_data.aux = i_apri_rd_data;
    end else begin
      o_buf_wr_data.pilot = lq_pilot_r;
      o_buf_wr_data.llr   = i_llr_rd_data;
      if (lq_pilot_r) begin
        o_buf_wr_data.aux = LLR_W'(lq_sign_r);
      end else if (!cfg_r.iter0 && lq_store_r) begin
        o_buf_wr_data.aux = i_apri_rd_data;
      end
    end
  end

  assign o_buf_wr_en   = lq_write_r;
  assign o_buf_wr_half = lq_half_r;
  assign o_buf_wr_addr = lq_row_r;

  // Count written entries of the window being filled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_full_r <= '0;
      wr_cnt_r  <= '0;
    end else if (i_half_start) begin
      wr_full_r <= '0;
      wr_cnt_r  <= '0;
    end else if (lq_write_r) begin
      if (lq_win_end_r) begin
        wr_full_r <= wr_full_r + 1'b1;
        wr_cnt_r  <= '0;
      end else begin
        wr_cnt_r <= wr_cnt_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job selection
  // ---------------------------------------------------------------------------

  // The outer half runs its last two windows as one backward pass from the
  // terminated end, because a warm-up over the last window would repeat the
  // last window's own backward recursion step for step
  assign merge = cfg_r.outer && (cfg_r.last_win != '0);
  assign bwd_chain = merge && (bwd_next_r == cfg_r.last_win);

  // Pick the window of the next backward pass
  always_comb begin
    if (merge && (bwd_next_r + 1'b1 == cfg_r.last_win)) begin
      bwd_win = cfg_r.last_win;
    end else if (bwd_chain) begin
      bwd_win = cfg_r.last_win - 1'b1;
    end else begin
      bwd_win = bwd_next_r;
    end
  end

  assign bwd_end = (bwd_win == cfg_r.last_win);

  // Backward passes issue one at a time, so their writes keep the pass
  // order. A backward pass may issue right behind its warm-up or the pass it
  // continues, because both lanes have the same depth and the handover
  // happens at the metric registers.
  assign bwd_ok = (bwd_next_r <= cfg_r.last_win) && (bwd_next_r == bwd_iss_now) &&
      (fwd_done_r > bwd_win) && (bwd_end || bwd_chain || (warm_iss_now > bwd_win));

  // A warm-up waits for its window to be loaded and for the backward pass
  // that takes over the previous warm-up result. It shares a buffer half
  // with the forward pass of the same window, so the two never overlap.
  // Over the last window the warm-up may go before the forward pass.
  assign fwd_idle = (fwd_next_r == fwd_iss_now);
  assign warm_idle = (warm_next_r == warm_iss_now);
  assign warm_ok = (warm_next_r + WIN_IDX_W'(merge) < cfg_r.last_win) && warm_idle &&
      (bwd_next_r >= warm_next_r) &&
      (wr_full_r > warm_next_r + 1'b1) &&
      (cfg_r.outer || (fwd_iss_now > warm_next_r + 1'b1) ||
       (fwd_idle && (fwd_next_r == cfg_r.last_win) && (warm_next_r + 1'b1 == cfg_r.last_win)));

  // The forward pass needs a free bank of the window memory, which holds two
  // outer or three inner windows. When the last inner window is already
  // loaded, its warm-up goes first, because the backward passes that wait
  // for it end the half.
  assign fwd_ok = (fwd_next_r <= cfg_r.last_win) && fwd_idle &&
      (bwd_iss_now + (cfg_r.outer ? WIN_IDX_W'(1) : WIN_IDX_W'(2)) >= fwd_next_r) &&
      (cfg_r.outer || ((warm_idle || (warm_iss_now + 1'b1 != fwd_next_r)) &&
                       ((fwd_next_r != cfg_r.last_win) || (wr_full_r <= fwd_next_r) ||
                        (warm_next_r >= fwd_next_r))));

  // Pick the next pass
  always_comb begin
    pick       = REC_IDLE;
    pick_win   = '0;
    pick_init  = 1'b0;
    pick_chain = 1'b0;
    if (bwd_ok) begin
      pick       = REC_BWD;
      pick_win   = bwd_win;
      pick_init  = bwd_end;
      pick_chain = bwd_chain;
    end else if (warm_ok) begin
      pick      = REC_WARM;
      pick_win  = warm_next_r;
      pick_init = (warm_next_r + 1'b1 == cfg_r.last_win);
    end else if (fwd_ok) begin
      pick     = REC_FWD;
      pick_win = fwd_next_r;
    end
  end

  // Last step of the window that the picked job runs over
  always_comb begin
    if (pick == REC_WARM) begin
      pick_end = (pick_win + 1'b1 == cfg_r.last_win) ? cfg_r.last_step : STEP_W'(WIN - 1);
    end else begin
      pick_end = (pick_win == cfg_r.last_win) ? cfg_r.last_step : STEP_W'(WIN - 1);
    end
  end

  // Only one lane starts per cycle, and the outer half uses lane 0 alone
  always_comb begin
    lane_start = '0;
    if (state_r == HALF_RUN && pick != REC_IDLE) begin
      if (lane_free[0]) begin
        lane_start[0] = 1'b1;
      end else if (lane_free[1] && !cfg_r.outer) begin
        lane_start[1] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic avail;
    logic at_end;

    // A forward pass may run into the window being loaded
    assign avail = (wr_full_r > lane_win_r[l]) ||
        ((wr_full_r == lane_win_r[l]) && (wr_cnt_r > (STEP_W + 1)'(lane_step_r[l])));
    assign lane_issue[l] = lane_busy_r[l] && ((lane_rec_r[l] != REC_FWD) || avail);
    assign at_end = (lane_rec_r[l] == REC_FWD) ? (lane_step_r[l] == lane_end_r[l]) :
        (lane_step_r[l] == '0);
    assign lane_last[l] = at_end && (!cfg_r.outer || lane_beat_r[l]);
    assign lane_free[l] = !lane_busy_r[l] || (lane_issue[l] && lane_last[l]);

    // Step the lane through its pass
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_busy_r[l]  <= 1'b0;
        lane_rec_r[l]   <= REC_IDLE;
        lane_win_r[l]   <= '0;
        lane_step_r[l]  <= '0;
        lane_end_r[l]   <= '0;
        lane_beat_r[l]  <= 1'b0;
        lane_first_r[l] <= 1'b0;
        lane_buf_r[l]   <= 1'b0;
        lane_bank_r[l]  <= '0;
        lane_init_r[l]  <= 1'b0;
        lane_chain_r[l] <= 1'b0;
      end else if (i_half_start) begin
        lane_busy_r[l] <= 1'b0;
        lane_rec_r[l]  <= REC_IDLE;
      end else if (lane_start[l]) begin
        lane_busy_r[l]  <= 1'b1;
        lane_rec_r[l]   <= pick;
        lane_win_r[l]   <= pick_win;
        lane_step_r[l]  <= (pick == REC_FWD) ? '0 : pick_end;
        lane_end_r[l]   <= pick_end;
        lane_beat_r[l]  <= 1'b0;
        lane_first_r[l] <= 1'b1;
        lane_buf_r[l]   <= (pick == REC_WARM) ? !pick_win[0] : pick_win[0];
        lane_bank_r[l]  <= (pick == REC_FWD) ? fwd_bank_r : bwd_bank_r;
        lane_init_r[l]  <= pick_init;
        lane_chain_r[l] <= pick_chain;
      end else if (lane_issue[l]) begin
        if (lane_last[l]) begin
          lane_busy_r[l] <= 1'b0;
          lane_rec_r[l]  <= REC_IDLE;
        end
        if (cfg_r.outer) begin
          lane_beat_r[l] <= !lane_beat_r[l];
        end
        if (!cfg_r.outer || lane_beat_r[l]) begin
          lane_first_r[l] <= 1'b0;
          if (lane_rec_r[l] == REC_FWD) begin
            lane_step_r[l] <= lane_step_r[l] + 1'b1;
          end else begin
            lane_step_r[l] <= lane_step_r[l] - 1'b1;
          end
        end
      end
    end

    // Tag the issued step
    always_comb begin
      o_tag[l]          = '0;
      o_tag[l].valid    = lane_issue[l];
      o_tag[l].rec      = lane_rec_r[l];
      o_tag[l].win      = lane_win_r[l];
      o_tag[l].step     = lane_step_r[l];
      o_tag[l].first    = lane_first_r[l];
      o_tag[l].last     = at_end;
      o_tag[l].beat     = lane_beat_r[l];
      o_tag[l].buf_sel  = lane_buf_r[l];
      o_tag[l].bank     = lane_bank_r[l];
      o_tag[l].end_init = lane_init_r[l];
      o_tag[l].chain    = lane_chain_r[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Window memory reads
  // ---------------------------------------------------------------------------

  // Gather the reads of both lanes
  always_comb begin
    o_buf_rd_en     = '0;
    o_buf_rd_addr   = '0;
    o_alpha_rd_en   = '0;
    o_alpha_rd_addr = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_issue[l]) begin
        if (lane_rec_r[l] != REC_BWD || cfg_r.outer) begin
          o_buf_rd_en[lane_buf_r[l]]   = 1'b1;
          o_buf_rd_addr[lane_buf_r[l]] = lane_step_r[l];
        end
        if (lane_rec_r[l] == REC_BWD) begin
          if (cfg_r.outer) begin
            o_alpha_rd_en   = '1;
            o_alpha_rd_addr = {lane_win_r[l][0], lane_step_r[l]};
          end else begin
            o_alpha_rd_en[lane_bank_r[l]==2'd2] = 1'b1;
            o_alpha_rd_addr = {lane_bank_r[l] == 2'd1, lane_step_r[l]};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------

  // Note the windows whose last step issues
  always_comb begin
    fwd_iss_inc  = 1'b0;
    warm_iss_inc = 1'b0;
    bwd_iss_inc  = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_issue[l] && lane_last[l]) begin
        fwd_iss_inc  = fwd_iss_inc || (lane_rec_r[l] == REC_FWD);
        warm_iss_inc = warm_iss_inc || (lane_rec_r[l] == REC_WARM);
        bwd_iss_inc  = bwd_iss_inc || (lane_rec_r[l] == REC_BWD);
      end
    end
  end

  // Windows whose last step has issued, counting this cycle. A job picked now
  // issues from the next cycle on, so it can follow them without a gap.
  assign fwd_iss_now  = fwd_iss_r + WIN_IDX_W'(fwd_iss_inc);
  assign warm_iss_now = warm_iss_r + WIN_IDX_W'(warm_iss_inc);
  assign bwd_iss_now  = bwd_iss_r + WIN_IDX_W'(bwd_iss_inc);

  // Update the window counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      fwd_next_r  <= '0;
      warm_next_r <= '0;
      bwd_next_r  <= '0;
      fwd_iss_r   <= '0;
      warm_iss_r  <= '0;
      bwd_iss_r   <= '0;
      fwd_done_r  <= '0;
      warm_done_r <= '0;
      bwd_done_r  <= '0;
      fwd_bank_r  <= '0;
      bwd_bank_r  <= '0;
    end else begin
      if (|lane_start) begin
        case (pick)
          REC_FWD: begin
            fwd_next_r <= fwd_next_r + 1'b1;
            fwd_bank_r <= (fwd_bank_r == 2'd2) ? 2'd0 : fwd_bank_r + 1'b1;
          end
          REC_WARM: warm_next_r <= warm_next_r + 1'b1;
          REC_BWD: begin
            bwd_next_r <= bwd_next_r + 1'b1;
            bwd_bank_r <= (bwd_bank_r == 2'd2) ? 2'd0 : bwd_bank_r + 1'b1;
          end
          default:  ;
        endcase
      end
      if (fwd_iss_inc) begin
        fwd_iss_r <= fwd_iss_r + 1'b1;
      end
      if (warm_iss_inc) begin
        warm_iss_r <= warm_iss_r + 1'b1;
      end
      if (bwd_iss_inc) begin
        bwd_iss_r <= bwd_iss_r + 1'b1;
      end
      if (i_fwd_done) begin
        fwd_done_r <= fwd_done_r + 1'b1;
      end
      if (i_warm_done) begin
        warm_done_r <= warm_done_r + 1'b1;
      end
      if (i_bwd_done) begin
        bwd_done_r <= bwd_done_r + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Each buffer half has one reader per cycle
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_issue[0] && lane_issue[1] && !cfg_r.outer &&
     (lane_rec_r[0] != REC_BWD) && (lane_rec_r[1] != REC_BWD)) |->
    (lane_buf_r[0] != lane_buf_r[1]))
  else $error("fol_siso_ctrl: two lanes read one buffer half");

  // A priori reads increase by one within a half
  logic [CODED_W-1:0] apri_next_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      apri_next_r <= '0;
    end else if (o_apri_rd_en) begin
      apri_next_r <= o_apri_rd_idx + 1'b1;
    end
  end

  a_apri_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_apri_rd_en && !i_half_start) |-> (o_apri_rd_idx == apri_next_r))
  else $error("fol_siso_ctrl: a priori read %0d out of order", o_apri_rd_idx);

  // Check the early free and store tests against the tests on this cycle's
  // registers
  logic free_now;
  logic store_now;

  assign free_now  = win_free(cfg_r.outer, ld_win_r, fwd_iss_r, warm_iss_r, bwd_iss_r);
  assign store_now = step_store(ld_pilot, ld_idx_r, cfg_r.coded);

  a_ld_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_free_r == free_now)
  else $error("fol_siso_ctrl: early free test differs at window %0d", ld_win_r);

  a_ld_inner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_inner_r == !cfg_r.outer)
  else $error("fol_siso_ctrl: copy of the half type differs");

  a_ld_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_store_r == store_now)
  else $error("fol_siso_ctrl: early store test differs at index %0d", ld_idx_r);

  // No half starts while one runs
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_half_start |-> (state_r == HALF_IDLE))
  else $error("fol_siso_ctrl: half started while busy");

  // Check that LLR and a priori data are taken in the cycle after their read
  logic llr_read_r;
  logic apri_read_r;

  always_ff @(posedge i_clk) begin
    llr_read_r  <= o_llr_rd_en;
    apri_read_r <= o_apri_rd_en;
  end

  a_llr_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lq_write_r && !cfg_r.outer |-> llr_read_r)
  else $error("fol_siso_ctrl: buffer entry written without its LLR read");

  a_apri_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lq_hold_r || (lq_write_r && (cfg_r.outer || (!cfg_r.iter0 && lq_store_r && !lq_pilot_r))))
    |-> apri_read_r)
  else $error("fol_siso_ctrl: a priori value taken without its read");
`endif

endmodule
