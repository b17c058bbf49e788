// Job decode sequencing and results

module fol_jobq_decode
  import fol_pkg::*;
  import fol_jobq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Jobs from the queue head
    input  logic                   i_order_valid,
    output logic                   o_order_ready,
    input  ord_tok_t               i_order_entry,
    input  bank_job_t              i_order_job,
    // Channel aborts
    input  logic                   i_abort_valid,
    input  logic      [  CH_W-1:0] i_abort_ch,
    // Working bank release
    output logic                   o_decode_busy,
    output logic                   o_decode_end,
    output logic                   o_decode_bank,
    output logic                   o_skip_valid,
    output logic                   o_skip_bank,
    // Decoder control
    output dec_job_t               o_dec_job,
    output logic                   o_half_start,
    output logic                   o_half_outer,
    output logic      [ITER_W-1:0] o_iter,
    input  logic                   i_half_done,
    input  logic                   i_outer_done,
    input  logic                   i_crc_ok,
    input  logic                   i_dec_same,
    // Results to fol_out
    output logic                   o_res_valid,
    input  logic                   i_res_ready,
    output res_t                   o_res,
    input  logic                   i_bank_released,
    // Quiesce
    input  logic                   i_quiesce,
    // Events
    output logic                   o_evt_job_aborted,
    output logic                   o_evt_fetch_err
);

  // Result order queue
  bank_job_t                  bank_job_r     [NUM_BANKS];
  ord_tok_t   [ORD_DEPTH-1:0] ord_r;
  logic       [ORD_DEPTH-1:0] ord_abort_r;
  logic       [ORD_PTR_W-1:0] ord_wr_ptr_r;
  logic       [ORD_PTR_W-1:0] ord_rd_ptr_r;
  logic       [ORD_CNT_W-1:0] ord_cnt_r;
  logic                       ord_push;
  logic                       ord_pop;
  ord_tok_t                   ord_head;
  logic                       ord_head_abort;

  // Decode sequencing
  dec_state_e                 dec_r;
  dec_state_e                 dec_nxt;
  logic                       dec_bank_r;
  dec_job_t                   dec_job_r;
  res_info_t                  dec_info_r;
  logic       [     CH_W-1:0] dec_ch_r;
  logic       [    SEQ_W-1:0] dec_seq_r;
  logic                       dec_abort_r;
  logic                       dec_abort;
  logic       [   ITER_W-1:0] iter_r;
  logic       [   ITER_W-1:0] iter_limit;
  logic                       half_start_r;
  logic                       half_outer_r;
  logic                       half_seen_r;
  logic                       outer_seen_r;
  logic                       half_seen;
  logic                       outer_seen;
  logic                       crc_ok_r;
  logic                       dec_same_r;
  logic                       crc_ok;
  logic                       dec_same;
  logic                       early;
  logic                       last_iter;
  logic                       dbank_busy_r;
  logic                       dec_start;
  logic                       imm_pop;

  // Result register
  logic                       res_valid_r;
  res_t                       res_r;
  logic                       res_load;
  res_t                       res_nxt;
  logic                       res_new_r;

  // Keep the header fields of the job in each bank
  assign o_order_ready = (ord_cnt_r != ORD_CNT_W'(ORD_DEPTH));
  assign ord_push = i_order_valid && o_order_ready;

  always_ff @(posedge i_clk) begin
    if (ord_push && i_order_entry.in_bank) begin
      bank_job_r[i_order_entry.bank] <= i_order_job;
    end
  end

  // Advance the order queue
  assign ord_head = ord_r[ord_rd_ptr_r];
  assign ord_head_abort = ord_abort_r[ord_rd_ptr_r] || abort_hit(
      i_abort_valid, i_abort_ch, ord_head.ch
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_wr_ptr_r <= '0;
      ord_rd_ptr_r <= '0;
      ord_cnt_r    <= '0;
    end else begin
      if (ord_push) begin
        ord_wr_ptr_r <= ord_wr_ptr_r + 1'b1;
      end
      if (ord_pop) begin
        ord_rd_ptr_r <= ord_rd_ptr_r + 1'b1;
      end
      if (ord_push && !ord_pop) begin
        ord_cnt_r <= ord_cnt_r + 1'b1;
      end else if (ord_pop && !ord_push) begin
        ord_cnt_r <= ord_cnt_r - 1'b1;
      end
    end
  end

  // Mark the queued jobs of an aborted channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_abort_r <= '0;
    end else begin
      for (int i = 0; i < ORD_DEPTH; i++) begin
        if (ord_push && (ord_wr_ptr_r == ORD_PTR_W'(i))) begin
          ord_abort_r[i] <= 1'b0;
        end else if (abort_hit(i_abort_valid, i_abort_ch, ord_r[i].ch)) begin
          ord_abort_r[i] <= 1'b1;
        end
      end
    end
  end

  // Write the order queue entry
  always_ff @(posedge i_clk) begin
    if (ord_push) begin
      ord_r[ord_wr_ptr_r] <= i_order_entry;
    end
  end

  assign dec_abort = dec_abort_r || abort_hit(i_abort_valid, i_abort_ch, dec_ch_r);
  assign half_seen = half_seen_r || i_half_done;
  assign outer_seen = outer_seen_r || i_outer_done;
  assign crc_ok = i_outer_done ? i_crc_ok : crc_ok_r;
  assign dec_same = i_outer_done ? i_dec_same : dec_same_r;
  assign iter_limit = (dec_job_r.iter_limit == '0) ? ITER_W'(1) : dec_job_r.iter_limit;
  assign early = (iter_r != '0) && crc_ok && dec_same;
  assign last_iter = (iter_r + 1'b1 == iter_limit);

  // Take the next job in arrival order: finished ones go straight to results
  assign ord_pop = (dec_r == DEC_IDLE) && (ord_cnt_r != '0) && !i_quiesce &&
      (ord_head.in_bank ? (!ord_head_abort || !res_valid_r) : !res_valid_r);
  assign dec_start = ord_pop && ord_head.in_bank && !ord_head_abort;
  assign imm_pop = ord_pop && !dec_start;

  // Step the job through its iterations
  always_comb begin
    dec_nxt = dec_r;
    unique case (dec_r)
      DEC_IDLE: if (dec_start) dec_nxt = DEC_INNER_START;
      DEC_INNER_START: dec_nxt = DEC_INNER;
      DEC_INNER: begin
        if (i_half_done) begin
          dec_nxt = dec_abort ? DEC_FINISH : DEC_WAIT_BANK;
        end
      end
      DEC_WAIT_BANK: begin
        if (dec_abort) begin
          dec_nxt = DEC_FINISH;
        end else if (!dbank_busy_r) begin
          dec_nxt = DEC_OUTER;
        end
      end
      DEC_OUTER: begin
        if (half_seen && outer_seen) begin
          dec_nxt = (dec_abort || early || last_iter) ? DEC_FINISH : DEC_INNER_START;
        end
      end
      DEC_FINISH: if (!res_valid_r) dec_nxt = DEC_IDLE;
      default: dec_nxt = DEC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r <= DEC_IDLE;
    end else begin
      dec_r <= dec_nxt;
    end
  end

  // Load the job and count iterations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_bank_r   <= 1'b0;
      dec_job_r    <= '0;
      dec_info_r   <= '0;
      dec_ch_r     <= '0;
      dec_seq_r    <= '0;
      dec_abort_r  <= 1'b0;
      iter_r       <= '0;
      half_start_r <= 1'b0;
      half_outer_r <= 1'b0;
      half_seen_r  <= 1'b0;
      outer_seen_r <= 1'b0;
      crc_ok_r     <= 1'b0;
      dec_same_r   <= 1'b0;
    end else begin
      half_start_r <= 1'b0;
      if (dec_start) begin
        dec_bank_r  <= ord_head.bank;
        dec_job_r   <= bank_job_r[ord_head.bank].dec;
        dec_info_r  <= bank_job_r[ord_head.bank].info;
        dec_ch_r    <= ord_head.ch;
        dec_seq_r   <= ord_head.seq;
        dec_abort_r <= 1'b0;
        iter_r      <= '0;
      end else if (dec_abort) begin
        dec_abort_r <= 1'b1;
      end
      if (dec_nxt == DEC_INNER_START && dec_r == DEC_OUTER) begin
        iter_r <= iter_r + 1'b1;
      end
      if (dec_r == DEC_INNER_START) begin
        half_start_r <= 1'b1;
        half_outer_r <= 1'b0;
      end
      if ((dec_r == DEC_WAIT_BANK) && (dec_nxt == DEC_OUTER)) begin
        half_start_r <= 1'b1;
        half_outer_r <= 1'b1;
        half_seen_r  <= 1'b0;
        outer_seen_r <= 1'b0;
      end else if (dec_r == DEC_OUTER) begin
        half_seen_r  <= half_seen;
        outer_seen_r <= outer_seen;
      end
      if (i_outer_done) begin
        crc_ok_r   <= i_crc_ok;
        dec_same_r <= i_dec_same;
      end
    end
  end

  assign o_dec_job = dec_job_r;
  assign o_half_start = half_start_r;
  assign o_half_outer = half_outer_r;
  assign o_iter = iter_r;

  // Release the working bank at the end of decoding, or when its job is
  // dropped from the order queue undecoded
  assign o_decode_busy = (dec_r != DEC_IDLE);
  assign o_decode_end = (dec_r != DEC_IDLE) && (dec_nxt == DEC_IDLE);
  assign o_decode_bank = dec_bank_r;
  assign o_skip_valid = ord_pop && ord_head.in_bank && (dec_nxt == DEC_IDLE);
  assign o_skip_bank = ord_head.bank;

  // Hold the decision bank from a decoded result until fol_out has read it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbank_busy_r <= 1'b0;
    end else if (res_load && res_nxt.decoded) begin
      dbank_busy_r <= 1'b1;
    end else if (i_bank_released) begin
      dbank_busy_r <= 1'b0;
    end
  end

  // Form the result
  assign res_load = imm_pop || ((dec_r == DEC_FINISH) && !res_valid_r);

  always_comb begin
    res_nxt     = '0;
    res_nxt.ch  = ord_head.ch;
    res_nxt.seq = ord_head.seq;
    if (imm_pop) begin
      res_nxt.status = ord_head_abort ? STATUS_ABORTED : ord_head.status;
    end else if (dec_abort) begin
      res_nxt.ch     = dec_ch_r;
      res_nxt.seq    = dec_seq_r;
      res_nxt.status = STATUS_ABORTED;
    end else begin
      res_nxt.ch         = dec_ch_r;
      res_nxt.seq        = dec_seq_r;
      res_nxt.status     = crc_ok_r ? STATUS_OK : STATUS_CRC_FAIL;
      res_nxt.iterations = iter_r + 1'b1;
      res_nxt.crc_ok     = crc_ok_r;
      res_nxt.early_stop = (iter_r != '0) && crc_ok_r && dec_same_r;
      res_nxt.decoded    = 1'b1;
      res_nxt.k          = dec_job_r.k;
      res_nxt.num_syms   = dec_job_r.num_syms;
      res_nxt.snr        = dec_info_r.snr;
      res_nxt.freq       = dec_info_r.freq;
      res_nxt.timing     = dec_info_r.timing;
    end
  end

  // Hold the result until fol_out takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_r       <= '0;
    end else if (res_load) begin
      res_valid_r <= 1'b1;
      res_r       <= res_nxt;
    end else if (i_res_ready) begin
      res_valid_r <= 1'b0;
    end
  end

  // Pulse the result events one cycle after the load. They come from the
  // loaded result, because the status select is too deep for the port budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_new_r <= 1'b0;
    end else begin
      res_new_r <= res_load;
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res = res_r;
  assign o_evt_job_aborted = res_new_r && (res_r.status == STATUS_ABORTED);
  assign o_evt_fetch_err = res_new_r && (res_r.status == STATUS_FETCH_ERROR);

`ifndef SYNTHESIS
  // Number the jobs as they enter the order queue and follow each to its result
  int unsigned order_cnt;
  int unsigned ord_tag   [ORD_DEPTH];
  int unsigned dec_tag;
  int unsigned res_exp;
  int unsigned load_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_cnt <= 0;
      res_exp   <= 0;
    end else begin
      if (ord_push) begin
        ord_tag[ord_wr_ptr_r] <= order_cnt;
        order_cnt             <= order_cnt + 1;
      end
      if (dec_start) begin
        dec_tag <= ord_tag[ord_rd_ptr_r];
      end
      if (res_load) begin
        res_exp <= res_exp + 1;
      end
    end
  end

  // Every job in the order queue gives exactly one result, in order
  assign load_tag = imm_pop ? ord_tag[ord_rd_ptr_r] : dec_tag;

  a_res_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   res_load |-> load_tag == res_exp && res_exp < order_cnt)
  else
    $error(
        "fol_jobq_decode: result of job %0d, expected job %0d of %0d", load_tag, res_exp, order_cnt
    );

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ))
  else $error("fol_jobq_decode: result changed while offered");

  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ord_cnt_r <= ORD_CNT_W'(ORD_DEPTH))
  else $error("fol_jobq_decode: order queue count above depth");

  a_outer_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_half_start && o_half_outer |-> !dbank_busy_r)
  else $error("fol_jobq_decode: outer half started before the decision bank was released");
`endif

endmodule
