// Sequential unsigned divider

module fol_div #(
    parameter int NUM_W = 16,
    parameter int DEN_W = 8,
    parameter int QUO_W = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic [QUO_W-1:0] o_quo,
    output logic [DEN_W-1:0] o_rem,
    output logic             o_busy
);

  localparam int STEPS = QUO_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int PART_W = DEN_W + 1;
  localparam int HIGH_W = (NUM_W > QUO_W) ? NUM_W - QUO_W : 1;
  localparam int CMP_W = (HIGH_W > DEN_W) ? HIGH_W : DEN_W;

  logic [STEP_W-1:0] steps_r;
  logic [DEN_W-1:0] part_r;
  logic [QUO_W-1:0] low_r;
  logic [QUO_W-1:0] quo_r;
  logic [DEN_W-1:0] den_r;
  logic over_r;

  // Split the numerator into the part above the quotient and the bits to shift in
  logic [HIGH_W-1:0] num_high;
  logic [QUO_W-1:0] num_low;
  logic over;

  assign num_low  = QUO_W'(i_num);
  assign num_high = (NUM_W > QUO_W) ? HIGH_W'(i_num >> QUO_W) : '0;
  assign over     = (NUM_W > QUO_W) ? (CMP_W'(num_high) >= CMP_W'(i_den)) : (i_den == '0);

  // Take two restoring steps per cycle
  logic [PART_W-1:0] part_a;
  logic [PART_W-1:0] part_b;
  logic [DEN_W-1:0] diff_a;
  logic [DEN_W-1:0] diff_b;
  logic [DEN_W-1:0] rem_a;
  logic bit_a;
  logic bit_b;

  always_comb begin
    part_a = {part_r, low_r[QUO_W-1]};
    diff_a = part_a[DEN_W-1:0] - den_r;
    bit_a  = part_a >= PART_W'(den_r);
    rem_a  = bit_a ? diff_a : part_a[DEN_W-1:0];
    part_b = {rem_a, low_r[QUO_W-2]};
    diff_b = part_b[DEN_W-1:0] - den_r;
    bit_b  = part_b >= PART_W'(den_r);
  end

  // Step the division
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      part_r  <= '0;
      low_r   <= '0;
      quo_r   <= '0;
      den_r   <= '0;
      over_r  <= 1'b0;
    end else if (i_start) begin
      steps_r <= STEP_W'(STEPS);
      part_r  <= (NUM_W > QUO_W) ? DEN_W'(num_high) : '0;
      low_r   <= num_low;
      quo_r   <= '0;
      den_r   <= i_den;
      over_r  <= over;
    end else if (steps_r != '0) begin
      steps_r <= steps_r - 1'b1;
      part_r  <= bit_b ? diff_b : part_b[DEN_W-1:0];
      low_r   <= {low_r[QUO_W-3:0], 2'b00};
      quo_r   <= {quo_r[QUO_W-3:0], bit_a, bit_b};
    end
  end

  assign o_quo  = over_r ? '1 : quo_r;
  assign o_rem  = part_r;
  assign o_busy = steps_r != '0;

`ifndef SYNTHESIS
  if (QUO_W % 2 != 0 || QUO_W < 4) begin : g_bad_width
    $error("fol_div: QUO_W must be even and at least 4");
  end

  // The partial remainder stays below the divisor once the overflow check passed
  a_part_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!over_r && den_r != '0) |-> (part_r < den_r))
  else $error("fol_div: partial remainder not below divisor");
`endif

endmodule
