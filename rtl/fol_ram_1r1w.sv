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

  logic [WIDTH-1:0] rd_data;

`ifdef FOL_ASAP7_MACROS
  // Arrays above this size go to ASAP7 macros in synthesis
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // Register-file shapes, in the order the RAM report searches them
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{128, 32, 64};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{64, 46, 64};

  // A last macro row that would hold this many bits or fewer stays in flops
  localparam int TAIL_MAX_BITS = 512;

  // Lines of the last macro row kept in flops, or zero
  function automatic int tail_lines(input int shape, input int fold);
    int lines = (DEPTH + fold - 1) / fold;
    int left = lines % SHAPE_DEPTH[shape];
    if (lines >= SHAPE_DEPTH[shape] && left * fold * WIDTH <= TAIL_MAX_BITS) begin
      return left;
    end
    return 0;
  endfunction

  // Pick shape and words per row for the fewest macro bits, then the fewest
  // macros. The macros have a bit write mask, so narrow words are packed
  // several to a row.
  function automatic int best_choice(input bit want_fold);
    int best_shape = 0;
    int best_fold = 1;
    longint best_bits = 0;
    int best_tiles = 0;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      for (int fold = 1; fold == 1 || fold * WIDTH <= SHAPE_WIDTH[s]; fold++) begin
        int lines = (DEPTH + fold - 1) / fold - tail_lines(s, fold);
        int rows = (lines + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
        int cols = (WIDTH * fold + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
        longint bits = longint'(rows * cols) * SHAPE_DEPTH[s] * SHAPE_WIDTH[s];
        if ((s == 0 && fold == 1) || bits < best_bits ||
            (bits == best_bits && rows * cols < best_tiles)) begin
          best_shape = s;
          best_fold  = fold;
          best_bits  = bits;
          best_tiles = rows * cols;
        end
      end
    end
    return want_fold ? best_fold : best_shape;
  endfunction

`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    // Behavioral array. A read of the address written in the same cycle
    // returns the old word.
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

    assign rd_data = rd_data_r;
  end

