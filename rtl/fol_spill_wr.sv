// Spill write queue and AXI write engine

module fol_spill_wr
  import fol_pkg::*;
  import fol_spill_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic     [ AXI_ADDR_W-13:0] i_ring_page,
    input  logic     [ RING_SIZE_W-1:0] i_ring_size,
    input  logic                        i_quiesce,
    // Requests from the token path
    input  logic                        i_req_valid,
    input  wr_req_t                     i_req,
    input  logic                        i_hdr_valid,
    input  hdr_buf_t                    i_hdr,
    output logic     [             4:0] o_req_free,
    output logic                        o_hdr_free,
    // Lookups by channel
    input  logic     [        CH_W-1:0] i_busy_ch,
    output logic                        o_busy,
    input  logic     [        CH_W-1:0] i_wait_ch,
    input  logic                        i_wait_sub,
    output logic                        o_wait,
    // Channel abort marks header writes
    input  logic                        i_abort_valid,
    input  logic     [        CH_W-1:0] i_abort_ch,
    // Staging buffer read
    input  logic                        i_stage_ok,
    output logic                        o_stage_rd,
    output logic     [STAGE_ADDR_W-1:0] o_stage_addr,
    input  logic     [     STAGE_W-1:0] i_stage_data,
    // AXI write
    output logic                        o_aw_valid,
    input  logic                        i_aw_ready,
    output axi_a_t                      o_aw,
    output logic                        o_w_valid,
    input  logic                        i_w_ready,
    output axi_w_t                      o_w,
    output logic                        o_wr_priority,
    input  logic                        i_b_valid,
    output logic                        o_b_ready,
    input  logic                        i_b_err,
    // Response results
    output logic                        o_err_valid,
    output logic     [        CH_W-1:0] o_err_ch,
    output logic                        o_done_valid,
    input  logic                        i_done_ready,
    output wr_trk_t                     o_done,
    output logic                        o_done_err,
    output logic                        o_idle
);

  localparam int REQ_PTR_W = $clog2(REQ_DEPTH);
  localparam int HDR_PTR_W = $clog2(HDR_DEPTH);
  localparam int HDR_BUF_W = $bits(hdr_buf_t);
  localparam int TRK_PTR_W = $clog2(TRK_DEPTH);
  localparam int TRK_CNT_W = $clog2(TRK_DEPTH + 1);
  localparam int HDR_TRK_PTR_W = $clog2(HDR_TRK_DEPTH);
  localparam int HDR_TRK_CNT_W = $clog2(HDR_TRK_DEPTH + 1);
  localparam int BEAT_W = 2;
  localparam int RING_PROD_W = CH_W + RING_SIZE_W;

  // Write queue
  wr_req_t    [    REQ_DEPTH-1:0] req_r;
  logic       [    REQ_DEPTH-1:0] req_live_r;
  logic       [    REQ_PTR_W-1:0] req_head_r;
  logic       [    REQ_PTR_W-1:0] req_tail_r;
  logic       [      REQ_PTR_W:0] req_count_r;
  wr_req_t                        req_head;
  logic                           req_pop;

  // Header buffers
  logic       [    HDR_PTR_W-1:0] hdr_head_r;
  logic       [    HDR_PTR_W-1:0] hdr_tail_r;
  logic       [      HDR_PTR_W:0] hdr_count_r;
  logic                           hdr_rd;
  hdr_buf_t                       hdr_rd_data;
  logic                           hdr_pop;

  // Writes awaiting response
  wr_sent_t   [    TRK_DEPTH-1:0] trk_r;
  logic       [    TRK_DEPTH-1:0] trk_live_r;
  logic       [    TRK_PTR_W-1:0] trk_head_r;
  logic       [    TRK_PTR_W-1:0] trk_tail_r;
  logic       [    TRK_CNT_W-1:0] trk_count_r;
  wr_sent_t                       trk_head;
  logic                           trk_push;
  logic                           trk_pop;
  logic                           b_fire;

  // Header writes awaiting response
  wr_trk_t    [HDR_TRK_DEPTH-1:0] hdr_trk_r;
  logic       [HDR_TRK_PTR_W-1:0] hdr_trk_head_r;
  logic       [HDR_TRK_PTR_W-1:0] hdr_trk_tail_r;
  logic       [HDR_TRK_CNT_W-1:0] hdr_trk_count_r;
  logic                           hdr_trk_push;
  logic                           hdr_trk_pop;

  // Channel lookup
  logic                           busy_hit;
  logic                           busy_r;

  // Engine
  eng_state_e                     state_r;
  wr_req_t                        cur_r;
  logic       [      STAGE_W-1:0] half_r;
  logic       [  RING_PROD_W-1:0] prod_r;
  logic       [   AXI_ADDR_W-1:0] addr_r;
  logic                           aw_done_r;
  logic                           w_done_r;
  logic                           send_done;
  logic       [       BEAT_W-1:0] beat_r;
  logic       [       BEAT_W-1:0] last_beat;
  logic                           aw_fire;
  logic                           w_fire;
  logic                           w_last;
  logic                           start;
  logic       [      REQ_PTR_W:0] eng_reqs;
  hdr_buf_t                       hdr_cur_r;
  logic       [            255:0] hdr_image;
  // Only the sequence number is read back from the buffered header
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                           hdr_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   AXI_DATA_W-1:0] half_beat;

  assign req_head   = req_r[req_head_r];
  assign trk_head   = trk_r[trk_head_r];
  assign o_req_free = 5'(REQ_DEPTH) - 5'(req_count_r);
  assign o_hdr_free = (hdr_count_r != (HDR_PTR_W + 1)'(HDR_DEPTH));

  // Look up waiting halves and busy channels
  always_comb begin
    busy_hit = (state_r != ENG_IDLE) && (cur_r.ch == i_busy_ch);
    o_wait   = 1'b0;
    for (int i = 0; i < REQ_DEPTH; i++) begin
      if (req_live_r[i] && req_r[i].ch == i_busy_ch) begin
        busy_hit = 1'b1;
      end
      if (req_live_r[i] && !req_r[i].is_hdr && req_r[i].ch == i_wait_ch
          && req_r[i].sub == i_wait_sub) begin
        o_wait = 1'b1;
      end
    end
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (trk_live_r[i] && trk_r[i].ch == i_busy_ch) begin
        busy_hit = 1'b1;
      end
    end
  end

  // Register the busy lookup, which fol_spill reads only at PH_CALC. No
  // request enters the queue in the cycle before, so the registered result
  // differs only for a write answered in that cycle, which still counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_hit;
    end
  end

  assign o_busy = busy_r;

  // Take the next write when the staging port and the response slots are free
  assign start = (state_r == ENG_IDLE) && (req_count_r != '0) && !i_quiesce
      && (trk_count_r != TRK_CNT_W'(TRK_DEPTH))
      && (req_head.is_hdr ? (hdr_trk_count_r != HDR_TRK_CNT_W'(HDR_TRK_DEPTH)) : i_stage_ok);
  assign req_pop = start;
  assign o_stage_rd = start && !req_head.is_hdr;
  assign o_stage_addr = {req_head.ch, req_head.sub};
  assign hdr_rd = start && req_head.is_hdr;

  // Claim the write port while four or more writes wait. Not under quiesce,
  // because the queue is then frozen and fol_out must be able to finish, and
  // not while a tracker is full, because no write can start then.
  assign eng_reqs = req_count_r + (REQ_PTR_W + 1)'(state_r != ENG_IDLE);
  assign o_wr_priority = !i_quiesce && (eng_reqs >= (REQ_PTR_W + 1)'(PRIORITY_REQS))
      && (trk_count_r != TRK_CNT_W'(TRK_DEPTH))
      && (hdr_trk_count_r != HDR_TRK_CNT_W'(HDR_TRK_DEPTH));

  // Maintain the write queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_live_r  <= '0;
      req_head_r  <= '0;
      req_tail_r  <= '0;
      req_count_r <= '0;
    end else begin
      if (i_req_valid) begin
        req_live_r[req_tail_r] <= 1'b1;
        req_tail_r <= req_tail_r + 1'b1;
      end
      if (req_pop) begin
        req_live_r[req_head_r] <= 1'b0;
        req_head_r <= req_head_r + 1'b1;
      end
      req_count_r <= req_count_r + (REQ_PTR_W + 1)'(i_req_valid) - (REQ_PTR_W + 1)'(req_pop);
    end
  end

  // Queue entries and abort marks on header writes
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < REQ_DEPTH; i++) begin
      if (i_abort_valid && req_r[i].is_hdr && req_r[i].ch == i_abort_ch) begin
        req_r[i].aborted <= 1'b1;
      end
    end
    if (i_req_valid) begin
      req_r[req_tail_r] <= i_req;
    end
  end

  // Maintain the header buffers. A buffer is free again in the cycle after
  // its read, once the engine has its own copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_head_r  <= '0;
      hdr_tail_r  <= '0;
      hdr_count_r <= '0;
    end else begin
      if (i_hdr_valid) begin
        hdr_tail_r <= hdr_tail_r + 1'b1;
      end
      if (hdr_pop) begin
        hdr_head_r <= hdr_head_r + 1'b1;
      end
      hdr_count_r <= hdr_count_r + (HDR_PTR_W + 1)'(i_hdr_valid) - (HDR_PTR_W + 1)'(hdr_pop);
    end
  end

  fol_ram_1r1w #(
      .DEPTH(HDR_DEPTH),
      .WIDTH(HDR_BUF_W)
  ) u_hdr_ram (
      .i_clk    (i_clk),
      .i_rd_en  (hdr_rd),
      .i_rd_addr(hdr_head_r),
      .o_rd_data(hdr_rd_data),
      .i_wr_en  (i_hdr_valid),
      .i_wr_addr(hdr_tail_r),
      .i_wr_data(i_hdr)
  );

  // Run one write at a time: data, address, then AW and W together
  assign last_beat = cur_r.is_hdr ? BEAT_W'(3) : BEAT_W'(1);
  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;
  assign w_last = (beat_r == last_beat);
  assign send_done = (state_r == ENG_SEND) && (aw_done_r || aw_fire)
      && (w_done_r || (w_fire && w_last));

  // Step the engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ENG_IDLE;
      cur_r     <= '0;
      aw_done_r <= 1'b0;
      w_done_r  <= 1'b0;
      beat_r    <= '0;
    end else begin
      if (i_abort_valid && cur_r.is_hdr && cur_r.ch == i_abort_ch) begin
        cur_r.aborted <= 1'b1;
      end
      case (state_r)
        ENG_IDLE: begin
          if (start) begin
            cur_r   <= req_head;
            state_r <= ENG_DATA;
            if (i_abort_valid && req_head.is_hdr && req_head.ch == i_abort_ch) begin
              cur_r.aborted <= 1'b1;
            end
          end
        end
        ENG_DATA: begin
          state_r <= ENG_ADDR;
        end
        ENG_ADDR: begin
          state_r   <= ENG_SEND;
          aw_done_r <= 1'b0;
          w_done_r  <= 1'b0;
          beat_r    <= '0;
        end
        ENG_SEND: begin
          if (aw_fire) begin
            aw_done_r <= 1'b1;
          end
          if (w_fire) begin
            beat_r <= beat_r + 1'b1;
            if (w_last) begin
              w_done_r <= 1'b1;
            end
          end
          if (send_done) begin
            state_r <= ENG_IDLE;
          end
        end
        default: state_r <= ENG_IDLE;
      endcase
    end
  end

  // Capture the half or the header and form the address
  always_ff @(posedge i_clk) begin
    if (state_r == ENG_DATA) begin
      half_r <= i_stage_data;
      prod_r <= cur_r.ch * i_ring_size;
    end
    if (hdr_pop) begin
      hdr_cur_r <= hdr_rd_data;
    end
    if (state_r == ENG_ADDR) begin
      addr_r <= {i_ring_page, 12'b0} + AXI_ADDR_W'({prod_r, 12'b0})
          + AXI_ADDR_W'({cur_r.pos, cur_r.sub, 4'b0});
    end
  end

  // Sign-extend eight LLRs of the half into one beat
  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      half_beat[8*i+:8] = {
        {(8 - LLR_W) {half_r[(int'(beat_r[0])*AXI_STRB_W+i)*LLR_W+LLR_W-1]}},
        half_r[(int'(beat_r[0])*AXI_STRB_W+i)*LLR_W+:LLR_W]
      };
    end
  end

  assign hdr_pop = (state_r == ENG_DATA) && cur_r.is_hdr;
  assign hdr_image = {{(256 - HDR_BODY_W) {1'b0}}, hdr_cur_r.body};
  assign hdr_cur = hdr_image;

  assign o_aw_valid = (state_r == ENG_SEND) && !aw_done_r;
  assign o_aw.addr = addr_r;
  assign o_aw.len = cur_r.is_hdr ? AXI_LEN_W'(3) : AXI_LEN_W'(1);
  assign o_w_valid = (state_r == ENG_SEND) && !w_done_r;
  assign o_w.data = cur_r.is_hdr ? hdr_image[AXI_DATA_W*beat_r+:AXI_DATA_W] : half_beat;
  assign o_w.strb = '1;
  assign o_w.last = w_last;

  // Record each write at its address handshake. Responses of ID 0 come in
  // order, so the oldest write is the one answered, and the oldest header
  // entry belongs to it when it is a header.
  assign trk_push = aw_fire;
  assign hdr_trk_push = aw_fire && cur_r.is_hdr;
  assign b_fire = i_b_valid && o_b_ready;
  assign trk_pop = b_fire && (trk_count_r != '0);
  assign hdr_trk_pop = trk_pop && trk_head.is_hdr;
  assign o_b_ready = (trk_count_r == '0) || !trk_head.is_hdr || i_done_ready;

  // Track the writes awaiting response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_live_r  <= '0;
      trk_head_r  <= '0;
      trk_tail_r  <= '0;
      trk_count_r <= '0;
    end else begin
      if (trk_push) begin
        trk_live_r[trk_tail_r] <= 1'b1;
        trk_tail_r <= (trk_tail_r == TRK_PTR_W'(TRK_DEPTH - 1)) ? '0 : trk_tail_r + 1'b1;
      end
      if (trk_pop) begin
        trk_live_r[trk_head_r] <= 1'b0;
        trk_head_r <= (trk_head_r == TRK_PTR_W'(TRK_DEPTH - 1)) ? '0 : trk_head_r + 1'b1;
      end
      trk_count_r <= trk_count_r + TRK_CNT_W'(trk_push) - TRK_CNT_W'(trk_pop);
    end
  end

  // Store the channel of each write
  always_ff @(posedge i_clk) begin
    if (trk_push) begin
      trk_r[trk_tail_r].ch <= cur_r.ch;
      trk_r[trk_tail_r].is_hdr <= cur_r.is_hdr;
    end
  end

  // Track the header writes awaiting response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_trk_head_r  <= '0;
      hdr_trk_tail_r  <= '0;
      hdr_trk_count_r <= '0;
    end else begin
      if (hdr_trk_push) begin
        hdr_trk_tail_r <= (hdr_trk_tail_r == HDR_TRK_PTR_W'(HDR_TRK_DEPTH - 1)) ?
            '0 : hdr_trk_tail_r + 1'b1;
      end
      if (hdr_trk_pop) begin
        hdr_trk_head_r <= (hdr_trk_head_r == HDR_TRK_PTR_W'(HDR_TRK_DEPTH - 1)) ?
            '0 : hdr_trk_head_r + 1'b1;
      end
      hdr_trk_count_r <= hdr_trk_count_r + HDR_TRK_CNT_W'(hdr_trk_push)
          - HDR_TRK_CNT_W'(hdr_trk_pop);
    end
  end

  // Mark the header writes of an aborted channel
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < HDR_TRK_DEPTH; i++) begin
      if (i_abort_valid && hdr_trk_r[i].ch == i_abort_ch) begin
        hdr_trk_r[i].aborted <= 1'b1;
      end
    end
    if (hdr_trk_push) begin
      hdr_trk_r[hdr_trk_tail_r].ch <= cur_r.ch;
      hdr_trk_r[hdr_trk_tail_r].is_hdr <= 1'b1;
      hdr_trk_r[hdr_trk_tail_r].aborted <= cur_r.aborted
          || (i_abort_valid && cur_r.ch == i_abort_ch);
      hdr_trk_r[hdr_trk_tail_r].hdr_off <= cur_r.pos;
      hdr_trk_r[hdr_trk_tail_r].size <= hdr_cur_r.size;
      hdr_trk_r[hdr_trk_tail_r].seq <= hdr_cur.seq;
    end
  end

  // Report responses
  assign o_err_valid = b_fire && i_b_err;
  assign o_err_ch = trk_head.ch;
  assign o_done_valid = i_b_valid && (trk_count_r != '0) && trk_head.is_hdr;
  assign o_done = hdr_trk_r[hdr_trk_head_r];
  assign o_done_err = i_b_err;
  assign o_idle = (state_r == ENG_IDLE) && (trk_count_r == '0);

`ifndef SYNTHESIS
  a_b_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> trk_count_r != '0)
  else $error("fol_spill_wr: write response with no write outstanding");

  a_req_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_req_valid |-> (req_count_r != (REQ_PTR_W + 1)'(REQ_DEPTH)) || req_pop)
  else $error("fol_spill_wr: write queue overflow");

  a_hdr_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_hdr_valid |-> hdr_count_r != (HDR_PTR_W + 1)'(HDR_DEPTH))
  else $error("fol_spill_wr: header buffer overflow");

  a_hdr_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_rd |-> hdr_count_r != '0)
  else $error("fol_spill_wr: header write without a header");

  a_hdr_rd_wr_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hdr_rd && i_hdr_valid |-> hdr_head_r != hdr_tail_r)
  else $error("fol_spill_wr: header buffer written in the cycle of its read");

  a_trk_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk_push |-> trk_count_r != TRK_CNT_W'(TRK_DEPTH))
  else $error("fol_spill_wr: more than %0d writes awaiting response", TRK_DEPTH);

  a_hdr_trk_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hdr_trk_push |-> hdr_trk_count_r != HDR_TRK_CNT_W'(HDR_TRK_DEPTH))
  else $error("fol_spill_wr: more than %0d header writes awaiting response", HDR_TRK_DEPTH);

  a_hdr_trk_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   TRK_CNT_W'(hdr_trk_count_r) <= trk_count_r)
  else $error("fol_spill_wr: more header entries than writes awaiting response");

  a_done_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done_valid |-> hdr_trk_count_r != '0 && o_done.ch == trk_head.ch)
  else $error("fol_spill_wr: header response of channel %0d without its header entry", trk_head.ch);

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid |-> (13'(o_aw.addr[11:0]) + 13'((32'(o_aw.len) + 1) * AXI_STRB_W))
                   <= 13'd4096)
  else $error("fol_spill_wr: write crosses 4 KB");

  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid |-> o_aw.addr[3:0] == 4'd0 && (o_aw.len == 1 || o_aw.addr[4] == 1'b0))
  else $error("fol_spill_wr: misaligned write");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ))
  else $error("fol_spill_wr: AW changed while stalled");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("fol_spill_wr: W changed while stalled");

  // Check that a half or a header is captured in the cycle after its read
  logic stage_rd_r;
  logic hdr_rd_r;

  always_ff @(posedge i_clk) begin
    stage_rd_r <= o_stage_rd;
    hdr_rd_r   <= hdr_rd;
  end

  a_half_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ENG_DATA && !cur_r.is_hdr |-> stage_rd_r)
  else $error("fol_spill_wr: half of channel %0d captured without its staging read", cur_r.ch);

  a_hdr_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_pop |-> hdr_rd_r)
  else $error("fol_spill_wr: header of channel %0d captured without its buffer read", cur_r.ch);

  // Check that every queued header request has its buffer written
  logic [REQ_PTR_W:0] hdr_reqs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_reqs <= '0;
    end else begin
      hdr_reqs <= hdr_reqs + (REQ_PTR_W + 1)'(i_req_valid && i_req.is_hdr) - (REQ_PTR_W + 1)'(hdr_rd);
    end
  end

  a_hdr_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (REQ_PTR_W + 1)'(hdr_count_r) >= hdr_reqs)
  else $error("fol_spill_wr: header request queued before its buffer was written");
`endif

endmodule
