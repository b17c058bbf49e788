// Parabola vertex offset

module fol_acq_vertex #(
    parameter int METRIC_W = 16,
    parameter int OFFSET_W = 6
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic        [METRIC_W-1:0] i_minus,
    input  logic        [METRIC_W-1:0] i_centre,
    input  logic        [METRIC_W-1:0] i_plus,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic                       o_busy
);

  localparam int NUM_W = METRIC_W + 2;
  localparam int DEN_W = METRIC_W + 4;
  localparam int QUO_W = OFFSET_W - 1;
  localparam int STEP_W = $clog2(QUO_W + 1);
  localparam int CLIP = 1 << (QUO_W - 1);

  logic signed [NUM_W-1:0] num;
  logic signed [DEN_W-1:0] den;
  logic [NUM_W-1:0] num_mag;
  logic clip;

  logic [DEN_W-1:0] rem_r;
  logic [DEN_W-1:0] den_r;
  logic [QUO_W-1:0] quo_r;
  logic neg_r;
  logic clip_r;
  logic zero_r;
  logic [STEP_W-1:0] step_r;
  logic busy_r;
  logic [DEN_W-1:0] trial;

  // Numerator and denominator of the vertex
  assign num = $signed({2'b00, i_plus}) - $signed({2'b00, i_minus});
  assign den = ($signed(
      {4'b0000, i_centre}
  ) <<< 2) - ($signed(
      {4'b0000, i_minus}
  ) <<< 1) - ($signed(
      {4'b0000, i_plus}
  ) <<< 1);
  assign num_mag = num < 0 ? NUM_W'(-num) : NUM_W'(num);

  // Clip to half a step when den < 2 or the quotient reaches 16
  assign clip = (num != 0) && ((den <= 0) || ($signed(
      {2'b00, num_mag, 1'b0}
  ) >= $signed(
      {1'b0, den}
  )));

  assign trial = rem_r << 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r  <= '0;
      den_r  <= '0;
      quo_r  <= '0;
      neg_r  <= 1'b0;
      clip_r <= 1'b0;
      zero_r <= 1'b0;
      step_r <= '0;
      busy_r <= 1'b0;
    end else if (i_start) begin
      rem_r  <= DEN_W'(num_mag);
      den_r  <= den <= 0 ? '0 : DEN_W'(den);
      quo_r  <= '0;
      neg_r  <= num < 0;
      clip_r <= clip;
      zero_r <= num == 0;
      step_r <= '0;
      busy_r <= 1'b1;
    end else if (busy_r) begin
      if (trial >= den_r && den_r != '0) begin
        rem_r <= trial - den_r;
        quo_r <= {quo_r[QUO_W-2:0], 1'b1};
      end else begin
        rem_r <= trial;
        quo_r <= {quo_r[QUO_W-2:0], 1'b0};
      end
      step_r <= step_r + 1'b1;
      if (step_r == STEP_W'(QUO_W - 1)) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Apply the sign to the clipped quotient
  logic [QUO_W-1:0] quotient;

  assign quotient = zero_r ? '0 : clip_r ? QUO_W'(CLIP) : quo_r;
  assign o_offset = neg_r ? -$signed({1'b0, quotient}) : $signed({1'b0, quotient});
  assign o_busy   = busy_r;

`ifndef SYNTHESIS
  // A new start never cuts a division short
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("fol_acq_vertex: start while dividing");
`endif

endmodule
