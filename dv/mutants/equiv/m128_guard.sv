// Lane 1 forward gate of the engine schedule

module siso_lane_guard
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_half_start,
    input logic                                i_half_outer,
    input logic      [    SYM_W-1:0]           i_num_syms,
    input logic                                i_fwd_done,
    input logic                                i_warm_done,
    input logic                                i_bwd_done,
    input half_e                               state_r,
    input half_cfg_t                           cfg_r,
    input logic                                ld_active_r,
    input logic      [WIN_IDX_W-1:0]           ld_win_r,
    input logic      [   STEP_W-1:0]           ld_step_r,
    input logic                                ld_beat_r,
    input logic                                ld_free_r,
    input logic                                lq_write_r,
    input logic                                lq_hold_r,
    input logic      [   STEP_W-1:0]           lq_row_r,
    input logic                                lq_win_end_r,
    input logic      [WIN_IDX_W-1:0]           wr_full_r,
    input logic      [     STEP_W:0]           wr_cnt_r,
    input logic      [NUM_LANES-1:0]           lane_busy_r,
    input rec_e      [NUM_LANES-1:0]           lane_rec_r,
    input logic      [NUM_LANES-1:0][WIN_IDX_W-1:0] lane_win_r,
    input logic      [NUM_LANES-1:0][STEP_W-1:0] lane_step_r,
    input logic      [NUM_LANES-1:0][STEP_W-1:0] lane_end_r,
    input logic      [NUM_LANES-1:0]           lane_beat_r,
    input logic      [NUM_LANES-1:0]           lane_start,
    input logic      [NUM_LANES-1:0]           lane_issue,
    input rec_e                                pick,
    input logic      [WIN_IDX_W-1:0]           fwd_next_r,
    input logic      [WIN_IDX_W-1:0]           warm_next_r,
    input logic      [WIN_IDX_W-1:0]           bwd_next_r,
    input logic      [WIN_IDX_W-1:0]           fwd_iss_r,
    input logic      [WIN_IDX_W-1:0]           warm_iss_r,
    input logic      [WIN_IDX_W-1:0]           bwd_iss_r,
    input logic      [WIN_IDX_W-1:0]           fwd_done_r,
    input logic      [WIN_IDX_W-1:0]           warm_done_r,
    input logic      [WIN_IDX_W-1:0]           bwd_done_r,
    input tag_t      [NUM_LANES-1:0]           s1_tag_r,
    input tag_t      [NUM_LANES-1:0]           s2_tag_r,
    input logic                                in3_valid_r,
    input logic                                in3_last_r,
    input logic                                in4_valid_r,
    input logic                                in4_last_r,
    input logic                                ou3_valid_r,
    input logic                                ou3_last_r,
    input logic                                ou3_beat_r,
    input logic                                ou4_valid_r,
    input logic                                ou4_last_r,
    input logic                                ou4_beat_r,
    input logic                                ou5_valid_r,
    input logic                                ou5_last_r,
    input logic                                ou6_valid_r,
    input logic                                ou6_last_r,
    input logic                                pend_valid_r,
    input logic                                pend_last_r
);

  localparam int W = WIN_IDX_W + 1;
  localparam int STAGES = 7;

  logic                   armed = 1'b0;
  logic                   started_r;
  logic                   lane0_started_r;
  logic                   outer;
  logic [          W-1:0] last;
  logic [          W-1:0] count;
  logic                   stuck_avail;
  logic                   lane1_fwd;
  logic [          W-1:0] lane1_win;
  logic                   free_now;
  logic [            3:0] fwd_flight;
  logic [            3:0] warm_flight;
  logic [            3:0] bwd_flight;
  logic [     STAGES-1:0] stage_busy;
  logic [     STAGES-1:0] stage_final;
  logic [1:0][       3:0] beat_busy;

  function automatic logic [STEP_W-1:0] end_of(input logic [W-1:0] win);
    return (win == last) ? cfg_r.last_step : STEP_W'(WIN - 1);
  endfunction

  // Step position of a window and step, for ordering
  function automatic logic [12:0] pos(input logic [W-1:0] win, input logic [STEP_W:0] step);
    return {win[7:0], 5'b0} + 13'(step);
  endfunction

  function automatic logic ends(input tag_t tag, input rec_e rec);
    return tag.valid && tag.last && (tag.rec == rec) && (!outer || tag.beat);
  endfunction

  // Start from reset
  always_ff @(posedge i_clk) begin
    armed <= 1'b1;
  end

  always_comb begin
    if (!armed) begin
      assume (!i_rst_n);
    end
  end

  // Start a half only while the engine is idle, with 1 to 2,352 symbols
  always_comb begin
    if (i_half_start) begin
      assume (state_r == HALF_IDLE);
      if (!i_half_outer) begin
        assume (i_num_syms != '0 && i_num_syms <= SYM_W'(MAX_SYMS));
      end
    end
  end

  // Track the half and the first start of lane 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r       <= 1'b0;
      lane0_started_r <= 1'b0;
    end else if (i_half_start) begin
      started_r       <= 1'b1;
      lane0_started_r <= 1'b0;
    end else if (lane_start[0]) begin
      lane0_started_r <= 1'b1;
    end
  end

  assign outer = cfg_r.outer;
  assign last = W'(cfg_r.last_win);
  assign count = last + 1'b1;
  assign lane1_fwd = lane_busy_r[1] && (lane_rec_r[1] == REC_FWD);
  assign lane1_win = W'(lane_win_r[1]);

  // Mutated forward gate of lane 1
  assign stuck_avail = (wr_full_r > lane_win_r[0]) ||
      ((wr_full_r == lane_win_r[0]) && (wr_cnt_r > (STEP_W + 1)'(lane_step_r[1])));

  // Free test of the buffer half being loaded, on this cycle's counts
  always_comb begin
    if (outer) begin
      free_now = (ld_win_r < 2) || (WIN_IDX_W'(bwd_iss_r + 1'b1) >= ld_win_r);
    end else begin
      free_now = ((ld_win_r < 2) || (WIN_IDX_W'(fwd_iss_r + 1'b1) >= ld_win_r)) &&
          ((ld_win_r < 3) || (WIN_IDX_W'(warm_iss_r + 2'd2) >= ld_win_r));
    end
  end

  // Count window completions still in the datapath
  always_comb begin
    fwd_flight  = 4'(i_fwd_done);
    warm_flight = 4'(i_warm_done);
    bwd_flight  = 4'(i_bwd_done);
    for (int l = 0; l < NUM_LANES; l++) begin
      fwd_flight += 4'(ends(s1_tag_r[l], REC_FWD)) + 4'(ends(s2_tag_r[l], REC_FWD));
      warm_flight += 4'(ends(s1_tag_r[l], REC_WARM)) + 4'(ends(s2_tag_r[l], REC_WARM));
      bwd_flight += 4'(ends(s1_tag_r[l], REC_BWD)) + 4'(ends(s2_tag_r[l], REC_BWD));
    end
    bwd_flight += 4'(in3_valid_r && in3_last_r) + 4'(in4_valid_r && in4_last_r);
    bwd_flight += 4'(ou3_valid_r && ou3_last_r && ou3_beat_r);
    bwd_flight += 4'(ou4_valid_r && ou4_last_r && ou4_beat_r);
    bwd_flight += 4'(ou5_valid_r && ou5_last_r) + 4'(ou6_valid_r && ou6_last_r);
    bwd_flight += 4'(pend_valid_r && pend_last_r);
  end

  // Mark backward steps per stage, and the last steps of windows
  always_comb begin
    stage_busy  = '0;
    stage_final = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      stage_busy[0] |= s1_tag_r[l].valid && (s1_tag_r[l].rec == REC_BWD);
      stage_busy[1] |= s2_tag_r[l].valid && (s2_tag_r[l].rec == REC_BWD);
      stage_final[0] |= ends(s1_tag_r[l], REC_BWD);
      stage_final[1] |= ends(s2_tag_r[l], REC_BWD);
    end
    stage_busy[2]  = in3_valid_r || ou3_valid_r;
    stage_busy[3]  = in4_valid_r || ou4_valid_r;
    stage_busy[4]  = ou5_valid_r;
    stage_busy[5]  = ou6_valid_r;
    stage_busy[6]  = pend_valid_r;
    stage_final[2] = (in3_valid_r && in3_last_r) || (ou3_valid_r && ou3_last_r && ou3_beat_r);
    stage_final[3] = (in4_valid_r && in4_last_r) || (ou4_valid_r && ou4_last_r && ou4_beat_r);
    stage_final[4] = ou5_valid_r && ou5_last_r;
    stage_final[5] = ou6_valid_r && ou6_last_r;
    stage_final[6] = pend_valid_r && pend_last_r;
  end

  // Mark outer backward beats in the first four stages
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      beat_busy[b][0] = s1_tag_r[0].valid && (s1_tag_r[0].rec == REC_BWD) &&
          (s1_tag_r[0].beat == b[0]);
      beat_busy[b][1] = s2_tag_r[0].valid && (s2_tag_r[0].rec == REC_BWD) &&
          (s2_tag_r[0].beat == b[0]);
      beat_busy[b][2] = ou3_valid_r && (ou3_beat_r == b[0]);
      beat_busy[b][3] = ou4_valid_r && (ou4_beat_r == b[0]);
    end
  end

  // The mutated gate issues exactly when the design does
  always_comb begin
    if (armed) begin
      assert (lane_issue[1] == (lane_busy_r[1] && ((lane_rec_r[1] != REC_FWD) || stuck_avail)));
    end
  end

  // Datapath pipeline
  always_comb begin
    if (armed) begin
      assert (W'(fwd_iss_r) == W'(fwd_done_r) + W'(fwd_flight));
      assert (W'(warm_iss_r) == W'(warm_done_r) + W'(warm_flight));
      assert (W'(bwd_iss_r) == W'(bwd_done_r) + W'(bwd_flight));
      assert (!(s1_tag_r[0].valid && s1_tag_r[1].valid && s1_tag_r[0].rec == s1_tag_r[1].rec));
      assert (!(s2_tag_r[0].valid && s2_tag_r[1].valid && s2_tag_r[0].rec == s2_tag_r[1].rec));
      if (outer) begin
        assert (!(s1_tag_r[1].valid && s1_tag_r[1].rec != REC_WARM));
        assert (!(s2_tag_r[1].valid && s2_tag_r[1].rec != REC_WARM));
        assert (!in3_valid_r && !in4_valid_r);
      end else begin
        assert (!ou3_valid_r && !ou4_valid_r && !ou5_valid_r && !ou6_valid_r && !pend_valid_r);
      end

      // A stage still busy after the last backward step has issued holds
      // a step ahead of the last one
      if (started_r && (W'(bwd_iss_r) == count)) begin
        for (int k = 0; k < STAGES; k++) begin
          if (stage_busy[k]) begin
            assert ((stage_final & (((STAGES)'(2) << k) - 1'b1)) != '0);
          end
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          assert (!(s1_tag_r[l].valid && s1_tag_r[l].rec == REC_FWD));
          assert (!(s2_tag_r[l].valid && s2_tag_r[l].rec == REC_FWD));
        end
      end

      // Outer beats travel in pairs, so two output writes never meet
      if (outer) begin
        for (int k = 0; k < 4; k++) begin
          if (beat_busy[1][k] && k < 3) begin
            assert (beat_busy[0][k+1]);
          end
          if (beat_busy[0][k] && k == 0) begin
            assert (lane_busy_r[0] && lane_rec_r[0] == REC_BWD && lane_beat_r[0]);
          end
          if (beat_busy[0][k] && k > 0) begin
            assert (beat_busy[1][k-1]);
          end
        end
      end
      if (ou5_valid_r) begin
        assert (!beat_busy[1][3]);
      end
      if (ou6_valid_r) begin
        assert (!ou5_valid_r);
      end
      if (pend_valid_r) begin
        assert (!ou6_valid_r);
      end
    end
  end

  // Idle until the first half
  always_comb begin
    if (armed && !started_r) begin
      assert (stage_busy == '0);
      assert (!s1_tag_r[0].valid && !s1_tag_r[1].valid && !s2_tag_r[0].valid && !s2_tag_r[1].valid);
      assert (!i_fwd_done && !i_warm_done && !i_bwd_done);
      assert (state_r == HALF_IDLE && lane_busy_r == '0);
      assert (!ld_active_r && !lq_write_r && !lq_hold_r);
      assert (wr_full_r == '0 && wr_cnt_r == '0);
      assert (fwd_next_r == '0 && warm_next_r == '0 && bwd_next_r == '0);
      assert (fwd_iss_r == '0 && warm_iss_r == '0 && bwd_iss_r == '0);
      assert (fwd_done_r == '0 && warm_done_r == '0 && bwd_done_r == '0);
    end
  end

  // Window counters and lanes
  always_comb begin
    if (armed && started_r) begin
      assert (cfg_r.last_win <= 7'd73);
      assert (fwd_iss_r <= fwd_next_r && W'(fwd_next_r) <= count);
      assert (W'(fwd_next_r) <= W'(fwd_iss_r) + 1'b1);
      assert (warm_iss_r <= warm_next_r && W'(warm_next_r) <= last);
      assert (W'(warm_next_r) <= W'(warm_iss_r) + 1'b1);
      assert (bwd_iss_r <= bwd_next_r && W'(bwd_next_r) <= count);
      assert (W'(bwd_next_r) <= W'(bwd_iss_r) + 1'b1);
      assert (fwd_done_r <= fwd_iss_r && warm_done_r <= warm_iss_r && bwd_done_r <= bwd_iss_r);
      assert ((state_r != HALF_IDLE) || (W'(bwd_done_r) == count));

      for (int l = 0; l < NUM_LANES; l++) begin
        assert (lane_busy_r[l] == (lane_rec_r[l] != REC_IDLE));
        if (lane_busy_r[l]) begin
          assert (state_r != HALF_IDLE);
        end
        if (lane_busy_r[l] && lane_rec_r[l] == REC_FWD) begin
          assert (lane_win_r[l] == fwd_iss_r && W'(fwd_next_r) == W'(fwd_iss_r) + 1'b1);
          assert (lane_end_r[l] == end_of(W'(lane_win_r[l])));
          assert (lane_step_r[l] <= lane_end_r[l]);
        end
        if (lane_busy_r[l] && lane_rec_r[l] == REC_WARM) begin
          assert (lane_win_r[l] == warm_iss_r && W'(warm_next_r) == W'(warm_iss_r) + 1'b1);
          assert (lane_step_r[l] <= end_of(W'(lane_win_r[l]) + 1'b1));
        end
        if (lane_busy_r[l] && lane_rec_r[l] == REC_BWD) begin
          assert (W'(bwd_next_r) == W'(bwd_iss_r) + 1'b1);
          if (!outer && (W'(lane_win_r[l]) != last)) begin
            assert (warm_iss_r > lane_win_r[l]);
          end
        end
      end
      if (outer) begin
        assert (!lane_busy_r[1]);
      end
      assert (!(lane_busy_r[0] && lane_busy_r[1] && (lane_rec_r[0] == lane_rec_r[1])));
      assert ((fwd_next_r == fwd_iss_r) ==
              !((lane_busy_r[0] && lane_rec_r[0] == REC_FWD) ||
                (lane_busy_r[1] && lane_rec_r[1] == REC_FWD)));
      assert ((warm_next_r == warm_iss_r) ==
              !((lane_busy_r[0] && lane_rec_r[0] == REC_WARM) ||
                (lane_busy_r[1] && lane_rec_r[1] == REC_WARM)));
      assert ((bwd_next_r == bwd_iss_r) ==
              !((lane_busy_r[0] && lane_rec_r[0] == REC_BWD) ||
                (lane_busy_r[1] && lane_rec_r[1] == REC_BWD)));
      if (!lane0_started_r) begin
        assert (lane_busy_r == '0);
        assert (fwd_next_r == '0 && warm_next_r == '0 && bwd_next_r == '0);
      end
      if (lane0_started_r && !outer) begin
        assert (lane_win_r[0] < fwd_next_r || W'(lane_win_r[0]) == last);
      end
    end
  end

  // Order of the passes
  always_comb begin
    if (armed && started_r) begin
      if (outer && last == '0) begin
        assert (warm_next_r == '0);
      end
      if (outer && last != '0) begin
        assert (W'(warm_next_r) < last);
        if (W'(bwd_next_r) < last) begin
          assert (bwd_next_r <= warm_iss_r);
        end else begin
          assert (W'(warm_iss_r) + 1'b1 >= last);
        end
      end
      if (!outer) begin
        if (W'(bwd_next_r) == count) begin
          assert (last == '0 || W'(warm_iss_r) >= last);
        end else begin
          assert (bwd_next_r <= warm_iss_r);
        end
        if (warm_next_r != '0) begin
          assert (W'(fwd_iss_r) >= W'(warm_next_r) + 1'b1 ||
                  (W'(warm_next_r) == last && W'(fwd_iss_r) >= last));
        end
      end
      if ((outer && last != '0) ? (W'(bwd_next_r) >= last) : (W'(bwd_next_r) == count)) begin
        assert (W'(fwd_done_r) == count);
      end
    end
  end

  // Loader and write pointer
  always_comb begin
    if (armed && started_r) begin
      assert (W'(wr_full_r) <= count);
      if (W'(wr_full_r) == count) begin
        assert (wr_cnt_r == '0);
      end else begin
        assert (wr_cnt_r <= (STEP_W + 1)'(end_of(W'(wr_full_r))));
      end
      if (ld_active_r) begin
        assert (W'(ld_win_r) <= last && ld_step_r <= end_of(W'(ld_win_r)));
      end else begin
        assert (W'(ld_win_r) == count && ld_step_r == '0 && !ld_beat_r);
      end
      if (!outer) begin
        assert (!ld_beat_r && !lq_hold_r);
      end
      assert (ld_beat_r == lq_hold_r);
      if (lq_hold_r) begin
        assert (!lq_write_r);
      end
      if (!lq_write_r) begin
        assert (ld_win_r == wr_full_r && (STEP_W + 1)'(ld_step_r) == wr_cnt_r);
      end else begin
        assert (W'(wr_full_r) <= last && !ld_beat_r);
        assert ((STEP_W + 1)'(lq_row_r) == wr_cnt_r);
        assert (lq_win_end_r == (wr_cnt_r == (STEP_W + 1)'(end_of(W'(wr_full_r)))));
        if (lq_win_end_r) begin
          assert (W'(ld_win_r) == W'(wr_full_r) + 1'b1 && ld_step_r == '0);
        end else begin
          assert (ld_win_r == wr_full_r && (STEP_W + 1)'(ld_step_r) == wr_cnt_r + 1'b1);
        end
      end
      assert (ld_free_r == free_now);
      assert (wr_full_r >= fwd_iss_r);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_busy_r[l] && lane_rec_r[l] == REC_FWD) begin
          assert (pos(W'(wr_full_r), wr_cnt_r) >=
                  pos(W'(lane_win_r[l]), (STEP_W + 1)'(lane_step_r[l])));
        end
      end
    end
  end

  // Lane 1 starts a forward pass behind the loader and never catches it
  always_comb begin
    if (armed && started_r) begin
      if (lane_start[1] && pick == REC_FWD) begin
        assert (pos(W'(ld_win_r), (STEP_W + 1)'(ld_step_r)) > pos(W'(fwd_next_r), '0));
        if (ld_win_r == fwd_next_r) begin
          assert (ld_active_r && ld_free_r);
        end
      end
      if (lane1_fwd) begin
        assert (pos(W'(wr_full_r), wr_cnt_r) > pos(lane1_win, (STEP_W + 1)'(lane_step_r[1])));
        assert (lane0_started_r);
        assert (lane_win_r[0] <= lane_win_r[1]);
        assert (W'(bwd_iss_r) + 2'd2 >= lane1_win);
        if (wr_full_r == lane_win_r[1]) begin
          assert (lq_write_r);
          if (ld_win_r == lane_win_r[1]) begin
            assert (ld_active_r && ld_free_r);
          end
        end
      end
    end
  end

endmodule

bind fol_siso siso_lane_guard u_lane_guard (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half_start(i_half_start),
    .i_half_outer(i_half_outer),
    .i_num_syms  (i_job.num_syms),
    .i_fwd_done  (fwd_done),
    .i_warm_done (warm_done),
    .i_bwd_done  (bwd_done),
    .state_r     (u_ctrl.state_r),
    .cfg_r       (u_ctrl.cfg_r),
    .ld_active_r (u_ctrl.ld_active_r),
    .ld_win_r    (u_ctrl.ld_win_r),
    .ld_step_r   (u_ctrl.ld_step_r),
    .ld_beat_r   (u_ctrl.ld_beat_r),
    .ld_free_r   (u_ctrl.ld_free_r),
    .lq_write_r  (u_ctrl.lq_write_r),
    .lq_hold_r   (u_ctrl.lq_hold_r),
    .lq_row_r    (u_ctrl.lq_row_r),
    .lq_win_end_r(u_ctrl.lq_win_end_r),
    .wr_full_r   (u_ctrl.wr_full_r),
    .wr_cnt_r    (u_ctrl.wr_cnt_r),
    .lane_busy_r (u_ctrl.lane_busy_r),
    .lane_rec_r  (u_ctrl.lane_rec_r),
    .lane_win_r  (u_ctrl.lane_win_r),
    .lane_step_r (u_ctrl.lane_step_r),
    .lane_end_r  (u_ctrl.lane_end_r),
    .lane_beat_r (u_ctrl.lane_beat_r),
    .lane_start  (u_ctrl.lane_start),
    .lane_issue  (u_ctrl.lane_issue),
    .pick        (u_ctrl.pick),
    .fwd_next_r  (u_ctrl.fwd_next_r),
    .warm_next_r (u_ctrl.warm_next_r),
    .bwd_next_r  (u_ctrl.bwd_next_r),
    .fwd_iss_r   (u_ctrl.fwd_iss_r),
    .warm_iss_r  (u_ctrl.warm_iss_r),
    .bwd_iss_r   (u_ctrl.bwd_iss_r),
    .fwd_done_r  (u_ctrl.fwd_done_r),
    .warm_done_r (u_ctrl.warm_done_r),
    .bwd_done_r  (u_ctrl.bwd_done_r),
    .s1_tag_r    (u_dp.s1_tag_r),
    .s2_tag_r    (u_dp.s2_tag_r),
    .in3_valid_r (u_dp.u_out.in3_valid_r),
    .in3_last_r  (u_dp.u_out.in3_last_r),
    .in4_valid_r (u_dp.u_out.in4_valid_r),
    .in4_last_r  (u_dp.u_out.in4_last_r),
    .ou3_valid_r (u_dp.u_out.ou3_valid_r),
    .ou3_last_r  (u_dp.u_out.ou3_last_r),
    .ou3_beat_r  (u_dp.u_out.ou3_beat_r),
    .ou4_valid_r (u_dp.u_out.ou4_valid_r),
    .ou4_last_r  (u_dp.u_out.ou4_last_r),
    .ou4_beat_r  (u_dp.u_out.ou4_beat_r),
    .ou5_valid_r (u_dp.u_out.ou5_valid_r),
    .ou5_last_r  (u_dp.u_out.ou5_last_r),
    .ou6_valid_r (u_dp.u_out.ou6_valid_r),
    .ou6_last_r  (u_dp.u_out.ou6_last_r),
    .pend_valid_r(u_dp.u_out.pend_valid_r),
    .pend_last_r (u_dp.u_out.pend_last_r)
);
