// Interleaver, extrinsic store and decision bank

module fol_ilv
  import fol_pkg::*;
  import fol_ilv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Half-iteration control. Only K, f1 and f2 of the job are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_job_t                      i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_half_start,
    input  logic                          i_half_outer,
    input  logic     [        ITER_W-1:0] i_iter,
    input  logic                          i_half_done,
    // Engine side
    input  logic                          i_apri_rd_en,
    input  logic     [       CODED_W-1:0] i_apri_rd_idx,
    output logic     [         EXT_W-1:0] o_apri_rd_data,
    input  logic                          i_ext_wr_en,
    input  logic     [       CODED_W-1:0] i_ext_wr_idx,
    input  logic     [         EXT_W-1:0] i_ext_wr_data,
    input  logic                          i_dec_wr_en,
    input  logic     [           K_W-1:0] i_dec_wr_idx,
    input  logic                          i_dec_wr_bit,
    // Outer half outcome
    output logic                          o_outer_done,
    output logic                          o_crc_ok,
    output logic                          o_dec_same,
    // Payload reads by fol_out
    input  logic                          i_dec_rd_en,
    input  logic     [PAYLOAD_ADDR_W-1:0] i_dec_rd_addr,
    output logic                          o_dec_rd_valid,
    output logic     [               7:0] o_dec_rd_data,
    // Profile checker
    input  logic                          i_chk_start,
    input  prof_t                         i_chk_prof,
    output logic                          o_chk_done,
    output logic                          o_chk_ok
);

  localparam int EXT_ADDR_W = $clog2(EXT_DEPTH);
  localparam int SNAP_SLOT_W = $clog2(SNAP_DEPTH);
  localparam int BYTE_W = $clog2(WIN_BYTES);

  // Half state
  logic                        outer_r;
  logic                        zero_apri_r;
  logic      [    CODED_W-1:0] n_r;
  logic      [      QPP_W-1:0] two_f2_r;
  logic      [        K_W-1:0] info_bits_r;
  logic      [    CODED_W-1:0] n_job;
  logic      [      QPP_W-1:0] two_f2_job;
  logic      [      QPP_W-1:0] g0_job;

  // Read-side generator
  logic      [    CODED_W-1:0] rd_idx_r;
  logic      [      QPP_W-1:0] pi_r;
  logic      [      QPP_W-1:0] g_r;
  logic      [      QPP_W-1:0] g_prev_r;
  logic                        rd_outer;
  logic                        rd_win_top;

  // Window snapshots, one slot per window number modulo SNAP_DEPTH
  qpp_snap_t                   snap_r          [SNAP_DEPTH];
  logic      [ SNAP_DEPTH-1:0] snap_valid_r;
  logic      [SNAP_SLOT_W-1:0] snap_wr_slot;
  logic      [SNAP_SLOT_W-1:0] snap_rd_slot;
  logic                        snap_push;
  logic                        snap_pop;
  qpp_snap_t                   snap_head;

  // Write-side generator
  logic                        wr_top_r;
  logic      [      QPP_W-1:0] pi_w_r;
  logic      [      QPP_W-1:0] g_w_r;
  logic      [    CODED_W-1:0] wr_idx_exp_r;
  logic                        wr_outer;
  logic      [      QPP_W-1:0] wr_pi;
  logic      [      QPP_W-1:0] wr_g;

  // Extrinsic store ports
  logic      [ EXT_ADDR_W-1:0] ext_rd_addr;
  logic      [ EXT_ADDR_W-1:0] ext_wr_addr;
  logic      [      EXT_W-1:0] ext_rd_data;
  logic                        ext_wr_en_r;
  logic      [ EXT_ADDR_W-1:0] ext_wr_addr_r;
  logic      [      EXT_W-1:0] ext_wr_data_r;

  // Decision collection and flush
  logic                        dec_take;
  logic      [      WIN_W-1:0] dec_win;
  logic                        col_valid_r;
  logic      [      WIN_W-1:0] col_win_r;
  logic      [        WIN-1:0] col_bits_r;
  logic                        col_handover;
  logic                        col_down;
  logic                        hold_valid_r;
  logic      [      WIN_W-1:0] hold_win_r;
  logic      [        WIN-1:0] hold_bits_r;
  logic                        hold_handover;
  logic      [      WIN_W-1:0] fl_src_win;
  logic      [        WIN-1:0] fl_src_bits;
  logic                        fl_busy_r;
  logic      [      WIN_W-1:0] fl_win_r;
  logic      [        WIN-1:0] fl_bits_r;
  logic      [       BYTE_W:0] fl_bytes_r;
  logic      [       BYTE_W:0] fl_rd_cnt_r;
  logic      [       BYTE_W:0] fl_done_cnt_r;
  logic                        fl_rd_en;
  logic      [ DEC_ADDR_W-1:0] fl_rd_addr;
  logic                        fl_chk_r;
  logic      [ DEC_ADDR_W-1:0] fl_chk_addr_r;
  logic      [            7:0] fl_chk_byte_r;
  logic      [   DEC_ADDR_W:0] info_bytes_r;
  logic      [   DEC_ADDR_W:0] win_bytes_left;
  logic      [           15:0] crc_r;
  logic                        same_r;
  logic                        done_pend_r;
  logic                        outer_done_r;
  logic                        crc_ok_r;
  logic                        dec_same_r;

  // Decision bank ports
  logic                        dec_ram_rd_en;
  logic      [ DEC_ADDR_W-1:0] dec_ram_rd_addr;
  logic      [            7:0] dec_ram_rd_data;
  logic                        dec_rd_valid_r;

  // Derive per-job constants
  assign n_job = coded_len(i_job.k);
  assign two_f2_job = mod_add(i_job.f2, i_job.f2, n_job);
  assign g0_job = mod_add(i_job.f1, i_job.f2, n_job);

  // Hold the per-job constants for the half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outer_r     <= 1'b0;
      zero_apri_r <= 1'b0;
      n_r         <= '0;
      two_f2_r    <= '0;
      info_bits_r <= '0;
    end else if (i_half_start) begin
      outer_r     <= i_half_outer;
      zero_apri_r <= !i_half_outer && (i_iter == '0);
      n_r         <= n_job;
      two_f2_r    <= two_f2_job;
      info_bits_r <= i_job.k + K_W'(CRC_BITS);
    end
  end

  // ---------------------------------------------------------------------------
  // A priori reads
  // ---------------------------------------------------------------------------

  assign rd_outer   = i_apri_rd_en && outer_r;
  assign rd_win_top = (i_apri_rd_idx[5:0] == 6'h3F) || (i_apri_rd_idx == n_r - 1'b1);

  // Step pi and g forward once per read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_idx_r <= '0;
      pi_r     <= '0;
      g_r      <= '0;
      g_prev_r <= '0;
    end else if (i_half_start) begin
      rd_idx_r <= '0;
      pi_r     <= '0;
      g_r      <= g0_job;
      g_prev_r <= '0;
    end else if (i_apri_rd_en) begin
      rd_idx_r <= rd_idx_r + 1'b1;
      if (outer_r) begin
        pi_r     <= mod_add(pi_r, g_r, n_r);
        g_prev_r <= g_r;
        g_r      <= mod_add(g_r, two_f2_r, n_r);
      end
    end
  end

  // An inner half reads in index order, so the store is addressed from the
  // read counter, which equals i_apri_rd_idx on every read. That keeps the
  // port out of the line mapping of the store.
  assign ext_rd_addr = outer_r ? EXT_ADDR_W'(pi_r) : EXT_ADDR_W'(rd_idx_r);
  assign o_apri_rd_data = zero_apri_r ? '0 : ext_rd_data;

  // Snapshot the generator at each window top. The writes take the windows
  // out of order at the end of the outer half, so each window has its slot.
  assign snap_push    = rd_outer && rd_win_top;
  assign snap_wr_slot = i_apri_rd_idx[6+:SNAP_SLOT_W];
  assign snap_rd_slot = i_ext_wr_idx[6+:SNAP_SLOT_W];
  assign snap_head    = snap_r[snap_rd_slot];

  // Mark the slots that hold a snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      snap_valid_r <= '0;
    end else begin
      for (int i = 0; i < SNAP_DEPTH; i++) begin
        if (snap_push && (snap_wr_slot == SNAP_SLOT_W'(i))) begin
          snap_valid_r[i] <= 1'b1;
        end else if (snap_pop && (snap_rd_slot == SNAP_SLOT_W'(i))) begin
          snap_valid_r[i] <= 1'b0;
        end
      end
    end
  end

  // Store the snapshot
  always_ff @(posedge i_clk) begin
    if (snap_push) begin
      snap_r[snap_wr_slot] <= '{idx: i_apri_rd_idx, pi: pi_r, g_prev: g_prev_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Extrinsic writes
  // ---------------------------------------------------------------------------

  // Run the generator backwards from the window's top snapshot
  assign wr_outer = i_ext_wr_en && outer_r;
  assign snap_pop = wr_outer && wr_top_r;
  assign wr_pi = wr_top_r ? snap_head.pi : pi_w_r;
  assign wr_g = wr_top_r ? snap_head.g_prev : g_w_r;

  // Step the write-side generator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_top_r     <= 1'b1;
      pi_w_r       <= '0;
      g_w_r        <= '0;
      wr_idx_exp_r <= '0;
    end else if (i_half_start) begin
      wr_top_r     <= 1'b1;
      wr_idx_exp_r <= '0;
    end else if (wr_outer) begin
      wr_top_r     <= (i_ext_wr_idx[5:0] == 6'd0);
      pi_w_r       <= mod_sub(wr_pi, wr_g, n_r);
      g_w_r        <= mod_sub(wr_g, two_f2_r, n_r);
      wr_idx_exp_r <= i_ext_wr_idx - 1'b1;
    end
  end

  assign ext_wr_addr = outer_r ? EXT_ADDR_W'(wr_pi) : EXT_ADDR_W'(i_ext_wr_idx);

  // Register the writes ahead of the store, so the port budget does not
  // include the line mapping. A write lands one cycle later, which the next
  // half cannot see, because its first read comes at least two cycles after
  // the last write of this half.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_wr_en_r <= 1'b0;
    end else begin
      ext_wr_en_r <= i_ext_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    ext_wr_addr_r <= ext_wr_addr;
    ext_wr_data_r <= i_ext_wr_data;
  end

  fol_ram_1r1w #(
      .DEPTH(EXT_DEPTH),
      .WIDTH(EXT_W)
  ) u_ext_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_apri_rd_en),
      .i_rd_addr(ext_rd_addr),
      .o_rd_data(ext_rd_data),
      .i_wr_en  (ext_wr_en_r),
      .i_wr_addr(ext_wr_addr_r),
      .i_wr_data(ext_wr_data_r)
  );

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------

  // Collect one window of new decisions in flops. The CRC needs the windows
  // in bit order, so a window that is followed by a lower one (the last
  // outer window comes before the one below it) waits in the hold register.
  assign dec_take = i_dec_wr_en && (i_dec_wr_idx < info_bits_r);
  assign dec_win = i_dec_wr_idx[K_W-1-:WIN_W];
  assign col_down = col_valid_r && dec_take && (dec_win < col_win_r);
  assign col_handover = col_valid_r && ((dec_take && (dec_win > col_win_r)) ||
                                        (done_pend_r && !dec_take && !fl_busy_r));
  assign hold_handover = hold_valid_r && !col_valid_r && !fl_busy_r;

  // Collect the decisions of the current window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_valid_r <= 1'b0;
      col_win_r   <= '0;
      col_bits_r  <= '0;
    end else if (i_half_start) begin
      col_valid_r <= 1'b0;
    end else if (dec_take) begin
      col_valid_r <= 1'b1;
      col_win_r   <= dec_win;
      if (col_handover || col_down || !col_valid_r) begin
        col_bits_r <= WIN'(i_dec_wr_bit) << i_dec_wr_idx[4:0];
      end else begin
        col_bits_r[i_dec_wr_idx[4:0]] <= i_dec_wr_bit;
      end
    end else if (col_handover) begin
      col_valid_r <= 1'b0;
    end
  end

  // Hold a window that a lower one follows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_win_r   <= '0;
      hold_bits_r  <= '0;
    end else if (i_half_start) begin
      hold_valid_r <= 1'b0;
    end else if (col_down) begin
      hold_valid_r <= 1'b1;
      hold_win_r   <= col_win_r;
      hold_bits_r  <= col_bits_r;
    end else if (hold_handover) begin
      hold_valid_r <= 1'b0;
    end
  end

  assign fl_src_win = col_handover ? col_win_r : hold_win_r;
  assign fl_src_bits = col_handover ? col_bits_r : hold_bits_r;

  // Bytes of the handed-over window that hold information or CRC bits
  assign win_bytes_left = info_bytes_r - {fl_src_win, 2'b00};

  // Count the information and CRC bytes of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_bytes_r <= '0;
    end else if (i_half_start) begin
      info_bytes_r <= (DEC_ADDR_W + 1)'(i_job.k[K_W-1:3]) + (DEC_ADDR_W + 1)'(CRC_BITS / 8);
    end
  end

  // Flush a window: read old bytes in forward order, compare, write, CRC
  assign fl_rd_en   = fl_busy_r && (fl_rd_cnt_r != fl_bytes_r);
  assign fl_rd_addr = {fl_win_r, fl_rd_cnt_r[BYTE_W-1:0]};

  // Sequence the flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_busy_r     <= 1'b0;
      fl_win_r      <= '0;
      fl_bits_r     <= '0;
      fl_bytes_r    <= '0;
      fl_rd_cnt_r   <= '0;
      fl_done_cnt_r <= '0;
      fl_chk_r      <= 1'b0;
      fl_chk_addr_r <= '0;
      fl_chk_byte_r <= '0;
    end else begin
      fl_chk_r <= fl_rd_en;
      if (fl_rd_en) begin
        fl_rd_cnt_r   <= fl_rd_cnt_r + 1'b1;
        fl_chk_addr_r <= fl_rd_addr;
        fl_chk_byte_r <= fl_bits_r[8*fl_rd_cnt_r[BYTE_W-1:0]+:8];
      end
      if (fl_chk_r) begin
        fl_done_cnt_r <= fl_done_cnt_r + 1'b1;
        if (fl_done_cnt_r + 1'b1 == fl_bytes_r) begin
          fl_busy_r <= 1'b0;
        end
      end
      if (col_handover || hold_handover) begin
        fl_busy_r <= 1'b1;
        fl_win_r <= fl_src_win;
        fl_bits_r <= fl_src_bits;
        fl_bytes_r    <= (win_bytes_left > (DEC_ADDR_W + 1)'(WIN_BYTES)) ?
            (BYTE_W + 1)'(WIN_BYTES) : win_bytes_left[BYTE_W:0];
        fl_rd_cnt_r <= '0;
        fl_done_cnt_r <= '0;
      end
    end
  end

  // Fold each flushed byte into the CRC and the repeat flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r  <= CRC_INIT;
      same_r <= 1'b1;
    end else if (i_half_start) begin
      crc_r  <= CRC_INIT;
      same_r <= 1'b1;
    end else if (fl_chk_r) begin
      crc_r  <= crc16_byte(crc_r, fl_chk_byte_r);
      same_r <= same_r && (dec_ram_rd_data == fl_chk_byte_r);
    end
  end

  // Report once the last window is folded in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pend_r  <= 1'b0;
      outer_done_r <= 1'b0;
      crc_ok_r     <= 1'b0;
      dec_same_r   <= 1'b0;
    end else begin
      outer_done_r <= 1'b0;
      if (i_half_done && outer_r) begin
        done_pend_r <= 1'b1;
      end else if (done_pend_r && !col_valid_r && !hold_valid_r && !fl_busy_r && !fl_chk_r) begin
        done_pend_r  <= 1'b0;
        outer_done_r <= 1'b1;
        crc_ok_r     <= (crc_r == '0);
        dec_same_r   <= same_r;
      end
    end
  end

  assign o_outer_done = outer_done_r;
  assign o_crc_ok = crc_ok_r;
  assign o_dec_same = dec_same_r;

  // Share the bank read port between the flush and fol_out. Hold it off in
  // reset, where the flush state is not yet defined.
  assign dec_ram_rd_en = i_rst_n && (fl_rd_en || i_dec_rd_en);
  assign dec_ram_rd_addr = fl_rd_en ? fl_rd_addr : DEC_ADDR_W'(i_dec_rd_addr);

  fol_ram_1r1w #(
      .DEPTH(DEC_BYTES),
      .WIDTH(8)
  ) u_dec_ram (
      .i_clk    (i_clk),
      .i_rd_en  (dec_ram_rd_en),
      .i_rd_addr(dec_ram_rd_addr),
      .o_rd_data(dec_ram_rd_data),
      .i_wr_en  (i_rst_n && fl_chk_r),
      .i_wr_addr(fl_chk_addr_r),
      .i_wr_data(fl_chk_byte_r)
  );

  // Mark a payload read for its data in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_rd_valid_r <= 1'b0;
    end else begin
      dec_rd_valid_r <= i_dec_rd_en;
    end
  end

  assign o_dec_rd_valid = dec_rd_valid_r;
  assign o_dec_rd_data  = dec_ram_rd_data;

  // ---------------------------------------------------------------------------
  // Profile checker
  // ---------------------------------------------------------------------------

  fol_ilv_chk u_chk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_chk_start),
      .i_prof (i_chk_prof),
      .o_done (o_chk_done),
      .o_ok   (o_chk_ok)
  );

`ifndef SYNTHESIS
  a_pi_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_outer |-> pi_r < n_r)
  else $error("fol_ilv: read generator emitted %0d, N = %0d", pi_r, n_r);

  a_pi_w_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_outer |-> wr_pi < n_r)
  else $error("fol_ilv: write generator emitted %0d, N = %0d", wr_pi, n_r);

  a_rd_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apri_rd_en |-> i_apri_rd_idx == rd_idx_r)
  else $error("fol_ilv: read index %0d, expected %0d", i_apri_rd_idx, rd_idx_r);

  a_rd_after_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_apri_rd_en && ext_wr_en_r |-> ext_rd_addr != ext_wr_addr_r)
  else $error("fol_ilv: read of %0d while its registered write lands", ext_rd_addr);

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apri_rd_en |-> i_apri_rd_idx < n_r)
  else $error("fol_ilv: read index %0d beyond N", i_apri_rd_idx);

  a_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_wr_en |-> i_ext_wr_idx < n_r)
  else $error("fol_ilv: write index %0d beyond N", i_ext_wr_idx);

  a_wr_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_outer && wr_top_r |-> snap_valid_r[snap_rd_slot] && i_ext_wr_idx == snap_head.idx)
  else $error("fol_ilv: window write at %0d without its snapshot", i_ext_wr_idx);

  a_wr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_outer && !wr_top_r |-> i_ext_wr_idx == wr_idx_exp_r)
  else $error("fol_ilv: write index %0d, expected %0d", i_ext_wr_idx, wr_idx_exp_r);

  a_snap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_push |-> !snap_valid_r[snap_wr_slot])
  else $error("fol_ilv: snapshot of window %0d overwritten before use", i_apri_rd_idx >> 6);

  a_flush_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_handover |-> !fl_busy_r)
  else $error("fol_ilv: decision window complete while the previous one flushes");

  // The decisions of an outer half reach the bank before o_outer_done, and
  // fol_jobq starts no half before it
  a_start_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_half_start |-> !(done_pend_r || col_valid_r || hold_valid_r || fl_busy_r))
  else $error("fol_ilv: half started before the last outer result");

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_down |-> !hold_valid_r)
  else $error("fol_ilv: second decision window out of order");

  a_bank_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fl_rd_en && i_dec_rd_en))
  else $error("fol_ilv: payload read during an outer half");

  a_half_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_half_done |-> rd_idx_r == n_r)
  else $error("fol_ilv: half ended after %0d of %0d reads", rd_idx_r, n_r);

  // Check that flushed bytes are compared in the cycle after their read
  logic dec_read_r;

  always_ff @(posedge i_clk) begin
    dec_read_r <= dec_ram_rd_en;
  end

  a_flush_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_chk_r |-> dec_read_r)
  else $error("fol_ilv: decision byte %0d compared without its read", fl_chk_addr_r);
`endif

endmodule
