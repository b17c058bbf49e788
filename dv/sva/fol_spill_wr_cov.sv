// Write-tracker cover points bound into fol_spill_wr

module fol_spill_wr_cov
  import fol_pkg::*;
  import fol_spill_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_abort_valid,
    input logic     [           CH_W-1:0] i_abort_ch,
    input logic     [      TRK_DEPTH-1:0] i_trk_live,
    input wr_sent_t [      TRK_DEPTH-1:0] i_trk,
    input wr_sent_t                       i_trk_head,
    input logic                           i_b_fire,
    input logic                           i_b_err,
    input logic     [$clog2(HDR_DEPTH):0] i_hdr_count
);

  logic header_waits;

  // Find a header write of the aborted channel that waits for its response
  always_comb begin
    header_waits = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (i_trk_live[i] && i_trk[i].is_hdr && i_trk[i].ch == i_abort_ch) begin
        header_waits = 1'b1;
      end
    end
  end

  // A channel reset while its header write awaits the response
  c_reset_job_awaiting_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_valid && header_waits);

  // An error response to a symbol write, which the burst is still sending
  c_spill_error_mid_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_b_fire && i_b_err && !i_trk_head.is_hdr);

  // Three or more headers waiting in their buffers at once
  c_header_buffers_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_count >= 3);

endmodule

bind fol_spill_wr fol_spill_wr_cov u_cov (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_abort_valid(i_abort_valid),
    .i_abort_ch   (i_abort_ch),
    .i_trk_live   (trk_live_r),
    .i_trk        (trk_r),
    .i_trk_head   (trk_head),
    .i_b_fire     (b_fire),
    .i_b_err      (i_b_err),
    .i_hdr_count  (hdr_count_r)
);
