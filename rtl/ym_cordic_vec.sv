// Vectoring CORDIC angle

module ym_cordic_vec
  import ym_pkg::*;
#(
    parameter int unsigned InW = SumXyW,
    parameter int unsigned Latency = VectorLatency - 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              valid_i,
    input  logic [   InW-1:0] major_i,
    input  logic [   InW-1:0] minor_i,
    input  logic              swapped_i,
    input  logic              x_negative_i,
    input  logic              y_negative_i,
    output logic              valid_o,
    output logic [AngleW-1:0] angle_o
);

  // Registers: shift count, normalised vector, one per stage, two unfolding
  localparam int unsigned NormStage = 1;
  localparam int unsigned LastStage = NormStage + CordicStages;
  localparam int unsigned RoundStage = LastStage + 1;
  localparam int unsigned UnfoldStage = RoundStage + 1;
  localparam int unsigned MinLatency = UnfoldStage + 1;

  // The leading one of the normalised major sits at bit 27
  localparam int unsigned NormW = 28;
  localparam int unsigned XyW = NormW + 3;
  localparam int unsigned ShiftW = $clog2(NormW + 1);
  localparam int unsigned LengthW = $clog2(InW + 1);
  localparam int unsigned TurnShift = CordicAngleW - AngleW;

  typedef logic signed [XyW-1:0] xy_t;
  typedef logic signed [CordicAngleW-1:0] angle_t;
  typedef logic [AngleW-1:0] turn_t;

  typedef struct packed {
    logic swapped;
    logic x_negative;
    logic y_negative;
    logic zero;
  } octant_t;

  localparam angle_t RoundHalf = angle_t'(2 ** (TurnShift - 1));
  localparam turn_t QuarterTurn = turn_t'(2 ** (AngleW - 2));
  localparam turn_t HalfTurn = turn_t'(2 ** (AngleW - 1));

  // Add with a carry in, bit by bit
  function automatic xy_t add_ripple(input xy_t a, input xy_t b, input logic carry_in);
    xy_t  sum;
    logic carry;
    carry = carry_in;
    for (int unsigned k = 0; k < XyW; k++) begin
      sum[k] = a[k] ^ b[k] ^ carry;
      carry  = (a[k] & b[k]) | (carry & (a[k] ^ b[k]));
    end
    return sum;
  endfunction

  logic    [Latency-1:0] valid_q;
  octant_t               octant_q[          UnfoldStage];
  logic    [    InW-1:0] major_q;
  logic    [    InW-1:0] minor_q;
  logic    [ ShiftW-1:0] shift_q;
  xy_t                   x_q     [  NormStage:LastStage];
  xy_t                   y_q     [  NormStage:LastStage];
  angle_t                z_q     [  NormStage:LastStage];
  turn_t                 turn_q;
  turn_t                 angle_q [UnfoldStage:Latency-1];

  // Track valid vectors, dropping them at a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Find the normalising shift, 28 - bitlength(major)
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      logic [LengthW-1:0] length;
      length = '0;
      for (int unsigned i = 0; i < InW; i++) begin
        if (major_i[i]) begin
          length = LengthW'(i + 1);
        end
      end
      octant_q[0] <= '{
          swapped: swapped_i,
          x_negative: x_negative_i,
          y_negative: y_negative_i,
          zero: major_i == '0
      };
      major_q <= major_i;
      minor_q <= minor_i;
      shift_q <= ShiftW'(NormW) - ShiftW'(length);
    end
  end

  // Normalise
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      octant_q[NormStage] <= octant_q[0];
      x_q[NormStage] <= xy_t'(major_q) << shift_q;
      y_q[NormStage] <= xy_t'(minor_q) << shift_q;
      z_q[NormStage] <= '0;
    end
  end

  // Rotate towards the x axis, one stage per cycle
  for (genvar i = 0; i < CordicStages; i++) begin : g_stage
    localparam int unsigned Stage = NormStage + i;

    xy_t x_plus;
    xy_t x_minus;
    xy_t y_plus;
    xy_t y_minus;

    // Add x and y both ways and let the sign of y pick the results, because
    // the sign is too late and too widely loaded to steer the operands. The
    // adds are written out bit by bit since synthesis folds a choice between
    // two plain sums back into one add-subtract behind the sign.
    assign x_plus  = add_ripple(x_q[Stage], y_q[Stage] >>> i, 1'b0);
    assign x_minus = add_ripple(x_q[Stage], ~(y_q[Stage] >>> i), 1'b1);
    assign y_plus  = add_ripple(y_q[Stage], x_q[Stage] >>> i, 1'b0);
    assign y_minus = add_ripple(y_q[Stage], ~(x_q[Stage] >>> i), 1'b1);

    always_ff @(posedge clk_i) begin
      if (valid_q[Stage]) begin
        octant_q[Stage+1] <= octant_q[Stage];
        if (!y_q[Stage][XyW-1]) begin
          x_q[Stage+1] <= x_plus;
          y_q[Stage+1] <= y_minus;
          z_q[Stage+1] <= z_q[Stage] + angle_t'(CordicAtan[i]);
        end else begin
          x_q[Stage+1] <= x_minus;
          y_q[Stage+1] <= y_plus;
          z_q[Stage+1] <= z_q[Stage] - angle_t'(CordicAtan[i]);
        end
      end
    end
  end

  // Round to the binary angle and undo the swap
  always_ff @(posedge clk_i) begin
    if (valid_q[LastStage]) begin
      turn_t turn;
      turn = AngleW'((z_q[LastStage] + RoundHalf) >>> TurnShift);
      octant_q[RoundStage] <= octant_q[LastStage];
      turn_q <= octant_q[LastStage].swapped ? QuarterTurn - turn : turn;
    end
  end

  // Undo the signs of x and y
  always_ff @(posedge clk_i) begin
    if (valid_q[RoundStage]) begin
      turn_t turn;
      turn = octant_q[RoundStage].x_negative ? HalfTurn - turn_q : turn_q;
      turn = octant_q[RoundStage].y_negative ? -turn : turn;
      angle_q[UnfoldStage] <= octant_q[RoundStage].zero ? '0 : turn;
    end
  end

  // Pad to the latency
  for (genvar s = UnfoldStage + 1; s < Latency; s++) begin : g_pad
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        angle_q[s] <= angle_q[s-1];
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign angle_o = angle_q[Latency-1];

  // Checks
  if (Latency < MinLatency) begin : g_bad_latency
    $error("ym_cordic_vec: Latency %0d is below the %0d stages of the unit", Latency, MinLatency);
  end

  if (InW > NormW) begin : g_bad_width
    $error("ym_cordic_vec: InW %0d is wider than the normalised %0d bits", InW, NormW);
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, valid_i}));

  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {major_i, minor_i, swapped_i, x_negative_i, y_negative_i}
  ));

  a_first_octant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> minor_i <= major_i);

  a_normalised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[NormStage] && !octant_q[NormStage].zero |-> x_q[NormStage][NormW-1]
      && x_q[NormStage] < xy_t'(2 ** NormW));

  a_output_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(angle_o));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !clear_i ##1 !clear_i [* Latency - 1] |=> valid_o);

  a_clear_drops_vectors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> valid_q == '0);
`endif

endmodule
