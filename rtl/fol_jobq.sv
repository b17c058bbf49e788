// Job queue, fetch and iteration control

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

  typedef enum logic [3:0] {
    HEAD_IDLE,
    HEAD_READ,
    HEAD_WAIT_BANK,
    HEAD_BASE,
    HEAD_ADDR,
    HEAD_FETCH,
    HEAD_RETURN,
    HEAD_ORDER
  } head_state_e;

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_INNER_START,
    DEC_INNER,
    DEC_WAIT_BANK,
    DEC_OUTER,
    DEC_FINISH
  } dec_state_e;

  // Queue
  logic                                    push;
  logic        [      IDX_W-1:0]           q_wr_ptr_r;
  logic        [      IDX_W-1:0]           q_rd_ptr_r;
  logic        [    Q_CNT_W-1:0]           q_cnt_r;
  logic        [      DEPTH-1:0][CH_W-1:0] q_ch_r;
  logic        [      DEPTH-1:0]           q_abort_r;
  logic                                    q_rd_en;
  qent_t                                   q_rd_data;
  qent_t                                   q_wr_data;

  // Queue head and fetch stage
  head_state_e                             head_r;
  head_state_e                             head_nxt;
  logic        [       CH_W-1:0]           cur_ch_r;
  qent_t                                   cur_r;
  logic                                    cur_abort_r;
  logic                                    cur_abort;
  logic                                    cur_has_bank_r;
  logic                                    cur_bank_r;
  logic        [ RING_OFF_W-1:0]           ring_page_r;
  logic        [AXI_ADDR_W-13:0]           ring_start_r;
  logic                                    fetch_start;
  logic                                    fetch_done;
  logic                                    fetch_err;
  logic                                    fetched_r;
  logic                                    fetch_err_r;
  hdr_t                                    fetch_hdr;
  logic                                    fetch_idle;
  logic        [  NUM_BANKS-1:0]           bank_busy_r;
  logic                                    bank_free;
  logic                                    bank_pick;
  bank_job_t                               bank_job_r     [NUM_BANKS];
  ord_tok_t                                head_tok;

  // Working banks
  logic                                    bank_wr_en;
  logic        [BANK_ADDR_W-1:0]           bank_wr_addr;
  logic        [     BANK_W-1:0]           bank_wr_data;
  logic        [     BANK_W-1:0]           bank_rd_data   [NUM_BANKS];
  logic                                    llr_bank_r;
  logic        [     LANE_W-1:0]           llr_lane_r;
  logic        [     BANK_W-1:0]           llr_word;

  // Result order queue
  ord_tok_t    [  ORD_DEPTH-1:0]           ord_r;
  logic        [  ORD_DEPTH-1:0]           ord_abort_r;
  logic        [  ORD_PTR_W-1:0]           ord_wr_ptr_r;
  logic        [  ORD_PTR_W-1:0]           ord_rd_ptr_r;
  logic        [  ORD_CNT_W-1:0]           ord_cnt_r;
  logic                                    ord_push;
  logic        [          K_W:0]           hdr_coded;
  logic                                    hdr_bad;
  logic                                    ord_pop;
  ord_tok_t                                ord_head;
  logic                                    ord_head_abort;

  // Decode sequencing
  dec_state_e                              dec_r;
  dec_state_e                              dec_nxt;
  logic                                    dec_bank_r;
  dec_job_t                                dec_job_r;
  res_info_t                               dec_info_r;
  logic        [       CH_W-1:0]           dec_ch_r;
  logic        [      SEQ_W-1:0]           dec_seq_r;
  logic                                    dec_abort_r;
  logic                                    dec_abort;
  logic        [     ITER_W-1:0]           iter_r;
  logic        [     ITER_W-1:0]           iter_limit;
  logic                                    half_start_r;
  logic                                    half_outer_r;
  logic                                    half_seen_r;
  logic                                    outer_seen_r;
  logic                                    half_seen;
  logic                                    outer_seen;
  logic                                    crc_ok_r;
  logic                                    dec_same_r;
  logic                                    crc_ok;
  logic                                    dec_same;
  logic                                    early;
  logic                                    last_iter;
  logic                                    dbank_busy_r;
  logic                                    dec_start;
  logic                                    imm_pop;

  // Result register
  logic                                    res_valid_r;
  res_t                                    res_r;
  logic                                    res_load;
  res_t                                    res_nxt;

  // Abort match on a channel
  function automatic logic abort_hit(input logic valid, input logic [CH_W-1:0] abort_ch,
                                     input logic [CH_W-1:0] ch);
    return valid && (abort_ch == ch);
  endfunction

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  assign o_job_ready = (q_cnt_r != Q_CNT_W'(DEPTH));
  assign push = i_job_valid && o_job_ready;
  assign q_wr_data = '{
          hdr_off: i_job.hdr_off,
          size: i_job.size,
          err: i_job.err,
          seq: i_job.seq
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_ptr_r <= '0;
      q_rd_ptr_r <= '0;
      q_cnt_r    <= '0;
    end else begin
      if (push) begin
        q_wr_ptr_r <= q_wr_ptr_r + 1'b1;
      end
      if (head_r == HEAD_READ) begin
        q_rd_ptr_r <= q_rd_ptr_r + 1'b1;
      end
      if (push && (head_r != HEAD_READ)) begin
        q_cnt_r <= q_cnt_r + 1'b1;
      end else if (!push && (head_r == HEAD_READ)) begin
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

  // The queue RAM has one port, so a push holds the head read off a cycle
  assign q_rd_en   = (head_r == HEAD_IDLE) && (q_cnt_r != '0) && !i_quiesce && !push;
  assign cur_abort = cur_abort_r || abort_hit(i_abort_valid, i_abort_ch, cur_ch_r);
  assign bank_free = !(&bank_busy_r);
  assign bank_pick = bank_busy_r[0];

  // Step the head entry through its fetch
  always_comb begin
    head_nxt = head_r;
    unique case (head_r)
      HEAD_IDLE: if (q_rd_en) head_nxt = HEAD_READ;
      HEAD_READ: head_nxt = HEAD_WAIT_BANK;
      HEAD_WAIT_BANK: begin
        if (cur_abort || cur_r.err) begin
          head_nxt = HEAD_RETURN;
        end else if (bank_free && !i_quiesce) begin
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
      cur_ch_r <= q_ch_r[q_rd_ptr_r];
      cur_r <= q_rd_data;
      cur_abort_r <= q_abort_r[q_rd_ptr_r] || abort_hit(
          i_abort_valid, i_abort_ch, q_ch_r[q_rd_ptr_r]
      );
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

  assign fetch_start = (head_r == HEAD_FETCH) && !fetched_r;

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
      if ((head_r == HEAD_WAIT_BANK) && (head_nxt == HEAD_BASE)) begin
        cur_has_bank_r <= 1'b1;
        cur_bank_r     <= bank_pick;
      end
      if ((head_r == HEAD_FETCH) && fetch_done) begin
        fetch_err_r <= fetch_err;
      end
    end
  end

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
      .o_bank_wr_en  (bank_wr_en),
      .o_bank_wr_addr(bank_wr_addr),
      .o_bank_wr_data(bank_wr_data),
      .o_idle        (fetch_idle)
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

  assign ord_push = (head_r == HEAD_ORDER) && (ord_cnt_r != ORD_CNT_W'(ORD_DEPTH));

  // Track bank ownership from fetch to the end of decoding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((head_r == HEAD_WAIT_BANK) && (head_nxt == HEAD_BASE) && (bank_pick == b[0])) begin
          bank_busy_r[b] <= 1'b1;
        end else if (ord_push && cur_has_bank_r && !head_tok.in_bank && (cur_bank_r == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end else if ((dec_r != DEC_IDLE) && (dec_nxt == DEC_IDLE) && (dec_bank_r == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end else if (ord_pop && ord_head.in_bank && (dec_nxt == DEC_IDLE) && (ord_head.bank == b[0])) begin
          bank_busy_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ord_push && head_tok.in_bank) begin
      bank_job_r[cur_bank_r] <= parse_header(fetch_hdr);
    end
  end

  // ---------------------------------------------------------------------------
  // Working banks
  // ---------------------------------------------------------------------------

  // Each bank is single-port, because the fetch fills it and the engine
  // reads it in different cycles.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                   rd_en;
    logic                   wr_en;
    logic [BANK_ADDR_W-1:0] addr;

    assign rd_en = i_llr_rd_en && (dec_bank_r == b[0]);
    assign wr_en = bank_wr_en && (cur_bank_r == b[0]);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_bank_r <= 1'b0;
      llr_lane_r <= '0;
    end else if (i_llr_rd_en) begin
      llr_bank_r <= dec_bank_r;
      llr_lane_r <= i_llr_rd_addr[LANE_W-1:0];
    end
  end

  assign llr_word = bank_rd_data[llr_bank_r];
  assign o_llr_rd_data = llr_word[llr_lane_r*LLR_W+:LLR_W];

  // ---------------------------------------------------------------------------
  // Result order queue
  // ---------------------------------------------------------------------------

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

  always_ff @(posedge i_clk) begin
    if (ord_push) begin
      ord_r[ord_wr_ptr_r] <= head_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode sequencing
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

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
  logic res_new_r;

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
  assign o_idle = fetch_idle;

`ifndef SYNTHESIS
  // Arrival tags follow each job to its ring return and its result
  int unsigned arrive_cnt;
  int unsigned q_tag      [    DEPTH];
  int unsigned cur_tag;
  int unsigned ord_tag    [ORD_DEPTH];
  int unsigned dec_tag;
  int unsigned free_exp;
  int unsigned res_exp;
  int unsigned load_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_cnt <= 0;
      free_exp   <= 0;
      res_exp    <= 0;
    end else begin
      if (push) begin
        q_tag[q_wr_ptr_r] <= arrive_cnt;
        arrive_cnt        <= arrive_cnt + 1;
      end
      if (head_r == HEAD_READ) begin
        cur_tag <= q_tag[q_rd_ptr_r];
      end
      if (o_free_valid && i_free_ready) begin
        a_free_order :
        assert (cur_tag == free_exp)
        else $error("fol_jobq: ring return of job %0d, expected job %0d", cur_tag, free_exp);
        free_exp <= free_exp + 1;
      end
      if (ord_push) begin
        ord_tag[ord_wr_ptr_r] <= cur_tag;
      end
      if (dec_start) begin
        dec_tag <= ord_tag[ord_rd_ptr_r];
      end
      if (res_load) begin
        res_exp <= res_exp + 1;
      end
    end
  end

  // Every accepted job gives exactly one result, in arrival order
  assign load_tag = imm_pop ? ord_tag[ord_rd_ptr_r] : dec_tag;

  a_res_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   res_load |-> load_tag == res_exp && res_exp < arrive_cnt)
  else
    $error("fol_jobq: result of job %0d, expected job %0d of %0d", load_tag, res_exp, arrive_cnt);

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ))
  else $error("fol_jobq: result changed while offered");

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free
  ))
  else $error("fol_jobq: ring return changed while offered");

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_cnt_r <= Q_CNT_W'(DEPTH))
  else $error("fol_jobq: queue count above depth");

  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ord_cnt_r <= ORD_CNT_W'(ORD_DEPTH))
  else $error("fol_jobq: order queue count above depth");

  a_outer_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_half_start && o_half_outer |-> !dbank_busy_r)
  else $error("fol_jobq: outer half started before the decision bank was released");

  a_llr_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_rd_en |-> bank_busy_r[dec_bank_r])
  else $error("fol_jobq: working bank read with no job in it");

  a_fetch_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bank_wr_en |-> cur_has_bank_r && !(dec_r != DEC_IDLE && dec_bank_r == cur_bank_r))
  else $error("fol_jobq: fetch into the bank being decoded");

  a_bank_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_llr_rd_en && bank_wr_en && (dec_bank_r == cur_bank_r)))
  else $error("fol_jobq: working bank read and written in one cycle");

  // Check that the head entry is taken in the cycle after its read
  logic q_read_r;

  always_ff @(posedge i_clk) begin
    q_read_r <= q_rd_en;
  end

  a_head_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == HEAD_READ |-> q_read_r)
  else $error("fol_jobq: head entry taken without a read in the cycle before");
`endif

endmodule
