// Double-buffered candidate store

module ym_pu_cand_buf
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type charged_t = logic,
    parameter type neutral_t = logic,
    parameter type muon_t = logic,
    parameter int unsigned MuonBeat0 = 40,
    localparam int unsigned BeatW = $clog2(CandBeats),
    localparam int unsigned TrkAddrW = (Cfg.trk_cap > 1) ? $clog2(Cfg.trk_cap) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Charged slots, one per cycle
    input logic                    charged_we_i,
    input logic                    charged_half_i,
    input logic     [TrkAddrW-1:0] charged_addr_i,
    input charged_t                charged_i,

    // Neutral and muon slots, all at once
    input logic                       capture_i,
    input logic                       capture_half_i,
    input neutral_t [Cfg.clu_cap-1:0] neutral_i,
    input muon_t    [ Cfg.mu_cap-1:0] muon_i,

    // Slots of one beat, one cycle after the read
    input  logic                 read_i,
    input  logic                 read_half_i,
    input  logic     [BeatW-1:0] read_beat_i,
    output charged_t             charged_o,
    output neutral_t             neutral_o,
    output muon_t                muon_o
);

  localparam int unsigned TrkCap = Cfg.trk_cap;
  localparam int unsigned CluCap = Cfg.clu_cap;
  localparam int unsigned MuCap = Cfg.mu_cap;
  localparam int unsigned Halves = 2;

  logic charged_read;
  logic charged_read_q;
  logic read_half_q;
  charged_t [Halves-1:0] charged_rdata;

  neutral_t [CluCap-1:0] neutral_q[Halves];
  muon_t [MuCap-1:0] muon_q[Halves];
  neutral_t neutral_read;
  muon_t muon_read;
  neutral_t neutral_out_q;
  muon_t muon_out_q;

  // Charged slots, one RAM per half
  assign charged_read = read_i && (read_beat_i < BeatW'(TrkCap));

  for (genvar h = 0; h < Halves; h++) begin : g_charged
    ym_ram_1r1w #(
        .data_t(charged_t),
        .Depth (TrkCap)
    ) u_charged_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (charged_we_i && (charged_half_i == 1'(h))),
        .waddr_i(charged_addr_i),
        .wdata_i(charged_i),
        .re_i   (charged_read && (read_half_i == 1'(h))),
        .raddr_i(TrkAddrW'(read_beat_i)),
        .rdata_o(charged_rdata[h])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_read_q <= 1'b0;
      read_half_q    <= 1'b0;
    end else if (clear_i) begin
      charged_read_q <= 1'b0;
      read_half_q    <= 1'b0;
    end else begin
      charged_read_q <= charged_read;
      read_half_q    <= read_half_i;
    end
  end

  assign charged_o = charged_read_q ? charged_rdata[read_half_q] : '0;

  // Capture the neutrals and muons of an event
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      neutral_q[capture_half_i] <= neutral_i;
      muon_q[capture_half_i]    <= muon_i;
    end
  end

  // Select the neutral or muon slot of the beat
  always_comb begin
    neutral_read = '0;
    muon_read = '0;
    for (int unsigned c = 0; c < CluCap; c++) begin
      if (read_i && read_beat_i == BeatW'(c)) neutral_read = neutral_q[read_half_i][c];
    end
    for (int unsigned m = 0; m < MuCap; m++) begin
      if (read_i && read_beat_i == BeatW'(MuonBeat0 + m)) muon_read = muon_q[read_half_i][m];
    end
  end

  always_ff @(posedge clk_i) begin
    neutral_out_q <= neutral_read;
    muon_out_q    <= muon_read;
  end

  assign neutral_o = neutral_out_q;
  assign muon_o = muon_out_q;

`ifndef SYNTHESIS
  // Checks
  if (TrkCap > CandBeats || CluCap > MuonBeat0 || MuonBeat0 + MuCap > CandBeats) begin : g_bad_cfg
    $error(
        "ym_pu_cand_buf: %0d, %0d and %0d slots do not fit %0d beats",
        TrkCap,
        CluCap,
        MuCap,
        CandBeats
    );
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, charged_we_i, capture_i, read_i}
  ));

  a_write_not_read_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && charged_we_i |-> charged_half_i != read_half_i);

  a_capture_not_read_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && capture_i |-> capture_half_i != read_half_i);

  a_beat_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> read_beat_i < BeatW'(CandBeats));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> !charged_read_q && !read_half_q);
`endif

endmodule
