// Results of the job queue, once each and in order

module jobq_once_fv
  import fol_pkg::*;
  import fol_jobq_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int STEP_LIMIT = 6
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic       [ AXI_ADDR_W-1:0] i_ring_base,
    input logic       [RING_SIZE_W-1:0] i_ring_size,
    input logic                         i_job_valid,
    input job_entry_t                   i_job,
    input logic                         i_abort_valid,
    input logic       [       CH_W-1:0] i_abort_ch,
    input logic                         i_free_ready,
    input logic                         i_ar_ready,
    input logic                         i_r_valid,
    input axi_r_t                       i_r,
    input logic                         i_half_done,
    input logic                         i_outer_done,
    input logic                         i_crc_ok,
    input logic                         i_dec_same,
    input logic                         i_llr_rd_en,
    input logic       [      SYM_W-1:0] i_llr_rd_addr,
    input logic                         i_res_ready,
    input logic                         i_bank_released,
    input logic                         i_quiesce,
    input logic       [      SEQ_W-1:0] i_pick
);

  jobq_cfg_t               cfg;
  logic                    job_ready;
  logic                    res_valid;
  res_t                    res;
  logic                    started_r = 1'b0;
  logic       [ SEQ_W-1:0] pick_r;
  logic       [ SEQ_W-1:0] push_cnt_r;
  logic       [ SEQ_W-1:0] res_cnt_r;
  logic       [  CH_W-1:0] pick_ch_r;
  logic                    pick_seen_r;
  logic       [ SEQ_W-1:0] at_res;
  logic       [ SEQ_W-1:0] at_dec;
  logic       [ SEQ_W-1:0] at_ord;
  logic       [ SEQ_W-1:0] at_head;
  logic       [ SEQ_W-1:0] at_queue;
  logic                    res_in;
  logic                    dec_in;
  logic                    head_in;
  qent_t                   read_entry;
  logic                    push;
  logic                    take;
  logic       [ SEQ_W-1:0] loaded_cnt;
  logic                    pick_open;
  logic                    pick_abort_r;
  logic                    pick_queued;

  // Unused outputs of the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    free_valid;
  ring_free_t              free;
  logic                    ar_valid;
  axi_a_t                  ar;
  logic                    r_ready;
  dec_job_t                dec_job;
  logic                    half_start;
  logic                    half_outer;
  logic       [ITER_W-1:0] iter;
  logic       [ LLR_W-1:0] llr;
  logic                    idle;
  logic                    evt_aborted;
  logic                    evt_fetch_err;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cfg           = '0;
    cfg.ring_base = i_ring_base;
    cfg.ring_size = i_ring_size;
  end

  fol_jobq #(
      .DEPTH(DEPTH)
  ) u_jobq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (job_ready),
      .i_job            (i_job),
      .i_abort_valid    (i_abort_valid),
      .i_abort_ch       (i_abort_ch),
      .o_free_valid     (free_valid),
      .i_free_ready     (i_free_ready),
      .o_free           (free),
      .o_ar_valid       (ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (ar),
      .i_r_valid        (i_r_valid),
      .o_r_ready        (r_ready),
      .i_r              (i_r),
      .o_dec_job        (dec_job),
      .o_half_start     (half_start),
      .o_half_outer     (half_outer),
      .o_iter           (iter),
      .i_half_done      (i_half_done),
      .i_outer_done     (i_outer_done),
      .i_crc_ok         (i_crc_ok),
      .i_dec_same       (i_dec_same),
      .i_llr_rd_en      (i_llr_rd_en),
      .i_llr_rd_addr    (i_llr_rd_addr),
      .o_llr_rd_data    (llr),
      .o_res_valid      (res_valid),
      .i_res_ready      (i_res_ready),
      .o_res            (res),
      .i_bank_released  (i_bank_released),
      .i_quiesce        (i_quiesce),
      .o_idle           (idle),
      .o_evt_job_aborted(evt_aborted),
      .o_evt_fetch_err  (evt_fetch_err)
  );

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (i_rst_n == started_r);

  // Number the entries in arrival order and keep one pick constant
  always_ff @(posedge i_clk) pick_r <= i_pick;
  always_comb if (started_r) assume (i_pick == pick_r);
  always_comb assume (!i_job_valid || i_job.seq == push_cnt_r);

  assign push = i_job_valid && job_ready;
  assign take = res_valid && i_res_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_cnt_r  <= '0;
      res_cnt_r   <= '0;
      pick_ch_r   <= '0;
      pick_seen_r <= 1'b0;
    end else begin
      if (push) begin
        push_cnt_r <= push_cnt_r + 1'b1;
      end
      if (push && push_cnt_r == i_pick) begin
        pick_ch_r   <= i_job.ch;
        pick_seen_r <= 1'b1;
      end
      if (take) begin
        res_cnt_r <= res_cnt_r + 1'b1;
      end
    end
  end

  // Check that the n-th result belongs to the n-th entry, which was accepted
  a_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !res_valid ||
                   (res.seq == res_cnt_r && res_cnt_r != push_cnt_r));

  a_channel :
  assert property (@(posedge i_clk) !i_rst_n || !res_valid || res_cnt_r != i_pick ||
                   res.ch == pick_ch_r);

  // Note whether the picked entry's channel was aborted from its arrival up to
  // the cycle its result is loaded, both included
  assign loaded_cnt = res_cnt_r + SEQ_W'(res_valid);
  assign pick_open  = pick_seen_r && (i_pick - loaded_cnt < push_cnt_r - loaded_cnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_abort_r <= 1'b0;
    end else if (push && push_cnt_r == i_pick) begin
      pick_abort_r <= i_job.aborted || (i_abort_valid && i_abort_ch == i_job.ch);
    end else if (take && res_cnt_r == i_pick) begin
      pick_abort_r <= 1'b0;
    end else if (pick_open && i_abort_valid && i_abort_ch == pick_ch_r) begin
      pick_abort_r <= 1'b1;
    end
  end

  // Check that the result is aborted exactly when its channel was. The bounded
  // order and progress tasks leave this out, because it triples their time.
`ifndef FOL_NO_ABORT
  a_abort :
  assert property (@(posedge i_clk) !i_rst_n || !res_valid || res_cnt_r != i_pick ||
                   (res.status == STATUS_ABORTED) == pick_abort_r);
`endif

  // Induction lemmas: the jobs held in each stage are numbered in order,
  // the oldest in the result register and the newest in the queue
  assign res_in = u_jobq.u_decode.res_valid_r;
  assign dec_in = u_jobq.u_decode.dec_r != DEC_IDLE;
  assign head_in = u_jobq.u_head.head_r != HEAD_IDLE && u_jobq.u_head.head_r != HEAD_READ;
  assign at_res = res_cnt_r;
  assign at_dec = at_res + SEQ_W'(res_in);
  assign at_ord = at_dec + SEQ_W'(dec_in);
  assign at_head = at_ord + SEQ_W'(u_jobq.u_decode.ord_cnt_r);
  assign at_queue = at_head + SEQ_W'(head_in);
  assign read_entry = u_jobq.u_queue_ram.g_flops.rdata_r;
  assign pick_queued = (i_pick - at_queue) < SEQ_W'(u_jobq.q_cnt_r);

`ifndef FOL_BMC
  l_states :
  assert property (@(posedge i_clk) !i_rst_n || (u_jobq.u_head.head_r <= 4'd7 && u_jobq.u_decode.dec_r <= 3'd5 &&
                   u_jobq.u_decode.ord_cnt_r <= 3'd4 && u_jobq.q_cnt_r <= DEPTH));

  l_pointers :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_jobq.u_decode.ord_wr_ptr_r == u_jobq.u_decode.ord_rd_ptr_r + 2'(u_jobq.u_decode.ord_cnt_r) &&
                    u_jobq.q_wr_ptr_r == u_jobq.q_rd_ptr_r + $clog2(
      DEPTH
  )'(u_jobq.q_cnt_r)));

  l_total :
  assert property (@(posedge i_clk) !i_rst_n || at_queue + SEQ_W'(u_jobq.q_cnt_r) == push_cnt_r);

  l_res :
  assert property (@(posedge i_clk) !i_rst_n || !res_in ||
                   (u_jobq.u_decode.res_r.seq == at_res &&
                    (at_res != i_pick || (pick_seen_r && u_jobq.u_decode.res_r.ch == pick_ch_r))));

  l_dec :
  assert property (@(posedge i_clk) !i_rst_n || !dec_in ||
                   (u_jobq.u_decode.dec_seq_r == at_dec &&
                    (at_dec != i_pick || (pick_seen_r && u_jobq.u_decode.dec_ch_r == pick_ch_r))));

  l_head :
  assert property (@(posedge i_clk) !i_rst_n || !head_in ||
                   (u_jobq.u_head.cur_r.seq == at_head &&
                    (at_head != i_pick || (pick_seen_r && u_jobq.u_head.cur_ch_r == pick_ch_r))));

  for (genvar k = 0; k < DEPTH; k++) begin : g_read
    l_read :
    assert property (@(posedge i_clk) !i_rst_n || u_jobq.u_head.head_r != HEAD_READ ||
                     u_jobq.q_rd_ptr_r != $clog2(
        DEPTH
    )'(k) || (u_jobq.q_cnt_r != '0 && read_entry.seq == at_queue &&
              (at_queue != i_pick || (pick_seen_r && u_jobq.q_ch_r[k] == pick_ch_r))));
  end

  for (genvar k = 0; k < 4; k++) begin : g_ord
    logic [1:0] pos;
    assign pos = 2'(k) - u_jobq.u_decode.ord_rd_ptr_r;
    l_ord :
    assert property (@(posedge i_clk) !i_rst_n || 3'(pos) >= u_jobq.u_decode.ord_cnt_r ||
                     (u_jobq.u_decode.ord_r[k].seq == at_ord + SEQ_W'(pos) &&
                      (at_ord + SEQ_W'(pos) != i_pick ||
                       (pick_seen_r && u_jobq.u_decode.ord_r[k].ch == pick_ch_r))));
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_queue
    logic [$clog2(DEPTH)-1:0] pos;
    qent_t entry;
    assign pos   = $clog2(DEPTH)'(k) - u_jobq.q_rd_ptr_r;
    assign entry = u_jobq.u_queue_ram.g_flops.mem[k];
    l_queue :
    assert property (@(posedge i_clk) !i_rst_n || ($clog2(
        DEPTH
    ) + 1)'(pos) >= u_jobq.q_cnt_r ||
        (entry.seq == at_queue + SEQ_W'(pos) &&
         (at_queue + SEQ_W'(pos) != i_pick || (pick_seen_r && u_jobq.q_ch_r[k] == pick_ch_r))));
  end

  l_unseen :
  assert property (@(posedge i_clk) !i_rst_n || pick_seen_r ||
                   (i_pick - at_res >= push_cnt_r - at_res));

  // Abort lemmas: each stage that holds the picked entry carries its abort
  l_abort_open :
  assert property (@(posedge i_clk) !i_rst_n || !pick_abort_r ||
                   (pick_seen_r && i_pick - at_res < push_cnt_r - at_res));

  l_res_abort :
  assert property (@(posedge i_clk) !i_rst_n || !res_in || at_res != i_pick ||
                   (u_jobq.u_decode.res_r.status == STATUS_ABORTED) == pick_abort_r);

  l_dec_abort :
  assert property (@(posedge i_clk) !i_rst_n || !dec_in || at_dec != i_pick ||
                   u_jobq.u_decode.dec_abort_r == pick_abort_r);

  l_head_abort :
  assert property (@(posedge i_clk) !i_rst_n || !head_in || at_head != i_pick ||
                   u_jobq.u_head.cur_abort_r == pick_abort_r);

  for (genvar k = 0; k < 4; k++) begin : g_ord_abort
    logic [1:0] pos;
    assign pos = 2'(k) - u_jobq.u_decode.ord_rd_ptr_r;
    l_ord_abort :
    assert property (@(posedge i_clk) !i_rst_n || 3'(pos) >= u_jobq.u_decode.ord_cnt_r ||
                     at_ord + SEQ_W'(pos) != i_pick ||
                     (u_jobq.u_decode.ord_abort_r[k] ||
                      (!u_jobq.u_decode.ord_r[k].in_bank && u_jobq.u_decode.ord_r[k].status == STATUS_ABORTED)) ==
                     pick_abort_r);
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_queue_abort
    logic [$clog2(DEPTH)-1:0] pos;
    assign pos = $clog2(DEPTH)'(k) - u_jobq.q_rd_ptr_r;
    l_queue_abort :
    assert property (@(posedge i_clk) !i_rst_n || ($clog2(
        DEPTH
    ) + 1)'(pos) >= u_jobq.q_cnt_r || at_queue + SEQ_W'(pos) != i_pick ||
        u_jobq.q_abort_r[k] == pick_abort_r);

    l_read_abort :
    assert property (@(posedge i_clk) !i_rst_n || u_jobq.u_head.head_r != HEAD_READ ||
                     u_jobq.q_rd_ptr_r != $clog2(
        DEPTH
    )'(k) || at_queue != i_pick || u_jobq.q_abort_r[k] == pick_abort_r);
  end
`endif

`ifdef FOL_COVER
  logic pick_full_abort_r;

  // Remember an abort of the picked entry's channel while the queue is full
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_full_abort_r <= 1'b0;
    end else if (!job_ready && pick_queued && i_abort_valid && i_abort_ch == pick_ch_r) begin
      pick_full_abort_r <= 1'b1;
    end
  end

  c_full :
  cover property (@(posedge i_clk) i_rst_n && !job_ready && i_job_valid);

  c_abort_full :
  cover property (@(posedge i_clk) i_rst_n && !job_ready && pick_queued && i_abort_valid &&
                  i_abort_ch == pick_ch_r);

  c_abort_full_result :
  cover property (@(posedge i_clk) i_rst_n && pick_full_abort_r && res_valid &&
                  res_cnt_r == i_pick && res.status == STATUS_ABORTED);
`endif

`ifdef FOL_LIVE
  logic [AXI_LEN_W:0] r_left_r;
  logic               half_busy_r;
  logic               half_late_r;
  logic [        2:0] dec_prev_r;
  logic [        3:0] dec_stay_r;

  // Answer every read burst in full, one burst at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_left_r <= '0;
    end else if (ar_valid && i_ar_ready) begin
      r_left_r <= (AXI_LEN_W + 1)'(ar.len) + 1'b1;
    end else if (i_r_valid) begin
      r_left_r <= r_left_r - 1'b1;
    end
  end

  always_comb assume (i_ar_ready == (r_left_r == '0));
  always_comb assume (i_r_valid == (r_left_r != '0));
  always_comb assume (!i_r_valid || i_r.last == (r_left_r == 1));

  // Finish each half within three cycles and stop early after the second iteration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_busy_r <= 1'b0;
      half_late_r <= 1'b0;
    end else begin
      half_busy_r <= (half_busy_r || half_start) && !i_half_done;
      half_late_r <= half_busy_r && !i_half_done;
    end
  end

  always_comb assume (!i_half_done || half_busy_r);
  always_comb assume (!half_late_r || i_half_done);
  always_comb assume (i_outer_done == (i_half_done && half_outer));
  always_comb assume (i_crc_ok && i_dec_same);

  // Keep jobs short
  always_comb assume (!i_job_valid || i_job.size <= RSV_W'(2));

  // Take results, free ring space and release banks at once
  always_comb assume (i_res_ready && i_free_ready && i_bank_released && !i_quiesce);

  // Count the cycles the decode stage spends in one state with a job. With the
  // answers above and at most two iterations, a job that stays past the limit never
  // reaches its result
  always_ff @(posedge i_clk) begin
    dec_prev_r <= u_jobq.u_decode.dec_r;
    if (!i_rst_n || u_jobq.u_decode.dec_r == DEC_IDLE || u_jobq.u_decode.dec_r != dec_prev_r) begin
      dec_stay_r <= '0;
    end else if (dec_stay_r != '1) begin
      dec_stay_r <= dec_stay_r + 1'b1;
    end
  end

  a_progress :
  assert property (@(posedge i_clk) !i_rst_n || dec_stay_r < STEP_LIMIT);
`endif

endmodule
