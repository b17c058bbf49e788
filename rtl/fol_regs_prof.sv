// Profile copies, holder counts and commit

module fol_regs_prof
  import fol_pkg::*;
  import fol_regs_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Commit request from the register file
    input  prof_t                                       i_shadow,
    input  logic                                        i_commit_req,
    input  logic    [      PROF_W-1:0]                  i_commit_prof,
    output logic                                        o_pending,
    output commit_e                                     o_result,
    output logic    [      PROF_W-1:0]                  o_result_prof,
    output logic                                        o_commit_event,
    // Checker in fol_ilv
    output logic                                        o_chk_start,
    output prof_t                                       o_chk_prof,
    input  logic                                        i_chk_done,
    input  logic                                        i_chk_ok,
    // Holders
    input  logic                                        i_hold_acq_valid,
    input  logic    [      PROF_W-1:0]                  i_hold_acq_prof,
    input  logic                                        i_hold_acq_copy,
    input  logic                                        i_hold_rel_valid,
    input  logic    [      PROF_W-1:0]                  i_hold_rel_prof,
    input  logic                                        i_hold_rel_copy,
    output logic    [NUM_PROFILES-1:0][1:0][HOLD_W-1:0] o_hold_cnt,
    // Profile copies
    output prof_t   [NUM_PROFILES-1:0][1:0]             o_prof,
    output logic    [NUM_PROFILES-1:0]                  o_prof_cur
);

  prof_t   [NUM_PROFILES-1:0][1:0]             prof_r;
  prof_t   [NUM_PROFILES-1:0][1:0]             prof_nxt;
  logic    [NUM_PROFILES-1:0]                  cur_r;
  logic    [NUM_PROFILES-1:0]                  cur_nxt;
  logic    [NUM_PROFILES-1:0][1:0][HOLD_W-1:0] hold_r;
  logic    [NUM_PROFILES-1:0][1:0][HOLD_W-1:0] hold_nxt;
  logic                                        pending_r;
  logic                                        pending_nxt;
  commit_e                                     result_r;
  commit_e                                     result_nxt;
  logic    [      PROF_W-1:0]                  prof_sel_r;
  logic    [      PROF_W-1:0]                  prof_sel_nxt;
  logic                                        target_r;
  logic                                        target_nxt;
  logic                                        start_r;
  logic                                        start_nxt;
  logic                                        event_r;
  logic                                        event_nxt;
  logic                                        req_target;

  // Count holders per profile and copy
  always_comb begin
    hold_nxt = hold_r;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic acq;
        logic rel;
        acq = i_hold_acq_valid && i_hold_acq_prof == PROF_W'(p) && i_hold_acq_copy == c[0];
        rel = i_hold_rel_valid && i_hold_rel_prof == PROF_W'(p) && i_hold_rel_copy == c[0];
        if (acq && !rel) begin
          hold_nxt[p][c] = hold_r[p][c] + 1'b1;
        end else if (rel && !acq) begin
          hold_nxt[p][c] = hold_r[p][c] - 1'b1;
        end
      end
    end
  end

  // Sequence the commit
  assign req_target = !cur_r[i_commit_prof];

  always_comb begin
    prof_nxt     = prof_r;
    cur_nxt      = cur_r;
    pending_nxt  = pending_r;
    result_nxt   = result_r;
    prof_sel_nxt = prof_sel_r;
    target_nxt   = target_r;
    start_nxt    = 1'b0;
    event_nxt    = 1'b0;
    if (!pending_r) begin
      if (i_commit_req) begin
        prof_sel_nxt = i_commit_prof;
        target_nxt   = req_target;
        if (hold_r[i_commit_prof][req_target] != '0) begin
          result_nxt = COMMIT_BUSY;
          event_nxt  = 1'b1;
        end else begin
          result_nxt  = COMMIT_NONE;
          pending_nxt = 1'b1;
          start_nxt   = 1'b1;
        end
      end
    end else if (i_chk_done) begin
      pending_nxt = 1'b0;
      event_nxt   = 1'b1;
      if (i_chk_ok) begin
        prof_nxt[prof_sel_r][target_r] = i_shadow;
        cur_nxt[prof_sel_r] = target_r;
        result_nxt = COMMIT_DONE;
      end else begin
        result_nxt = COMMIT_INVALID;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_r     <= {(2 * NUM_PROFILES) {PROF_DEFAULT}};
      cur_r      <= '0;
      hold_r     <= '0;
      pending_r  <= 1'b0;
      result_r   <= COMMIT_NONE;
      prof_sel_r <= '0;
      target_r   <= 1'b0;
      start_r    <= 1'b0;
      event_r    <= 1'b0;
    end else begin
      prof_r     <= prof_nxt;
      cur_r      <= cur_nxt;
      hold_r     <= hold_nxt;
      pending_r  <= pending_nxt;
      result_r   <= result_nxt;
      prof_sel_r <= prof_sel_nxt;
      target_r   <= target_nxt;
      start_r    <= start_nxt;
      event_r    <= event_nxt;
    end
  end

  assign o_pending = pending_r;
  assign o_result = result_r;
  assign o_result_prof = prof_sel_r;
  assign o_commit_event = event_r;
  assign o_chk_start = start_r;
  assign o_chk_prof = i_shadow;
  assign o_hold_cnt = hold_r;
  assign o_prof = prof_r;
  assign o_prof_cur = cur_r;

`ifndef SYNTHESIS
  a_commit_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_req |-> !pending_r)
  else $error("fol_regs_prof: commit request while one is pending");

  a_chk_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_done |-> pending_r && !start_r)
  else $error("fol_regs_prof: checker answer without a request");

  a_target_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pending_r |-> hold_r[prof_sel_r][target_r] == '0)
  else $error("fol_regs_prof: commit target copy gained a holder");

  a_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && !start_r |-> $stable(
      i_shadow
  ))
  else $error("fol_regs_prof: shadow changed while the checker runs");

  a_target_not_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pending_r |-> cur_r[prof_sel_r] != target_r)
  else $error("fol_regs_prof: commit target is the current copy");

  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_hold_chk
    for (genvar c = 0; c < 2; c++) begin : g_copy
      a_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(hold_r[p][c] == '0 && hold_nxt[p][c] == '1))
      else $error("fol_regs_prof: holder count underflow");

      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r[p][c] <= HOLD_W'(NUM_CH))
      else $error("fol_regs_prof: more holders than channels");
    end
  end
`endif

endmodule
