// Pile-up weights and candidate beats

module ym_pu_weight
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type trk_res_t = ym_pkg::ym_trk_res_t,
    parameter type neutral_t = ym_pkg::ym_neutral_t,
    parameter type muon_t = ym_pkg::ym_muon_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pipe_clear_i,

    // Settings
    input ym_bank_t [1:0] bank_i,

    // Weight table port
    input  logic                wtab_req_i,
    input  logic                wtab_write_i,
    input  logic                wtab_bank_i,
    input  logic          [7:0] wtab_addr_i,
    input  ym_wtab_word_t       wtab_wdata_i,
    output ym_wtab_word_t       wtab_rdata_o,

    // Linker results
    input trk_res_t                             res_i,
    input logic     [Cfg.clu_cap-1:0][Dr2W-1:0] dr2_i,
    input logic                                 res_first_i,
    input logic                                 neutral_valid_i,
    input neutral_t [Cfg.clu_cap-1:0]           neutral_i,
    input muon_t    [ Cfg.mu_cap-1:0]           muon_i,
    input logic                                 token_valid_i,
    input token_t                               token_i,

    // Candidates
    output cand_beat_t beat_o,
    output logic       token_valid_o,
    output token_t     token_o
);

  localparam int unsigned TrkCap = Cfg.trk_cap;
  localparam int unsigned CluCap = Cfg.clu_cap;
  localparam int unsigned MuCap = Cfg.mu_cap;
  localparam int unsigned TrkAddrW = (TrkCap > 1) ? $clog2(TrkCap) : 1;
  localparam int unsigned BeatW = $clog2(CandBeats);
  localparam int unsigned LinkW = 3;
  localparam int unsigned ObjIndexW = 5;

  // Muon slot m sits on beat 40 + m in every configuration
  localparam int unsigned MuonBeat0 = YmCfgFull.clu_cap;

  // Weight table
  localparam int unsigned Banks = 2;
  localparam int unsigned TableDepth = 256;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned Zones = 4;
  localparam int unsigned ZoneW = $clog2(Zones);
  localparam logic [WeightW-1:0] WeightFull = WeightW'(WeightOne);

  // Pile-up sum
  localparam int unsigned SumW = 52;
  localparam int unsigned Pt2W = 2 * PtW;
  localparam int unsigned MantW = 16;
  localparam int unsigned MantExpW = 4;
  localparam int unsigned Pt2LenW = $clog2(Pt2W + 1);
  localparam int unsigned LogOffsetW = 10;
  localparam int unsigned DzW = Z0W + 1;

  // Weighted pT
  localparam int unsigned WeightProductW = PtW + WeightW;
  localparam int unsigned WeightShift = $clog2(WeightOne);
  localparam int unsigned WeightRound = WeightOne / 2;

  // Schedule, in cycles after the first track result
  localparam int unsigned AccumDepth = 6;
  localparam int unsigned IndexDepth = 3;
  localparam int unsigned EmitDepth = 4;
  localparam int unsigned SumPhase = TrkCap - 1 + AccumDepth;
  localparam int unsigned NeutralPhase = OffNeutral - OffTrackResult;
  localparam int unsigned EmitPhase = OffCandIn - OffTrackResult - EmitDepth;
  localparam int unsigned PhaseW = $clog2(EmitPhase + 1);

  typedef struct packed {
    logic                     valid;
    logic                     claimed;
    logic                     vertex;
    logic [PtW-1:0]           pt;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic                     sat;
    logic                     em;
    logic [LinkW-1:0]         link;
    logic [ObjIndexW-1:0]     index;
  } charged_t;

  typedef struct packed {
    logic                     valid;
    logic                     absorbed;
    logic [ZoneW-1:0]         zone;
    logic [PtW-1:0]           residual;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic                     sat;
    logic                     em;
    logic [LinkW-1:0]         link;
    logic [ObjIndexW-1:0]     index;
  } neutral_slot_t;

  typedef struct packed {
    logic                     valid;
    logic                     claimed;
    logic                     vertex;
    logic [PtW-1:0]           pt;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic                     sat;
    logic [LinkW-1:0]         link;
    logic [ObjIndexW-1:0]     index;
  } muon_slot_t;

  // Half of a beat before the weighted pT
  typedef struct packed {
    ym_ctype_e                ctype;
    logic                     claimed;
    logic                     absorbed;
    logic [PtW-1:0]           pt_raw;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic                     sat;
    logic [LinkW-1:0]         link;
    logic [ObjIndexW-1:0]     index;
    logic [WeightW-1:0]       weight;
    logic                     vertex;
    logic                     em;
  } slot_t;

  // Event control
  logic first_take;
  logic running_q;
  logic [PhaseW-1:0] phase_q;
  logic sum_done;
  logic emit_load;
  logic write_half_q;
  logic [EventW-1:0] half_tag_q[Banks];
  token_t token_q;

  // Event settings
  logic [Z0W-1:0] pv_dz_q;
  logic [Dr2W-1:0] cone_dr2_q;
  logic [Dr2W-1:0] min_dr2_q;
  logic [2:0][AngleW-2:0] zone_eta_q;
  logic [LogOffsetW-1:0] log_offset_q;

  // Track stream
  trk_res_t res_q;
  logic slot_a_q;
  logic first_a_q;
  logic [TrkAddrW-1:0] track_a_q;
  logic vertex_a;
  charged_t charged_wdata;
  logic [Pt2W-1:0] pt2_a_q;
  logic vertex_b_q;
  logic first_b_q;
  logic [Pt2LenW-1:0] pt2_len;
  logic [MantExpW-1:0] pt2_exp;
  logic [MantW-1:0] pt2_mant;

  // Sums and indices
  logic [CluCap-1:0][SumW-1:0] pu_sum;
  logic [CluCap-1:0][TableAddrW-1:0] table_index;

  // Neutral and muon capture
  neutral_slot_t [CluCap-1:0] neutral_wdata;
  muon_slot_t [MuCap-1:0] muon_wdata;
  logic capture;

  // Emission
  logic emitting_q;
  logic [BeatW-1:0] beat_q;
  logic read_half_q;
  token_t emit_token_q;
  logic table_read;
  logic [TableAddrW-1:0] table_addr;
  logic [Banks-1:0] pipe_hit;
  logic [Banks-1:0] port_hit;
  ym_wtab_word_t [Banks-1:0] table_rdata;
  logic port_bank_q;
  charged_t charged_e1;
  neutral_slot_t neutral_e1;
  muon_slot_t muon_e1;
  ym_wtab_word_t table_word;
  logic [WeightW-1:0] table_weight;
  slot_t lower_e1;
  slot_t upper_e1;
  logic valid_e1_q;
  logic first_e1_q;
  logic [BeatW-1:0] beat_e1_q;
  slot_t lower_e2_q;
  slot_t upper_e2_q;
  logic valid_e2_q;
  logic first_e2_q;
  logic [BeatW-1:0] beat_e2_q;
  slot_t lower_e3_q;
  slot_t upper_e3_q;
  logic [WeightProductW-1:0] lower_product_q;
  logic [WeightProductW-1:0] upper_product_q;
  logic valid_e3_q;
  logic first_e3_q;
  logic [BeatW-1:0] beat_e3_q;
  cand_beat_t beat_d;
  logic token_valid_q;

  // Zone of a neutral from its |eta|
  function automatic logic [ZoneW-1:0] eta_zone(input logic signed [AngleW-1:0] eta,
                                                input logic [2:0][AngleW-2:0] bound);
    logic [AngleW-1:0] eta_abs;
    eta_abs = eta[AngleW-1] ? AngleW'(-eta) : AngleW'(eta);
    if (eta_abs < AngleW'(bound[0])) return ZoneW'(0);
    if (eta_abs < AngleW'(bound[1])) return ZoneW'(1);
    if (eta_abs < AngleW'(bound[2])) return ZoneW'(2);
    return ZoneW'(3);
  endfunction

  // Vertex window test
  function automatic logic in_window(input logic signed [Z0W-1:0] z0,
                                     input logic signed [Z0W-1:0] vtx_z0,
                                     input logic [Z0W-1:0] pv_dz);
    logic signed [DzW-1:0] dz;
    logic [DzW-1:0] dz_abs;
    dz = DzW'(z0) - DzW'(vtx_z0);
    dz_abs = dz[DzW-1] ? DzW'(-dz) : DzW'(dz);
    return dz_abs <= DzW'(pv_dz);
  endfunction

  // Candidate from a slot and its weighted pT product
  function automatic ym_cand_t make_cand(input slot_t slot,
                                         input logic [WeightProductW-1:0] product);
    ym_cand_t cand;
    logic [WeightProductW:0] rounded;
    rounded = (WeightProductW + 1)'(product) + (WeightProductW + 1)'(WeightRound);
    cand = '0;
    cand.ctype = slot.ctype;
    cand.claimed = slot.claimed;
    cand.absorbed = slot.absorbed;
    cand.pt_raw = slot.pt_raw;
    cand.eta = slot.eta;
    cand.phi = slot.phi;
    cand.z0 = slot.z0;
    cand.charge = slot.charge;
    cand.sat = slot.sat;
    cand.link = slot.link;
    cand.index = slot.index;
    cand.weight = slot.weight;
    cand.vertex = slot.vertex;
    cand.em = slot.em;
    cand.pt = PtW'(rounded >> WeightShift);
    return cand;
  endfunction

  // Take the first track result unless a clear discards it
  assign first_take = res_first_i && !pipe_clear_i;

  // Count the cycles of an event from its first track result
  assign sum_done   = running_q && (phase_q == PhaseW'(SumPhase));
  assign emit_load  = running_q && (phase_q == PhaseW'(EmitPhase - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else if (pipe_clear_i) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else if (res_first_i) begin
      running_q <= 1'b1;
      phase_q   <= PhaseW'(1);
    end else if (running_q) begin
      running_q <= !emit_load;
      phase_q   <= phase_q + 1'b1;
    end
  end

  // Switch the buffer half and latch the settings at each event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_half_q <= 1'b0;
    end else if (pipe_clear_i) begin
      write_half_q <= 1'b0;
    end else if (res_first_i) begin
      write_half_q <= !write_half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_take) begin
      half_tag_q[!write_half_q] <= token_i.event_num;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_valid_i && !pipe_clear_i) begin
      token_q <= token_i;
      pv_dz_q <= bank_i[token_i.bank].pv_dz;
      cone_dr2_q <= bank_i[token_i.bank].cone_dr2;
      min_dr2_q <= (bank_i[token_i.bank].min_dr2 == '0) ? Dr2W'(1) : bank_i[token_i.bank].min_dr2;
      zone_eta_q <= bank_i[token_i.bank].zone_eta;
      log_offset_q <= bank_i[token_i.bank].log_offset;
    end
  end

  // Register the track result
  always_ff @(posedge clk_i) begin
    res_q <= res_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_a_q  <= 1'b0;
      first_a_q <= 1'b0;
      track_a_q <= '0;
    end else if (pipe_clear_i) begin
      slot_a_q  <= 1'b0;
      first_a_q <= 1'b0;
      track_a_q <= '0;
    end else begin
      first_a_q <= res_first_i;
      if (res_first_i) begin
        slot_a_q  <= 1'b1;
        track_a_q <= '0;
      end else if (slot_a_q) begin
        slot_a_q  <= track_a_q != TrkAddrW'(TrkCap - 1);
        track_a_q <= track_a_q + 1'b1;
      end
    end
  end

  // Test the track against the vertex and store its charged slot
  assign vertex_a = in_window(res_q.obj.z0, token_q.vtx_z0, pv_dz_q);

  always_comb begin
    charged_wdata         = '0;
    charged_wdata.valid   = slot_a_q && res_q.valid;
    charged_wdata.claimed = res_q.claimed;
    charged_wdata.vertex  = vertex_a;
    charged_wdata.pt      = res_q.obj.pt;
    charged_wdata.eta     = res_q.obj.eta;
    charged_wdata.phi     = res_q.obj.phi;
    charged_wdata.z0      = res_q.obj.z0;
    charged_wdata.charge  = res_q.obj.charge;
    charged_wdata.sat     = res_q.obj.sat;
    charged_wdata.em      = res_q.em;
    charged_wdata.link    = res_q.obj.link;
    charged_wdata.index   = res_q.obj.index;
  end

  // Square the track pT straight from the port, one cycle ahead of the
  // vertex test, so that the accumulators can spend two stages on their
  // product.
  always_ff @(posedge clk_i) begin
    pt2_a_q <= res_i.obj.pt * res_i.obj.pt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_b_q <= 1'b0;
      first_b_q  <= 1'b0;
    end else if (pipe_clear_i) begin
      vertex_b_q <= 1'b0;
      first_b_q  <= 1'b0;
    end else begin
      vertex_b_q <= slot_a_q && res_q.valid && !res_q.claimed && vertex_a;
      first_b_q  <= first_a_q;
    end
  end

  // Normalise pT^2 to a 16-bit mantissa
  always_comb begin
    pt2_len = '0;
    for (int unsigned i = 0; i < Pt2W; i++) begin
      if (pt2_a_q[i]) pt2_len = Pt2LenW'(i + 1);
    end
    pt2_exp  = (pt2_len > Pt2LenW'(MantW)) ? MantExpW'(pt2_len - Pt2LenW'(MantW)) : '0;
    pt2_mant = MantW'(pt2_a_q >> pt2_exp);
  end

  // Accumulate and index each cluster rank
  for (genvar c = 0; c < CluCap; c++) begin : g_cluster
    ym_pu_accum #(
        .MantW   (MantW),
        .MantExpW(MantExpW),
        .SumW    (SumW)
    ) u_accum (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (pipe_clear_i),
        .min_dr2_i (min_dr2_q),
        .cone_dr2_i(cone_dr2_q),
        .dr2_i     (dr2_i[c]),
        .pt2_mant_i(pt2_mant),
        .pt2_exp_i (pt2_exp),
        .vertex_i  (vertex_b_q),
        .first_i   (first_b_q),
        .sum_o     (pu_sum[c])
    );

    ym_pu_index #(
        .SumW   (SumW),
        .OffsetW(LogOffsetW)
    ) u_index (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (pipe_clear_i),
        .start_i     (sum_done),
        .sum_i       (pu_sum[c]),
        .log_offset_i(log_offset_q),
        .index_o     (table_index[c])
    );
  end

  // Gather the neutral and muon slots
  always_comb begin
    for (int unsigned c = 0; c < CluCap; c++) begin
      neutral_wdata[c]          = '0;
      neutral_wdata[c].valid    = neutral_i[c].valid;
      neutral_wdata[c].absorbed = neutral_i[c].absorbed;
      neutral_wdata[c].zone     = eta_zone(neutral_i[c].obj.eta, zone_eta_q);
      neutral_wdata[c].residual = neutral_i[c].residual;
      neutral_wdata[c].eta      = neutral_i[c].obj.eta;
      neutral_wdata[c].phi      = neutral_i[c].obj.phi;
      neutral_wdata[c].sat      = neutral_i[c].obj.sat;
      neutral_wdata[c].em       = neutral_i[c].obj.em;
      neutral_wdata[c].link     = neutral_i[c].obj.link;
      neutral_wdata[c].index    = neutral_i[c].obj.index;
    end
  end

  // Test each claiming track against the vertex at capture, not at emission, because the next
  // event's token and PV_DZ can be loaded before the muon beats leave.
  always_comb begin
    for (int unsigned m = 0; m < MuCap; m++) begin
      muon_wdata[m]         = '0;
      muon_wdata[m].valid   = muon_i[m].valid;
      muon_wdata[m].claimed = muon_i[m].claimed;
      muon_wdata[m].link    = muon_i[m].obj.link;
      muon_wdata[m].index   = muon_i[m].obj.index;
      if (muon_i[m].claimed) begin
        muon_wdata[m].pt     = muon_i[m].track.pt;
        muon_wdata[m].eta    = muon_i[m].track.eta;
        muon_wdata[m].phi    = muon_i[m].track.phi;
        muon_wdata[m].z0     = muon_i[m].track.z0;
        muon_wdata[m].charge = muon_i[m].track.charge;
        muon_wdata[m].sat    = muon_i[m].track.sat;
        muon_wdata[m].vertex = in_window(muon_i[m].track.z0, token_q.vtx_z0, pv_dz_q);
      end else begin
        muon_wdata[m].pt  = muon_i[m].obj.pt;
        muon_wdata[m].eta = muon_i[m].obj.eta;
        muon_wdata[m].phi = muon_i[m].obj.phi;
        muon_wdata[m].sat = muon_i[m].obj.sat;
      end
    end
  end

  // Capture the neutrals only at their phase of an event that was taken
  assign capture = neutral_valid_i && running_q && phase_q == PhaseW'(NeutralPhase) && !pipe_clear_i;

  // Hold the slots of two events
  ym_pu_cand_buf #(
      .Cfg      (Cfg),
      .charged_t(charged_t),
      .neutral_t(neutral_slot_t),
      .muon_t   (muon_slot_t),
      .MuonBeat0(MuonBeat0)
  ) u_cand_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (pipe_clear_i),
      .charged_we_i  (slot_a_q),
      .charged_half_i(write_half_q),
      .charged_addr_i(track_a_q),
      .charged_i     (charged_wdata),
      .capture_i     (capture),
      .capture_half_i(write_half_q),
      .neutral_i     (neutral_wdata),
      .muon_i        (muon_wdata),
      .read_i        (emitting_q),
      .read_half_i   (read_half_q),
      .read_beat_i   (beat_q),
      .charged_o     (charged_e1),
      .neutral_o     (neutral_e1),
      .muon_o        (muon_e1)
  );

  // Step through the beats of an event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitting_q  <= 1'b0;
      beat_q      <= '0;
      read_half_q <= 1'b0;
    end else if (pipe_clear_i) begin
      emitting_q  <= 1'b0;
      beat_q      <= '0;
      read_half_q <= 1'b0;
    end else if (emit_load) begin
      emitting_q  <= 1'b1;
      beat_q      <= '0;
      read_half_q <= write_half_q;
    end else if (emitting_q) begin
      emitting_q <= beat_q != BeatW'(CandBeats - 1);
      beat_q     <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_load) begin
      emit_token_q <= token_q;
    end
  end

  // Read the weight table of the event's bank, neutral k on beat k
  assign table_read = emitting_q && (beat_q < BeatW'(CluCap));

  always_comb begin
    table_addr = '0;
    for (int unsigned c = 0; c < CluCap; c++) begin
      if (beat_q == BeatW'(c)) table_addr = table_index[c];
    end
  end

  // The pipeline wins a bank over the port; the control unit avoids that case
  for (genvar b = 0; b < Banks; b++) begin : g_table
    assign pipe_hit[b] = table_read && (emit_token_q.bank == 1'(b));
    assign port_hit[b] = wtab_req_i && (wtab_bank_i == 1'(b));

    ym_ram_1p #(
        .data_t(ym_wtab_word_t),
        .Depth (TableDepth)
    ) u_table (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (pipe_hit[b] || port_hit[b]),
        .we_i   (port_hit[b] && wtab_write_i && !pipe_hit[b]),
        .addr_i (pipe_hit[b] ? table_addr : wtab_addr_i),
        .wdata_i(wtab_wdata_i),
        .rdata_o(table_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_bank_q <= 1'b0;
    end else if (wtab_req_i) begin
      port_bank_q <= wtab_bank_i;
    end
  end

  assign wtab_rdata_o = table_rdata[port_bank_q];

  // Form the two slots of the beat with their weights
  assign table_word   = table_rdata[emit_token_q.bank];
  assign table_weight = table_word[neutral_e1.zone*WeightW+:WeightW];

  always_comb begin
    lower_e1 = '0;
    if (charged_e1.valid) begin
      lower_e1.claimed = charged_e1.claimed;
      lower_e1.pt_raw  = charged_e1.pt;
      lower_e1.link    = charged_e1.link;
      lower_e1.index   = charged_e1.index;
      if (!charged_e1.claimed) begin
        lower_e1.ctype  = CandCharged;
        lower_e1.eta    = charged_e1.eta;
        lower_e1.phi    = charged_e1.phi;
        lower_e1.z0     = charged_e1.z0;
        lower_e1.charge = charged_e1.charge;
        lower_e1.sat    = charged_e1.sat;
        lower_e1.weight = charged_e1.vertex ? WeightFull : '0;
        lower_e1.vertex = charged_e1.vertex;
        lower_e1.em     = charged_e1.em;
      end
    end
  end

  always_comb begin
    upper_e1 = '0;
    if (neutral_e1.valid) begin
      upper_e1.ctype    = CandNeutral;
      upper_e1.absorbed = neutral_e1.absorbed;
      upper_e1.pt_raw   = neutral_e1.residual;
      upper_e1.eta      = neutral_e1.eta;
      upper_e1.phi      = neutral_e1.phi;
      upper_e1.sat      = neutral_e1.sat;
      upper_e1.em       = neutral_e1.em;
      upper_e1.link     = neutral_e1.link;
      upper_e1.index    = neutral_e1.index;
      upper_e1.weight   = (table_weight > WeightFull) ? WeightFull : table_weight;
    end else if (muon_e1.valid) begin
      upper_e1.ctype   = CandMuon;
      upper_e1.claimed = muon_e1.claimed;
      upper_e1.pt_raw  = muon_e1.pt;
      upper_e1.eta     = muon_e1.eta;
      upper_e1.phi     = muon_e1.phi;
      upper_e1.z0      = muon_e1.z0;
      upper_e1.charge  = muon_e1.charge;
      upper_e1.sat     = muon_e1.sat;
      upper_e1.link    = muon_e1.link;
      upper_e1.index   = muon_e1.index;
      upper_e1.weight  = WeightFull;
      upper_e1.vertex  = muon_e1.vertex;
    end
  end

  always_ff @(posedge clk_i) begin
    lower_e2_q <= lower_e1;
    upper_e2_q <= upper_e1;
  end

  // Multiply the raw pT by the weight
  always_ff @(posedge clk_i) begin
    lower_e3_q      <= lower_e2_q;
    upper_e3_q      <= upper_e2_q;
    lower_product_q <= lower_e2_q.pt_raw * lower_e2_q.weight;
    upper_product_q <= upper_e2_q.pt_raw * upper_e2_q.weight;
  end

  // Round, shift and drive the beat
  always_comb begin
    beat_d       = '0;
    beat_d.valid = valid_e3_q;
    beat_d.first = first_e3_q;
    beat_d.beat  = beat_e3_q;
    if (valid_e3_q) begin
      beat_d.lower = make_cand(lower_e3_q, lower_product_q);
      beat_d.upper = make_cand(upper_e3_q, upper_product_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_e1_q    <= 1'b0;
      first_e1_q    <= 1'b0;
      beat_e1_q     <= '0;
      valid_e2_q    <= 1'b0;
      first_e2_q    <= 1'b0;
      beat_e2_q     <= '0;
      valid_e3_q    <= 1'b0;
      first_e3_q    <= 1'b0;
      beat_e3_q     <= '0;
      beat_o        <= '0;
      token_valid_q <= 1'b0;
    end else if (pipe_clear_i) begin
      valid_e1_q    <= 1'b0;
      first_e1_q    <= 1'b0;
      beat_e1_q     <= '0;
      valid_e2_q    <= 1'b0;
      first_e2_q    <= 1'b0;
      beat_e2_q     <= '0;
      valid_e3_q    <= 1'b0;
      first_e3_q    <= 1'b0;
      beat_e3_q     <= '0;
      beat_o        <= '0;
      token_valid_q <= 1'b0;
    end else begin
      valid_e1_q    <= emitting_q;
      first_e1_q    <= emitting_q && (beat_q == '0);
      beat_e1_q     <= emitting_q ? beat_q : '0;
      valid_e2_q    <= valid_e1_q;
      first_e2_q    <= first_e1_q;
      beat_e2_q     <= beat_e1_q;
      valid_e3_q    <= valid_e2_q;
      first_e3_q    <= first_e2_q;
      beat_e3_q     <= beat_e2_q;
      beat_o        <= beat_d;
      token_valid_q <= first_e3_q;
    end
  end

  assign token_valid_o = token_valid_q;
  assign token_o = emit_token_q;

  // Fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{res_q.linked, res_q.cluster, res_q.muon, res_q.rank, res_q.obj.quality};

`ifndef SYNTHESIS
  // Checks
  if (SumPhase + IndexDepth > EmitPhase) begin : g_bad_schedule
    $error("ym_pu_weight: %0d tracks leave no time for the index before the first beat", TrkCap);
  end

  if (NeutralPhase >= EmitPhase) begin : g_bad_neutral
    $error("ym_pu_weight: the neutrals arrive after the first table read");
  end

  localparam int unsigned AgeW = $clog2(NeutralPhase + 2);

  logic orphan;
  logic [AgeW-1:0] clear_age;
  logic [AgeW-1:0] first_age;

  // Mark the inputs of a discarded event and age the clear and the last first result
  ym_clear_track #(
      .AgeW(AgeW)
  ) u_clear_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .start_i    (res_first_i),
      .take_i     (first_take),
      .orphan_o   (orphan),
      .clear_age_o(clear_age),
      .take_age_o (first_age)
  );

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {res_first_i, token_valid_i, neutral_valid_i, wtab_req_i, pipe_clear_i}
  ));

  a_token_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_i == res_first_i);

  a_neutral_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_age == AgeW'(NeutralPhase) && clear_age >= AgeW'(NeutralPhase) |-> neutral_valid_i);

  a_neutral_only_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    neutral_valid_i |-> (running_q && phase_q == PhaseW'(NeutralPhase)) || orphan || pipe_clear_i);

  a_event_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_first_i |-> !running_q);

  a_result_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_i.valid |-> res_first_i || (slot_a_q && track_a_q != TrkAddrW'(TrkCap - 1)) || orphan ||
      pipe_clear_i);

  a_result_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_a_q && res_q.valid |-> res_q.rank == 6'(track_a_q));

  a_unlocked_no_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_a_q && !token_q.locked |-> !res_q.valid);

  a_emit_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emitting_q |-> half_tag_q[read_half_q] == emit_token_q.event_num);

  a_table_port_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_read && wtab_req_i |-> wtab_bank_i != emit_token_q.bank);

  a_token_on_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_valid_o == (beat_o.valid && beat_o.first));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_clear_i |=> beat_o == '0 && !token_valid_o && !running_q && phase_q == '0 &&
      !write_half_q && !slot_a_q && !first_a_q && track_a_q == '0 && !vertex_b_q && !first_b_q &&
      !emitting_q && beat_q == '0 && !read_half_q && !valid_e1_q && !valid_e2_q && !valid_e3_q &&
      !first_e1_q && !first_e2_q && !first_e3_q);

  a_vertex_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_o.valid |-> beat_o.lower.vertex == (beat_o.lower.ctype == CandCharged &&
      beat_o.lower.weight == WeightFull) && (!beat_o.upper.vertex ||
      (beat_o.upper.ctype == CandMuon && beat_o.upper.claimed)));

  a_em_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_o.valid |-> (!beat_o.lower.em || beat_o.lower.ctype == CandCharged) &&
      (!beat_o.upper.em || beat_o.upper.ctype == CandNeutral));

  a_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_o.valid && beat_o.beat != BeatW'(CandBeats - 1) && !pipe_clear_i |=>
      beat_o.valid && beat_o.beat == $past(
      beat_o.beat
  ) + 1'b1);
`endif

endmodule
