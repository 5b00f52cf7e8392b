// Jet candidate capture

module ym_jet_capture
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    localparam int unsigned Entries = jet_slots(Cfg),
    localparam int unsigned BeatW = $clog2(CandBeats)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Weighted pT, eta, phi and sat, from the event's weight token on
    input  logic                   pt_start_i,
    input  logic                   locked_i,
    input  logic       [  PtW-1:0] seed_pt_i,
    input  cand_beat_t             pt_beat_i,
    output logic                   pt_half_o,
    output logic                   pt_last_o,
    output logic                   pt_write_o,
    output logic       [BeatW-1:0] pt_beat_o,

    // px and py, from the rotation's token on
    input  logic       xy_token_i,
    input  cand_beat_t xy_beat_i,
    output logic       xy_write_o,
    output logic       xy_half_o,
    output logic       xy_last_o,

    // Entries of one half
    input  logic                           read_half_i,
    output logic [Entries-1:0][   PtW-1:0] pt_o,
    output logic [Entries-1:0][AngleW-1:0] eta_o,
    output logic [Entries-1:0][AngleW-1:0] phi_o,
    output logic [Entries-1:0]             sat_o,
    output logic [Entries-1:0]             seed_o,
    output logic [Entries-1:0]             prong_o,
    output logic [Entries-1:0]             photon_o,
    output logic [Entries-1:0][   PxW-1:0] px_o,
    output logic [Entries-1:0][   PxW-1:0] py_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned LastBeat = CandBeats - 1;
  localparam int unsigned XyBeat = OffCandOut - OffCandIn;

  logic pt_take;
  logic pt_run_q;
  logic [BeatW-1:0] pt_beat_q;
  logic pt_half_q;
  logic pt_write_half;
  logic locked_q;
  logic [PtW-1:0] seed_pt_q;
  logic event_locked;
  logic [PtW-1:0] event_seed_pt;

  logic xy_take;
  logic xy_run_q;
  logic [BeatW-1:0] xy_beat_q;
  logic xy_half_q;
  logic xy_write_half;

  // Step through the weighted beats of an event
  assign pt_take = pt_start_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_run_q  <= 1'b0;
      pt_beat_q <= '0;
      pt_half_q <= 1'b0;
    end else if (clear_i) begin
      pt_run_q  <= 1'b0;
      pt_beat_q <= '0;
      pt_half_q <= 1'b0;
    end else if (pt_take) begin
      pt_run_q  <= 1'b1;
      pt_beat_q <= BeatW'(1);
      pt_half_q <= !pt_half_q;
    end else if (pt_run_q) begin
      pt_run_q  <= pt_beat_q != BeatW'(LastBeat);
      pt_beat_q <= pt_beat_q + 1'b1;
    end
  end

  // Latch the lock and seed threshold; beat 0 comes with the token
  always_ff @(posedge clk_i) begin
    if (pt_take) begin
      locked_q  <= locked_i;
      seed_pt_q <= seed_pt_i;
    end
  end

  assign pt_write_half = pt_take ? !pt_half_q : pt_half_q;
  assign event_locked  = pt_take ? locked_i : locked_q;
  assign event_seed_pt = pt_take ? seed_pt_i : seed_pt_q;

  assign pt_half_o     = pt_half_q;
  assign pt_last_o     = pt_run_q && pt_beat_q == BeatW'(LastBeat) && !clear_i;
  assign pt_write_o    = pt_take || (pt_run_q && !clear_i);
  assign pt_beat_o     = pt_take ? '0 : pt_beat_q;

  // Take the rotation's token only where the schedule puts it
  assign xy_take       = xy_token_i && pt_run_q && pt_beat_q == BeatW'(XyBeat) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xy_run_q  <= 1'b0;
      xy_beat_q <= '0;
      xy_half_q <= 1'b0;
    end else if (clear_i) begin
      xy_run_q  <= 1'b0;
      xy_beat_q <= '0;
      xy_half_q <= 1'b0;
    end else if (xy_take) begin
      xy_run_q  <= 1'b1;
      xy_beat_q <= BeatW'(1);
      xy_half_q <= pt_half_q;
    end else if (xy_run_q) begin
      xy_run_q  <= xy_beat_q != BeatW'(LastBeat);
      xy_beat_q <= xy_beat_q + 1'b1;
    end
  end

  assign xy_write_half = xy_take ? pt_half_q : xy_half_q;

  assign xy_write_o    = xy_take || (xy_run_q && !clear_i);
  assign xy_half_o     = xy_write_half;
  assign xy_last_o     = xy_run_q && xy_beat_q == BeatW'(LastBeat) && !clear_i;

  // One entry per slot the configuration fills, in slot order
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    localparam int unsigned Slot = jet_slot_of(Cfg, e);
    localparam int unsigned Beat = Slot / 2;
    localparam bit Upper = Slot % 2 == 1;

    logic [PtW-1:0] pt_in;
    logic [AngleW-1:0] eta_in;
    logic [AngleW-1:0] phi_in;
    logic sat_in;
    logic prong_in;
    logic photon_in;
    logic [PxW-1:0] px_in;
    logic [PxW-1:0] py_in;
    logic pt_write;
    logic xy_write;

    logic [PtW-1:0] pt_q[Halves];
    logic [AngleW-1:0] eta_q[Halves];
    logic [AngleW-1:0] phi_q[Halves];
    logic sat_q[Halves];
    logic seed_q[Halves];
    logic prong_q[Halves];
    logic photon_q[Halves];
    logic [PxW-1:0] px_q[Halves];
    logic [PxW-1:0] py_q[Halves];

    assign pt_in = Upper ? pt_beat_i.upper.pt : pt_beat_i.lower.pt;
    assign eta_in = Upper ? pt_beat_i.upper.eta : pt_beat_i.lower.eta;
    assign phi_in = Upper ? pt_beat_i.upper.phi : pt_beat_i.lower.phi;
    assign sat_in = Upper ? pt_beat_i.upper.sat : pt_beat_i.lower.sat;
    assign prong_in = Upper ? pt_beat_i.upper.ctype == CandCharged && pt_beat_i.upper.vertex :
        pt_beat_i.lower.ctype == CandCharged && pt_beat_i.lower.vertex;
    assign photon_in = Upper ? pt_beat_i.upper.ctype == CandNeutral && pt_beat_i.upper.em :
        pt_beat_i.lower.ctype == CandNeutral && pt_beat_i.lower.em;
    assign px_in = Upper ? xy_beat_i.upper.px : xy_beat_i.lower.px;
    assign py_in = Upper ? xy_beat_i.upper.py : xy_beat_i.lower.py;

    assign pt_write = Beat == 0 ? pt_take : pt_run_q && pt_beat_q == BeatW'(Beat) && !clear_i;
    assign xy_write = Beat == 0 ? xy_take : xy_run_q && xy_beat_q == BeatW'(Beat) && !clear_i;

    // Mark seed, prong and photon candidates as they are written
    always_ff @(posedge clk_i) begin
      if (pt_write) begin
        pt_q[pt_write_half]     <= pt_in;
        eta_q[pt_write_half]    <= eta_in;
        phi_q[pt_write_half]    <= phi_in;
        sat_q[pt_write_half]    <= sat_in;
        seed_q[pt_write_half]   <= event_locked && pt_in != '0 && pt_in >= event_seed_pt;
        prong_q[pt_write_half]  <= prong_in;
        photon_q[pt_write_half] <= photon_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (xy_write) begin
        px_q[xy_write_half] <= px_in;
        py_q[xy_write_half] <= py_in;
      end
    end

    assign pt_o[e] = pt_q[read_half_i];
    assign eta_o[e] = eta_q[read_half_i];
    assign phi_o[e] = phi_q[read_half_i];
    assign sat_o[e] = sat_q[read_half_i];
    assign seed_o[e] = seed_q[read_half_i];
    assign prong_o[e] = prong_q[read_half_i];
    assign photon_o[e] = photon_q[read_half_i];
    assign px_o[e] = px_q[read_half_i];
    assign py_o[e] = py_q[read_half_i];
  end

  // Fields the jets do not use
  logic unused_fields;
  assign unused_fields = ^{pt_beat_i, xy_beat_i};

  // Checks
`ifndef SYNTHESIS
  if (Entries == 0 || Entries > NumCandSlots) begin : g_bad_cfg
    $error("ym_jet_capture: %0d entries do not fit %0d candidate slots", Entries, NumCandSlots);
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, pt_start_i, xy_token_i}
  ));

  a_pt_beat_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pt_take || (pt_run_q && !clear_i) |->
      pt_beat_i.valid && pt_beat_i.beat == (pt_take ? '0 : pt_beat_q) && pt_beat_i.first == pt_take);

  a_xy_beat_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xy_take || (xy_run_q && !clear_i) |->
      xy_beat_i.valid && xy_beat_i.beat == (xy_take ? '0 : xy_beat_q) && xy_beat_i.first == xy_take);

  a_one_event_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_start_i |-> !pt_run_q);

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> !pt_run_q && pt_beat_q == '0 && !pt_half_q && !xy_run_q && xy_beat_q == '0 &&
      !xy_half_q);
`endif

endmodule
