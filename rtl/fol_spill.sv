// Soft-symbol spill to per-channel rings

module fol_spill
  import fol_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cfg_t                  i_cfg,
    // Slot pipeline
    input  logic                  i_slot,
    input  fe_tok_t               i_tok,
    output fe_tok_t               o_tok,
    // AXI write, ID 0
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output axi_a_t                o_aw,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output axi_w_t                o_w,
    input  logic                  i_b_valid,
    output logic                  o_b_ready,
    input  logic       [     1:0] i_b_resp,
    // Job entries
    output logic                  o_job_valid,
    input  logic                  i_job_ready,
    output job_entry_t            o_job,
    // Ring space returns
    input  logic                  i_free_valid,
    output logic                  o_free_ready,
    input  ring_free_t            i_free,
    // Channel aborts
    output logic                  o_abort_valid,
    output logic       [CH_W-1:0] o_abort_ch,
    // Quiesce
    input  logic                  i_quiesce,
    output logic                  o_idle,
    // Events
    output logic                  o_evt_ring_full,
    output logic                  o_evt_pend_drop,
    output logic                  o_evt_spill_err,
    output logic                  o_evt_job_created
);

  // Stub body
  fe_tok_t tok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r <= '0;
    end else if (i_slot) begin
      tok_r <= i_tok;
    end
  end

  assign o_tok = tok_r;
  assign o_aw_valid = 1'b0;
  assign o_aw = '0;
  assign o_w_valid = 1'b0;
  assign o_w = '0;
  assign o_b_ready = 1'b1;
  assign o_job_valid = 1'b0;
  assign o_job = '0;
  assign o_free_ready = 1'b1;
  assign o_abort_valid = 1'b0;
  assign o_abort_ch = '0;
  assign o_idle = 1'b1;
  assign o_evt_ring_full = 1'b0;
  assign o_evt_pend_drop = 1'b0;
  assign o_evt_spill_err = 1'b0;
  assign o_evt_job_created = 1'b0;

endmodule