`ifdef FOL_ASAP7_MACROS
  if (USE_MACRO) begin : g_macro
    localparam int SHAPE = best_choice(1'b0);
    localparam int FOLD = best_choice(1'b1);
    localparam int LANE_W = (FOLD > 1) ? $clog2(FOLD) : 1;
    localparam int M_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int M_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int M_ADDR_W = $clog2(M_DEPTH);
    localparam int LINES = (DEPTH + FOLD - 1) / FOLD;
    localparam int LINE_W = FOLD * WIDTH;
    localparam int TAIL = tail_lines(SHAPE, FOLD);
    localparam int ROWS = (LINES - TAIL + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (LINE_W + M_WIDTH - 1) / M_WIDTH;
    localparam int ALL_ROWS = (TAIL > 0) ? ROWS + 1 : ROWS;
    localparam int ROW_W = (ALL_ROWS > 1) ? $clog2(ALL_ROWS) : 1;
    localparam int LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1;

    // The line is the address divided by FOLD, taken as a multiply by the
    // reciprocal rounded up to DIV_SHIFT fraction bits. That is exact for
    // every address of ADDR_W bits, and a power-of-two FOLD reduces to a shift.
    localparam int DIV_SHIFT = ADDR_W + LANE_W;
    localparam longint RECIP = ((longint'(1) << DIV_SHIFT) + longint'(FOLD) - 1) / longint'(FOLD);
    localparam int PROD_W = ADDR_W + DIV_SHIFT + 1;

    function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [ADDR_W-1:0] addr);
      logic [PROD_W-1:0] product;
      product = PROD_W'(addr) * PROD_W'(RECIP);
      return LINE_ADDR_W'(product >> DIV_SHIFT);
    endfunction

    function automatic logic [LANE_W-1:0] lane_of(input logic [ADDR_W-1:0] addr,
                                                  input logic [LINE_ADDR_W-1:0] line);
      return LANE_W'(addr - ADDR_W'(line) * ADDR_W'(FOLD));
    endfunction

    logic [ LINE_ADDR_W-1:0] rd_line;
    logic [ LINE_ADDR_W-1:0] wr_line;
    logic [      LANE_W-1:0] rd_lane;
    logic [      LANE_W-1:0] wr_lane;
    logic [    M_ADDR_W-1:0] macro_rd_addr;
    logic [    M_ADDR_W-1:0] macro_wr_addr;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row_r;
    logic [        ROWS-1:0] tile_ren;
    logic [        ROWS-1:0] tile_wen;
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] wmask_pad;
    logic [COLS*M_WIDTH-1:0] rdata_pad;
    logic [COLS*M_WIDTH-1:0] macro_rdata;
    logic [     M_WIDTH-1:0] tile_wdata    [COLS];
    logic [     M_WIDTH-1:0] tile_wmask    [ROWS] [COLS];
    logic [     M_WIDTH-1:0] tile_rdata    [ROWS] [COLS];
    logic [       WIDTH-1:0] lane_data     [FOLD];

    // Split addresses into line and lane
    if (FOLD > 1) begin : g_fold
      assign rd_line = line_of(i_rd_addr);
      assign wr_line = line_of(i_wr_addr);
      assign rd_lane = lane_of(i_rd_addr, rd_line);
      assign wr_lane = lane_of(i_wr_addr, wr_line);
    end else begin : g_no_fold
      assign rd_line = LINE_ADDR_W'(i_rd_addr);
      assign wr_line = LINE_ADDR_W'(i_wr_addr);
      assign rd_lane = '0;
      assign wr_lane = '0;
    end
    assign macro_rd_addr = M_ADDR_W'({{M_ADDR_W{1'b0}}, rd_line});
    assign macro_wr_addr = M_ADDR_W'({{M_ADDR_W{1'b0}}, wr_line});
    if (ALL_ROWS > 1) begin : g_row
      assign rd_row = ROW_W'(rd_line >> M_ADDR_W);
      assign wr_row = ROW_W'(wr_line >> M_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_en
      assign tile_ren[r] = i_rd_en && (rd_row == ROW_W'(r));
      assign tile_wen[r] = i_wr_en && (wr_row == ROW_W'(r));
    end

    // Copy the word to every lane and mask all but its own
    for (genvar l = 0; l < FOLD; l++) begin : g_lane
      if (FOLD > 1) begin : g_sel
        assign wmask_pad[l*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_W'(l)}};
      end else begin : g_all
        assign wmask_pad[l*WIDTH+:WIDTH] = '1;
      end
      assign wdata_pad[l*WIDTH+:WIDTH] = i_wr_data;
      assign lane_data[l] = rdata_pad[l*WIDTH+:WIDTH];
    end
    if (COLS * M_WIDTH > LINE_W) begin : g_pad
      assign wdata_pad[COLS*M_WIDTH-1:LINE_W] = '0;
      assign wmask_pad[COLS*M_WIDTH-1:LINE_W] = '0;
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      assign tile_wdata[c] = wdata_pad[c*M_WIDTH+:M_WIDTH];
      assign macro_rdata[c*M_WIDTH+:M_WIDTH] = tile_rdata[rd_row_r][c];
    end

    // Gate every macro's lane mask with its own row enable. Each mask pin then
    // has a driver of its own, because synthesis does not see the macro pin
    // load and would leave one lane select driving every row unbuffered.
    for (genvar r = 0; r < ROWS; r++) begin : g_mask_row
      for (genvar c = 0; c < COLS; c++) begin : g_mask_col
        if (FOLD > 1) begin : g_gated
          assign tile_wmask[r][c] = wmask_pad[c*M_WIDTH+:M_WIDTH] & {M_WIDTH{tile_wen[r]}};
        end else begin : g_fixed
          assign tile_wmask[r][c] = wmask_pad[c*M_WIDTH+:M_WIDTH];
        end
      end
    end

    // Keep the short last row in flops, with the same lane masks and read
    // timing as a macro
    if (TAIL > 0) begin : g_tail
      localparam int TAIL_ADDR_W = (TAIL > 1) ? $clog2(TAIL) : 1;

      logic [     LINE_W-1:0] tail_mem     [TAIL];
      logic [     LINE_W-1:0] tail_rdata_r;
      logic [TAIL_ADDR_W-1:0] tail_rd_addr;
      logic [TAIL_ADDR_W-1:0] tail_wr_addr;

      assign tail_rd_addr = TAIL_ADDR_W'(macro_rd_addr);
      assign tail_wr_addr = TAIL_ADDR_W'(macro_wr_addr);

      always_ff @(posedge i_clk) begin
        if (i_wr_en && (wr_row == ROW_W'(ROWS))) begin
          tail_mem[tail_wr_addr] <= (tail_mem[tail_wr_addr] & ~wmask_pad[LINE_W-1:0]) |
              (wdata_pad[LINE_W-1:0] & wmask_pad[LINE_W-1:0]);
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en && (rd_row == ROW_W'(ROWS))) begin
          tail_rdata_r <= tail_mem[tail_rd_addr];
        end
      end

      assign rdata_pad = (rd_row_r == ROW_W'(ROWS)) ? (COLS * M_WIDTH)'(tail_rdata_r) : macro_rdata;
    end else begin : g_no_tail
      assign rdata_pad = macro_rdata;
    end

    // Hold the row and lane of the last read for the output select
    if (FOLD > 1) begin : g_lane_sel
      logic [LANE_W-1:0] rd_lane_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_lane_r <= rd_lane;
        end
      end

      assign rd_data = lane_data[rd_lane_r];
    end else begin : g_one_lane
      assign rd_data = lane_data[0];
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        if (SHAPE == 0) begin : g_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata[r][c]),
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata[c]),
              .wmask_in (tile_wmask[r][c])
          );
        end else if (SHAPE == 1) begin : g_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata[r][c]),
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata[c]),
              .wmask_in (tile_wmask[r][c])
          );
        end else if (SHAPE == 2) begin : g_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata[r][c]),
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata[c]),
              .wmask_in (tile_wmask[r][c])
          );
        end
      end
    end
  end
`endif

`ifdef SYNTHESIS
  assign o_rd_data = rd_data;
`else
  // Read data is valid only in the cycle after a read. Show noise in every
  // other cycle so that a user relying on the output holding fails in
  // simulation, because a macro defines nothing else.
  localparam int NOISE_W = 64;

  logic               rd_valid_r;
  logic [NOISE_W-1:0] noise_r;

  always_ff @(posedge i_clk) begin
    rd_valid_r <= i_rd_en;
    noise_r    <= {$urandom, $urandom};
  end

  assign o_rd_data = rd_valid_r ? rd_data : WIDTH'({((WIDTH + NOISE_W - 1) / NOISE_W) {noise_r}});
`endif

`ifndef SYNTHESIS
  a_rd_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH))
  else $error("fol_ram_1r1w: read address %0d out of range", i_rd_addr);

  a_wr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH))
  else $error("fol_ram_1r1w: write address %0d out of range", i_wr_addr);
`endif

endmodule
