// Fade estimation and compensation

module fol_fade
  import fol_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  cfg_t    i_cfg,
    input  logic    i_slot,
    input  fe_tok_t i_tok,
    output fe_tok_t o_tok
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

endmodule
