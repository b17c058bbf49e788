// Farrow coefficient load of fol_sync

module sync_coef_load #(
    parameter int               CYC_W            = 5,
    parameter logic [CYC_W-1:0] CYC_COEF         = '0,
    parameter logic [CYC_W-1:0] CYC_HORNER_FIRST = '0,
    parameter logic [CYC_W-1:0] CYC_HORNER_LAST  = '0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CYC_W-1:0] cyc_r,
    input logic [      1:0] horner_phase
);

  logic armed = 1'b0;
  logic loaded_r;

  // Start from reset
  always_ff @(posedge i_clk) begin
    armed <= 1'b1;
  end

  always_comb begin
    if (!armed) begin
      assume (!i_rst_n);
    end
  end

  // Mark the first coefficient load after each reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
    end else if (cyc_r == CYC_COEF) begin
      loaded_r <= 1'b1;
    end
  end

  // The Horner registers take the cubic coefficient only once it is loaded
  always_comb begin
    if (armed && i_rst_n && (cyc_r >= CYC_HORNER_FIRST) && (cyc_r <= CYC_HORNER_LAST) &&
        (horner_phase == 2'd0)) begin
      assert (loaded_r);
    end
  end

endmodule

bind fol_sync sync_coef_load #(
    .CYC_W           (CYC_W),
    .CYC_COEF        (CYC_COEF),
    .CYC_HORNER_FIRST(CYC_HORNER_FIRST),
    .CYC_HORNER_LAST (CYC_HORNER_LAST)
) u_coef_load (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .cyc_r       (cyc_r),
    .horner_phase(horner_phase)
);
