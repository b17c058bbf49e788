// Placement, pending-slot and ring accounting checks bound into fol_spill_ring

module fol_spill_ring_sva
  import fol_pkg::*;
  import fol_spill_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_init,
    input logic        [SLOT_CNT_W-1:0] i_phase,
    input logic                         i_tok_valid,
    input logic        [      CH_W-1:0] i_tok_ch,
    input logic                         i_commit,
    input ring_state_t                  i_commit_word,
    input ring_state_t                  i_ring_rd,
    // Finished bursts and what became of them
    input logic                         i_take_lost,
    input job_entry_t                   i_lost,
    input logic                         i_take_done,
    input wr_trk_t                      i_done,
    input logic                         i_done_err,
    input logic                         i_emit,
    input job_entry_t                   i_job,
    input logic                         i_drop,
    input job_entry_t                   i_placing,
    // Returns and rewinds on their way to the ring state
    input logic                         i_take_free,
    input ring_free_t                   i_free,
    input logic                         i_free_held,
    input ring_free_t                   i_free_r,
    input logic                         i_op_sub,
    input logic        [      CH_W-1:0] i_op_ch,
    input logic                         i_drop_held
);

  typedef logic [CH_W+SEQ_W-1:0] key_t;

  job_entry_t                   live      [ key_t];
  logic        [RING_OFF_W-1:0] used_r    [NUM_CH];
  ring_state_t                  read_r;
  job_entry_t                   taken;
  key_t                         taken_key;
  key_t                         emit_key;
  key_t                         drop_key;
  logic                         quiet;

  always_comb begin
    if (i_take_lost) begin
      taken = i_lost;
    end else begin
      taken         = '0;
      taken.ch      = i_done.ch;
      taken.seq     = i_done.seq;
      taken.hdr_off = i_done.hdr_off;
      taken.size    = i_done.size;
      taken.err     = i_done_err;
    end
  end

  assign taken_key = {taken.ch, taken.seq};
  assign emit_key  = {i_job.ch, i_job.seq};
  assign drop_key  = {i_placing.ch, i_placing.seq};

  // Follow every finished burst to its queue entry or its drop
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      live.delete();
    end else begin
      if (i_emit) begin
        a_sent_once :
        assert (live.exists(
            emit_key
        ) && live[emit_key].hdr_off == i_job.hdr_off && live[emit_key].size == i_job.size &&
            live[emit_key].err == i_job.err)
        else
          $error(
              "fol_spill_ring: entry of channel %0d, burst %0d sent twice or changed",
              i_job.ch,
              i_job.seq
          );
        live.delete(emit_key);
      end
      if (i_drop) begin
        a_drop_once :
        assert (live.exists(drop_key))
        else
          $error(
              "fol_spill_ring: burst %0d of channel %0d dropped after it was sent",
              i_placing.seq,
              i_placing.ch
          );
        live.delete(drop_key);
      end
      // Write the new entry at once, because a nonblocking write to an
      // associative array does not build. It is read only in later cycles.
      if (i_take_lost || i_take_done) begin
        /* verilator lint_off BLKSEQ */
        live[taken_key] = taken;
        /* verilator lint_on BLKSEQ */
      end
    end
  end

  // Keep each channel's occupancy as the token updates less returns and drops
  always_ff @(posedge i_clk) begin
    if (i_tok_valid && i_phase == PH_READ + 1'b1) begin
      read_r <= i_ring_rd;
    end
  end

  function automatic logic [RING_OFF_W-1:0] used_nxt(input logic [CH_W-1:0] ch);
    return used_r[ch] + ((i_commit && i_tok_ch == ch) ? i_commit_word.used - read_r.used : '0) -
        ((i_take_free && i_free.ch == ch) ? RING_OFF_W'(i_free.size) : '0) -
        ((i_drop && i_placing.ch == ch) ? RING_OFF_W'(i_placing.size) : '0);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        used_r[c] <= '0;
      end
    end else begin
      if (i_commit) begin
        used_r[i_tok_ch] <= used_nxt(i_tok_ch);
      end
      if (i_take_free) begin
        used_r[i_free.ch] <= used_nxt(i_free.ch);
      end
      if (i_drop) begin
        used_r[i_placing.ch] <= used_nxt(i_placing.ch);
      end
    end
  end

  assign quiet = !(i_free_held && i_free_r.ch == i_tok_ch) && !(i_op_sub && i_op_ch == i_tok_ch) &&
      !(i_drop_held && i_placing.ch == i_tok_ch);

  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_init && i_tok_valid && i_phase == PH_READ + 1'b1 && quiet |->
                   i_ring_rd.used == used_r[i_tok_ch])
  else
    $error(
        "fol_spill_ring: ring %0d holds %0d units, expected %0d",
        i_tok_ch,
        i_ring_rd.used,
        used_r[i_tok_ch]
    );

  // The token writes the pending slot back as it read it
  a_commit_keeps_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit |-> i_commit_word.pend_off == read_r.pend_off &&
                   i_commit_word.pend_size == read_r.pend_size &&
                   i_commit_word.pend_seq == read_r.pend_seq &&
                   i_commit_word.pend_err == read_r.pend_err)
  else $error("fol_spill_ring: token of channel %0d changed its pending slot", i_tok_ch);

endmodule

bind fol_spill_ring fol_spill_ring_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_init       (init_r),
    .i_phase      (i_phase),
    .i_tok_valid  (i_tok_valid),
    .i_tok_ch     (i_tok_ch),
    .i_commit     (i_commit),
    .i_commit_word(i_commit_word),
    .i_ring_rd    (ring_rd),
    .i_take_lost  (i_lost_valid && job_state_r == JOB_IDLE),
    .i_lost       (i_lost),
    .i_take_done  (i_done_valid && o_done_ready),
    .i_done       (i_done),
    .i_done_err   (i_done_err),
    .i_emit       (o_job_valid && i_job_ready),
    .i_job        (o_job),
    .i_drop       (o_evt_pend_drop),
    .i_placing    (job_r),
    .i_take_free  (i_free_valid && o_free_ready),
    .i_free       (i_free),
    .i_free_held  (free_valid_r),
    .i_free_r     (free_r),
    .i_op_sub     (op_step_r != '0 && (op_kind_r == OP_FREE || op_kind_r == OP_REWIND)),
    .i_op_ch      (op_ch_r),
    .i_drop_held  (job_state_r == JOB_OP && !job_pend_r)
);
