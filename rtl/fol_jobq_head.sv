// Job queue head and fetch

module fol_jobq_head
  import fol_pkg::*;
  import fol_jobq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  jobq_cfg_t                    i_cfg,
    // Queue head entry
    input  logic                         i_queue_valid,
    input  logic                         i_push,
    output logic                         o_queue_rd_en,
    output logic                         o_queue_pop,
    input  qent_t                        i_entry,
    input  logic       [       CH_W-1:0] i_entry_ch,
    input  logic                         i_entry_abort,
    // Channel aborts
    input  logic                         i_abort_valid,
    input  logic       [       CH_W-1:0] i_abort_ch,
    // Working bank claim
    input  logic                         i_bank_free,
    input  logic                         i_bank_pick,
    output logic                         o_bank_claim,
    output logic                         o_has_bank,
    output logic                         o_bank,
    // Ring space returns
    output logic                         o_free_valid,
    input  logic                         i_free_ready,
    output ring_free_t                   o_free,
    // AXI read
    output logic                         o_ar_valid,
    input  logic                         i_ar_ready,
    output axi_a_t                       o_ar,
    input  logic                         i_r_valid,
    output logic                         o_r_ready,
    input  axi_r_t                       i_r,
    // Working bank writes
    output logic                         o_bank_wr_en,
    output logic       [BANK_ADDR_W-1:0] o_bank_wr_addr,
    output logic       [     BANK_W-1:0] o_bank_wr_data,
    // Jobs to the result order queue
    output logic                         o_order_valid,
    input  logic                         i_order_ready,
    output ord_tok_t                     o_order_entry,
    output bank_job_t                    o_order_job,
    // Quiesce
    input  logic                         i_quiesce,
    output logic                         o_idle
);

  // Head entry
  head_state_e                   head_r;
  head_state_e                   head_nxt;
  logic                          q_rd_en;
  logic        [       CH_W-1:0] cur_ch_r;
  qent_t                         cur_r;
  logic                          cur_abort_r;
  logic                          cur_abort;
  logic                          cur_has_bank_r;
  logic                          cur_bank_r;

  // Fetch
  logic        [ RING_OFF_W-1:0] ring_page_r;
  logic        [AXI_ADDR_W-13:0] ring_start_r;
  logic                          fetch_start;
  logic                          fetch_done;
  logic                          fetch_err;
  logic                          fetched_r;
  logic                          fetch_err_r;
  hdr_t                          fetch_hdr;

  // Order queue entry
  logic        [          K_W:0] hdr_coded;
  logic                          hdr_bad;
  ord_tok_t                      head_tok;
  logic                          ord_push;

  // The queue RAM has one port, so a push holds the head read off a cycle
  assign q_rd_en = (head_r == HEAD_IDLE) && i_queue_valid && !i_quiesce && !i_push;
  assign cur_abort = cur_abort_r || abort_hit(i_abort_valid, i_abort_ch, cur_ch_r);
  assign o_queue_rd_en = q_rd_en;
  assign o_queue_pop = (head_r == HEAD_READ);

  // Step the head entry through its fetch
  always_comb begin
    head_nxt = head_r;
    unique case (head_r)
      HEAD_IDLE: if (q_rd_en) head_nxt = HEAD_READ;
      HEAD_READ: head_nxt = HEAD_WAIT_BANK;
      HEAD_WAIT_BANK: begin
        if (cur_abort || cur_r.err) begin
          head_nxt = HEAD_RETURN;
        end else if (i_bank_free && !i_quiesce) begin
          head_nxt = HEAD_BASE;
        end
      end
      HEAD_BASE: head_nxt = HEAD_ADDR;
      HEAD_ADDR: head_nxt = HEAD_FETCH;
      HEAD_FETCH: if (fetch_done) head_nxt = HEAD_RETURN;
      HEAD_RETURN: if (i_free_ready) head_nxt = HEAD_ORDER;
      HEAD_ORDER: if (ord_push) head_nxt = HEAD_IDLE;
      default: head_nxt = HEAD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= HEAD_IDLE;
    end else begin
      head_r <= head_nxt;
    end
  end

  // Capture the head entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_ch_r    <= '0;
      cur_r       <= '0;
      cur_abort_r <= 1'b0;
    end else if (head_r == HEAD_READ) begin
      cur_ch_r <= i_entry_ch;
      cur_r <= i_entry;
      cur_abort_r <= i_entry_abort || abort_hit(i_abort_valid, i_abort_ch, i_entry_ch);
    end else if (cur_abort) begin
      cur_abort_r <= 1'b1;
    end
  end

  // Form the channel's ring page over two cycles, the base being page-aligned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_page_r  <= '0;
      ring_start_r <= '0;
    end else if (head_r == HEAD_BASE) begin
      ring_page_r <= RING_OFF_W'(cur_ch_r * i_cfg.ring_size);
    end else if (head_r == HEAD_ADDR) begin
      ring_start_r <= i_cfg.ring_base[AXI_ADDR_W-1:12] + (AXI_ADDR_W - 12)'(ring_page_r);
    end
  end

  assign fetch_start  = (head_r == HEAD_FETCH) && !fetched_r;
  assign o_bank_claim = (head_r == HEAD_WAIT_BANK) && (head_nxt == HEAD_BASE);

  // Track the fetch and the claimed bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_r      <= 1'b0;
      fetch_err_r    <= 1'b0;
      cur_has_bank_r <= 1'b0;
      cur_bank_r     <= 1'b0;
    end else begin
      if (head_r == HEAD_READ) begin
        fetched_r      <= 1'b0;
        fetch_err_r    <= 1'b0;
        cur_has_bank_r <= 1'b0;
      end
      if (fetch_start) begin
        fetched_r <= 1'b1;
      end
      if (o_bank_claim) begin
        cur_has_bank_r <= 1'b1;
        cur_bank_r     <= i_bank_pick;
      end
      if ((head_r == HEAD_FETCH) && fetch_done) begin
        fetch_err_r <= fetch_err;
      end
    end
  end

  assign o_has_bank = cur_has_bank_r;
  assign o_bank = cur_bank_r;

  fol_jobq_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (fetch_start),
      .i_ring_addr   ({ring_start_r, 12'h000}),
      .i_ring_beats  ({i_cfg.ring_size, 9'h000}),
      .i_off_beats   (RING_BEATS_W'({cur_r.hdr_off, 2'b00})),
      .i_job_beats   ({cur_r.size, 2'b00}),
      .i_stop        (cur_abort),
      .i_quiesce     (i_quiesce),
      .o_done        (fetch_done),
      .o_err         (fetch_err),
      .o_hdr         (fetch_hdr),
      .o_ar_valid    (o_ar_valid),
      .i_ar_ready    (i_ar_ready),
      .o_ar          (o_ar),
      .i_r_valid     (i_r_valid),
      .o_r_ready     (o_r_ready),
      .i_r           (i_r),
      .o_bank_wr_en  (o_bank_wr_en),
      .o_bank_wr_addr(o_bank_wr_addr),
      .o_bank_wr_data(o_bank_wr_data),
      .o_idle        (o_idle)
  );

  // Return the reservation
  assign o_free_valid = (head_r == HEAD_RETURN);
  assign o_free = '{ch: cur_ch_r, size: cur_r.size};

  // Refuse a header the decoder cannot hold, because a corrupted ring word
  // must not hang the decoder or widen a payload burst past its slot
  assign hdr_coded = {fetch_hdr.k[K_W-1:0], 1'b0} + (K_W + 1)'(2 * (CRC_BITS + TAIL_BITS));
  assign hdr_bad = (fetch_hdr.k < 16'(MIN_K)) || (fetch_hdr.k > 16'(MAX_K)) ||
      (fetch_hdr.k[2:0] != 3'd0) || (fetch_hdr.num_syms > 16'(MAX_SYMS)) ||
      (fetch_hdr.f1 >= 16'(hdr_coded)) || (fetch_hdr.f2 >= 16'(hdr_coded));

  // Queue the job for its result, in arrival order
  always_comb begin
    head_tok = '{
        in_bank: 1'b0,
        bank: cur_bank_r,
        ch: cur_ch_r,
        seq: cur_r.seq,
        status: STATUS_OK
    };
    if (cur_abort) begin
      head_tok.status = STATUS_ABORTED;
    end else if (cur_r.err) begin
      head_tok.status = STATUS_SPILL_ERROR;
    end else if (fetch_err_r || hdr_bad) begin
      head_tok.status = STATUS_FETCH_ERROR;
    end else begin
      head_tok.in_bank = 1'b1;
    end
  end

  assign o_order_valid = (head_r == HEAD_ORDER);
  assign ord_push = o_order_valid && i_order_ready;
  assign o_order_entry = head_tok;
  assign o_order_job = parse_header(fetch_hdr);

`ifndef SYNTHESIS
  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free
  ))
  else $error("fol_jobq_head: ring return changed while offered");

  // Check that the head entry is taken in the cycle after its read
  logic q_read_r;

  always_ff @(posedge i_clk) begin
    q_read_r <= q_rd_en;
  end

  a_head_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == HEAD_READ |-> q_read_r)
  else $error("fol_jobq_head: head entry taken without a read in the cycle before");
`endif

endmodule
