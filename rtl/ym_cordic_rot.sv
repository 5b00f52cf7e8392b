// Rotation CORDIC lane

module ym_cordic_rot
  import ym_pkg::*;
#(
    parameter type data_t = logic,
    parameter int unsigned Latency = OffCandOut - OffCandIn
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     valid_i,
    input  logic        [   PtW-1:0] pt_i,
    input  logic        [AngleW-1:0] phi_i,
    input  data_t                    data_i,
    output logic                     valid_o,
    output logic signed [   PxW-1:0] px_o,
    output logic signed [   PxW-1:0] py_o,
    output data_t                    data_o
);

  // Registers: input, one per CORDIC stage, two for the product, rounding, quadrant
  localparam int unsigned FirstStage = 1;
  localparam int unsigned PartialStage = FirstStage + CordicStages;
  localparam int unsigned ProductStage = PartialStage + 1;
  localparam int unsigned RoundStage = ProductStage + 1;
  localparam int unsigned MapStage = RoundStage + 1;
  localparam int unsigned MinLatency = MapStage + 1;

  // p << 6 times the CORDIC gain stays below 2^21
  localparam int unsigned PreShift = 6;
  localparam int unsigned XyW = PtW + PreShift + 2;
  localparam int unsigned GainW = $bits(CordicGain);
  localparam int unsigned ProductW = XyW + GainW + 1;
  localparam int unsigned GainLowW = GainW / 2;
  localparam int unsigned PartialW = XyW + GainLowW + 1;
  localparam int unsigned RoundShift = 22;
  localparam int unsigned QuarterW = AngleW - 2;
  localparam int unsigned ZShift = CordicAngleW - AngleW;

  typedef logic signed [XyW-1:0] xy_t;
  typedef logic signed [CordicAngleW-1:0] angle_t;
  typedef logic signed [PartialW-1:0] partial_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [PxW-1:0] px_t;
  typedef logic [1:0] quadrant_t;

  localparam product_t RoundHalf = product_t'(2 ** (RoundShift - 1));
  localparam partial_t GainHigh = partial_t'(CordicGain[GainW-1:GainLowW]);
  localparam partial_t GainLow = partial_t'(CordicGain[GainLowW-1:0]);

  logic      [Latency-1:0] valid_q;
  quadrant_t               quadrant_q  [          MapStage];
  data_t                   data_q      [           Latency];

  xy_t                     x_q         [      PartialStage];
  xy_t                     y_q         [      PartialStage];
  angle_t                  z_q         [      PartialStage];
  partial_t                x_high_q;
  partial_t                x_low_q;
  partial_t                y_high_q;
  partial_t                y_low_q;
  product_t                x_product_q;
  product_t                y_product_q;
  px_t                     x_round_q;
  px_t                     y_round_q;
  px_t                     px_q        [MapStage:Latency-1];
  px_t                     py_q        [MapStage:Latency-1];

  // Track valid beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Carry the payload alongside
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q[0] <= data_i;
    end
    for (int unsigned s = 1; s < Latency; s++) begin
      if (valid_q[s-1]) begin
        data_q[s] <= data_q[s-1];
      end
    end
  end

  // Fold phi into -512 to 511 and note the quadrant
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      quadrant_q[0] <= phi_i[AngleW-1-:2] + quadrant_t'(phi_i[QuarterW-1]);
      x_q[0] <= xy_t'({pt_i, PreShift'(0)});
      y_q[0] <= '0;
      z_q[0] <= angle_t'($signed({phi_i[QuarterW-1:0], ZShift'(0)}));
    end
  end

  // Rotate one stage per cycle
  for (genvar i = 0; i < CordicStages; i++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (valid_q[i]) begin
        quadrant_q[i+1] <= quadrant_q[i];
        if (!z_q[i][CordicAngleW-1]) begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - angle_t'(CordicAtan[i]);
        end else begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + angle_t'(CordicAtan[i]);
        end
      end
    end
  end

  // Scale by each half of the gain
  always_ff @(posedge clk_i) begin
    if (valid_q[PartialStage-1]) begin
      quadrant_q[PartialStage] <= quadrant_q[PartialStage-1];
      x_high_q <= partial_t'(x_q[PartialStage-1]) * GainHigh;
      x_low_q <= partial_t'(x_q[PartialStage-1]) * GainLow;
      y_high_q <= partial_t'(y_q[PartialStage-1]) * GainHigh;
      y_low_q <= partial_t'(y_q[PartialStage-1]) * GainLow;
    end
  end

  // Add the halves
  always_ff @(posedge clk_i) begin
    if (valid_q[ProductStage-1]) begin
      quadrant_q[ProductStage] <= quadrant_q[ProductStage-1];
      x_product_q <= (product_t'(x_high_q) <<< GainLowW) + product_t'(x_low_q);
      y_product_q <= (product_t'(y_high_q) <<< GainLowW) + product_t'(y_low_q);
    end
  end

  // Round to the nearest count
  always_ff @(posedge clk_i) begin
    if (valid_q[RoundStage-1]) begin
      quadrant_q[RoundStage] <= quadrant_q[RoundStage-1];
      x_round_q <= PxW'((x_product_q + RoundHalf) >>> RoundShift);
      y_round_q <= PxW'((y_product_q + RoundHalf) >>> RoundShift);
    end
  end

  // Map back to the quadrant
  always_ff @(posedge clk_i) begin
    if (valid_q[MapStage-1]) begin
      unique case (quadrant_q[MapStage-1])
        2'd0: begin
          px_q[MapStage] <= x_round_q;
          py_q[MapStage] <= y_round_q;
        end
        2'd1: begin
          px_q[MapStage] <= -y_round_q;
          py_q[MapStage] <= x_round_q;
        end
        2'd2: begin
          px_q[MapStage] <= -x_round_q;
          py_q[MapStage] <= -y_round_q;
        end
        default: begin
          px_q[MapStage] <= y_round_q;
          py_q[MapStage] <= -x_round_q;
        end
      endcase
    end
  end

  // Pad to the lane latency
  for (genvar s = MapStage + 1; s < Latency; s++) begin : g_pad
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        px_q[s] <= px_q[s-1];
        py_q[s] <= py_q[s-1];
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign px_o = px_q[Latency-1];
  assign py_o = py_q[Latency-1];
  assign data_o = data_q[Latency-1];

  // Checks
  if (Latency < MinLatency) begin : g_bad_latency
    $error("ym_cordic_rot: Latency %0d is below the %0d stages of the lane", Latency, MinLatency);
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({pt_i, phi_i}));

  a_output_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown({px_o, py_o}));

  a_output_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> px_o <= px_t'(2 ** PtW) && px_o >= -px_t'(2 ** PtW)
              && py_o <= px_t'(2 ** PtW) && py_o >= -px_t'(2 ** PtW));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !clear_i ##1 !clear_i [* Latency - 1] |=> valid_o);
`endif

endmodule
