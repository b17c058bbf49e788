// Single-port RAM wrapper

module fol_ram_sp #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] rdata;

`ifdef FOL_ASAP7_MACROS
  // Arrays above this size go to ASAP7 macros in synthesis, and so do smaller
  // ones that a shape tiles with no spare bit
  localparam int FLOP_MAX_BITS = 4096;

  // Macro shapes, in the order the RAM report searches them
  localparam int NUM_SHAPES = 15;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };

  // Pick the shape with the fewest macro bits, then the fewest tiles
  function automatic int best_shape();
    int best = 0;
    longint best_bits = 0;
    int best_tiles = 0;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      int rows = (DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
      int cols = (WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
      longint bits = longint'(rows * cols) * SHAPE_DEPTH[s] * SHAPE_WIDTH[s];
      if (s == 0 || bits < best_bits || (bits == best_bits && rows * cols < best_tiles)) begin
        best = s;
        best_bits = bits;
        best_tiles = rows * cols;
      end
    end
    return best;
  endfunction

  function automatic bit exact_fit();
    int s = best_shape();
    int rows = (DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
    int cols = (WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
    return rows * cols * SHAPE_DEPTH[s] * SHAPE_WIDTH[s] == DEPTH * WIDTH;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS || exact_fit();

`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    // Behavioral array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign rdata = rdata_r;
  end

`ifdef FOL_ASAP7_MACROS
  if (USE_MACRO) begin : g_macro
    localparam int SHAPE = best_shape();
    localparam int M_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int M_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int M_ADDR_W = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [    M_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] row_r;
    logic [        ROWS-1:0] tile_ce;
    logic [     M_WIDTH-1:0] tile_wdata [COLS];
    logic [     M_WIDTH-1:0] tile_rdata [ROWS] [COLS];
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] rdata_pad;

    // Split the address into tile row and macro address
    assign macro_addr = M_ADDR_W'({{M_ADDR_W{1'b0}}, i_addr});
    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> M_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_ce
      assign tile_ce[r] = i_en && (row == ROW_W'(r));
    end

    // Spread the write word over the columns
    assign wdata_pad = (COLS * M_WIDTH)'(i_wdata);
    for (genvar c = 0; c < COLS; c++) begin : g_wdata
      assign tile_wdata[c] = wdata_pad[c*M_WIDTH+:M_WIDTH];
    end

    // Hold the row of the last read for the output select
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    for (genvar c = 0; c < COLS; c++) begin : g_rdata
      assign rdata_pad[c*M_WIDTH+:M_WIDTH] = tile_rdata[row_r][c];
    end
    assign rdata = rdata_pad[WIDTH-1:0];

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        if (SHAPE == 0) begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 1) begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 2) begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 3) begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 4) begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 5) begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 6) begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 7) begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 8) begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 9) begin : g_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 10) begin : g_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 11) begin : g_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 12) begin : g_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 13) begin : g_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end else if (SHAPE == 14) begin : g_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c]),
              .rd_out (tile_rdata[r][c])
          );
        end
      end
    end
  end
`endif

`ifdef SYNTHESIS
  assign o_rdata = rdata;
`else
  // Read data is valid only in the cycle after a read. Show noise in every
  // other cycle so that a user relying on the output holding fails in
  // simulation, because a macro defines nothing else.
  localparam int NOISE_W = 64;

  logic               rd_valid_r;
  logic [NOISE_W-1:0] noise_r;

  always_ff @(posedge i_clk) begin
    rd_valid_r <= i_en && !i_we;
    noise_r    <= {$urandom, $urandom};
  end

  assign o_rdata = rd_valid_r ? rdata : WIDTH'({((WIDTH + NOISE_W - 1) / NOISE_W) {noise_r}});
`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("fol_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
