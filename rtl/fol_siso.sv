// Sliding-window max-log-MAP engine

module fol_siso
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter bit MAXSTAR_EN = 1'b1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  siso_cfg_t               i_cfg,
    // Half-iteration control
    input  dec_job_t                i_job,
    input  logic                    i_half_start,
    input  logic                    i_half_outer,
    input  logic      [ ITER_W-1:0] i_iter,
    output logic                    o_half_done,
    // Channel LLRs from the working bank, one cycle latency
    output logic                    o_llr_rd_en,
    output logic      [  SYM_W-1:0] o_llr_rd_addr,
    input  logic      [  LLR_W-1:0] i_llr_rd_data,
    // A priori reads from fol_ilv, one cycle latency
    output logic                    o_apri_rd_en,
    output logic      [CODED_W-1:0] o_apri_rd_idx,
    input  logic      [  EXT_W-1:0] i_apri_rd_data,
    // Extrinsic writes to fol_ilv
    output logic                    o_ext_wr_en,
    output logic      [CODED_W-1:0] o_ext_wr_idx,
    output logic      [  EXT_W-1:0] o_ext_wr_data,
    // Outer hard decisions
    output logic                    o_dec_wr_en,
    output logic      [    K_W-1:0] o_dec_wr_idx,
    output logic                    o_dec_wr_bit,
    // Cycle counters
    output logic                    o_stat_busy,
    output logic                    o_stat_iter_done,
    output logic      [    K_W-1:0] o_stat_k
);

  half_cfg_t                                      cfg;
  tag_t      [      NUM_LANES-1:0]                tag;
  logic                                           buf_wr_en;
  logic                                           buf_wr_half;
  logic      [         STEP_W-1:0]                buf_wr_addr;
  entry_t                                         buf_wr_data;
  logic      [     BUF_HALVES-1:0]                buf_rd_en;
  logic      [     BUF_HALVES-1:0][   STEP_W-1:0] buf_rd_addr;
  entry_t    [     BUF_HALVES-1:0]                buf_rd_data;
  logic      [     ALPHA_RAMS-1:0]                alpha_rd_en;
  logic      [          ROW_W-1:0]                alpha_rd_addr;
  logic      [        ALPHA_W-1:0]                alpha_rd_data;
  logic      [     ALPHA_RAMS-1:0]                alpha_wr_en;
  logic      [          ROW_W-1:0]                alpha_wr_addr;
  logic      [        ALPHA_W-1:0]                alpha_wr_data;
  logic                                           fwd_done;
  logic                                           warm_done;
  logic                                           bwd_done;
  logic                                           half_done;
  logic      [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar_r;
  logic                                           busy;

  // Take the max* table at the start of each half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maxstar_r <= '0;
    end else if (i_half_start) begin
      maxstar_r <= i_cfg.maxstar;
    end
  end

  // Schedule and loader
  fol_siso_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (i_job),
      .i_half_start   (i_half_start),
      .i_half_outer   (i_half_outer),
      .i_iter         (i_iter),
      .o_half_done    (half_done),
      .o_busy         (busy),
      .o_cfg          (cfg),
      .o_llr_rd_en    (o_llr_rd_en),
      .o_llr_rd_addr  (o_llr_rd_addr),
      .i_llr_rd_data  (i_llr_rd_data),
      .o_apri_rd_en   (o_apri_rd_en),
      .o_apri_rd_idx  (o_apri_rd_idx),
      .i_apri_rd_data (i_apri_rd_data),
      .o_buf_wr_en    (buf_wr_en),
      .o_buf_wr_half  (buf_wr_half),
      .o_buf_wr_addr  (buf_wr_addr),
      .o_buf_wr_data  (buf_wr_data),
      .o_tag          (tag),
      .o_buf_rd_en    (buf_rd_en),
      .o_buf_rd_addr  (buf_rd_addr),
      .o_alpha_rd_en  (alpha_rd_en),
      .o_alpha_rd_addr(alpha_rd_addr),
      .i_fwd_done     (fwd_done),
      .i_warm_done    (warm_done),
      .i_bwd_done     (bwd_done)
  );

  // Input buffer, one window per half
  for (genvar h = 0; h < BUF_HALVES; h++) begin : g_buf
    fol_ram_1r1w #(
        .DEPTH(WIN),
        .WIDTH(ENTRY_W)
    ) u_buf_ram (
        .i_clk    (i_clk),
        .i_rd_en  (buf_rd_en[h]),
        .i_rd_addr(buf_rd_addr[h]),
        .o_rd_data(buf_rd_data[h]),
        .i_wr_en  (buf_wr_en && (buf_wr_half == h[0])),
        .i_wr_addr(buf_wr_addr),
        .i_wr_data(buf_wr_data)
    );
  end

  // Forward metrics, two outer windows or three inner banks
  for (genvar r = 0; r < ALPHA_RAMS; r++) begin : g_alpha
    fol_ram_1r1w #(
        .DEPTH(2 * WIN),
        .WIDTH(ALPHA_RAM_W)
    ) u_alpha_ram (
        .i_clk    (i_clk),
        .i_rd_en  (alpha_rd_en[r]),
        .i_rd_addr(alpha_rd_addr),
        .o_rd_data(alpha_rd_data[r*ALPHA_RAM_W+:ALPHA_RAM_W]),
        .i_wr_en  (alpha_wr_en[r]),
        .i_wr_addr(alpha_wr_addr),
        .i_wr_data(alpha_wr_data[r*ALPHA_RAM_W+:ALPHA_RAM_W])
    );
  end

  // Recursions and soft outputs
  fol_siso_dp #(
      .MAXSTAR_EN(MAXSTAR_EN)
  ) u_dp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half_start   (i_half_start),
      .i_cfg          (cfg),
      .i_maxstar      (maxstar_r),
      .i_tag          (tag),
      .i_buf_rd_data  (buf_rd_data),
      .i_alpha_rd_data(alpha_rd_data),
      .o_alpha_wr_en  (alpha_wr_en),
      .o_alpha_wr_addr(alpha_wr_addr),
      .o_alpha_wr_data(alpha_wr_data),
      .o_ext_wr_en    (o_ext_wr_en),
      .o_ext_wr_idx   (o_ext_wr_idx),
      .o_ext_wr_data  (o_ext_wr_data),
      .o_dec_wr_en    (o_dec_wr_en),
      .o_dec_wr_idx   (o_dec_wr_idx),
      .o_dec_wr_bit   (o_dec_wr_bit),
      .o_fwd_done     (fwd_done),
      .o_warm_done    (warm_done),
      .o_bwd_done     (bwd_done)
  );

  // Cycle counters
  assign o_half_done = half_done;
  assign o_stat_busy = busy;
  assign o_stat_iter_done = half_done && cfg.outer;
  assign o_stat_k = cfg.k;

