// Queue, fetch and abort cover points bound into fol_jobq

module fol_jobq_cov
  import fol_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int IDX_W = 6
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_abort_valid,
    input logic [ CH_W-1:0]           i_abort_ch,
    input logic [IDX_W-1:0]           i_rd_ptr,
    input logic [  IDX_W:0]           i_count,
    input logic [DEPTH-1:0][CH_W-1:0] i_queue_ch,
    input logic                       i_fetching,
    input logic [ CH_W-1:0]           i_fetch_ch,
    input logic                       i_decoding,
    input logic [ CH_W-1:0]           i_dec_ch,
    input logic                       i_r_valid,
    input logic                       i_r_ready,
    input logic [      1:0]           i_r_resp
);

  logic queued;
  logic r_fire;

  assign r_fire = i_r_valid && i_r_ready;

  // Find a queued entry of the aborted channel
  always_comb begin
    queued = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if ({1'b0, IDX_W'(i - int'(i_rd_ptr))} < i_count && i_queue_ch[i] == i_abort_ch) begin
        queued = 1'b1;
      end
    end
  end

  // Job location at a channel reset
  c_reset_job_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_valid && queued);
  c_reset_job_fetching :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_abort_valid && i_fetching && i_fetch_ch == i_abort_ch);
  c_reset_job_decoding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_abort_valid && i_decoding && i_dec_ch == i_abort_ch);

  // Full queue
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count == (IDX_W + 1)'(DEPTH));

  // Read responses of the job fetch
  c_fetch_r_okay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_fire && i_r_resp == 2'b00);
  c_fetch_r_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_fire && i_r_resp == 2'b10);
  c_fetch_r_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_fire && i_r_resp == 2'b11);

endmodule

// Fetching spans the ring address, the read request and the data beats. The
// decoder holds a job from its first half to its result.
bind fol_jobq fol_jobq_cov #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_cov (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_abort_valid(i_abort_valid),
    .i_abort_ch   (i_abort_ch),
    .i_rd_ptr     (q_rd_ptr_r),
    .i_count      (q_cnt_r),
    .i_queue_ch   (q_ch_r),
    .i_fetching   (u_head.head_r inside {HEAD_BASE, HEAD_ADDR, HEAD_FETCH}),
    .i_fetch_ch   (u_head.cur_ch_r),
    .i_decoding   (u_decode.dec_r inside {DEC_INNER_START, DEC_INNER, DEC_WAIT_BANK, DEC_OUTER}),
    .i_dec_ch     (u_decode.dec_ch_r),
    .i_r_valid    (i_r_valid),
    .i_r_ready    (o_r_ready),
    .i_r_resp     (i_r.resp)
);
