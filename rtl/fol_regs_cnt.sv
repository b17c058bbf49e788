// Event and engine counters

module fol_regs_cnt
  import fol_pkg::*;
  import fol_regs_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Increments
    input  evt_t                        i_evt,
    input  logic                        i_stat_busy,
    input  logic                        i_stat_iter_done,
    input  logic [       K_W-1:0]       i_stat_k,
    // Clears, one per counter
    input  logic [   NUM_EVT-1:0]       i_clr_evt,
    input  logic                        i_clr_busy,
    input  logic                        i_clr_iter_bits,
    // Counts, event counters in evt_t field order
    output logic [   NUM_EVT-1:0][31:0] o_evt_cnt,
    output logic [WIDE_CNT_W-1:0]       o_busy_cnt,
    output logic [WIDE_CNT_W-1:0]       o_iter_bits_cnt
);

  logic [   NUM_EVT-1:0][31:0] evt_cnt_r;
  logic [   NUM_EVT-1:0][31:0] evt_cnt_nxt;
  logic [   NUM_EVT-1:0]       evt_inc;
  logic [WIDE_CNT_W-1:0]       busy_r;
  logic [WIDE_CNT_W-1:0]       busy_nxt;
  logic [WIDE_CNT_W-1:0]       iter_bits_r;
  logic [WIDE_CNT_W-1:0]       iter_bits_nxt;
  logic [WIDE_CNT_W-1:0]       iter_bits_inc;

  // Put the first evt_t field at index 0
  always_comb begin
    for (int i = 0; i < NUM_EVT; i++) begin
      evt_inc[i] = i_evt[NUM_EVT-1-i];
    end
  end

  // Count events. A clear loads the increment of its own cycle.
  always_comb begin
    for (int i = 0; i < NUM_EVT; i++) begin
      if (i_clr_evt[i]) begin
        evt_cnt_nxt[i] = 32'(evt_inc[i]);
      end else begin
        evt_cnt_nxt[i] = evt_cnt_r[i] + 32'(evt_inc[i]);
      end
    end
  end

  // Count busy cycles and information-bit iterations
  assign iter_bits_inc = i_stat_iter_done ? WIDE_CNT_W'(i_stat_k) : '0;

  always_comb begin
    if (i_clr_busy) begin
      busy_nxt = WIDE_CNT_W'(i_stat_busy);
    end else begin
      busy_nxt = busy_r + WIDE_CNT_W'(i_stat_busy);
    end
    if (i_clr_iter_bits) begin
      iter_bits_nxt = iter_bits_inc;
    end else begin
      iter_bits_nxt = iter_bits_r + iter_bits_inc;
    end
  end

  // Register the counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_cnt_r   <= '0;
      busy_r      <= '0;
      iter_bits_r <= '0;
    end else begin
      evt_cnt_r   <= evt_cnt_nxt;
      busy_r      <= busy_nxt;
      iter_bits_r <= iter_bits_nxt;
    end
  end

  assign o_evt_cnt = evt_cnt_r;
  assign o_busy_cnt = busy_r;
  assign o_iter_bits_cnt = iter_bits_r;

`ifndef SYNTHESIS
  a_iter_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_stat_iter_done |-> i_stat_k <= K_W'(MAX_K))
  else $error("fol_regs_cnt: information-bit count above the largest K");
`endif

endmodule
