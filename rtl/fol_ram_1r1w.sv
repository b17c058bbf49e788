// One-read one-write RAM wrapper

module fol_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 13,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // Behavioral array; a read of the address written in the same cycle
  // returns the old word
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_rd_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH))
  else $error("fol_ram_1r1w: read address %0d out of range", i_rd_addr);

  a_wr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH))
  else $error("fol_ram_1r1w: write address %0d out of range", i_wr_addr);
`endif

endmodule
