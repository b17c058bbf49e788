// Placements, pending slots and ring accounting of the spill

module spill_once_fv
  import fol_pkg::*;
  import fol_spill_pkg::*;
#(
    parameter int CHANNELS   = 2,
    parameter int RING_UNITS = 0
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic        [RING_OFF_W-1:0] i_ring_units,
    // Next slot's token
    input logic                         i_slot,
    input logic                         i_tok_valid,
    input logic                         i_tok_reset,
    input logic        [      CH_W-1:0] i_tok_ch,
    input ring_state_t                  i_tok_word,
    // Finished bursts
    input logic                         i_done_valid,
    input wr_trk_t                      i_done,
    input logic                         i_done_err,
    input logic                         i_lost_new,
    input job_entry_t                   i_lost,
    // Queue and returns
    input logic                         i_job_ready,
    input logic                         i_free_valid,
    input ring_free_t                   i_free,
    // Picked burst and channel
    input logic        [     SEQ_W-1:0] i_pick,
    input logic        [      CH_W-1:0] i_pick_ch
);

  logic                         started_r = 1'b0;
  logic        [SLOT_CNT_W-1:0] phase_r;
  logic                         tok_valid_r;
  logic                         tok_reset_r;
  logic        [      CH_W-1:0] tok_ch_r;
  ring_state_t                  tok_read_r;
  ring_state_t                  commit_word;
  logic                         commit;
  logic                         abort_valid;
  logic                         lost_valid_r;
  job_entry_t                   lost_r;
  logic        [     SEQ_W-1:0] pick_r;
  logic        [      CH_W-1:0] pick_ch_r;
  logic        [RING_OFF_W-1:0] ring_units_r;

  // Outputs of the unit
  ring_state_t                  ring_rd;
  logic                         busy;
  logic                         occupied;
  logic                         done_ready;
  logic                         place_idle;
  logic                         job_valid;
  job_entry_t                   job;
  logic                         free_ready;
  logic                         evt_pend_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         evt_spill_err;
  logic                         evt_job_created;
  /* verilator lint_on UNUSEDSIGNAL */

  fol_spill_ring #(
      .CHANNELS(CHANNELS)
  ) u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ring_units     (i_ring_units),
      .i_phase          (phase_r),
      .i_tok_valid      (tok_valid_r),
      .i_tok_ch         (tok_ch_r),
      .i_commit         (commit),
      .i_commit_word    (commit_word),
      .o_ring_rd        (ring_rd),
      .o_busy           (busy),
      .o_occupied       (occupied),
      .i_abort_valid    (abort_valid),
      .i_abort_ch       (tok_ch_r),
      .i_done_valid     (i_done_valid),
      .o_done_ready     (done_ready),
      .i_done           (i_done),
      .i_done_err       (i_done_err),
      .i_lost_valid     (lost_valid_r),
      .i_lost           (lost_r),
      .o_place_idle     (place_idle),
      .o_job_valid      (job_valid),
      .i_job_ready      (i_job_ready),
      .o_job            (job),
      .i_free_valid     (i_free_valid),
      .o_free_ready     (free_ready),
      .i_free           (i_free),
      .o_evt_pend_drop  (evt_pend_drop),
      .o_evt_spill_err  (evt_spill_err),
      .o_evt_job_created(evt_job_created)
  );

  // Reset in the first cycle only, and keep the picks constant
  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    pick_r       <= i_pick;
    pick_ch_r    <= i_pick_ch;
    ring_units_r <= i_ring_units;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    assume (i_pick_ch < CH_W'(CHANNELS));
    if (started_r) begin
      assume (i_pick == pick_r && i_pick_ch == pick_ch_r);
    end
  end

`ifndef FOL_NO_POS
  // Keep the ring size constant, or at the task's value, and every position and
  // burst inside it, as fol_spill does
  always_comb begin
    assume (i_ring_units != '0);
    if (RING_UNITS != 0) begin
      assume (i_ring_units == RING_OFF_W'(RING_UNITS));
    end
    if (started_r) begin
      assume (i_ring_units == ring_units_r);
    end
    assume (i_tok_word.wr_pos < i_ring_units);
    assume (!i_done_valid || RING_OFF_W'(i_done.size) <= i_ring_units);
    assume (!i_lost_new || RING_OFF_W'(i_lost.size) <= i_ring_units);
  end
`endif

  // Run the slot phase as fol_spill does, a new slot only after the last phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PHASE_LAST;
      tok_valid_r <= 1'b0;
      tok_reset_r <= 1'b0;
      tok_ch_r    <= '0;
    end else if (i_slot) begin
      phase_r     <= '0;
      tok_valid_r <= i_tok_valid;
      tok_reset_r <= i_tok_reset;
      tok_ch_r    <= i_tok_ch;
    end else if (phase_r != PHASE_LAST) begin
      phase_r <= phase_r + 1'b1;
    end
  end

  always_comb begin
    assume (!i_slot || (phase_r == PHASE_LAST && u_ring.init_r));
    assume (i_tok_ch < CH_W'(CHANNELS));
  end

  // Commit the word read at PH_READ with a free position, size and occupancy.
  // The pending fields go back as read, an abort only marks them, as in fol_spill.
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_READ + 1'b1) begin
      tok_read_r <= ring_rd;
    end
  end

  assign commit = tok_valid_r && phase_r == PH_COMMIT;
  assign abort_valid = commit && tok_reset_r;

  always_comb begin
    commit_word              = i_tok_word;
    commit_word.pend_off     = tok_read_r.pend_off;
    commit_word.pend_size    = tok_read_r.pend_size;
    commit_word.pend_seq     = tok_read_r.pend_seq;
    commit_word.pend_err     = tok_read_r.pend_err;
    commit_word.pend_aborted = tok_read_r.pend_aborted || (tok_reset_r && i_tok_word.pend_aborted);
  end

  // Hold a finished burst until it is taken, as fol_spill_wr and fol_spill do
  wr_trk_t done_r;
  logic    done_err_r;
  logic    done_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_wait_r <= 1'b0;
    end else begin
      done_wait_r <= i_done_valid && !done_ready;
    end
    done_r     <= i_done;
    done_err_r <= i_done_err;
  end

  always_comb begin
    assume (!i_done_valid || (i_done.is_hdr && i_done.ch < CH_W'(CHANNELS)));
    if (done_wait_r) begin
      assume (i_done_valid && i_done == done_r && i_done_err == done_err_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_valid_r <= 1'b0;
      lost_r       <= '0;
    end else if (!lost_valid_r && i_lost_new) begin
      lost_valid_r <= 1'b1;
      lost_r       <= i_lost;
    end else if (lost_valid_r && place_idle) begin
      lost_valid_r <= 1'b0;
    end
  end

  always_comb assume (!i_lost_new || i_lost.ch < CH_W'(CHANNELS));

  // Hold a ring return until it is taken, as fol_jobq does
  logic       free_wait_r;
  ring_free_t free_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_wait_r <= 1'b0;
    end else begin
      free_wait_r <= i_free_valid && !free_ready;
    end
    free_hold_r <= i_free;
  end

  always_comb begin
    assume (!i_free_valid || i_free.ch < CH_W'(CHANNELS));
    if (free_wait_r) begin
      assume (i_free_valid && i_free == free_hold_r);
    end
  end

  // Number the finished bursts in the order the unit takes them
  logic                   take_done;
  logic                   take_lost;
  logic                   take;
  job_entry_t             taken;
  logic                   emit;
  logic       [SEQ_W-1:0] fin_cnt_r;

  assign take_lost = lost_valid_r && place_idle;
  assign take_done = i_done_valid && done_ready;
  assign take = take_lost || take_done;
  assign emit = job_valid && i_job_ready;

  always_comb begin
    if (take_lost) begin
      taken = lost_r;
    end else begin
      taken         = '0;
      taken.ch      = i_done.ch;
      taken.seq     = i_done.seq;
      taken.hdr_off = i_done.hdr_off;
      taken.size    = i_done.size;
      taken.err     = i_done_err;
    end
  end

  always_comb assume (!take || taken.seq == fin_cnt_r);

  // Follow the picked burst: seen, sent to the queue, dropped
  logic       pick_seen_r;
  logic       pick_sent_r;
  logic       pick_drop_r;
  job_entry_t pick_job_r;
  logic       pick_drop;
  logic       pick_live;

  assign pick_drop = evt_pend_drop && u_ring.job_r.seq == i_pick;
  assign pick_live = pick_seen_r && !pick_sent_r && !pick_drop_r;

  // Numbers wrap after 65,536 bursts. Keep them from wrapping onto a burst that
  // is still held, which would need as many drops on other channels meanwhile.
  always_comb assume (!take || fin_cnt_r != i_pick || !pick_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_cnt_r   <= '0;
      pick_seen_r <= 1'b0;
      pick_sent_r <= 1'b0;
      pick_drop_r <= 1'b0;
      pick_job_r  <= '0;
    end else begin
      if (take) begin
        fin_cnt_r <= fin_cnt_r + 1'b1;
      end
      if (take && fin_cnt_r == i_pick) begin
        pick_seen_r <= 1'b1;
        pick_sent_r <= 1'b0;
        pick_drop_r <= 1'b0;
        pick_job_r  <= taken;
      end else begin
        if (emit && job.seq == i_pick) begin
          pick_sent_r <= 1'b1;
        end
        if (pick_drop) begin
          pick_drop_r <= 1'b1;
        end
      end
    end
  end

  // Check that a queue entry of the picked burst is sent once, unchanged, and
  // never after it was dropped
  a_sent_once :
  assert property (@(posedge i_clk) !i_rst_n || !emit || job.seq != i_pick ||
                   (pick_seen_r && !pick_sent_r && !pick_drop_r &&
                    job.ch == pick_job_r.ch && job.hdr_off == pick_job_r.hdr_off &&
                    job.size == pick_job_r.size && job.err == pick_job_r.err));

  // Check that the picked burst is dropped at most once, and never after it was sent
  a_drop_once :
  assert property (@(posedge i_clk) !i_rst_n || !pick_drop ||
                   (pick_seen_r && !pick_sent_r && !pick_drop_r));

  // Check that a burst neither sent nor dropped is held in the placement stage
  // or in its channel's pending slot
  ring_state_t pick_word;
  logic        pick_placing;
  logic        pick_pending;

  assign pick_word = u_ring.u_ring_ram.g_flops.mem[pick_job_r.ch[$clog2(CHANNELS)-1:0]];
  assign pick_placing = u_ring.job_state_r != JOB_IDLE && u_ring.job_r.seq == i_pick &&
      u_ring.job_r.ch == pick_job_r.ch && u_ring.job_r.hdr_off == pick_job_r.hdr_off &&
      u_ring.job_r.size == pick_job_r.size && u_ring.job_r.err == pick_job_r.err;
  assign pick_pending = u_ring.occupied_r[pick_job_r.ch] && pick_word.pend_seq == i_pick &&
      pick_word.pend_off == pick_job_r.hdr_off && pick_word.pend_size == pick_job_r.size &&
      pick_word.pend_err == pick_job_r.err;

  a_held :
  assert property (@(posedge i_clk) !i_rst_n || !pick_seen_r || pick_sent_r || pick_drop_r ||
                   pick_placing || pick_pending);

  // Keep the occupancy of the picked channel as the sum of the token updates,
  // less every return and every dropped burst
  logic        [RING_OFF_W-1:0] used_r;
  logic        [RING_OFF_W-1:0] commit_add;
  logic        [RING_OFF_W-1:0] free_sub;
  logic        [RING_OFF_W-1:0] drop_sub;
  logic                         chan_free;
  logic                         chan_busy;
  ring_state_t                  chan_word;

  assign chan_free = i_free_valid && free_ready && i_free.ch == i_pick_ch;
  assign commit_add = (commit && tok_ch_r == i_pick_ch) ? commit_word.used - tok_read_r.used : '0;
  assign free_sub = chan_free ? RING_OFF_W'(i_free.size) : '0;
  assign drop_sub   = (evt_pend_drop && u_ring.job_r.ch == i_pick_ch) ?
      RING_OFF_W'(u_ring.job_r.size) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + commit_add - free_sub - drop_sub;
    end
  end

  // A return waits in a register and a drop in the placement stage before
  // the unit writes them, so compare only when none is on its way
  assign chan_word = u_ring.u_ring_ram.g_flops.mem[i_pick_ch[$clog2(CHANNELS)-1:0]];
  assign chan_busy = (u_ring.free_valid_r && u_ring.free_r.ch == i_pick_ch) ||
      (u_ring.op_step_r != OP_STEP_IDLE && u_ring.op_ch_r == i_pick_ch &&
       (u_ring.op_kind_r == OP_FREE || u_ring.op_kind_r == OP_REWIND)) ||
      ((u_ring.job_state_r == JOB_OP || u_ring.job_state_r == JOB_WAIT) &&
       !u_ring.job_pend_r && u_ring.job_r.ch == i_pick_ch);

  a_ring_count :
  assert property (@(posedge i_clk) !i_rst_n || !u_ring.init_r || chan_busy ||
                   chan_word.used == used_r);

`ifndef FOL_NO_POS
  // Keep the write position of the picked channel as the token advances,
  // less every dropped burst, modulo the ring size
  function automatic logic [RING_OFF_W-1:0] ring_add(input logic [RING_OFF_W-1:0] base,
                                                     input logic [RING_OFF_W-1:0] step);
    logic [RING_OFF_W:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    return (sum >= {1'b0, i_ring_units}) ? RING_OFF_W'(sum - {1'b0, i_ring_units}) :
        RING_OFF_W'(sum);
  endfunction

  function automatic logic [RING_OFF_W-1:0] ring_sub(input logic [RING_OFF_W-1:0] base,
                                                     input logic [RING_OFF_W-1:0] step);
    return (base >= step) ? base - step : base + (i_ring_units - step);
  endfunction

  logic [RING_OFF_W-1:0] pos_r;
  logic [RING_OFF_W-1:0] pos_moved;

  assign pos_moved = (commit && tok_ch_r == i_pick_ch) ?
      ring_add(pos_r, ring_sub(commit_word.wr_pos, tok_read_r.wr_pos)) : pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (evt_pend_drop && u_ring.job_r.ch == i_pick_ch) begin
      pos_r <= ring_sub(pos_moved, RING_OFF_W'(u_ring.job_r.size));
    end else begin
      pos_r <= pos_moved;
    end
  end

  a_ring_pos :
  assert property (@(posedge i_clk) !i_rst_n || !u_ring.init_r || chan_busy ||
                   chan_word.wr_pos == pos_r);
`endif

`ifndef FOL_BMC
  // Induction lemmas
  logic                         job_drop_wait;
  logic                         job_pend_wait;
  logic        [RING_OFF_W-1:0] owed;
  logic        [      CH_W-1:0] op_ch;
  logic        [      CH_W-1:0] adm_ch;
  ring_state_t                  op_word;
  ring_state_t                  tok_word;

  assign job_drop_wait = (u_ring.job_state_r == JOB_OP || u_ring.job_state_r == JOB_WAIT) &&
      !u_ring.job_pend_r;
  assign job_pend_wait = (u_ring.job_state_r == JOB_OP || u_ring.job_state_r == JOB_WAIT) &&
      u_ring.job_pend_r;
  assign op_ch = u_ring.op_ch_r;
  assign op_word = u_ring.u_ring_ram.g_flops.mem[op_ch[$clog2(CHANNELS)-1:0]];
  assign tok_word = u_ring.u_ring_ram.g_flops.mem[tok_ch_r[$clog2(CHANNELS)-1:0]];
  assign adm_ch = u_ring.adm_r.ch;
  assign owed =
      ((u_ring.free_valid_r && u_ring.free_r.ch == i_pick_ch) ? RING_OFF_W'(u_ring.free_r.size) : '0) +
      ((u_ring.op_step_r != OP_STEP_IDLE && op_ch == i_pick_ch &&
        (u_ring.op_kind_r == OP_FREE || u_ring.op_kind_r == OP_REWIND)) ?
       RING_OFF_W'(u_ring.op_size_r) : '0) +
      ((u_ring.job_state_r == JOB_OP && !u_ring.job_pend_r && u_ring.job_r.ch == i_pick_ch) ?
       RING_OFF_W'(u_ring.job_r.size) : '0);

  l_phase :
  assert property (@(posedge i_clk) !i_rst_n || (phase_r <= PHASE_LAST &&
                   tok_ch_r < CH_W'(CHANNELS) && u_ring.op_step_r <= OP_STEP_WRITE));

  l_channels :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((u_ring.job_state_r == JOB_IDLE || u_ring.job_r.ch < CH_W'(CHANNELS)) &&
                    (!u_ring.free_valid_r || u_ring.free_r.ch < CH_W'(CHANNELS)) &&
                    op_ch < CH_W'(CHANNELS) && adm_ch < CH_W'(CHANNELS) &&
                    (!lost_valid_r || lost_r.ch < CH_W'(CHANNELS)) &&
                    pick_job_r.ch < CH_W'(CHANNELS)));

  l_before_init :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.init_r ||
                   (u_ring.sweep_r < (CH_W + 1)'(CHANNELS) && u_ring.op_step_r == OP_STEP_IDLE &&
                    !u_ring.free_valid_r && !tok_valid_r && u_ring.adm_state_r == ADM_IDLE &&
                    (u_ring.occupied_r == '0 || (u_ring.job_state_r == JOB_OP &&
                     u_ring.job_pend_r && u_ring.occupied_r == CHANNELS'(1) << u_ring.job_r.ch))));

  l_job_op :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((u_ring.job_state_r == JOB_WAIT) == (u_ring.op_step_r != OP_STEP_IDLE &&
                    (u_ring.op_kind_r == OP_PEND || u_ring.op_kind_r == OP_REWIND))));

  l_job_op_match :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.job_state_r != JOB_WAIT ||
                   (op_ch == u_ring.job_r.ch && u_ring.op_size_r == u_ring.job_r.size &&
                    u_ring.job_pend_r == (u_ring.op_kind_r == OP_PEND)));

  l_adm_op :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ring.op_step_r == OP_STEP_IDLE || u_ring.op_kind_r != OP_ADMIT ||
                    (op_ch == adm_ch && u_ring.adm_state_r ==
                     (u_ring.op_step_r == OP_STEP_TAKE ? ADM_WAIT : ADM_OFFER))));

  l_adm_wait :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.adm_state_r != ADM_WAIT ||
                   (u_ring.op_step_r == OP_STEP_TAKE && u_ring.op_kind_r == OP_ADMIT));

  l_adm_slot :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.adm_state_r == ADM_IDLE ||
                   (u_ring.occupied_r[adm_ch] && !(job_pend_wait && u_ring.job_r.ch == adm_ch)));

  l_pend_slot :
  assert property (@(posedge i_clk) !i_rst_n || !job_pend_wait ||
                   u_ring.occupied_r[u_ring.job_r.ch]);

  l_op_phase :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.op_step_r == OP_STEP_IDLE ||
                   phase_r == PHASE_LAST || phase_r <= PH_OP_LAST + 5'(u_ring.op_step_r));

  l_op_read :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ring.op_step_r != OP_STEP_TAKE ||
                    u_ring.u_ring_ram.g_flops.rdata_r == op_word) &&
                   (u_ring.op_step_r != OP_STEP_WRITE ||
                    u_ring.op_rd_r == op_word));

  l_tok_read :
  assert property (@(posedge i_clk) !i_rst_n || !tok_valid_r ||
                   (phase_r != PH_READ + 1'b1 ||
                    u_ring.u_ring_ram.g_flops.rdata_r == tok_word) &&
                   (phase_r <= PH_READ + 1'b1 || phase_r > PH_COMMIT ||
                    tok_read_r == tok_word));

  l_count :
  assert property (@(posedge i_clk) !i_rst_n || !u_ring.init_r || chan_word.used == used_r + owed);

`ifndef FOL_NO_POS
  // A rewind on its way to the word is already taken off the model position
  logic [RING_OFF_W-1:0] owed_pos;

  assign owed_pos =
      ((u_ring.op_step_r != OP_STEP_IDLE && op_ch == i_pick_ch && u_ring.op_kind_r == OP_REWIND) ?
       RING_OFF_W'(u_ring.op_size_r) : '0) +
      ((u_ring.job_state_r == JOB_OP && !u_ring.job_pend_r && u_ring.job_r.ch == i_pick_ch) ?
       RING_OFF_W'(u_ring.job_r.size) : '0);

  l_pos_range :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (pos_r < i_ring_units && owed_pos <= i_ring_units &&
                    (u_ring.job_state_r == JOB_IDLE || RING_OFF_W'(u_ring.job_r.size) <= i_ring_units) &&
                    (u_ring.op_step_r == OP_STEP_IDLE || u_ring.op_kind_r != OP_REWIND ||
                     RING_OFF_W'(u_ring.op_size_r) <= i_ring_units) &&
                    (!lost_valid_r || RING_OFF_W'(lost_r.size) <= i_ring_units) &&
                    (!u_ring.init_r || chan_word.wr_pos < i_ring_units)));

  l_pos :
  assert property (@(posedge i_clk) !i_rst_n || !u_ring.init_r ||
                   chan_word.wr_pos == ring_add(pos_r, owed_pos));
`endif

  // Every place that holds the picked number holds the picked burst
  l_pick_seq :
  assert property (@(posedge i_clk) !i_rst_n || !pick_seen_r || pick_job_r.seq == i_pick);

  l_pick_job :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.job_state_r == JOB_IDLE ||
                   u_ring.job_r.seq != i_pick ||
                   (pick_seen_r && !pick_sent_r && pick_drop_r == job_drop_wait && pick_placing));

  l_pick_place :
  assert property (@(posedge i_clk) !i_rst_n || !pick_live || !job_pend_wait ||
                   u_ring.job_r.ch != pick_job_r.ch || pick_placing);

  l_pick_adm :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.adm_state_r != ADM_OFFER ||
                   u_ring.adm_r.seq != i_pick ||
                   (pick_live && adm_ch == pick_job_r.ch &&
                    u_ring.adm_r.hdr_off == pick_job_r.hdr_off &&
                    u_ring.adm_r.size == pick_job_r.size && u_ring.adm_r.err == pick_job_r.err));

  ring_state_t adm_word;
  assign adm_word = u_ring.u_ring_ram.g_flops.mem[adm_ch[$clog2(CHANNELS)-1:0]];

  l_adm_word :
  assert property (@(posedge i_clk) !i_rst_n || u_ring.adm_state_r != ADM_OFFER ||
                   (u_ring.adm_r.seq == adm_word.pend_seq && u_ring.adm_r.hdr_off == adm_word.pend_off &&
                    u_ring.adm_r.size == adm_word.pend_size && u_ring.adm_r.err == adm_word.pend_err));

  for (genvar c = 0; c < CHANNELS; c++) begin : g_slot
    ring_state_t word;
    logic        resting;
    assign word = u_ring.u_ring_ram.g_flops.mem[c];
    assign resting = u_ring.occupied_r[c] && !(job_pend_wait && u_ring.job_r.ch == CH_W'(c));

    l_pick_slot :
    assert property (@(posedge i_clk) !i_rst_n || !u_ring.init_r || !resting ||
                     word.pend_seq != i_pick ||
                     (pick_live && pick_job_r.ch == CH_W'(c) && pick_pending &&
                      !(u_ring.job_state_r != JOB_IDLE && u_ring.job_r.seq == i_pick)));
  end
`endif

`ifdef FOL_COVER
  // Reach an admitted pending slot, a token write-back over a waiting slot, a
  // drop and a return on the picked channel
  c_admitted :
  cover property (@(posedge i_clk) i_rst_n && emit && job.seq == i_pick &&
                  u_ring.adm_state_r == 2'd3);

  c_commit_pending :
  cover property (@(posedge i_clk) i_rst_n && commit && tok_ch_r == pick_job_r.ch && pick_live &&
                  pick_pending && !pick_placing);

  c_dropped :
  cover property (@(posedge i_clk) i_rst_n && pick_drop && pick_job_r.ch == i_pick_ch);

  logic returned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= 1'b0;
    end else if (chan_free) begin
      returned_r <= 1'b1;
    end
  end

  c_returned :
  cover property (@(posedge i_clk) i_rst_n && returned_r && !chan_busy && used_r != '0);
`endif

endmodule
