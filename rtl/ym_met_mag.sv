// Missing transverse energy

module ym_met_mag
  import ym_pkg::*;
#(
    parameter type merge_t = ym_pkg::ym_merge_t,
    parameter type met_t   = ym_pkg::ym_met_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   pipe_clear_i,
    input  merge_t merge_i,
    output met_t   met_o
);

  localparam int unsigned Latency = MetMagLatency;

  // A late merge of one event and the report of the next at its C can be
  // eight cycles apart, so the fields of two reports are held
  localparam int unsigned NumHeld = 2;

  // Registers: magnitudes, octant, then the two paths side by side
  localparam int unsigned AbsStage = 0;
  localparam int unsigned OctantStage = 1;
  localparam int unsigned TermStage = 2;
  localparam int unsigned PairStage = 3;
  localparam int unsigned SumStage = 4;
  localparam int unsigned MaxStage = 5;
  localparam int unsigned MagStage = 6;
  localparam int unsigned AngleLatency = VectorLatency - OctantStage - 1;

  // The MHT components are the widest vector, and 180 x 2^26 stays below 2^34
  localparam int unsigned AbsW = HtSumXyW;
  localparam int unsigned WeightedW = 34;
  localparam int unsigned MagShift = 7;
  localparam int unsigned RoundedW = WeightedW + 1;

  typedef logic [AbsW-1:0] abs_t;
  typedef logic [WeightedW-1:0] weighted_t;
  typedef logic [RoundedW-1:0] rounded_t;
  typedef logic signed [AbsW-1:0] vector_t;

  localparam rounded_t MagHalf = rounded_t'(2 ** (MagShift - 1));
  localparam rounded_t MagLimit = rounded_t'(2 ** (MetW + MagShift));

  function automatic abs_t magnitude(input vector_t value);
    return value[AbsW-1] ? abs_t'(-value) : abs_t'(value);
  endfunction

  logic      [      Latency-1:0] valid_q;
  logic      [VectorLatency-1:0] vector_q;
  merge_t    [      NumHeld-1:0] held_q;
  logic                          write_sel_q;
  logic                          read_sel_q;
  merge_t                        fields;

  logic                          vector_valid;
  vector_t                       vector_px;
  vector_t                       vector_py;
  abs_t                          abs_x_q;
  abs_t                          abs_y_q;
  logic                          x_negative_q;
  logic                          y_negative_q;
  abs_t                          major_q;
  abs_t                          minor_q;
  logic                          swapped_q;
  logic                          octant_x_negative_q;
  logic                          octant_y_negative_q;

  weighted_t                     major_127_q;
  weighted_t                     minor_24_q;
  weighted_t                     major_96_q;
  weighted_t                     major_10_q;
  weighted_t                     minor_72_q;
  weighted_t                     minor_2_q;
  weighted_t                     steep_q;
  weighted_t                     major_106_q;
  weighted_t                     minor_74_q;
  weighted_t                     steep_sum_q;
  weighted_t                     shallow_sum_q;
  weighted_t                     weighted_q;
  logic      [         MetW-1:0] mag_q               [MagStage:VectorLatency-1];
  logic                          mag_ovf_q           [MagStage:VectorLatency-1];

  logic                          angle_valid;
  logic      [       AngleW-1:0] angle;
  ym_polar_t                     vector_result;
  ym_polar_t                     met_q;
  ym_polar_t                     mht_q;

  // Track the merge through the unit, dropping it at a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (pipe_clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], merge_i.valid};
    end
  end

  // Hold the merge fields until the result leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q <= 1'b0;
      read_sel_q  <= 1'b0;
    end else if (pipe_clear_i) begin
      write_sel_q <= 1'b0;
      read_sel_q  <= 1'b0;
    end else begin
      if (merge_i.valid) begin
        write_sel_q <= !write_sel_q;
      end
      if (valid_q[Latency-1]) begin
        read_sel_q <= !read_sel_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_i.valid) begin
      held_q[write_sel_q] <= merge_i;
    end
  end

  assign fields = held_q[read_sel_q];

  // Send the MET vector in the report's cycle, then the MHT and track MET
  // vectors from the held report. The MET and track MET are sign-extended to
  // the width of the MHT.
  always_comb begin
    vector_valid = merge_i.valid || valid_q[0] || valid_q[1];
    vector_px = vector_t'(held_q[!write_sel_q].merged_trk.px);
    vector_py = vector_t'(held_q[!write_sel_q].merged_trk.py);
    if (merge_i.valid) begin
      vector_px = vector_t'(merge_i.merged.px);
      vector_py = vector_t'(merge_i.merged.py);
    end else if (valid_q[0]) begin
      vector_px = held_q[!write_sel_q].merged_ht.px;
      vector_py = held_q[!write_sel_q].merged_ht.py;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q <= '0;
    end else if (pipe_clear_i) begin
      vector_q <= '0;
    end else begin
      vector_q <= {vector_q[VectorLatency-2:0], vector_valid};
    end
  end

  // Take the magnitudes of X = -px and Y = -py
  always_ff @(posedge clk_i) begin
    if (vector_valid) begin
      abs_x_q <= magnitude(vector_px);
      abs_y_q <= magnitude(vector_py);
      x_negative_q <= vector_px > 0;
      y_negative_q <= vector_py > 0;
    end
  end

  // Order them as a >= b
  always_ff @(posedge clk_i) begin
    if (vector_q[AbsStage]) begin
      swapped_q <= abs_y_q > abs_x_q;
      major_q <= (abs_y_q > abs_x_q) ? abs_y_q : abs_x_q;
      minor_q <= (abs_y_q > abs_x_q) ? abs_x_q : abs_y_q;
      octant_x_negative_q <= x_negative_q;
      octant_y_negative_q <= y_negative_q;
    end
  end

  // Form the shifted terms of 127a + 24b and 106a + 74b
  always_ff @(posedge clk_i) begin
    if (vector_q[OctantStage]) begin
      weighted_t major;
      weighted_t minor;
      major = weighted_t'(major_q);
      minor = weighted_t'(minor_q);
      major_127_q <= (major << 7) - major;
      minor_24_q  <= (minor << 4) + (minor << 3);
      major_96_q  <= (major << 6) + (major << 5);
      major_10_q  <= (major << 3) + (major << 1);
      minor_72_q  <= (minor << 6) + (minor << 3);
      minor_2_q   <= minor << 1;
    end
  end

  // Add them in pairs
  always_ff @(posedge clk_i) begin
    if (vector_q[TermStage]) begin
      steep_q <= major_127_q + minor_24_q;
      major_106_q <= major_96_q + major_10_q;
      minor_74_q <= minor_72_q + minor_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vector_q[PairStage]) begin
      steep_sum_q   <= steep_q;
      shallow_sum_q <= major_106_q + minor_74_q;
    end
  end

  // Take the larger estimate
  always_ff @(posedge clk_i) begin
    if (vector_q[SumStage]) begin
      weighted_q <= (steep_sum_q > shallow_sum_q) ? steep_sum_q : shallow_sum_q;
    end
  end

  // Round and saturate
  always_ff @(posedge clk_i) begin
    if (vector_q[MaxStage]) begin
      rounded_t rounded;
      rounded = rounded_t'(weighted_q) + MagHalf;
      mag_ovf_q[MagStage] <= rounded >= MagLimit;
      mag_q[MagStage] <= (rounded >= MagLimit) ? '1 : MetW'(rounded >> MagShift);
    end
  end

  // Pad to the angle path
  for (genvar s = MagStage + 1; s < VectorLatency; s++) begin : g_pad
    always_ff @(posedge clk_i) begin
      if (vector_q[s-1]) begin
        mag_q[s] <= mag_q[s-1];
        mag_ovf_q[s] <= mag_ovf_q[s-1];
      end
    end
  end

  // Angle of the first-octant vector
  ym_cordic_vec #(
      .InW    (AbsW),
      .Latency(AngleLatency)
  ) u_angle (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (pipe_clear_i),
      .valid_i     (vector_q[OctantStage]),
      .major_i     (major_q),
      .minor_i     (minor_q),
      .swapped_i   (swapped_q),
      .x_negative_i(octant_x_negative_q),
      .y_negative_i(octant_y_negative_q),
      .valid_o     (angle_valid),
      .angle_o     (angle)
  );

  // Keep the MET and MHT until the track MET behind them is done
  always_comb begin
    vector_result.mag     = mag_q[VectorLatency-1];
    vector_result.angle   = angle;
    vector_result.mag_ovf = mag_ovf_q[VectorLatency-1];
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[VectorLatency-1]) begin
      met_q <= vector_result;
    end
    if (valid_q[VectorLatency]) begin
      mht_q <= vector_result;
    end
  end

  // Assemble the result
  always_comb begin
    met_o                = '0;
    met_o.valid          = valid_q[Latency-1];
    met_o.slot           = fields.slot;
    met_o.local_sums     = fields.local_sums;
    met_o.merged         = fields.merged;
    met_o.local_ht       = fields.local_ht;
    met_o.merged_ht      = fields.merged_ht;
    met_o.local_trk      = fields.local_trk;
    met_o.merged_trk     = fields.merged_trk;
    met_o.merged_partial = fields.merged_partial;
    met_o.incomplete     = fields.incomplete;
    met_o.saturated      = fields.saturated;
    met_o.trk_saturated  = fields.trk_saturated;
    met_o.vtx_missing    = fields.vtx_missing;
    met_o.head           = fields.head;
    met_o.met            = met_q;
    met_o.mht            = mht_q;
    met_o.trkmet         = vector_result;
  end

  // Checks
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pipe_clear_i, merge_i.valid}
  ));

  a_merged_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i.valid |-> !$isunknown(
      {merge_i.merged, merge_i.merged_ht, merge_i.merged_trk}
  ));

  int unsigned in_flight;
  int unsigned held;
  assign in_flight = $countones(valid_q[Latency-2:0]);
  assign held = $countones(valid_q);

  a_two_merges_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_i.valid && !pipe_clear_i |-> in_flight <= 1);

  a_vector_slots_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_i.valid |-> valid_q[MetVectors-2:0] == '0);

  a_paths_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) angle_valid == vector_q[VectorLatency-1]);

  a_vectors_in_a_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      met_o.valid |-> vector_q[VectorLatency-1] && $past(
      vector_q[VectorLatency-1]
  ) && $past(
      vector_q[VectorLatency-1], 2
  ));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_i.valid && !pipe_clear_i ##1 !pipe_clear_i [* Latency - 1] |=> met_o.valid);

  a_clear_drops_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> valid_q == '0 && vector_q == '0);

  a_fields_follow_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_sel_q != read_sel_q) == (held == 1) && (!met_o.valid || fields.valid));

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) met_o.valid |-> !$isunknown(
      {met_o.met, met_o.mht, met_o.trkmet}
  ));
`endif

endmodule
