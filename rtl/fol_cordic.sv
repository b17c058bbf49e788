// Vectoring CORDIC

module fol_cordic #(
    parameter int IN_W = 16,
    parameter int ITERS = 14,
    parameter int ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic signed [ANGLE_W-1:0] o_angle,
    output logic                      o_done
);

  localparam int XY_W = IN_W + 5;
  localparam int Z_W = ANGLE_W + 1;
  localparam int ITER_W = $clog2(ITERS);
  localparam logic signed [Z_W-1:0] HALF_TURN = Z_W'(1 << (ANGLE_W - 1));

  logic signed [  XY_W-1:0] x_r;
  logic signed [  XY_W-1:0] y_r;
  logic signed [   Z_W-1:0] z_r;
  logic        [ITER_W-1:0] iter_r;
  logic                     busy_r;
  logic                     done_r;

  logic signed [  XY_W-1:0] x_in;
  logic signed [  XY_W-1:0] y_in;
  logic signed [  XY_W-1:0] x_shift;
  logic signed [  XY_W-1:0] y_shift;
  logic signed [   Z_W-1:0] step_angle;

  // Return round(2^16 * atan(2^-i) / (2 * pi))
  function automatic logic [Z_W-1:0] atan_step(input logic [ITER_W-1:0] index);
    logic [Z_W-1:0] value;
    case (index)
      0: value = Z_W'(8192);
      1: value = Z_W'(4836);
      2: value = Z_W'(2555);
      3: value = Z_W'(1297);
      4: value = Z_W'(651);
      5: value = Z_W'(326);
      6: value = Z_W'(163);
      7: value = Z_W'(81);
      8: value = Z_W'(41);
      9: value = Z_W'(20);
      10: value = Z_W'(10);
      11: value = Z_W'(5);
      12: value = Z_W'(3);
      13: value = Z_W'(1);
      default: value = '0;
    endcase
    return value;
  endfunction

  // Scale inputs by four
  assign x_in = XY_W'(i_x) <<< 2;
  assign y_in = XY_W'(i_y) <<< 2;

  assign x_shift = x_r >>> iter_r;
  assign y_shift = y_r >>> iter_r;
  assign step_angle = atan_step(iter_r);

  // Rotate toward the x axis, one iteration per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r <= '0;
      y_r <= '0;
      z_r <= '0;
      iter_r <= '0;
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else if (i_start) begin
      // Fold the left half plane over
      if (i_x < 0) begin
        x_r <= -x_in;
        y_r <= -y_in;
        z_r <= (i_y >= 0) ? HALF_TURN : -HALF_TURN;
      end else begin
        x_r <= x_in;
        y_r <= y_in;
        z_r <= '0;
      end
      iter_r <= '0;
      busy_r <= 1'b1;
      done_r <= 1'b0;
    end else if (busy_r) begin
      if (y_r >= 0) begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + step_angle;
      end else begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - step_angle;
      end
      iter_r <= iter_r + 1'b1;
      if (iter_r == ITER_W'(ITERS - 1)) begin
        busy_r <= 1'b0;
        done_r <= 1'b1;
      end
    end
  end

  assign o_angle = z_r[ANGLE_W-1:0];
  assign o_done  = done_r;

`ifndef SYNTHESIS
  // The fold keeps x non-negative through every iteration
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> x_r >= 0);
`endif

endmodule
