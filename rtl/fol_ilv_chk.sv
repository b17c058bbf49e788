// Profile commit checker

module fol_ilv_chk
  import fol_pkg::*;
  import fol_ilv_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_start,
    // Patterns, generators and thresholds take any value
    /* verilator lint_off UNUSEDSIGNAL */
    input  prof_t i_prof,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_done,
    output logic  o_ok
);

  localparam int MAP_ADDR_W = $clog2(MAP_DEPTH);
  localparam int SPILL_W = SYM_W + 1;
  localparam int LEAD_MIN = 24;

  chk_state_e                  state_r;
  chk_state_e                  state_nxt;
  chk_prof_t                   prof_r;
  logic       [   CODED_W-1:0] n_r;
  logic       [     QPP_W-1:0] two_f2_r;
  logic                        range_ok;
  logic                        ok_r;

  // Spilled-symbol count, one data segment per cycle
  logic       [   CODED_W-1:0] seg_left_r;
  logic       [   SPILL_W-1:0] spilled_r;
  logic                        seg_done_r;

  // Map clear sweep and generator
  logic       [   CODED_W-1:0] clr_idx_r;
  logic                        clr_done_r;
  logic       [   CODED_W-1:0] gen_idx_r;
  logic       [     QPP_W-1:0] pi_r;
  logic       [     QPP_W-1:0] g_r;
  logic                        gen_rd;
  logic                        chk_r;
  logic       [MAP_ADDR_W-1:0] chk_addr_r;
  logic                        chk_prev_r;
  logic       [MAP_ADDR_W-1:0] chk_prev_addr_r;
  logic                        map_rd_data;
  logic                        map_wr_en;
  logic       [MAP_ADDR_W-1:0] map_wr_addr;
  logic                        map_wr_data;
  logic                        dup;

  // Check the fields that need no iteration
  always_comb begin
    range_ok = 1'b1;
    if ((prof_r.k < K_W'(MIN_K)) || (prof_r.k > K_W'(MAX_K)) || (prof_r.k[2:0] != '0)) begin
      range_ok = 1'b0;
    end
    if ((prof_r.d == '0) || (prof_r.d < {prof_r.p, 3'b000})) begin
      range_ok = 1'b0;
    end
    if (prof_r.p > 5'(PILOT_MAX)) begin
      range_ok = 1'b0;
    end
    if ((prof_r.lead_len < 6'(LEAD_MIN)) || (prof_r.lead_len > 6'(LEAD_MAX))) begin
      range_ok = 1'b0;
    end
    if (prof_r.iter_limit == '0) begin
      range_ok = 1'b0;
    end
    if ((prof_r.f1 >= n_r) || (prof_r.f2 >= n_r)) begin
      range_ok = 1'b0;
    end
  end

  // Sequence the check
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CHK_IDLE:  if (i_start) state_nxt = CHK_RANGE;
      CHK_RANGE: state_nxt = range_ok ? CHK_SWEEP : CHK_DONE;
      CHK_SWEEP: begin
        if (seg_done_r && (spilled_r > SPILL_W'(MAX_SYMS))) begin
          state_nxt = CHK_DONE;
        end else if (seg_done_r && clr_done_r) begin
          state_nxt = CHK_GEN;
        end
      end
      CHK_GEN:   if (dup || (gen_rd && (gen_idx_r == n_r - 1'b1))) state_nxt = CHK_DRAIN;
      CHK_DRAIN: if (dup || !chk_r) state_nxt = CHK_DONE;
      CHK_DONE:  state_nxt = CHK_IDLE;
      default:   state_nxt = CHK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHK_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Capture the profile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_r <= '0;
    end else if ((state_r == CHK_IDLE) && i_start) begin
      prof_r <= '{
          k: i_prof.k,
          d: i_prof.d,
          p: i_prof.p,
          lead_len: i_prof.lead_len,
          f1: i_prof.f1,
          f2: i_prof.f2,
          iter_limit: i_prof.iter_limit
      };
    end
  end

  // Derive N and 2 f2 mod N
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_r      <= '0;
      two_f2_r <= '0;
    end else if (state_r == CHK_RANGE) begin
      two_f2_r <= mod_add(prof_r.f2, prof_r.f2, n_r);
    end else if (state_r == CHK_IDLE) begin
      n_r <= coded_len(i_prof.k);
    end
  end

  // Count spilled symbols segment by segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_left_r <= '0;
      spilled_r  <= '0;
      seg_done_r <= 1'b0;
    end else if (state_r == CHK_RANGE) begin
      seg_left_r <= n_r;
      spilled_r  <= '0;
      seg_done_r <= 1'b0;
    end else if ((state_r == CHK_SWEEP) && !seg_done_r) begin
      if (seg_left_r > CODED_W'(prof_r.d)) begin
        seg_left_r <= seg_left_r - CODED_W'(prof_r.d);
        spilled_r  <= spilled_r + SPILL_W'(prof_r.d) + SPILL_W'(prof_r.p);
        seg_done_r <= (spilled_r > SPILL_W'(MAX_SYMS));
      end else begin
        spilled_r  <= spilled_r + SPILL_W'(seg_left_r);
        seg_done_r <= 1'b1;
      end
    end
  end

  // Clear the first N map bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_idx_r  <= '0;
      clr_done_r <= 1'b0;
    end else if (state_r == CHK_RANGE) begin
      clr_idx_r  <= '0;
      clr_done_r <= 1'b0;
    end else if ((state_r == CHK_SWEEP) && !clr_done_r) begin
      clr_idx_r  <= clr_idx_r + 1'b1;
      clr_done_r <= (clr_idx_r == n_r - 1'b1);
    end
  end

  // Run the generator and mark each position
  assign gen_rd = (state_r == CHK_GEN) && !dup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_idx_r <= '0;
      pi_r      <= '0;
      g_r       <= '0;
    end else if (state_r == CHK_SWEEP) begin
      gen_idx_r <= '0;
      pi_r      <= '0;
      g_r       <= mod_add(prof_r.f1, prof_r.f2, n_r);
    end else if (gen_rd) begin
      gen_idx_r <= gen_idx_r + 1'b1;
      pi_r      <= mod_add(pi_r, g_r, n_r);
      g_r       <= mod_add(g_r, two_f2_r, n_r);
    end
  end

  // A read in the cycle of the previous write returns the old bit, so compare
  // with the address written in that cycle as well
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_r           <= 1'b0;
      chk_addr_r      <= '0;
      chk_prev_r      <= 1'b0;
      chk_prev_addr_r <= '0;
    end else begin
      chk_r           <= gen_rd;
      chk_addr_r      <= MAP_ADDR_W'(pi_r);
      chk_prev_r      <= chk_r;
      chk_prev_addr_r <= chk_addr_r;
    end
  end

  assign dup = chk_r && (map_rd_data || (chk_prev_r && (chk_prev_addr_r == chk_addr_r)));

  // Hold the map off in reset, where the sweep state is not yet defined
  assign map_wr_en = i_rst_n && (((state_r == CHK_SWEEP) && !clr_done_r) || chk_r);
  assign map_wr_addr = chk_r ? chk_addr_r : MAP_ADDR_W'(clr_idx_r);
  assign map_wr_data = chk_r;

  fol_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(1)
  ) u_map_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rst_n && gen_rd),
      .i_rd_addr(MAP_ADDR_W'(pi_r)),
      .o_rd_data(map_rd_data),
      .i_wr_en  (map_wr_en),
      .i_wr_addr(map_wr_addr),
      .i_wr_data(map_wr_data)
  );

  // Latch the verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r <= 1'b0;
    end else if (state_r == CHK_RANGE) begin
      ok_r <= range_ok;
    end else if ((state_r == CHK_SWEEP) && seg_done_r && (spilled_r > SPILL_W'(MAX_SYMS))) begin
      ok_r <= 1'b0;
    end else if (dup) begin
      ok_r <= 1'b0;
    end
  end

  assign o_done = (state_r == CHK_DONE);
  assign o_ok   = (state_r == CHK_DONE) && ok_r;

`ifndef SYNTHESIS
  a_pi_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_rd |-> pi_r < n_r)
  else $error("fol_ilv_chk: generator emitted %0d, N = %0d", pi_r, n_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CHK_IDLE)
  else $error("fol_ilv_chk: start while a check runs");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("fol_ilv_chk: done held");

  // Check that map bits are tested in the cycle after their read
  logic map_read_r;

  always_ff @(posedge i_clk) begin
    map_read_r <= i_rst_n && gen_rd;
  end

  a_map_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_r |-> map_read_r)
  else $error("fol_ilv_chk: map bit of position %0d tested without its read", chk_addr_r);
`endif

endmodule
