// Intake, ring and reset cover points bound into fol_spill

module fol_spill_cov
  import fol_pkg::*;
  import fol_spill_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input fe_tok_t           i_tok,
    input logic              i_b_valid,
    input logic              i_b_ready,
    input logic        [1:0] i_b_resp,
    input logic              i_abort_valid,
    input ring_state_t       i_word,
    input logic              i_pend_drop,
    input logic              i_ring_full
);

  localparam logic signed [LLR_W-1:0] LLR_MAX = {1'b0, {(LLR_W - 1) {1'b1}}};
  localparam logic signed [LLR_W-1:0] LLR_MIN = -LLR_MAX;

  logic              b_fire;
  logic              sym;
  logic [NUM_CH-1:0] ended_r;

  assign b_fire = i_b_valid && i_b_ready;
  assign sym    = i_tok.valid && !i_tok.is_reset && !i_tok.reset_ahead && i_tok.sym_valid;

  // Remember which channels delivered their last symbol in their latest token
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else if (i_tok.valid) begin
      ended_r[i_tok.ch] <= sym && i_tok.sym_last;
    end
  end

  // LLRs at the limit of their range
  c_llr_saturated_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym && i_tok.llr >= LLR_MAX);
  c_llr_saturated_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym && i_tok.llr <= LLR_MIN);

  // A channel reset in the token right after the burst's last symbol
  c_reset_at_burst_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_tok.valid && (i_tok.is_reset || i_tok.reset_ahead) && ended_r[i_tok.ch]);

  // A channel reset while the channel's job waits in its pending slot
  c_reset_job_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_valid && i_word.pend_aborted);

  // Ring and pending slot full
  c_pending_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pend_drop);
  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full);

  // Write responses of the spill writes
  c_spill_b_okay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b00);
  c_spill_b_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b10);
  c_spill_b_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b11);

endmodule

bind fol_spill fol_spill_cov u_cov (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_tok        (i_tok),
    .i_b_valid    (i_b_valid),
    .i_b_ready    (o_b_ready),
    .i_b_resp     (i_b_resp),
    .i_abort_valid(o_abort_valid),
    .i_word       (b_word_r),
    .i_pend_drop  (o_evt_pend_drop),
    .i_ring_full  (o_evt_ring_full)
);
