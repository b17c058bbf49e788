// Sample intake and channel context

module fol_ingress
  import fol_pkg::*;
  import fol_ingress_pkg::*;
#(
    parameter int FE_STAGES = 5
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ingress_cfg_t              i_cfg,
    // Sample stream
    input  logic                      i_s_axis_tvalid,
    output logic                      o_s_axis_tready,
    // TDATA bits 15:12 and 31:28 carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [      31:0] i_s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  CH_W-1:0] i_s_axis_tuser,
    // Channel reset requests
    input  logic         [NUM_CH-1:0] i_ch_reset,
    // Slot pipeline
    output logic                      o_slot,
    output fe_tok_t                   o_tok,
    // Write-back needs only the record and the hold fields of the token
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_tok_t                   i_wb_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    // Profile copy releases
    output logic                      o_hold_rel_valid,
    output logic         [PROF_W-1:0] o_hold_rel_prof,
    output logic                      o_hold_rel_copy,
    // Overflow
    output logic                      o_evt_overflow,
    output logic         [  CH_W-1:0] o_evt_overflow_ch,
    output logic                      o_init_done,
    // Part of STATUS.IDLE
    output logic                      o_idle
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_W = CH_W + 2 * SAMPLE_W;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int SWEEP_W = CH_W + 1;
  localparam logic [SLOT_CNT_W-1:0] PHASE_LAST = SLOT_CNT_W'(SLOT_CYCLES - 1);
  localparam logic [SLOT_CNT_W-1:0] PHASE_SNAP = SLOT_CNT_W'(0);
  localparam logic [SLOT_CNT_W-1:0] PHASE_PICK = SLOT_CNT_W'(1);
  // Read the record in the cycle before the slot edge, because the read data
  // is valid for that one cycle and fol_acq takes the token at the edge
  localparam logic [SLOT_CNT_W-1:0] PHASE_READ = PHASE_LAST - 1'b1;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    sample_t sample;
  } intake_t;

  // Sweep and slot phase
  logic     [   SWEEP_W-1:0] sweep_r;
  logic                      init_done_r;
  logic     [SLOT_CNT_W-1:0] phase_r;
  logic                      slot_r;

  // Intake FIFO
  logic                      axis_fire;
  logic                      ch_on;
  logic                      fifo_push;
  logic                      fifo_push_ready;
  intake_t                   fifo_in;
  logic                      fifo_pop_valid;
  logic                      fifo_pop;
  intake_t                   fifo_head;
  logic     [FIFO_CNT_W-1:0] fifo_count;
  logic                      overflow_r;
  logic     [      CH_W-1:0] overflow_ch_r;

  // Scheduler
  logic     [    NUM_CH-1:0] pending_r;
  logic     [    NUM_CH-1:0] pending_nxt;
  logic     [    NUM_CH-1:0] inflight_r;
  logic     [    NUM_CH-1:0] inflight_nxt;
  logic     [    NUM_CH-1:0] reset_inflight_r;
  logic     [    NUM_CH-1:0] reset_inflight_nxt;
  logic     [    NUM_CH-1:0] snap_r;
  logic     [    NUM_CH-1:0] cand_r;
  logic     [      CH_W-1:0] rr_r;
  logic                      rst_any;
  logic     [      CH_W-1:0] rst_ch;
  logic                      pick_phase;
  logic                      pick_sample;
  logic                      pick_ahead;
  logic                      pick_behind;
  logic                      pick_reset;

  // Token under construction
  logic                      tok_valid_r;
  logic                      tok_reset_r;
  logic                      tok_ahead_r;
  logic                      tok_fresh_r;
  logic                      tok_behind_r;
  logic     [      CH_W-1:0] tok_ch_r;
  sample_t                   tok_sample_r;

  // Context RAM port
  logic                      ram_en;
  logic                      ram_we;
  logic     [      CH_W-1:0] ram_addr;
  ctx_rec_t                  ram_wdata;
  logic     [     REC_W-1:0] ram_rdata;
  ctx_rec_t                  stored;
  logic                      wb_write;
  ctx_rec_t                  wb_rec;

  // Profile copy release
  logic                      hold_rel_r;
  logic     [    PROF_W-1:0] hold_rel_prof_r;
  logic                      hold_rel_copy_r;

  // Run the init sweep, then the free-running slot phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= '0;
      init_done_r <= 1'b0;
      phase_r     <= '0;
      slot_r      <= 1'b0;
    end else begin
      if (!init_done_r) begin
        sweep_r <= sweep_r + 1'b1;
        if (sweep_r == SWEEP_W'(NUM_CH - 1)) begin
          init_done_r <= 1'b1;
        end
      end else begin
        phase_r <= (phase_r == PHASE_LAST) ? '0 : phase_r + 1'b1;
        slot_r  <= (phase_r == PHASE_LAST - 1'b1);
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_slot = slot_r;
  assign o_s_axis_tready = init_done_r && !i_cfg.quiesce;

  // Accept samples, drop disabled channels and count overflows
  assign axis_fire = i_s_axis_tvalid && o_s_axis_tready;
  assign ch_on = i_cfg.enable && i_cfg.ch_enable[i_s_axis_tuser];
  assign fifo_push = axis_fire && ch_on;
  assign fifo_in.ch = i_s_axis_tuser;
  assign fifo_in.sample.re = i_s_axis_tdata[SAMPLE_W-1:0];
  assign fifo_in.sample.im = i_s_axis_tdata[16+:SAMPLE_W];

  fol_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_push_ready),
      .i_push_data (fifo_in),
      .o_pop_valid (fifo_pop_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_head),
      .o_count     (fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r    <= 1'b0;
      overflow_ch_r <= '0;
    end else begin
      overflow_r    <= fifo_push && !fifo_push_ready;
      overflow_ch_r <= i_s_axis_tuser;
    end
  end

  assign o_evt_overflow = overflow_r;
  assign o_evt_overflow_ch = overflow_ch_r;

  // Pick the first pending channel at or after the one behind the last reset
  always_comb begin
    logic [NUM_CH-1:0] upper;
    rst_any = |cand_r;
    rst_ch  = '0;
    for (int i = NUM_CH - 1; i >= 0; i--) begin
      upper[i] = cand_r[i] && (CH_W'(i) > rr_r);
    end
    for (int i = NUM_CH - 1; i >= 0; i--) begin
      if (cand_r[i]) begin
        rst_ch = CH_W'(i);
      end
    end
    for (int i = NUM_CH - 1; i >= 0; i--) begin
      if (upper[i]) begin
        rst_ch = CH_W'(i);
      end
    end
  end

  // Decide the token of the next slot edge
  assign pick_phase = init_done_r && (phase_r == PHASE_PICK);
  assign pick_sample = pick_phase && fifo_pop_valid && !inflight_r[fifo_head.ch];
  assign pick_ahead = snap_r[fifo_head.ch];
  assign pick_behind = reset_inflight_r[fifo_head.ch];
  assign pick_reset = pick_phase && !pick_sample && rst_any;
  assign fifo_pop = pick_sample;
  assign wb_write = slot_r && i_wb_tok.valid;

  // Track requests and tokens in flight, sample and reset tokens apart
  always_comb begin
    pending_nxt        = pending_r;
    inflight_nxt       = inflight_r;
    reset_inflight_nxt = reset_inflight_r;
    if (pick_reset) begin
      pending_nxt[rst_ch]        = 1'b0;
      reset_inflight_nxt[rst_ch] = 1'b1;
    end
    if (pick_sample) begin
      inflight_nxt[fifo_head.ch] = 1'b1;
      if (pick_ahead) begin
        pending_nxt[fifo_head.ch] = 1'b0;
      end
    end
    if (wb_write) begin
      if (i_wb_tok.is_reset) begin
        reset_inflight_nxt[i_wb_tok.ch] = 1'b0;
      end else begin
        inflight_nxt[i_wb_tok.ch] = 1'b0;
      end
    end
    pending_nxt = pending_nxt | i_ch_reset;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r        <= '0;
      inflight_r       <= '0;
      reset_inflight_r <= '0;
      snap_r           <= '0;
      cand_r           <= '0;
      rr_r             <= CH_W'(NUM_CH - 1);
      tok_valid_r      <= 1'b0;
      tok_reset_r      <= 1'b0;
      tok_ahead_r      <= 1'b0;
      tok_fresh_r      <= 1'b0;
      tok_behind_r     <= 1'b0;
      tok_ch_r         <= '0;
    end else begin
      pending_r        <= pending_nxt;
      inflight_r       <= inflight_nxt;
      reset_inflight_r <= reset_inflight_nxt;
      if (init_done_r && phase_r == PHASE_SNAP) begin
        snap_r <= pending_r;
        cand_r <= pending_r & ~inflight_r & ~reset_inflight_r;
      end
      // A sample behind its channel's reset token takes the idle record and no copy
      if (pick_phase) begin
        tok_valid_r  <= pick_sample || pick_reset;
        tok_reset_r  <= pick_reset;
        tok_ahead_r  <= pick_sample && pick_ahead;
        tok_fresh_r  <= pick_reset || (pick_sample && (pick_ahead || pick_behind));
        tok_behind_r <= pick_sample && pick_behind;
        tok_ch_r     <= pick_sample ? fifo_head.ch : rst_ch;
      end
      if (pick_reset) begin
        rr_r <= rst_ch;
      end
    end
  end

  // Report idle with no request, token or sample left and no release due.
  // A request counts from its own cycle, because fol_regs can capture a
  // STATUS read in the cycle after the CH_RESET write.
  assign o_idle = !(|(pending_r | inflight_r | reset_inflight_r | i_ch_reset)) && !fifo_pop_valid &&
      !hold_rel_r;

  // Sample data holds no control state
  always_ff @(posedge i_clk) begin
    if (pick_phase) begin
      tok_sample_r <= pick_sample ? fifo_head.sample : '0;
    end
  end

  // Share the context RAM port between sweep, write-back and token read
  assign wb_rec = i_wb_tok.is_reset ? '0 : i_wb_tok.rec;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = tok_ch_r;
    ram_wdata = '0;
    if (!init_done_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = sweep_r[CH_W-1:0];
    end else if (wb_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = i_wb_tok.ch;
      ram_wdata = wb_rec;
    end else if (phase_r == PHASE_READ && tok_valid_r) begin
      ram_en = 1'b1;
    end
  end

  fol_ram_sp #(
      .DEPTH(NUM_CH),
      .WIDTH(REC_W)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Build the token from the stored record
  assign stored = ctx_rec_t'(ram_rdata);

  always_comb begin
    o_tok              = '0;
    o_tok.valid        = tok_valid_r;
    o_tok.is_reset     = tok_reset_r;
    o_tok.reset_ahead  = tok_ahead_r;
    o_tok.ch           = tok_ch_r;
    o_tok.prof_sel     = tok_valid_r ? i_cfg.ch_profile[tok_ch_r] : '0;
    o_tok.sample       = tok_sample_r;
    o_tok.rec          = (tok_valid_r && !tok_fresh_r) ? stored : '0;
    o_tok.hold_in      = tok_valid_r && !tok_behind_r && stored.common.hold;
    o_tok.hold_in_prof = (tok_valid_r && !tok_behind_r) ? stored.common.prof_idx : '0;
    o_tok.hold_in_copy = tok_valid_r && !tok_behind_r && stored.common.prof_copy;
  end

  // Release a profile copy that came back unheld
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_rel_r      <= 1'b0;
      hold_rel_prof_r <= '0;
      hold_rel_copy_r <= 1'b0;
    end else begin
      hold_rel_r      <= wb_write && i_wb_tok.hold_in && !wb_rec.common.hold;
      hold_rel_prof_r <= i_wb_tok.hold_in_prof;
      hold_rel_copy_r <= i_wb_tok.hold_in_copy;
    end
  end

  assign o_hold_rel_valid = hold_rel_r;
  assign o_hold_rel_prof  = hold_rel_prof_r;
  assign o_hold_rel_copy  = hold_rel_copy_r;

`ifndef SYNTHESIS
  // Tokens issued at the last FE_STAGES slot edges, newest first
  logic [FE_STAGES-1:0]           issued_valid_r;
  logic [FE_STAGES-1:0][CH_W-1:0] issued_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_valid_r <= '0;
      issued_ch_r    <= '0;
    end else if (slot_r) begin
      issued_valid_r <= {issued_valid_r[FE_STAGES-2:0], o_tok.valid};
      issued_ch_r    <= {issued_ch_r[FE_STAGES-2:0], o_tok.ch};
    end
  end

  a_tready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axis_tready |-> init_done_r)
  else $error("fol_ingress: TREADY before the init sweep ended");

  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r |=> !slot_r [* SLOT_CYCLES - 1]
                   ##1 slot_r)
  else $error("fol_ingress: slot pulse out of cadence");

  a_pick_not_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_sample |-> !inflight_r[fifo_head.ch])
  else $error("fol_ingress: sample issued for a channel in flight");

  a_wb_was_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wb_write |-> (i_wb_tok.is_reset ? reset_inflight_r[i_wb_tok.ch]
                                                   : inflight_r[i_wb_tok.ch]))
  else $error("fol_ingress: write-back of a channel not in flight");

  a_reset_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_reset |-> !inflight_r[rst_ch] && !reset_inflight_r[rst_ch])
  else $error("fol_ingress: reset token for channel %0d with a token in flight", rst_ch);

  // A token that starts from the idle record cannot capture a profile copy
  a_ahead_holds_no_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wb_write && i_wb_tok.reset_ahead |-> !i_wb_tok.rec.common.hold)
  else $error("fol_ingress: channel %0d came back holding a copy after its reset", i_wb_tok.ch);

  a_wb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   slot_r |-> (i_wb_tok.valid == issued_valid_r[FE_STAGES-1])
                   && (!i_wb_tok.valid || i_wb_tok.ch == issued_ch_r[FE_STAGES-1]))
  else
    $error(
        "fol_ingress: write-back token does not match the token issued %0d slots ago", FE_STAGES
    );

  // Check that the token takes the record in the cycle after its read
  logic ram_read_r;

  always_ff @(posedge i_clk) begin
    ram_read_r <= ram_en && !ram_we;
  end

  a_rec_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r && tok_valid_r |-> ram_read_r)
  else $error("fol_ingress: token of channel %0d issued without a record read", tok_ch_r);

  a_idle_picks_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !pick_sample && !pick_reset)
  else $error("fol_ingress: token picked while idle");

  a_idle_no_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle && slot_r |-> !i_wb_tok.valid)
  else $error("fol_ingress: channel %0d written back while idle", i_wb_tok.ch);

  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_CNT_W'(FIFO_DEPTH))
  else $error("fol_ingress: intake FIFO count out of range");
`endif

endmodule
