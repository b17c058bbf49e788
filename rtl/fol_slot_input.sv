// Front-end slot input

module fol_slot_input
  import fol_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_slot,
    input  fe_tok_t                  i_tok,
    output fe_tok_t                  o_tok,
    output logic    [SLOT_CNT_W-1:0] o_cyc
);

  localparam logic [SLOT_CNT_W-1:0] CYC_LAST = SLOT_CNT_W'(SLOT_CYCLES - 1);

  fe_tok_t tok_r;
  logic [SLOT_CNT_W-1:0] cyc_r;

  // Hold the token and count the slot cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r <= '0;
      cyc_r <= CYC_LAST;
    end else if (i_slot) begin
      tok_r <= i_tok;
      cyc_r <= '0;
    end else if (cyc_r != CYC_LAST) begin
      cyc_r <= cyc_r + 1'b1;
    end
  end

  assign o_tok = tok_r;
  assign o_cyc = cyc_r;

`ifndef SYNTHESIS
  a_cycle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc_r <= CYC_LAST)
  else $error("fol_slot_input: slot cycle past the last");
`endif

endmodule
