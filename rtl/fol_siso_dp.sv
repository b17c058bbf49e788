// Decoder engine datapath

module fol_siso_dp
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter  bit MAXSTAR_EN   = 1'b1,
    parameter  int METRIC_W     = MET_W,
    parameter  int BRANCH_W     = BR_W,
    localparam int ALPHA_DATA_W = OUTER_STATES * METRIC_W
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_half_start,
    // Window bounds, N and the iteration flag are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  half_cfg_t                                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] i_maxstar,
    // Issued steps and window memory
    input  tag_t      [      NUM_LANES-1:0]                i_tag,
    input  entry_t    [     BUF_HALVES-1:0]                i_buf_rd_data,
    input  logic      [   ALPHA_DATA_W-1:0]                i_alpha_rd_data,
    output logic      [     ALPHA_RAMS-1:0]                o_alpha_wr_en,
    output logic      [          ROW_W-1:0]                o_alpha_wr_addr,
    output logic      [   ALPHA_DATA_W-1:0]                o_alpha_wr_data,
    // Results
    output logic                                           o_ext_wr_en,
    output logic      [        CODED_W-1:0]                o_ext_wr_idx,
    output logic      [          EXT_W-1:0]                o_ext_wr_data,
    output logic                                           o_dec_wr_en,
    output logic      [            K_W-1:0]                o_dec_wr_idx,
    output logic                                           o_dec_wr_bit,
    output logic                                           o_fwd_done,
    output logic                                           o_warm_done,
    output logic                                           o_bwd_done
);

  localparam int ALPHA_HALF_W = ALPHA_DATA_W / ALPHA_RAMS;
  localparam int INNER_DATA_W = INNER_STATES * METRIC_W + ENTRY_W;
  localparam logic signed [METRIC_W-1:0] METRIC_MIN = -(2 ** (METRIC_W - 1));

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;

  localparam int REC_SETS = 3;
  localparam int SET_FWD = 0;
  localparam int SET_WARM = 1;
  localparam int SET_BWD = 2;

  // Stage 1 and 2 pipeline
  tag_t    [    NUM_LANES-1:0]                   s1_tag_r;
  tag_t    [    NUM_LANES-1:0]                   s2_tag_r;
  entry_t  [    NUM_LANES-1:0]                   s2_entry_r;
  branch_t [    NUM_LANES-1:0][INNER_STATES-1:0] s2_v_r;
  branch_t [    NUM_LANES-1:0][             1:0] s2_u_r;
  branch_t [              3:0]                   s2_g_r;
  metric_t [    NUM_LANES-1:0][OUTER_STATES-1:0] s2_mf_r;

  // State metrics of the forward, warm-up and backward recursions
  metric_t [     REC_SETS-1:0][OUTER_STATES-1:0] met_r;
  cor_t    [     REC_SETS-1:0][OUTER_STATES-1:0] cor_r;
  metric_t [      NUM_ACS-1:0]                   half_met_r;
  cor_t    [      NUM_ACS-1:0]                   half_cor_r;
  logic    [INNER_STATE_W-1:0]                   fwd_ref_r;
  logic    [      CODED_W-1:0]                   fwd_pos_r;
  logic    [    NUM_BANKS-1:0][     CODED_W-1:0] win_pos_r;

  metric_t [    NUM_LANES-1:0][OUTER_STATES-1:0] prev_met;
  cor_t    [    NUM_LANES-1:0][OUTER_STATES-1:0] prev_cor;
  metric_t [    NUM_LANES-1:0]                   ref_met;
  logic    [    NUM_LANES-1:0][             1:0] lane_set;

  metric_t [      NUM_ACS-1:0]                   acs_met_a;
  metric_t [      NUM_ACS-1:0]                   acs_met_b;
  cor_t    [      NUM_ACS-1:0]                   acs_cor_a;
  cor_t    [      NUM_ACS-1:0]                   acs_cor_b;
  branch_t [      NUM_ACS-1:0]                   acs_br_a;
  branch_t [      NUM_ACS-1:0]                   acs_br_b;
  logic    [      NUM_ACS-1:0]                   acs_valid_a;
  logic    [      NUM_ACS-1:0]                   acs_valid_b;
  metric_t [      NUM_ACS-1:0]                   acs_ref;
  metric_t [      NUM_ACS-1:0]                   acs_met;
  cor_t    [      NUM_ACS-1:0]                   acs_cor;

  // Output stage
  logic                                          out_lane;
  logic                                          out_valid;

  // ---------------------------------------------------------------------------
  // Stage 1: branch values from the entry
  // ---------------------------------------------------------------------------

  // Load the forward start one cycle after the half starts, once the job
  // fields are held
  logic                                          init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b0;
    end else begin
      init_r <= i_half_start;
    end
  end

  // Advance the step tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_tag_r <= '0;
      s2_tag_r <= '0;
    end else begin
      s1_tag_r <= i_tag;
      s2_tag_r <= s1_tag_r;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_stage1
    entry_t                         entry;
    logic        [INNER_DATA_W-1:0] bank_word;
    logic signed [    BRANCH_W-1:0] apri;
    logic signed [    BRANCH_W-1:0] isi;
    logic signed [    BRANCH_W-1:0] llr;

    // Pick the RAM that holds this lane's inner bank
    assign bank_word = (s1_tag_r[l].bank == 2'd2) ? i_alpha_rd_data[ALPHA_HALF_W+:INNER_DATA_W] :
        i_alpha_rd_data[0+:INNER_DATA_W];

    // Select the step entry
    always_comb begin
      if (s1_tag_r[l].rec == REC_BWD && !i_cfg.outer) begin
        entry = entry_t'(bank_word[INNER_STATES*METRIC_W+:ENTRY_W]);
      end else begin
        entry = i_buf_rd_data[s1_tag_r[l].buf_sel];
      end
    end

    assign llr  = BRANCH_W'(entry.llr);
    assign isi  = BRANCH_W'(i_cfg.isi_w);
    assign apri = entry.pilot ? '0 : BRANCH_W'(entry.aux);

    // Register the entry and its branch values
    always_ff @(posedge i_clk) begin
      s2_entry_r[l] <= entry;

      // Inner branch magnitudes, indexed by (p(n-1), p(n-2)) sign bits
      for (int q = 0; q < INNER_STATES; q++) begin
        s2_v_r[l][q] <= llr + (q[0] ? -isi : isi) + (q[1] ? -apri : apri);
      end
      s2_u_r[l][0] <= llr + isi;
      s2_u_r[l][1] <= llr - isi;

      // Outer branch metrics, indexed by {c(2k), c(2k+1)}
      if (l == 0) begin
        for (int c = 0; c < 4; c++) begin
          s2_g_r[c] <= (c[1] ? -llr : llr) + (c[0] ? -BRANCH_W'(entry.aux) : BRANCH_W'(entry.aux));
        end
      end

      // Forward metrics of the window memory row
      for (int s = 0; s < OUTER_STATES; s++) begin
        if (i_cfg.outer) begin
          s2_mf_r[l][s] <= i_alpha_rd_data[s*METRIC_W+:METRIC_W];
        end else if (s < INNER_STATES) begin
          s2_mf_r[l][s] <= bank_word[s*METRIC_W+:METRIC_W];
        end else begin
          s2_mf_r[l][s] <= '0;
        end
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Stage 2: state metric sources
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_source
    // Pick the metric set of each lane
    always_comb begin
      case (s2_tag_r[l].rec)
        REC_WARM: lane_set[l] = 2'(SET_WARM);
        REC_BWD:  lane_set[l] = 2'(SET_BWD);
        default:  lane_set[l] = 2'(SET_FWD);
      endcase
    end

    // A warm-up or backward pass starts from fixed metrics or takes over
    // the warm-up result, pending corrections included. A chained backward
    // pass goes on from the metrics of the pass before it.
    always_comb begin
      prev_met[l] = met_r[lane_set[l]];
      prev_cor[l] = cor_r[lane_set[l]];
      if (s2_tag_r[l].first && s2_tag_r[l].rec != REC_FWD && !s2_tag_r[l].chain) begin
        if (s2_tag_r[l].end_init) begin
          prev_cor[l] = '0;
          for (int s = 0; s < OUTER_STATES; s++) begin
            prev_met[l][s] = (i_cfg.outer && s != 0) ? METRIC_MIN : '0;
          end
        end else if (s2_tag_r[l].rec == REC_WARM) begin
          prev_met[l] = '0;
          prev_cor[l] = '0;
        end else begin
          prev_met[l] = met_r[SET_WARM];
          prev_cor[l] = cor_r[SET_WARM];
        end
      end
    end

    assign ref_met[l] = (s2_tag_r[l].rec == REC_FWD && !i_cfg.outer) ? prev_met[l][fwd_ref_r] :
        prev_met[l][0];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: add-compare-select array
  // ---------------------------------------------------------------------------

  // Connect each ACS unit to its lane and states
  always_comb begin
    for (int a = 0; a < NUM_ACS; a++) begin
      logic                     lane;
      logic [              1:0] q;
      logic                     known;
      logic                     pilot;
      logic [OUTER_STATE_W-1:0] state;
      logic [OUTER_STATE_W-1:0] from_a;
      logic [OUTER_STATE_W-1:0] from_b;
      logic                     beat;

      lane       = i_cfg.outer ? 1'b0 : a[2];
      q          = a[1:0];
      pilot      = s2_entry_r[lane].pilot;
      known      = s2_entry_r[lane].aux[0];
      beat       = s2_tag_r[0].beat;
      state      = {beat, a[2:0]};
      acs_ref[a] = ref_met[lane];

      if (i_cfg.outer && s2_tag_r[0].rec == REC_FWD) begin
        // Into state {u, ...}: predecessors differ in the oldest bit
        from_a = {a[2:0], 1'b0};
        from_b = {a[2:0], 1'b1};
        acs_met_a[a] = prev_met[0][from_a];
        acs_met_b[a] = prev_met[0][from_b];
        acs_cor_a[a] = prev_cor[0][from_a];
        acs_cor_b[a] = prev_cor[0][from_b];
        acs_br_a[a] = s2_g_r[{
          parity_bit(i_cfg.gen0, beat, from_a), parity_bit(i_cfg.gen1, beat, from_a)
        }];
        acs_br_b[a] = s2_g_r[{
          parity_bit(i_cfg.gen0, beat, from_b), parity_bit(i_cfg.gen1, beat, from_b)
        }];
        acs_valid_a[a] = 1'b1;
        acs_valid_b[a] = 1'b1;
      end else if (i_cfg.outer) begin
        // Out of state: successors for input 0 and 1
        from_a = {1'b0, state[3:1]};
        from_b = {1'b1, state[3:1]};
        acs_met_a[a] = prev_met[0][from_a];
        acs_met_b[a] = prev_met[0][from_b];
        acs_cor_a[a] = prev_cor[0][from_a];
        acs_cor_b[a] = prev_cor[0][from_b];
        acs_br_a[a] = s2_g_r[{
          parity_bit(i_cfg.gen0, 1'b0, state), parity_bit(i_cfg.gen1, 1'b0, state)
        }];
        acs_br_b[a] = s2_g_r[{
          parity_bit(i_cfg.gen0, 1'b1, state), parity_bit(i_cfg.gen1, 1'b1, state)
        }];
        acs_valid_a[a] = 1'b1;
        acs_valid_b[a] = 1'b1;
      end else if (s2_tag_r[lane].rec == REC_FWD) begin
        // Into state (p(n), p(n-1)) from (p(n-1), p(n-2) = +1 or -1)
        from_a         = {2'b00, q[0], 1'b0};
        from_b         = {2'b00, q[0], 1'b1};
        acs_met_a[a]   = prev_met[lane][from_a];
        acs_met_b[a]   = prev_met[lane][from_b];
        acs_cor_a[a]   = prev_cor[lane][from_a];
        acs_cor_b[a]   = prev_cor[lane][from_b];
        acs_br_a[a]    = q[1] ? -s2_v_r[lane][from_a[1:0]] : s2_v_r[lane][from_a[1:0]];
        acs_br_b[a]    = q[1] ? -s2_v_r[lane][from_b[1:0]] : s2_v_r[lane][from_b[1:0]];
        acs_valid_a[a] = !pilot || (known == q[1]);
        acs_valid_b[a] = acs_valid_a[a];
      end else begin
        // Out of state (p(n-1), p(n-2)) to (p(n) = +1 or -1, p(n-1))
        from_a         = {2'b00, 1'b0, q[1]};
        from_b         = {2'b00, 1'b1, q[1]};
        acs_met_a[a]   = prev_met[lane][from_a];
        acs_met_b[a]   = prev_met[lane][from_b];
        acs_cor_a[a]   = prev_cor[lane][from_a];
        acs_cor_b[a]   = prev_cor[lane][from_b];
        acs_br_a[a]    = s2_v_r[lane][q];
        acs_br_b[a]    = -s2_v_r[lane][q];
        acs_valid_a[a] = !pilot || !known;
        acs_valid_b[a] = !pilot || known;
      end
    end
  end

  for (genvar a = 0; a < NUM_ACS; a++) begin : g_acs
    fol_siso_acs #(
        .MAXSTAR_EN(MAXSTAR_EN),
        .METRIC_W  (METRIC_W),
        .BRANCH_W  (BRANCH_W)
    ) u_acs (
        .i_clk     (i_clk),
        .i_metric_a(acs_met_a[a]),
        .i_corr_a  (acs_cor_a[a]),
        .i_branch_a(acs_br_a[a]),
        .i_valid_a (acs_valid_a[a]),
        .i_metric_b(acs_met_b[a]),
        .i_corr_b  (acs_cor_b[a]),
        .i_branch_b(acs_br_b[a]),
        .i_valid_b (acs_valid_b[a]),
        .i_ref     (acs_ref[a]),
        .i_table   (i_maxstar),
        .o_metric  (acs_met[a]),
        .o_corr    (acs_cor[a])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 2: metric registers
  // ---------------------------------------------------------------------------

  // Load the metric registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      met_r      <= '0;
      cor_r      <= '0;
      half_met_r <= '0;
      half_cor_r <= '0;
    end else if (init_r) begin
      // Forward recursion starts in the known state
      for (int s = 0; s < OUTER_STATES; s++) begin
        met_r[SET_FWD][s] <= METRIC_MIN;
      end
      cor_r[SET_FWD] <= '0;
      if (i_cfg.outer) begin
        met_r[SET_FWD][0] <= '0;
      end else begin
        met_r[SET_FWD][{i_cfg.start_state[0], i_cfg.start_state[1]}] <= '0;
      end
    end else if (i_cfg.outer) begin
      if (s2_tag_r[0].valid && !s2_tag_r[0].beat) begin
        half_met_r <= acs_met;
        half_cor_r <= acs_cor;
      end else if (s2_tag_r[0].valid) begin
        for (int s = 0; s < NUM_ACS; s++) begin
          met_r[lane_set[0]][s]         <= half_met_r[s];
          cor_r[lane_set[0]][s]         <= half_cor_r[s];
          met_r[lane_set[0]][s+NUM_ACS] <= acs_met[s];
          cor_r[lane_set[0]][s+NUM_ACS] <= acs_cor[s];
        end
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (s2_tag_r[l].valid) begin
          for (int s = 0; s < INNER_STATES; s++) begin
            met_r[lane_set[l]][s] <= acs_met[l*INNER_STATES+s];
            cor_r[lane_set[l]][s] <= acs_cor[l*INNER_STATES+s];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: forward pass bookkeeping and window memory writes
  // ---------------------------------------------------------------------------

  logic                    fwd_lane;
  logic                    fwd_valid;
  logic [INNER_DATA_W-1:0] inner_word;

  assign inner_word = {s2_entry_r[fwd_lane], prev_met[fwd_lane][INNER_STATES-1:0]};

  assign fwd_lane   = !i_cfg.outer && (s2_tag_r[1].valid && s2_tag_r[1].rec == REC_FWD);
  assign fwd_valid  = s2_tag_r[fwd_lane].valid && (s2_tag_r[fwd_lane].rec == REC_FWD);

  // The inner reference state follows the pilots and +1 at data steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_ref_r <= '0;
      fwd_pos_r <= '0;
      win_pos_r <= '0;
    end else if (init_r) begin
      fwd_ref_r <= {i_cfg.start_state[0], i_cfg.start_state[1]};
      fwd_pos_r <= '0;
    end else if (fwd_valid && !i_cfg.outer) begin
      fwd_ref_r <= {s2_entry_r[fwd_lane].pilot && s2_entry_r[fwd_lane].aux[0], fwd_ref_r[1]};
      if (!s2_entry_r[fwd_lane].pilot) begin
        fwd_pos_r <= fwd_pos_r + 1'b1;
      end
      if (s2_tag_r[fwd_lane].last) begin
        win_pos_r[s2_tag_r[fwd_lane].bank] <= fwd_pos_r + CODED_W'(!s2_entry_r[fwd_lane].pilot);
      end
    end
  end

  // Write the forward metrics to the window memory
  always_comb begin
    o_alpha_wr_en   = '0;
    o_alpha_wr_addr = {s2_tag_r[fwd_lane].win[0], s2_tag_r[fwd_lane].step};
    o_alpha_wr_data = '0;
    if (i_cfg.outer) begin
      o_alpha_wr_en   = {ALPHA_RAMS{fwd_valid && !s2_tag_r[0].beat}};
      o_alpha_wr_data = prev_met[0];
    end else if (fwd_valid) begin
      o_alpha_wr_addr = {s2_tag_r[fwd_lane].bank == 2'd1, s2_tag_r[fwd_lane].step};
      o_alpha_wr_en[s2_tag_r[fwd_lane].bank==2'd2] = 1'b1;
      o_alpha_wr_data[ALPHA_HALF_W+:INNER_DATA_W] = inner_word;
      o_alpha_wr_data[0+:INNER_DATA_W] = inner_word;
    end
  end

  // Completion pulses of forward and warm-up windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fwd_done  <= 1'b0;
      o_warm_done <= 1'b0;
    end else begin
      o_fwd_done  <= 1'b0;
      o_warm_done <= 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (s2_tag_r[l].valid && s2_tag_r[l].last && (!i_cfg.outer || s2_tag_r[l].beat)) begin
          if (s2_tag_r[l].rec == REC_FWD) begin
            o_fwd_done <= 1'b1;
          end
          if (s2_tag_r[l].rec == REC_WARM) begin
            o_warm_done <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft outputs of the backward pass
  // ---------------------------------------------------------------------------

  assign out_lane  = !i_cfg.outer && (s2_tag_r[1].valid && s2_tag_r[1].rec == REC_BWD);
  assign out_valid = s2_tag_r[out_lane].valid && (s2_tag_r[out_lane].rec == REC_BWD);

  fol_siso_out #(
      .METRIC_W(METRIC_W),
      .BRANCH_W(BRANCH_W)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (out_valid),
      .i_tag        (s2_tag_r[out_lane]),
      .i_entry      (s2_entry_r[out_lane]),
      .i_fwd_met    (s2_mf_r[out_lane]),
      .i_bwd_met    (prev_met[out_lane]),
      .i_channel    (s2_u_r[out_lane]),
      .i_win_pos    (win_pos_r),
      .o_ext_wr_en  (o_ext_wr_en),
      .o_ext_wr_idx (o_ext_wr_idx),
      .o_ext_wr_data(o_ext_wr_data),
      .o_dec_wr_en  (o_dec_wr_en),
      .o_dec_wr_idx (o_dec_wr_idx),
      .o_dec_wr_bit (o_dec_wr_bit),
      .o_bwd_done   (o_bwd_done)
  );

`ifndef SYNTHESIS
  // Normalization never subtracts a state that is out of reach: the
  // reference metric of every recursion stays off the floor
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_ref_check
    a_ref_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_tag_r[l].valid |-> (ref_met[l] != METRIC_MIN))
    else $error("fol_siso_dp: reference state of lane %0d at the floor", l);
  end

  // One backward pass writes at a time
  a_one_bwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s2_tag_r[0].valid && s2_tag_r[1].valid &&
      s2_tag_r[0].rec == REC_BWD && s2_tag_r[1].rec == REC_BWD))
  else $error("fol_siso_dp: two backward passes at once");
`endif

endmodule
