// Job queue

module fol_jobq
  import fol_pkg::*;
  import fol_jobq_pkg::*;
#(
    parameter int DEPTH = JOBQ_DEPTH
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  jobq_cfg_t               i_cfg,
    // Job entries from fol_spill
    input  logic                    i_job_valid,
    output logic                    o_job_ready,
    input  job_entry_t              i_job,
    // Channel aborts
    input  logic                    i_abort_valid,
    input  logic       [  CH_W-1:0] i_abort_ch,
    // Ring space returns
    output logic                    o_free_valid,
    input  logic                    i_free_ready,
    output ring_free_t              o_free,
    // AXI read
    output logic                    o_ar_valid,
    input  logic                    i_ar_ready,
    output axi_a_t                  o_ar,
    input  logic                    i_r_valid,
    output logic                    o_r_ready,
    input  axi_r_t                  i_r,
    // Decoder control
    output dec_job_t                o_dec_job,
    output logic                    o_half_start,
    output logic                    o_half_outer,
    output logic       [ITER_W-1:0] o_iter,
    input  logic                    i_half_done,
    input  logic                    i_outer_done,
    input  logic                    i_crc_ok,
    input  logic                    i_dec_same,
    // Working bank read port for fol_siso
    input  logic                    i_llr_rd_en,
    input  logic       [ SYM_W-1:0] i_llr_rd_addr,
    output logic       [ LLR_W-1:0] o_llr_rd_data,
    // Results to fol_out
    output logic                    o_res_valid,
    input  logic                    i_res_ready,
    output res_t                    o_res,
    input  logic                    i_bank_released,
    // Quiesce
    input  logic                    i_quiesce,
    output logic                    o_idle,
    // Events
    output logic                    o_evt_job_aborted,
    output logic                    o_evt_fetch_err
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int Q_CNT_W = IDX_W + 1;

  // Queue
  logic                                  push;
  logic      [      IDX_W-1:0]           q_wr_ptr_r;
  logic      [      IDX_W-1:0]           q_rd_ptr_r;
  logic      [    Q_CNT_W-1:0]           q_cnt_r;
  logic      [      DEPTH-1:0][CH_W-1:0] q_ch_r;
  logic      [      DEPTH-1:0]           q_abort_r;
  logic                                  q_rd_en;
  logic                                  q_pop;
  qent_t                                 q_rd_data;
  qent_t                                 q_wr_data;

  // Working banks
  logic      [  NUM_BANKS-1:0]           bank_busy_r;
  logic                                  bank_free;
  logic                                  bank_pick;
  logic                                  bank_claim;
  logic                                  head_has_bank;
  logic                                  head_bank;
  logic                                  bank_wr_en;
  logic      [BANK_ADDR_W-1:0]           bank_wr_addr;
  logic      [     BANK_W-1:0]           bank_wr_data;
  logic      [     BANK_W-1:0]           bank_rd_data  [NUM_BANKS];
  logic                                  llr_bank_r;
  logic      [     LANE_W-1:0]           llr_lane_r;
  logic      [     BANK_W-1:0]           llr_word;

  // Head to decode
  logic                                  order_valid;
  logic                                  order_ready;
  logic                                  order_push;
  ord_tok_t                              order_entry;
  bank_job_t                             order_job;
  logic                                  decode_busy;
  logic                                  decode_end;
  logic                                  decode_bank;
  logic                                  skip_valid;
  logic                                  skip_bank;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  // Accept job entries
  assign o_job_ready = (q_cnt_r != Q_CNT_W'(DEPTH));
  assign push = i_job_valid && o_job_ready;
  assign q_wr_data = '{
          hdr_off: i_job.hdr_off,
          size: i_job.size,
          err: i_job.err,
          seq: i_job.seq
      };

  // Advance the queue pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_ptr_r <= '0;
      q_rd_ptr_r <= '0;
      q_cnt_r    <= '0;
    end else begin
      if (push) begin
        q_wr_ptr_r <= q_wr_ptr_r + 1'b1;
      end
      if (q_pop) begin
        q_rd_ptr_r <= q_rd_ptr_r + 1'b1;
      end
      if (push && !q_pop) begin
        q_cnt_r <= q_cnt_r + 1'b1;
      end else if (!push && q_pop) begin
        q_cnt_r <= q_cnt_r - 1'b1;
      end
    end
  end

  // Mark every queued entry of an aborted channel in one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_abort_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && (q_wr_ptr_r == IDX_W'(i))) begin
          q_abort_r[i] <= i_job.aborted || abort_hit(i_abort_valid, i_abort_ch, i_job.ch);
        end else if (abort_hit(i_abort_valid, i_abort_ch, q_ch_r[i])) begin
          q_abort_r[i] <= 1'b1;
        end
      end
    end
  end

  // Keep the channel of each entry in flops
  always_ff @(posedge i_clk) begin
    if (push) begin
      q_ch_r[q_wr_ptr_r] <= i_job.ch;
    end
  end

  fol_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(qent_t))
  ) u_queue_ram (
      .i_clk  (i_clk),
      .i_en   (push || q_rd_en),
      .i_we   (push),
      .i_addr (push ? q_wr_ptr_r : q_rd_ptr_r),
      .i_wdata(q_wr_data),
      .o_rdata(q_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Queue head and fetch
  // ---------------------------------------------------------------------------

  fol_jobq_head u_head (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_queue_valid (q_cnt_r != '0),
      .i_push        (push),
      .o_queue_rd_en (q_rd_en),
      .o_queue_pop   (q_pop),
      .i_entry       (q_rd_data),
      .i_entry_ch    (q_ch_r[q_rd_ptr_r]),
      .i_entry_abort (q_abort_r[q_rd_ptr_r]),
      .i_abort_valid (i_abort_valid),
      .i_abort_ch    (i_abort_ch),
      .i_bank_free   (bank_free),
      .i_bank_pick   (bank_pick),
      .o_bank_claim  (bank_claim),
      .o_has_bank    (head_has_bank),
      .o_bank        (head_bank),
      .o_free_valid  (o_free_valid),
      .i_free_ready  (i_free_ready),
      .o_free        (o_free),
      .o_ar_valid    (o_ar_valid),
      .i_ar_ready    (i_ar_ready),
      .o_ar          (o_ar),
      .i_r_valid     (i_r_valid),
      .o_r_ready     (o_r_ready),
      .i_r           (i_r),
      .o_bank_wr_en  (bank_wr_en),
      .o_bank_wr_addr(bank_wr_addr),
      .o_bank_wr_data(bank_wr_data),
      .o_order_valid (order_valid),
      .i_order_ready (order_ready),
      .o_order_entry (order_entry),
      .o_order_job   (order_job),
      .i_quiesce     (i_quiesce),
      .o_idle        (o_idle)
  );

  assign order_push = order_valid && order_ready;

  // ---------------------------------------------------------------------------
  // Working banks
  // ---------------------------------------------------------------------------

  assign bank_free  = !(&bank_busy_r);
  assign bank_pick  = bank_busy_r[0];

  // Track bank ownership from fetch to the end of decoding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_claim && (bank_pick == b[0])) begin
          bank_busy_r[b] <= 1'b1;
        end else if (order_push && head_has_bank && !order_entry.in_bank && (head_bank == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end else if (decode_end && (decode_bank == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end else if (skip_valid && (skip_bank == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end
      end
    end
  end

  // Each bank is single-port, because the fetch fills it and the engine
  // reads it in different cycles.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                   rd_en;
    logic                   wr_en;
    logic [BANK_ADDR_W-1:0] addr;

    assign rd_en = i_llr_rd_en && (decode_bank == b[0]);
    assign wr_en = bank_wr_en && (head_bank == b[0]);
    assign addr  = wr_en ? bank_wr_addr : i_llr_rd_addr[SYM_W-1:LANE_W];

    fol_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(BANK_W)
    ) u_bank_ram (
        .i_clk  (i_clk),
        .i_en   (rd_en || wr_en),
        .i_we   (wr_en),
        .i_addr (addr),
        .i_wdata(bank_wr_data),
        .o_rdata(bank_rd_data[b])
    );
  end

  // Select the bank and lane of each LLR read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_bank_r <= 1'b0;
      llr_lane_r <= '0;
    end else if (i_llr_rd_en) begin
      llr_bank_r <= decode_bank;
      llr_lane_r <= i_llr_rd_addr[LANE_W-1:0];
    end
  end

  assign llr_word = bank_rd_data[llr_bank_r];
  assign o_llr_rd_data = llr_word[llr_lane_r*LLR_W+:LLR_W];

  // ---------------------------------------------------------------------------
  // Decode sequencing and results
  // ---------------------------------------------------------------------------

  fol_jobq_decode u_decode (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_order_valid    (order_valid),
      .o_order_ready    (order_ready),
      .i_order_entry    (order_entry),
      .i_order_job      (order_job),
      .i_abort_valid    (i_abort_valid),
      .i_abort_ch       (i_abort_ch),
      .o_decode_busy    (decode_busy),
      .o_decode_end     (decode_end),
      .o_decode_bank    (decode_bank),
      .o_skip_valid     (skip_valid),
      .o_skip_bank      (skip_bank),
      .o_dec_job        (o_dec_job),
      .o_half_start     (o_half_start),
      .o_half_outer     (o_half_outer),
      .o_iter           (o_iter),
      .i_half_done      (i_half_done),
      .i_outer_done     (i_outer_done),
      .i_crc_ok         (i_crc_ok),
      .i_dec_same       (i_dec_same),
      .o_res_valid      (o_res_valid),
      .i_res_ready      (i_res_ready),
      .o_res            (o_res),
      .i_bank_released  (i_bank_released),
      .i_quiesce        (i_quiesce),
      .o_evt_job_aborted(o_evt_job_aborted),
      .o_evt_fetch_err  (o_evt_fetch_err)
  );

`ifndef SYNTHESIS
  // Arrival tags follow each job to its ring return and into the order queue
  int unsigned arrive_cnt;
  int unsigned q_tag      [DEPTH];
  int unsigned cur_tag;
  int unsigned free_exp;
  int unsigned order_exp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_cnt <= 0;
      free_exp   <= 0;
      order_exp  <= 0;
    end else begin
      if (push) begin
        q_tag[q_wr_ptr_r] <= arrive_cnt;
        arrive_cnt        <= arrive_cnt + 1;
      end
      if (q_pop) begin
        cur_tag <= q_tag[q_rd_ptr_r];
      end
      if (o_free_valid && i_free_ready) begin
        a_free_order :
        assert (cur_tag == free_exp)
        else $error("fol_jobq: ring return of job %0d, expected job %0d", cur_tag, free_exp);
        free_exp <= free_exp + 1;
      end
      if (order_push) begin
        a_order_arrival :
        assert (cur_tag == order_exp)
        else
          $error("fol_jobq: job %0d entered the order queue, expected job %0d", cur_tag, order_exp);
        order_exp <= order_exp + 1;
      end
    end
  end

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_cnt_r <= Q_CNT_W'(DEPTH))
  else $error("fol_jobq: queue count above depth");

  a_llr_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_rd_en |-> bank_busy_r[decode_bank])
  else $error("fol_jobq: working bank read with no job in it");

  a_fetch_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bank_wr_en |-> head_has_bank && !(decode_busy && decode_bank == head_bank))
  else $error("fol_jobq: fetch into the bank being decoded");

  a_bank_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_llr_rd_en && bank_wr_en && (decode_bank == head_bank)))
  else $error("fol_jobq: working bank read and written in one cycle");
`endif

endmodule
