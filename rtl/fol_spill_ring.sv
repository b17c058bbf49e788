// Ring state, pending slots and ring-space returns

module fol_spill_ring
  import fol_pkg::*;
  import fol_spill_pkg::*;
#(
    parameter int CHANNELS = NUM_CH
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [RING_OFF_W-1:0] i_ring_units,
    input  logic        [SLOT_CNT_W-1:0] i_phase,
    // Token accesses
    input  logic                         i_tok_valid,
    input  logic        [      CH_W-1:0] i_tok_ch,
    input  logic                         i_commit,
    input  ring_state_t                  i_commit_word,
    output ring_state_t                  o_ring_rd,
    output logic                         o_busy,
    output logic                         o_occupied,
    // Channel aborts
    input  logic                         i_abort_valid,
    input  logic        [      CH_W-1:0] i_abort_ch,
    // Finished bursts, from header responses or lost last halves
    input  logic                         i_done_valid,
    output logic                         o_done_ready,
    input  wr_trk_t                      i_done,
    input  logic                         i_done_err,
    input  logic                         i_lost_valid,
    input  job_entry_t                   i_lost,
    output logic                         o_place_idle,
    // Job entries
    output logic                         o_job_valid,
    input  logic                         i_job_ready,
    output job_entry_t                   o_job,
    // Ring space returns
    input  logic                         i_free_valid,
    output logic                         o_free_ready,
    input  ring_free_t                   i_free,
    // Events
    output logic                         o_evt_pend_drop,
    output logic                         o_evt_spill_err,
    output logic                         o_evt_job_created
);

  localparam int RING_W = $bits(ring_state_t);
  localparam int SWEEP_W = CH_W + 1;

  // Initial sweep
  logic        [ SWEEP_W-1:0] sweep_r;
  logic                       init_r;

  // Job placement and pending slots
  job_state_e                 job_state_r;
  job_entry_t                 job_r;
  logic                       job_direct;
  logic        [CHANNELS-1:0] occupied_r;
  adm_state_e                 adm_state_r;
  job_entry_t                 adm_r;
  logic        [    CH_W-1:0] adm_rr_r;
  logic        [    CH_W-1:0] adm_pick;

  // Ring-state RAM port and other accesses
  logic                       ring_en;
  logic                       ring_we;
  logic        [    CH_W-1:0] ring_addr;
  ring_state_t                ring_wdata;
  logic        [  RING_W-1:0] ring_rdata;
  logic                       free_valid_r;
  ring_free_t                 free_r;
  logic                       op_window;
  logic                       op_start;
  op_kind_e                   op_kind;
  logic        [    CH_W-1:0] op_ch;
  op_step_e                   op_step_r;
  op_kind_e                   op_kind_r;
  logic        [    CH_W-1:0] op_ch_r;
  logic        [   RSV_W-1:0] op_size_r;
  logic                       job_pend_r;
  ring_state_t                op_rd_r;
  ring_state_t                ring_rd;
  ring_state_t                op_word;
  logic        [RING_OFF_W:0] op_back_raw;

  // Clear the ring state of every channel after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      init_r  <= 1'b0;
    end else if (!init_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (sweep_r == SWEEP_W'(CHANNELS - 1)) begin
        init_r <= 1'b1;
      end
    end
  end

  assign o_ring_rd = ring_rd;
  assign o_busy = (job_state_r != JOB_IDLE) && (job_r.ch == i_tok_ch);
  assign o_occupied = occupied_r[i_tok_ch];
  assign o_place_idle = (job_state_r == JOB_IDLE);

  // ---------------------------------------------------------------------------
  // Job placement
  // ---------------------------------------------------------------------------

  assign o_done_ready = (job_state_r == JOB_IDLE) && !i_lost_valid;
  assign job_direct = (job_state_r == JOB_OFFER) && (occupied_r == '0);

  // Step the job through placement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_state_r <= JOB_IDLE;
      job_r       <= '0;
    end else begin
      if (i_abort_valid && job_r.ch == i_abort_ch) begin
        job_r.aborted <= 1'b1;
      end
      case (job_state_r)
        JOB_IDLE: begin
          if (i_lost_valid) begin
            job_r       <= i_lost;
            job_state_r <= JOB_OFFER;
          end else if (i_done_valid) begin
            job_r.ch      <= i_done.ch;
            job_r.seq     <= i_done.seq;
            job_r.hdr_off <= i_done.hdr_off;
            job_r.size    <= i_done.size;
            job_r.err     <= i_done_err;
            job_r.aborted <= i_done.aborted || (i_abort_valid && i_done.ch == i_abort_ch);
            job_state_r   <= JOB_OFFER;
          end
        end
        JOB_OFFER: begin
          if (job_direct && i_job_ready) begin
            job_state_r <= JOB_IDLE;
          end else begin
            job_state_r <= JOB_OP;
          end
        end
        JOB_OP: begin
          if (op_start) begin
            job_state_r <= JOB_WAIT;
          end
        end
        JOB_WAIT: begin
          if (op_step_r == OP_STEP_WRITE) begin
            job_state_r <= JOB_IDLE;
          end
        end
        default: job_state_r <= JOB_IDLE;
      endcase
    end
  end

  // Count placements
  always_comb begin
    o_evt_job_created = 1'b0;
    o_evt_pend_drop   = 1'b0;
    o_evt_spill_err   = 1'b0;
    if (job_state_r == JOB_OFFER) begin
      o_evt_spill_err = job_r.err;
      if ((job_direct && i_job_ready) || !occupied_r[job_r.ch]) begin
        o_evt_job_created = 1'b1;
      end else begin
        o_evt_pend_drop = 1'b1;
      end
    end
  end

  // Admit pending slots round-robin after the last one admitted
  always_comb begin
    logic [CHANNELS-1:0] upper;
    adm_pick = '0;
    for (int i = CHANNELS - 1; i >= 0; i--) begin
      upper[i] = occupied_r[i] && (CH_W'(i) > adm_rr_r);
    end
    for (int i = CHANNELS - 1; i >= 0; i--) begin
      if (occupied_r[i]) begin
        adm_pick = CH_W'(i);
      end
    end
    for (int i = CHANNELS - 1; i >= 0; i--) begin
      if (upper[i]) begin
        adm_pick = CH_W'(i);
      end
    end
  end

  // Step the admission of pending slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_state_r <= ADM_IDLE;
      adm_r       <= '0;
      adm_rr_r    <= CH_W'(CHANNELS - 1);
      occupied_r  <= '0;
    end else begin
      if (i_abort_valid && adm_r.ch == i_abort_ch) begin
        adm_r.aborted <= 1'b1;
      end
      if (job_state_r == JOB_OFFER && !(job_direct && i_job_ready) && !occupied_r[job_r.ch]) begin
        occupied_r[job_r.ch] <= 1'b1;
      end
      case (adm_state_r)
        ADM_IDLE: begin
          if (occupied_r != '0 && job_state_r != JOB_OP && job_state_r != JOB_WAIT) begin
            adm_r.ch    <= adm_pick;
            adm_state_r <= ADM_OP;
          end
        end
        // A return can win the port while admission waits, so wait for the
        // admission's own access
        ADM_OP: begin
          if (op_start && op_kind == OP_ADMIT) begin
            adm_state_r <= ADM_WAIT;
          end
        end
        ADM_WAIT: begin
          if (op_step_r == OP_STEP_TAKE) begin
            adm_r.hdr_off <= ring_rd.pend_off;
            adm_r.size    <= ring_rd.pend_size;
            adm_r.seq     <= ring_rd.pend_seq;
            adm_r.err     <= ring_rd.pend_err;
            adm_r.aborted <= ring_rd.pend_aborted || (i_abort_valid && adm_r.ch == i_abort_ch);
            adm_state_r   <= ADM_OFFER;
          end
        end
        ADM_OFFER: begin
          if (i_job_ready) begin
            occupied_r[adm_r.ch] <= 1'b0;
            adm_rr_r             <= adm_r.ch;
            adm_state_r          <= ADM_IDLE;
          end
        end
        default: adm_state_r <= ADM_IDLE;
      endcase
    end
  end

  // Offer an admitted slot, or a new entry when no slot is occupied
  always_comb begin
    o_job_valid = 1'b0;
    o_job       = job_r;
    if (adm_state_r == ADM_OFFER) begin
      o_job_valid = 1'b1;
      o_job       = adm_r;
    end else if (job_direct) begin
      o_job_valid = 1'b1;
    end
    if (i_abort_valid && o_job.ch == i_abort_ch) begin
      o_job.aborted = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring-space returns and ring-state RAM port
  // ---------------------------------------------------------------------------

  assign o_free_ready = init_r && !free_valid_r;

  // Offer a ring-space return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      if (i_free_valid && o_free_ready) begin
        free_valid_r <= 1'b1;
        free_r       <= i_free;
      end else if (op_start && op_kind == OP_FREE) begin
        free_valid_r <= 1'b0;
      end
    end
  end

  // Pick the next access: job placement, then returns, then admission
  assign op_window = init_r && (i_phase <= PH_OP_LAST || i_phase == PHASE_LAST);

  always_comb begin
    op_start = 1'b0;
    op_kind  = OP_FREE;
    op_ch    = free_r.ch;
    if (op_window && op_step_r == OP_STEP_IDLE) begin
      if (job_state_r == JOB_OP) begin
        op_start = 1'b1;
        op_kind  = job_pend_r ? OP_PEND : OP_REWIND;
        op_ch    = job_r.ch;
      end else if (free_valid_r) begin
        op_start = 1'b1;
        op_kind  = OP_FREE;
        op_ch    = free_r.ch;
      end else if (adm_state_r == ADM_OP) begin
        op_start = 1'b1;
        op_kind  = OP_ADMIT;
        op_ch    = adm_r.ch;
      end
    end
  end

  // Remember whether the job went to its pending slot or is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_pend_r <= 1'b0;
    end else if (job_state_r == JOB_OFFER) begin
      job_pend_r <= !occupied_r[job_r.ch];
    end
  end

  // Run the picked access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_step_r <= OP_STEP_IDLE;
      op_kind_r <= OP_FREE;
      op_ch_r   <= '0;
      op_size_r <= '0;
    end else begin
      if (op_start) begin
        op_step_r <= OP_STEP_TAKE;
        op_kind_r <= op_kind;
        op_ch_r   <= op_ch;
        op_size_r <= (op_kind == OP_FREE) ? free_r.size : job_r.size;
      end else if (op_step_r == OP_STEP_TAKE) begin
        op_step_r <= OP_STEP_WRITE;
      end else if (op_step_r == OP_STEP_WRITE) begin
        op_step_r <= OP_STEP_IDLE;
      end
    end
  end

  // Take the ring word read in the first step
  always_ff @(posedge i_clk) begin
    if (op_step_r == OP_STEP_TAKE) begin
      op_rd_r <= ring_rd;
    end
  end

  assign op_back_raw = {1'b0, op_rd_r.wr_pos} - (RING_OFF_W + 1)'(op_size_r);

  // Form the word that the access writes back
  always_comb begin
    op_word = op_rd_r;
    case (op_kind_r)
      OP_PEND: begin
        op_word.pend_off     = job_r.hdr_off;
        op_word.pend_size    = job_r.size;
        op_word.pend_seq     = job_r.seq;
        op_word.pend_err     = job_r.err;
        op_word.pend_aborted = job_r.aborted;
      end
      OP_REWIND: begin
        op_word.wr_pos = op_back_raw[RING_OFF_W] ?
            RING_OFF_W'(op_back_raw + {1'b0, i_ring_units}) : RING_OFF_W'(op_back_raw);
        op_word.used = op_rd_r.used - RING_OFF_W'(op_size_r);
      end
      OP_FREE: begin
        op_word.used = op_rd_r.used - RING_OFF_W'(op_size_r);
      end
      default: ;
    endcase
  end

  // Share the port: sweep, token read and write, other accesses
  always_comb begin
    ring_en    = 1'b0;
    ring_we    = 1'b0;
    ring_addr  = i_tok_ch;
    ring_wdata = op_word;
    if (!init_r) begin
      ring_en    = 1'b1;
      ring_we    = 1'b1;
      ring_addr  = sweep_r[CH_W-1:0];
      ring_wdata = '0;
    end else if (i_tok_valid && i_phase == PH_READ) begin
      ring_en = 1'b1;
    end else if (i_commit) begin
      ring_en    = 1'b1;
      ring_we    = 1'b1;
      ring_wdata = i_commit_word;
    end else if (op_start) begin
      ring_en   = 1'b1;
      ring_addr = op_ch;
    end else if (op_step_r == OP_STEP_WRITE && op_kind_r != OP_ADMIT) begin
      ring_en   = 1'b1;
      ring_we   = 1'b1;
      ring_addr = op_ch_r;
    end
  end

  assign ring_rd = ring_state_t'(ring_rdata);

  fol_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .i_clk  (i_clk),
      .i_en   (ring_en),
      .i_we   (ring_we),
      .i_addr (ring_addr[$clog2(CHANNELS)-1:0]),
      .i_wdata(ring_wdata),
      .o_rdata(ring_rdata)
  );

`ifndef SYNTHESIS
  a_no_negative_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_step_r == OP_STEP_WRITE && (op_kind_r == OP_FREE || op_kind_r == OP_REWIND)
                   |-> op_rd_r.used >= RING_OFF_W'(op_size_r))
  else $error("fol_spill_ring: ring %0d occupancy would go negative", op_ch_r);

  a_op_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_start |-> !(i_tok_valid && i_phase >= PH_OP_LAST + 1'b1 && i_phase <= PH_COMMIT))
  else $error("fol_spill_ring: ring-state access overlaps the token window");

  a_done_is_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> i_done.is_hdr)
  else $error("fol_spill_ring: job made by a response that is not a header's");

  // Record each offer and what became of it. The slot outcome is read from the
  // flags one cycle later, not from the event outputs, so a lost placement counts zero
  logic            offer_r;
  logic            direct_r;
  logic            drop_r;
  logic            created_r;
  logic            was_occupied_r;
  logic [CH_W-1:0] offer_ch_r;
  logic            slot_taken;
  logic [     1:0] outcome_cnt;

  always_ff @(posedge i_clk) begin
    offer_r        <= i_rst_n && job_state_r == JOB_OFFER;
    direct_r       <= job_direct && i_job_ready;
    drop_r         <= o_evt_pend_drop;
    created_r      <= o_evt_job_created;
    was_occupied_r <= occupied_r[job_r.ch];
    offer_ch_r     <= job_r.ch;
  end

  assign slot_taken  = occupied_r[offer_ch_r] && !was_occupied_r;
  assign outcome_cnt = 2'(direct_r) + 2'(slot_taken) + 2'(drop_r);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   offer_r |-> outcome_cnt == 2'd1 && created_r == (direct_r || slot_taken))
  else
    $error(
        "fol_spill_ring: entry of channel %0d had %0d outcomes, created %0d",
        offer_ch_r,
        outcome_cnt,
        created_r
    );

  a_offer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_state_r == JOB_OFFER |=> job_state_r != JOB_OFFER)
  else $error("fol_spill_ring: entry placed twice");

  a_admit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   adm_state_r == ADM_OFFER && i_job_ready |=> !occupied_r[$past(
      adm_r.ch
  )])
  else $error("fol_spill_ring: pending slot still occupied after its entry was taken");

  a_admit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   adm_state_r == ADM_WAIT && op_step_r == OP_STEP_TAKE |->
                   op_kind_r == OP_ADMIT && op_ch_r == adm_r.ch)
  else $error("fol_spill_ring: admission of channel %0d took another access's word", adm_r.ch);

  a_entry_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> o_job.size != '0)
  else $error("fol_spill_ring: entry of channel %0d without a reservation", o_job.ch);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   adm_state_r == ADM_OFFER && !i_job_ready |=> o_job_valid
                   && o_job.ch == $past(
      o_job.ch
  ) && o_job.hdr_off == $past(
      o_job.hdr_off
  ))
  else $error("fol_spill_ring: pending entry changed while offered");

  // Check that ring-state words are taken in the cycle after their read
  logic ring_read_r;

  always_ff @(posedge i_clk) begin
    ring_read_r <= ring_en && !ring_we;
  end

  a_op_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_step_r == OP_STEP_TAKE |-> ring_read_r)
  else $error("fol_spill_ring: access of channel %0d took a word it did not read", op_ch_r);

  a_tok_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tok_valid && i_phase == PH_READ + 1'b1 |-> ring_read_r)
  else $error("fol_spill_ring: token of channel %0d not read at PH_READ", i_tok_ch);
`endif

endmodule
