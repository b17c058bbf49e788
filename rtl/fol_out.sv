// Payload, status and completion writer

module fol_out
  import fol_pkg::*;
  import fol_regs_pkg::*;
  import fol_out_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  out_cfg_t                      i_cfg,
    // Results from fol_jobq
    input  logic                          i_res_valid,
    output logic                          o_res_ready,
    input  res_t                          i_res,
    // Decision bank reads
    output logic                          o_dec_rd_en,
    output logic     [PAYLOAD_ADDR_W-1:0] o_dec_rd_addr,
    input  logic                          i_dec_rd_valid,
    input  logic     [               7:0] i_dec_rd_data,
    output logic                          o_bank_released,
    // AXI write, ID 1
    output logic                          o_aw_valid,
    input  logic                          i_aw_ready,
    output axi_a_t                        o_aw,
    output logic                          o_w_valid,
    input  logic                          i_w_ready,
    output axi_w_t                        o_w,
    input  logic                          i_b_valid,
    output logic                          o_b_ready,
    // SLVERR and DECERR both count as errors, so RESP[0] is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [               1:0] i_b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Completion ring
    output logic     [    COMP_IDX_W-1:0] o_comp_head,
    // Quiesce
    input  logic                          i_quiesce,
    output logic                          o_idle,
    // Events
    output logic                          o_evt_job_done,
    output logic                          o_evt_out_err,
    output logic                          o_evt_early_stop,
    output logic                          o_evt_crc_fail
);

  localparam int BEAT_BYTES = AXI_STRB_W;

  // Control
  out_state_e                        state_r;
  out_state_e                        state_nxt;
  res_t                              res_r;
  res_t                              res_nxt;
  logic                              ring_full;
  logic        [     COMP_IDX_W-1:0] ring_used;
  logic        [     COMP_IDX_W-1:0] slot_mask;
  logic        [     COMP_IDX_W-1:0] head_r;
  logic        [     COMP_IDX_W-1:0] head_nxt;
  logic        [     COMP_IDX_W-1:0] slot_r;
  logic        [     COMP_IDX_W-1:0] slot_nxt;
  logic                              phase_r;
  logic                              phase_nxt;

  // Addresses and sizes
  logic        [     AXI_ADDR_W-1:0] payload_addr_r;
  logic        [     AXI_ADDR_W-1:0] payload_addr_nxt;
  logic        [     AXI_ADDR_W-1:0] status_addr_r;
  logic        [     AXI_ADDR_W-1:0] status_addr_nxt;
  logic        [     AXI_ADDR_W-1:0] comp_addr_r;
  logic        [     AXI_ADDR_W-1:0] comp_addr_nxt;
  logic        [PAYLOAD_BYTES_W-1:0] pay_bytes;
  logic                              has_payload;

  // Payload assembly
  logic        [PAYLOAD_BYTES_W-1:0] rd_issued_r;
  logic        [PAYLOAD_BYTES_W-1:0] rd_issued_nxt;
  logic        [PAYLOAD_BYTES_W-1:0] rd_recv_r;
  logic        [PAYLOAD_BYTES_W-1:0] rd_recv_nxt;
  logic        [PAYLOAD_BYTES_W-1:0] beat_base_r;
  logic        [PAYLOAD_BYTES_W-1:0] beat_base_nxt;
  logic        [PAYLOAD_BYTES_W-1:0] beat_end;
  logic        [     AXI_DATA_W-1:0] asm_r;
  logic        [     AXI_DATA_W-1:0] asm_nxt;
  logic                              rd_issue;
  logic                              beat_ready;
  logic                              released_r;
  logic                              released_nxt;

  // Status record
  status_rec_t                       status_rec;
  comp_entry_t                       comp_entry;
  logic        [                2:0] sts_beat_r;
  logic        [                2:0] sts_beat_nxt;

  // AXI channels
  logic                              aw_valid_r;
  logic                              aw_valid_nxt;
  axi_a_t                            aw_r;
  axi_a_t                            aw_nxt;
  logic                              aw_sent_r;
  logic                              aw_sent_nxt;
  logic                              w_sent_r;
  logic                              w_sent_nxt;
  logic                              burst_done;
  logic                              w_valid_r;
  logic                              w_valid_nxt;
  axi_w_t                            w_r;
  axi_w_t                            w_nxt;
  logic                              w_free;
  logic                              aw_fire;
  logic                              w_fire;
  logic                              b_fire;
  logic                              b_err;
  logic        [                1:0] data_b_r;
  logic        [                1:0] data_b_nxt;
  logic                              data_err_r;
  logic                              data_err_nxt;
  logic                              data_err_now;
  logic                              comp_err_r;
  logic                              comp_err_nxt;

  // Check for room in the completion ring. The difference wraps at 2^16.
  assign ring_used = head_r - i_cfg.comp_tail;
  assign ring_full = {1'b0, ring_used} >= ((COMP_IDX_W + 1)'(1) << i_cfg.comp_log2);
  assign slot_mask = COMP_IDX_W'((32'(1) << i_cfg.comp_log2) - 1);
  assign o_res_ready = state_r == OUT_IDLE && !i_quiesce && !ring_full;

  // Handshakes
  assign aw_fire = aw_valid_r && i_aw_ready;
  assign w_fire = w_valid_r && i_w_ready;
  assign b_fire = i_b_valid;
  assign b_err = i_b_resp[1];
  assign w_free = !w_valid_r || w_fire;
  assign pay_bytes = PAYLOAD_BYTES_W'(res_r.k >> 3);
  assign has_payload = res_r.decoded && pay_bytes != '0;
  assign burst_done = (aw_sent_r || aw_fire) && (w_sent_r || (w_fire && w_r.last));

  // Pull payload bytes for the beat being assembled
  assign beat_end = (beat_base_r + PAYLOAD_BYTES_W'(BEAT_BYTES) < pay_bytes) ?
      beat_base_r + PAYLOAD_BYTES_W'(BEAT_BYTES) : pay_bytes;
  assign rd_issue = state_r == OUT_PAYLOAD && rd_issued_r < beat_end;
  assign beat_ready = state_r == OUT_PAYLOAD && beat_base_r < pay_bytes && rd_recv_r == beat_end;

  // Lay out the status record and completion entry
  always_comb begin
    status_rec                            = '0;
    status_rec.num_syms                   = 16'(res_r.num_syms);
    status_rec.timing                     = res_r.timing;
    status_rec.freq                       = res_r.freq;
    status_rec.snr                        = res_r.snr;
    status_rec.k                          = 16'(res_r.k);
    status_rec.flags[STS_FLAG_CRC_OK]     = res_r.crc_ok;
    status_rec.flags[STS_FLAG_EARLY_STOP] = res_r.early_stop;
    status_rec.iterations                 = 8'(res_r.iterations);
    status_rec.seq                        = res_r.seq;
    status_rec.ch                         = 8'(res_r.ch);
    status_rec.status                     = 8'(res_r.status);
  end

  // The last data response can arrive in the cycle the entry is formed
  assign data_err_now = data_err_r || (b_fire && b_err && state_r != OUT_COMP);

  // Form the completion entry
  always_comb begin
    comp_entry                                     = '0;
    comp_entry.slot                                = slot_r;
    comp_entry.seq                                 = res_r.seq;
    comp_entry.ch                                  = 8'(res_r.ch);
    comp_entry.phase                               = phase_r;
    comp_entry.reserved_flags[COMP_FLAG_WRITE_ERR] = data_err_now;
    comp_entry.status                              = res_r.status;
  end

  // Sequence one result
  always_comb begin
    state_nxt        = state_r;
    res_nxt          = res_r;
    head_nxt         = head_r;
    slot_nxt         = slot_r;
    phase_nxt        = phase_r;
    payload_addr_nxt = payload_addr_r;
    status_addr_nxt  = status_addr_r;
    comp_addr_nxt    = comp_addr_r;
    rd_issued_nxt    = rd_issued_r;
    rd_recv_nxt      = rd_recv_r;
    beat_base_nxt    = beat_base_r;
    asm_nxt          = asm_r;
    released_nxt     = 1'b0;
    sts_beat_nxt     = sts_beat_r;
    aw_valid_nxt     = aw_valid_r && !aw_fire;
    aw_nxt           = aw_r;
    aw_sent_nxt      = aw_sent_r || aw_fire;
    w_sent_nxt       = w_sent_r || (w_fire && w_r.last);
    w_valid_nxt      = w_valid_r && !w_fire;
    w_nxt            = w_r;
    data_b_nxt       = data_b_r;
    data_err_nxt     = data_err_r;
    comp_err_nxt     = comp_err_r;

    // Count data responses
    if (b_fire && state_r != OUT_COMP) begin
      data_b_nxt   = data_b_r + 1'b1;
      data_err_nxt = data_err_r || b_err;
    end

    // Collect payload bytes
    if (rd_issue) begin
      rd_issued_nxt = rd_issued_r + 1'b1;
    end
    if (i_dec_rd_valid && state_r == OUT_PAYLOAD) begin
      asm_nxt[8*rd_recv_r[2:0]+:8] = i_dec_rd_data;
      rd_recv_nxt = rd_recv_r + 1'b1;
      released_nxt = rd_recv_r + 1'b1 == pay_bytes;
    end

    case (state_r)
      OUT_IDLE: begin
        if (o_res_ready && i_res_valid) begin
          res_nxt   = i_res;
          slot_nxt  = head_r & slot_mask;
          phase_nxt = !head_r[i_cfg.comp_log2];
          state_nxt = OUT_ADDR;
        end
      end

      // Place the records and open the first burst
      OUT_ADDR: begin
        payload_addr_nxt = i_cfg.payload_base + (AXI_ADDR_W'(slot_r) << 7);
        status_addr_nxt = i_cfg.status_base + (AXI_ADDR_W'(slot_r) << 5);
        comp_addr_nxt = i_cfg.comp_base + (AXI_ADDR_W'(slot_r) << 3);
        rd_issued_nxt = '0;
        rd_recv_nxt = '0;
        beat_base_nxt = '0;
        asm_nxt = '0;
        sts_beat_nxt = '0;
        data_b_nxt = '0;
        data_err_nxt = 1'b0;
        comp_err_nxt = 1'b0;
        aw_valid_nxt = 1'b1;
        aw_sent_nxt = 1'b0;
        w_sent_nxt = 1'b0;
        if (has_payload) begin
          aw_nxt.addr = payload_addr_nxt;
          aw_nxt.len  = AXI_LEN_W'((pay_bytes + PAYLOAD_BYTES_W'(BEAT_BYTES - 1)) >> 3) - 1'b1;
          state_nxt   = OUT_PAYLOAD;
        end else begin
          aw_nxt.addr = status_addr_nxt;
          aw_nxt.len  = AXI_LEN_W'(STATUS_BEATS - 1);
          state_nxt   = OUT_STATUS;
        end
      end

      // Payload burst
      OUT_PAYLOAD: begin
        if (beat_ready && w_free) begin
          w_valid_nxt = 1'b1;
          w_nxt.data  = asm_r;
          for (int b = 0; b < BEAT_BYTES; b++) begin
            w_nxt.strb[b] = beat_base_r + PAYLOAD_BYTES_W'(b) < pay_bytes;
          end
          w_nxt.last = beat_end == pay_bytes;
          asm_nxt = '0;
          beat_base_nxt = beat_base_r + PAYLOAD_BYTES_W'(BEAT_BYTES);
        end
        if (burst_done) begin
          aw_valid_nxt = 1'b1;
          aw_nxt.addr = status_addr_r;
          aw_nxt.len = AXI_LEN_W'(STATUS_BEATS - 1);
          aw_sent_nxt = 1'b0;
          w_sent_nxt = 1'b0;
          state_nxt = OUT_STATUS;
        end
      end

      // Status record burst
      OUT_STATUS: begin
        if (w_free && sts_beat_r < 3'(STATUS_BEATS)) begin
          w_valid_nxt  = 1'b1;
          w_nxt.data   = status_rec[AXI_DATA_W*sts_beat_r[1:0]+:AXI_DATA_W];
          w_nxt.strb   = '1;
          w_nxt.last   = sts_beat_r == 3'(STATUS_BEATS - 1);
          sts_beat_nxt = sts_beat_r + 1'b1;
        end
        if (burst_done) begin
          state_nxt = OUT_DATA_B;
        end
      end

      // Wait for every data response, then write the completion entry
      OUT_DATA_B: begin
        if (data_b_nxt == (has_payload ? 2'd2 : 2'd1)) begin
          aw_valid_nxt = 1'b1;
          aw_nxt.addr = comp_addr_r;
          aw_nxt.len = '0;
          aw_sent_nxt = 1'b0;
          w_valid_nxt = 1'b1;
          w_nxt.data = AXI_DATA_W'(comp_entry);
          w_nxt.strb = '1;
          w_nxt.last = 1'b1;
          w_sent_nxt = 1'b0;
          state_nxt = OUT_COMP;
        end
      end

      // Take the completion entry response. An error is counted and not
      // retried.
      OUT_COMP: begin
        if (b_fire) begin
          comp_err_nxt = b_err;
          state_nxt = OUT_DONE;
        end
      end

      // Publish the entry
      OUT_DONE: begin
        head_nxt  = head_r + 1'b1;
        state_nxt = OUT_IDLE;
      end

      default: state_nxt = OUT_IDLE;
    endcase
  end

  // Register the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= OUT_IDLE;
      head_r      <= '0;
      aw_valid_r  <= 1'b0;
      aw_sent_r   <= 1'b0;
      w_sent_r    <= 1'b0;
      w_valid_r   <= 1'b0;
      released_r  <= 1'b0;
      data_b_r    <= '0;
      data_err_r  <= 1'b0;
      comp_err_r  <= 1'b0;
      rd_issued_r <= '0;
      rd_recv_r   <= '0;
      beat_base_r <= '0;
      sts_beat_r  <= '0;
    end else begin
      state_r     <= state_nxt;
      head_r      <= head_nxt;
      aw_valid_r  <= aw_valid_nxt;
      aw_sent_r   <= aw_sent_nxt;
      w_sent_r    <= w_sent_nxt;
      w_valid_r   <= w_valid_nxt;
      released_r  <= released_nxt;
      data_b_r    <= data_b_nxt;
      data_err_r  <= data_err_nxt;
      comp_err_r  <= comp_err_nxt;
      rd_issued_r <= rd_issued_nxt;
      rd_recv_r   <= rd_recv_nxt;
      beat_base_r <= beat_base_nxt;
      sts_beat_r  <= sts_beat_nxt;
    end
  end

  // Load the datapath registers. The slot and phase are loaded with each
  // result before anything reads them, so they carry no reset.
  always_ff @(posedge i_clk) begin
    res_r          <= res_nxt;
    slot_r         <= slot_nxt;
    phase_r        <= phase_nxt;
    payload_addr_r <= payload_addr_nxt;
    status_addr_r  <= status_addr_nxt;
    comp_addr_r    <= comp_addr_nxt;
    asm_r          <= asm_nxt;
    aw_r           <= aw_nxt;
    w_r            <= w_nxt;
  end

  // Outputs
  assign o_dec_rd_en = rd_issue;
  assign o_dec_rd_addr = rd_issued_r[PAYLOAD_ADDR_W-1:0];
  assign o_bank_released = released_r;
  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;
  assign o_w_valid = w_valid_r;
  assign o_w = w_r;
  assign o_b_ready = 1'b1;
  assign o_comp_head = head_r;
  assign o_idle = state_r == OUT_IDLE;
  assign o_evt_job_done = state_r == OUT_DONE;
  assign o_evt_out_err = state_r == OUT_DONE && (data_err_r || comp_err_r);
  assign o_evt_early_stop = state_r == OUT_DONE && res_r.early_stop;
  assign o_evt_crc_fail = state_r == OUT_DONE && res_r.status == STATUS_CRC_FAIL;

`ifndef SYNTHESIS
  // Count results taken and published
  int unsigned taken_cnt;
  int unsigned done_cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_cnt <= 0;
      done_cnt  <= 0;
    end else begin
      if (i_res_valid && o_res_ready) begin
        taken_cnt <= taken_cnt + 1;
      end
      if (o_evt_job_done) begin
        done_cnt <= done_cnt + 1;
      end
    end
  end

  a_take_after_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && o_res_ready |-> done_cnt == taken_cnt)
  else $error("fol_out: result taken before the previous one was published");

  a_publish_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_job_done |-> done_cnt + 1 == taken_cnt)
  else $error("fol_out: publish %0d without a result in progress", done_cnt);

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && !o_res_ready |=> i_res_valid && $stable(
      i_res
  ))
  else $error("fol_out: result dropped or changed while waiting");

  a_payload_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && o_res_ready && i_res.decoded |->
                   i_res.k >= K_W'(MIN_K) && i_res.k <= K_W'(MAX_K) && i_res.k[2:0] == '0)
  else $error("fol_out: decoded result with an illegal K");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ))
  else $error("fol_out: AW dropped or changed while stalled");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("fol_out: W dropped or changed while stalled");

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid |-> ({1'b0, o_aw.addr[11:0]} +
                                   13'((32'(o_aw.len) + 1) * AXI_STRB_W)) <= 13'd4096)
  else $error("fol_out: write burst crosses 4 KB");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_b_valid |-> state_r inside {OUT_PAYLOAD, OUT_STATUS, OUT_DATA_B, OUT_COMP})
  else $error("fol_out: unexpected write response");

  a_dec_rd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dec_rd_valid |-> state_r == OUT_PAYLOAD && rd_recv_r < rd_issued_r)
  else $error("fol_out: decision byte without a request");

  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == OUT_DONE |-> !ring_full)
  else $error("fol_out: completion entry written into a full ring");
`endif

endmodule
