// Candidate momentum, two rotation lanes

module ym_cordic_xy
  import ym_pkg::*;
#(
    parameter type cand_beat_t = ym_cand_beat_t,
    parameter type cand_t = ym_cand_t,
    parameter type token_t = ym_token_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       pipe_clear_i,
    input  cand_beat_t beat_i,
    input  logic       token_valid_i,
    input  token_t     token_i,
    output cand_beat_t beat_o,
    output logic       token_valid_o,
    output token_t     token_o
);

  localparam int unsigned Latency = OffCandOut - OffCandIn;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneUpper = 1;
  localparam int unsigned LaneLower = 0;

  typedef struct packed {
    logic       valid;
    logic       first;
    logic [5:0] beat;
  } head_t;

  logic                                token_take;
  logic                                event_open_q;
  logic                                beat_take;
  head_t                               head_q          [Latency];
  logic        [ Latency-1:0]          token_pending_q;
  token_t                              token_q;

  cand_t       [NumLanes-1:0]          cand_in;
  cand_t       [NumLanes-1:0]          cand_out;
  logic        [NumLanes-1:0]          lane_valid;
  logic signed [NumLanes-1:0][PxW-1:0] lane_px;
  logic signed [NumLanes-1:0][PxW-1:0] lane_py;

  // Take beats only from an event whose token came after the last clear
  assign token_take = token_valid_i && !pipe_clear_i;
  assign beat_take  = beat_i.valid && !pipe_clear_i && (token_take || event_open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_open_q <= 1'b0;
    end else if (pipe_clear_i) begin
      event_open_q <= 1'b0;
    end else if (token_take) begin
      event_open_q <= 1'b1;
    end
  end

  // Delay the beat header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Latency; s++) begin
        head_q[s] <= '0;
      end
    end else if (pipe_clear_i) begin
      for (int unsigned s = 0; s < Latency; s++) begin
        head_q[s] <= '0;
      end
    end else begin
      head_q[0] <= '{valid: beat_take, first: beat_i.first, beat: beat_i.beat};
      for (int unsigned s = 1; s < Latency; s++) begin
        head_q[s] <= head_q[s-1];
      end
    end
  end

  // Hold the token; events are a slot apart, longer than the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_pending_q <= '0;
    end else if (pipe_clear_i) begin
      token_pending_q <= '0;
    end else begin
      token_pending_q <= {token_pending_q[Latency-2:0], token_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      token_q <= token_i;
    end
  end

  // Rotate both candidates
  assign cand_in[LaneUpper] = beat_i.upper;
  assign cand_in[LaneLower] = beat_i.lower;

  for (genvar h = 0; h < NumLanes; h++) begin : g_lane
    ym_cordic_rot #(
        .data_t (cand_t),
        .Latency(Latency)
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(pipe_clear_i),
        .valid_i(beat_take),
        .pt_i   (cand_in[h].pt),
        .phi_i  (cand_in[h].phi),
        .data_i (cand_in[h]),
        .valid_o(lane_valid[h]),
        .px_o   (lane_px[h]),
        .py_o   (lane_py[h]),
        .data_o (cand_out[h])
    );
  end

  // Fill px and py, keep every other field
  always_comb begin
    beat_o          = '0;
    beat_o.valid    = head_q[Latency-1].valid;
    beat_o.first    = head_q[Latency-1].first;
    beat_o.beat     = head_q[Latency-1].beat;
    beat_o.upper    = cand_out[LaneUpper];
    beat_o.lower    = cand_out[LaneLower];
    beat_o.upper.px = lane_px[LaneUpper];
    beat_o.upper.py = lane_py[LaneUpper];
    beat_o.lower.px = lane_px[LaneLower];
    beat_o.lower.py = lane_py[LaneLower];
  end

  assign token_valid_o = token_pending_q[Latency-1];
  assign token_o = token_q;

  // Checks
`ifndef SYNTHESIS
  a_token_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(token_valid_i));

  a_token_with_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> beat_i.valid && beat_i.first);

  a_one_token_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> token_pending_q[Latency-2:0] == '0);

  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {NumLanes{beat_o.valid}});

  a_token_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_take ##1 !pipe_clear_i [* Latency - 1] |=> token_valid_o && beat_o.first);

  a_token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_pending_q != '0 && !token_valid_i |=> $stable(
      token_q
  ));
`endif

endmodule
