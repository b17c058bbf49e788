// Soft outputs of the backward pass

module fol_siso_out
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter  int  METRIC_W = MET_W,
    parameter  int  BRANCH_W = BR_W,
    localparam type metric_t = logic signed [METRIC_W-1:0],
    localparam type branch_t = logic signed [BRANCH_W-1:0]
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Only the mode, K and the generators are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  half_cfg_t                                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Backward step at stage 2
    input  logic                                      i_valid,
    // The buffer select and start flag of the tag are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_t                                      i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  entry_t                                    i_entry,
    input  metric_t   [OUTER_STATES-1:0]              i_fwd_met,
    input  metric_t   [OUTER_STATES-1:0]              i_bwd_met,
    input  branch_t   [             1:0]              i_channel,
    input  logic      [   NUM_BANKS-1:0][CODED_W-1:0] i_win_pos,
    // Results
    output logic                                      o_ext_wr_en,
    output logic      [     CODED_W-1:0]              o_ext_wr_idx,
    output logic      [       EXT_W-1:0]              o_ext_wr_data,
    output logic                                      o_dec_wr_en,
    output logic      [         K_W-1:0]              o_dec_wr_idx,
    output logic                                      o_dec_wr_bit,
    output logic                                      o_bwd_done
);

  localparam int BRANCHES = 2 * NUM_ACS;
  localparam int GROUPS = 4;
  localparam int QUADS = BRANCHES / 4;

  // Inner pipeline
  logic        [       CODED_W-1:0]            inner_pos;
  logic        [       CODED_W-1:0]            bwd_pos_r;
  logic                                        in3_valid_r;
  logic                                        in3_write_r;
  logic                                        in3_last_r;
  logic        [       CODED_W-1:0]            in3_idx_r;
  out_t        [2*INNER_STATES-1:0]            in3_total_r;
  logic                                        in4_valid_r;
  logic                                        in4_write_r;
  logic                                        in4_last_r;
  logic        [       CODED_W-1:0]            in4_idx_r;
  out_t                                        in4_diff_r;
  out_t                                        in4_diff_nxt;

  // Outer pipeline
  logic                                        ou3_valid_r;
  logic                                        ou3_beat_r;
  logic                                        ou3_last_r;
  logic        [       CODED_W-1:0]            ou3_idx_r;
  logic signed [         LLR_W-1:0]            ou3_a0_r;
  logic signed [         LLR_W-1:0]            ou3_a1_r;
  out_t        [      BRANCHES-1:0]            ou3_base_r;
  logic                                        ou4_valid_r;
  logic                                        ou4_beat_r;
  logic                                        ou4_last_r;
  logic        [       CODED_W-1:0]            ou4_idx_r;
  logic signed [         LLR_W-1:0]            ou4_a0_r;
  logic signed [         LLR_W-1:0]            ou4_a1_r;
  out_t        [        GROUPS-1:0][QUADS-1:0] ou4_quad_r;
  out_t        [        GROUPS-1:0][QUADS-1:0] ou4_quad_nxt;
  out_t        [        GROUPS-1:0]            group_max;
  out_t        [        GROUPS-1:0]            ou5_beat0_r;
  out_t        [        GROUPS-1:0]            ou5_beat1_r;
  logic                                        ou5_valid_r;
  logic                                        ou5_last_r;
  logic        [       CODED_W-1:0]            ou5_idx_r;
  logic signed [         LLR_W-1:0]            ou5_a0_r;
  logic signed [         LLR_W-1:0]            ou5_a1_r;
  logic                                        ou6_valid_r;
  logic                                        ou6_last_r;
  logic        [       CODED_W-1:0]            ou6_idx_r;
  out_t                                        ou6_diff0_r;
  out_t                                        ou6_diff1_r;
  out_t                                        ou6_diff_u_r;
  out_t                                        ou6_diff0_nxt;
  out_t                                        ou6_diff1_nxt;
  out_t                                        ou6_diff_u_nxt;
  logic                                        pend_valid_r;
  logic                                        pend_last_r;
  logic        [         EXT_W-1:0]            pend_data_r;
  logic        [       CODED_W-1:0]            pend_idx_r;

  // ---------------------------------------------------------------------------
  // Inner: branch totals, then the split on alpha(n)
  // ---------------------------------------------------------------------------

  // Data positions count down from the end of the window
  assign inner_pos = (i_tag.first ? i_win_pos[i_tag.bank] : bwd_pos_r) - 1'b1;

  // Track the data position of the backward pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bwd_pos_r <= '0;
    end else if (i_valid && !i_cfg.outer) begin
      if (!i_entry.pilot) begin
        bwd_pos_r <= inner_pos;
      end else if (i_tag.first) begin
        bwd_pos_r <= i_win_pos[i_tag.bank];
      end
    end
  end

  // Add the branch from (p(n-1), p(n-2)) = sp with p(n) sign bit x. alpha(n)
  // is +1 when x equals the sign bit of p(n-1).
  always_ff @(posedge i_clk) begin
    for (int sp = 0; sp < INNER_STATES; sp++) begin
      for (int x = 0; x < 2; x++) begin
        in3_total_r[2*sp+x] <= out_t'(i_fwd_met[sp]) +
            (x[0] ? -out_t'(i_channel[sp%2]) : out_t'(i_channel[sp%2])) +
            out_t'(i_bwd_met[{x[0], sp[1]}]);
      end
    end
  end

  // Advance inner stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in3_valid_r <= 1'b0;
      in3_write_r <= 1'b0;
      in3_last_r  <= 1'b0;
      in3_idx_r   <= '0;
    end else begin
      in3_valid_r <= i_valid && !i_cfg.outer;
      in3_write_r <= i_valid && !i_cfg.outer && !i_entry.pilot && (inner_pos < i_cfg.coded);
      in3_last_r  <= i_tag.last;
      in3_idx_r   <= inner_pos;
    end
  end

  // Take the difference of the two best totals
  always_comb begin
    out_t best_plus;
    out_t best_minus;
    best_plus  = EMPTY_MAX;
    best_minus = EMPTY_MAX;
    for (int sp = 0; sp < INNER_STATES; sp++) begin
      for (int x = 0; x < 2; x++) begin
        if (x[0] == sp[1]) begin
          best_plus = max2(best_plus, in3_total_r[2*sp+x]);
        end else begin
          best_minus = max2(best_minus, in3_total_r[2*sp+x]);
        end
      end
    end
    in4_diff_nxt = best_plus - best_minus;
  end

  // Advance inner stage 4
  always_ff @(posedge i_clk) begin
    in4_diff_r <= in4_diff_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in4_valid_r <= 1'b0;
      in4_write_r <= 1'b0;
      in4_last_r  <= 1'b0;
      in4_idx_r   <= '0;
    end else begin
      in4_valid_r <= in3_valid_r;
      in4_write_r <= in3_write_r;
      in4_last_r  <= in3_last_r;
      in4_idx_r   <= in3_idx_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Outer: branch bases, group maxima, then the three differences
  // ---------------------------------------------------------------------------

  // Branch b = 2r + x runs from state {r, x} into state {u, r}, u being the
  // beat, so each beat holds the branches of one input value
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      ou3_base_r[b] <= out_t'(i_fwd_met[b]) + out_t'(i_bwd_met[{i_tag.beat, 3'(b/2)}]);
    end
  end

  // Advance outer stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ou3_valid_r <= 1'b0;
      ou3_beat_r  <= 1'b0;
      ou3_last_r  <= 1'b0;
      ou3_idx_r   <= '0;
      ou3_a0_r    <= '0;
      ou3_a1_r    <= '0;
    end else begin
      ou3_valid_r <= i_valid && i_cfg.outer;
      ou3_beat_r  <= i_tag.beat;
      ou3_last_r  <= i_tag.last;
      ou3_idx_r   <= CODED_W'({i_tag.win, i_tag.step, 1'b0});
      ou3_a0_r    <= i_entry.llr;
      ou3_a1_r    <= i_entry.aux;
    end
  end

  // Maxima of four branches per group of coded bits {c(2k), c(2k+1)}
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int q = 0; q < QUADS; q++) begin
        ou4_quad_nxt[g][q] = EMPTY_MAX;
        for (int i = 0; i < 4; i++) begin
          logic [OUTER_STATE_W-1:0] from;
          from = OUTER_STATE_W'(4 * q + i);
          if ({parity_bit(
                  i_cfg.gen0, ou3_beat_r, from
              ), parity_bit(
                  i_cfg.gen1, ou3_beat_r, from
              )} == 2'(g)) begin
            ou4_quad_nxt[g][q] = max2(ou4_quad_nxt[g][q], ou3_base_r[4*q+i]);
          end
        end
      end
    end
  end

  // Advance outer stage 4
  always_ff @(posedge i_clk) begin
    ou4_quad_r <= ou4_quad_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ou4_valid_r <= 1'b0;
      ou4_beat_r  <= 1'b0;
      ou4_last_r  <= 1'b0;
      ou4_idx_r   <= '0;
      ou4_a0_r    <= '0;
      ou4_a1_r    <= '0;
    end else begin
      ou4_valid_r <= ou3_valid_r;
      ou4_beat_r  <= ou3_beat_r;
      ou4_last_r  <= ou3_last_r;
      ou4_idx_r   <= ou3_idx_r;
      ou4_a0_r    <= ou3_a0_r;
      ou4_a1_r    <= ou3_a1_r;
    end
  end

  // Take the group maxima of the beat. Beat 0 waits one cycle for beat 1.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_max[g] =
          max2(max2(ou4_quad_r[g][0], ou4_quad_r[g][1]), max2(ou4_quad_r[g][2], ou4_quad_r[g][3]));
    end
  end

  // Advance outer stage 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ou5_valid_r <= 1'b0;
      ou5_last_r  <= 1'b0;
      ou5_idx_r   <= '0;
      ou5_a0_r    <= '0;
      ou5_a1_r    <= '0;
    end else begin
      ou5_valid_r <= ou4_valid_r && ou4_beat_r;
      ou5_last_r  <= ou4_last_r;
      ou5_idx_r   <= ou4_idx_r;
      ou5_a0_r    <= ou4_a0_r;
      ou5_a1_r    <= ou4_a1_r;
    end
  end

  // Keep the group maxima of both beats
  always_ff @(posedge i_clk) begin
    if (ou4_valid_r && !ou4_beat_r) begin
      ou5_beat0_r <= group_max;
    end
    if (ou4_valid_r && ou4_beat_r) begin
      ou5_beat1_r <= group_max;
    end
  end

  // An empty group stays near -2048 after adding its branch term, far below
  // every real total, so the saturated extrinsics match a sentinel of -2048
  always_comb begin
    out_t a0;
    out_t a1;
    out_t both;
    out_t best_u0;
    out_t best_u1;
    out_t [GROUPS-1:0] merged;
    a0 = out_t'(ou5_a0_r);
    a1 = out_t'(ou5_a1_r);
    best_u0 = EMPTY_MAX;
    best_u1 = EMPTY_MAX;
    for (int g = 0; g < GROUPS; g++) begin
      both = (g[1] ? -a0 : a0) + (g[0] ? -a1 : a1);
      best_u0 = max2(best_u0, ou5_beat0_r[g] + both);
      best_u1 = max2(best_u1, ou5_beat1_r[g] + both);
      merged[g] = max2(ou5_beat0_r[g], ou5_beat1_r[g]);
    end
    ou6_diff0_nxt  = max2(merged[0] + a1, merged[1] - a1) - max2(merged[2] + a1, merged[3] - a1);
    ou6_diff1_nxt  = max2(merged[0] + a0, merged[2] - a0) - max2(merged[1] + a0, merged[3] - a0);
    ou6_diff_u_nxt = best_u0 - best_u1;
  end

  // Advance outer stage 6
  always_ff @(posedge i_clk) begin
    ou6_diff0_r  <= ou6_diff0_nxt;
    ou6_diff1_r  <= ou6_diff1_nxt;
    ou6_diff_u_r <= ou6_diff_u_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ou6_valid_r <= 1'b0;
      ou6_last_r  <= 1'b0;
      ou6_idx_r   <= '0;
    end else begin
      ou6_valid_r <= ou5_valid_r;
      ou6_last_r  <= ou5_last_r;
      ou6_idx_r   <= ou5_idx_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded writes
  // ---------------------------------------------------------------------------

  // Outer steps write j = 2k+1 first, then j = 2k in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ext_wr_en   <= 1'b0;
      o_ext_wr_idx  <= '0;
      o_ext_wr_data <= '0;
      o_dec_wr_en   <= 1'b0;
      o_dec_wr_idx  <= '0;
      o_dec_wr_bit  <= 1'b0;
      o_bwd_done    <= 1'b0;
      pend_valid_r  <= 1'b0;
      pend_last_r   <= 1'b0;
      pend_data_r   <= '0;
      pend_idx_r    <= '0;
    end else begin
      o_ext_wr_en  <= 1'b0;
      o_dec_wr_en  <= 1'b0;
      o_bwd_done   <= 1'b0;
      pend_valid_r <= 1'b0;
      if (ou6_valid_r) begin
        o_ext_wr_en   <= 1'b1;
        o_ext_wr_idx  <= ou6_idx_r + 1'b1;
        o_ext_wr_data <= ext_of(ou6_diff1_r);
        o_dec_wr_en   <= ({1'b0, ou6_idx_r[CODED_W-1:1]} < CODED_W'(i_cfg.k) + CODED_W'(CRC_BITS));
        o_dec_wr_idx  <= K_W'(ou6_idx_r[CODED_W-1:1]);
        o_dec_wr_bit  <= ou6_diff_u_r[OUT_W-1];
        pend_valid_r  <= 1'b1;
        pend_last_r   <= ou6_last_r;
        pend_data_r   <= ext_of(ou6_diff0_r);
        pend_idx_r    <= ou6_idx_r;
      end else if (pend_valid_r) begin
        o_ext_wr_en   <= 1'b1;
        o_ext_wr_idx  <= pend_idx_r;
        o_ext_wr_data <= pend_data_r;
        o_bwd_done    <= pend_last_r;
      end else if (in4_valid_r) begin
        o_ext_wr_en   <= in4_write_r;
        o_ext_wr_idx  <= in4_idx_r;
        o_ext_wr_data <= ext_of(in4_diff_r);
        o_bwd_done    <= in4_last_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Outer writes never collide with the pending second write
  a_pend_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ou6_valid_r |-> !pend_valid_r)
  else $error("fol_siso_out: outer write collision");

  // Beat 1 of a step follows its beat 0 in the next cycle
  a_beat_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ou4_valid_r && !ou4_beat_r) |=> (ou4_valid_r && ou4_beat_r))
  else $error("fol_siso_out: outer beats split");
`endif

endmodule
