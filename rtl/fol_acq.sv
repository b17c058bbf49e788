// Preamble acquisition

module fol_acq
  import fol_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  cfg_t    i_cfg,
    input  logic    i_slot,
    input  fe_tok_t i_tok,
    output fe_tok_t o_tok,
    output logic    o_hold_acq_valid,
    output logic [PROF_W-1:0] o_hold_acq_prof,
    output logic    o_hold_acq_copy,
    output logic    o_evt_detect
);

  fe_tok_t tok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r <= '0;
    end else if (i_slot) begin
      tok_r <= i_tok;
    end
  end

  assign o_tok = tok_r;

  assign o_hold_acq_valid = 1'b0;
  assign o_hold_acq_prof = '0;
  assign o_hold_acq_copy = 1'b0;
  assign o_evt_detect = 1'b0;

endmodule