`ifndef SYNTHESIS
  // Extrinsic writes: windows in increasing order, indices falling inside
  logic               wr_seen_r;
  logic [CODED_W-1:0] wr_last_r;
  logic [CODED_W-1:0] wr_top_r;
  logic [CODED_W-1:0] wr_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      wr_seen_r  <= 1'b0;
      wr_last_r  <= '0;
      wr_top_r   <= '0;
      wr_count_r <= '0;
    end else if (o_ext_wr_en) begin
      wr_seen_r  <= 1'b1;
      wr_last_r  <= o_ext_wr_idx;
      wr_count_r <= wr_count_r + 1'b1;
      if (!wr_seen_r || o_ext_wr_idx > wr_last_r) begin
        wr_top_r <= o_ext_wr_idx;
      end
    end
  end

  a_ext_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ext_wr_en && wr_seen_r) |-> ((o_ext_wr_idx < wr_last_r) || (o_ext_wr_idx > wr_top_r)))
  else $error("fol_siso: extrinsic write %0d out of order", o_ext_wr_idx);

  // Every write goes to an index that has been read
  logic [CODED_W:0] rd_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      rd_count_r <= '0;
    end else if (o_apri_rd_en) begin
      rd_count_r <= rd_count_r + 1'b1;
    end
  end

  a_ext_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ext_wr_en |-> ((CODED_W + 1)'(o_ext_wr_idx) < rd_count_r))
  else $error("fol_siso: extrinsic write %0d before its read", o_ext_wr_idx);

  // An outer half ends with exactly one write per coded bit
  a_ext_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (half_done && cfg.outer) |->
    (wr_count_r == CODED_W'(2 * (int'(cfg.k) + CRC_BITS + TAIL_BITS))))
  else $error("fol_siso: %0d extrinsic writes in the half", wr_count_r);

  // Check that the datapath takes buffer and metric words in the cycle after
  // their read
  tag_t [ NUM_LANES-1:0] tag_r;
  logic [BUF_HALVES-1:0] buf_read_r;
  logic [ALPHA_RAMS-1:0] alpha_read_r;

  always_ff @(posedge i_clk) begin
    tag_r        <= tag;
    buf_read_r   <= buf_rd_en;
    alpha_read_r <= alpha_rd_en;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_read_chk
    a_buf_read_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[l].valid && (tag_r[l].rec != REC_BWD || cfg.outer) |-> buf_read_r[tag_r[l].buf_sel])
    else $error("fol_siso: lane %0d took a buffer word without its read", l);

    a_alpha_read_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[l].valid && tag_r[l].rec == REC_BWD |-> alpha_read_r != '0)
    else $error("fol_siso: lane %0d took forward metrics without their read", l);
  end
`endif

endmodule
