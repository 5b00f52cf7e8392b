// Jet unit isolation seeds and requests

module ym_jet_iso
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    localparam int unsigned BeatW = $clog2(CandBeats),
    localparam int unsigned TagW = $clog2(NumIso),
    localparam int unsigned TauTagW = $clog2(NumTaus)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Event settings at its weight token
    input logic     take_i,
    input logic     locked_i,
    input ym_bank_t bank_i,

    // Tau settings of the event in the loop
    input logic [   JetDr2W-1:0] tau_signal_dr2_i,
    input logic [       PtW-1:0] tau_pi0_pt_i,
    input logic [TauIsoRelW-1:0] tau_iso_rel_i,

    // Weighted beats as the capture writes their pT
    input logic                   write_i,
    input logic       [BeatW-1:0] beat_i,
    input cand_beat_t             cand_i,

    // Requests: eta and phi into the seed register, the other fields one cycle later
    input  logic                 loop_start_i,
    output logic                 insert_o,
    output logic [   AngleW-1:0] insert_eta_o,
    output logic [   AngleW-1:0] insert_phi_o,
    output logic                 request_valid_o,
    output logic                 request_found_o,
    output logic [CandSlotW-1:0] request_slot_o,
    output logic [  JetDr2W-1:0] request_cone_dr2_o,
    output logic [  JetDr2W-1:0] request_inner_dr2_o,
    output logic [     TagW-1:0] request_tag_o,

    // Tau requests, in the same way after the isolation requests
    output logic               tau_request_valid_o,
    output logic               tau_request_found_o,
    output logic [JetDr2W-1:0] tau_request_signal_dr2_o,
    output logic               tau_request_photon_o,
    output logic [TauTagW-1:0] tau_request_tag_o,

    // Sums and entries
    input  logic                      sum_valid_i,
    input  logic    [       TagW-1:0] sum_tag_i,
    input  logic    [JetExactPtW-1:0] sum_pt_i,
    output ym_iso_t [     NumIso-1:0] iso_o,

    // Tau sums on the same bus, and the taus
    input  logic                      tau_sum_valid_i,
    input  logic                      tau_sum_photon_i,
    input  logic    [    TauTagW-1:0] tau_sum_tag_i,
    input  logic    [JetMembersW-1:0] sum_count_i,
    input  logic                      sum_sat_i,
    output ym_tau_t [    NumTaus-1:0] tau_o
);

  // Latencies of the seed tree, the distance stages and the sums
  localparam int unsigned SeedLatency = 3;
  localparam int unsigned ConeLatency = 2;
  localparam int unsigned SumLatency = 4;

  // Loop ages, counted from the cycle after the last pT
  localparam int unsigned FirstAge = SeedLatency + 1;
  localparam int unsigned LoopCycles = JetLoopCycles * NumJets;
  localparam int unsigned SumStart = OffCandOut + CandBeats - OffJetLoop;

  // Electrons, photons and taus
  localparam int unsigned NumKinds = 3;
  localparam int unsigned SeenW = $clog2(NumIsoE + 1);
  localparam int unsigned KindE = 0;
  localparam int unsigned KindG = 1;
  localparam int unsigned KindTau = 2;
  localparam int unsigned Quota[NumKinds] = '{NumIsoE, NumIsoG, NumIsoTau};
  localparam int unsigned FirstEntry[NumKinds] = '{0, IsoFirstG, IsoFirstTau};

  localparam logic [JetExactPtW-1:0] SumMax = JetExactPtW'(2 ** IsoSumW - 1);
  localparam logic [JetExactPtW-1:0] PtMax = JetExactPtW'(2 ** JetPtW - 1);

  // Distance-stage age of request i, the ages in order without the seed's step
  function automatic int unsigned request_age(input int unsigned entry);
    int unsigned age;
    age = FirstAge;
    for (int unsigned i = 0; i <= entry; i++) begin
      if (age % JetLoopCycles == SeedLatency) age++;
      if (i < entry) age++;
    end
    return age;
  endfunction

  localparam int unsigned LastAge = request_age(NumIso - 1);
  localparam int unsigned AgeW = $clog2(LastAge + 1);

  // Tau requests follow: all members of taus 0 and 1, then their photons
  localparam int unsigned TauRequests = 2 * NumTaus;
  localparam int unsigned TauLastAge = request_age(NumIso + TauRequests - 1);
  localparam int unsigned TauAgeW = $clog2(TauLastAge + 1);
  localparam int unsigned TauEntryW = $clog2(TauRequests);
  localparam int unsigned TauStages = 3;
  localparam int unsigned ProductW = TauIsoRelW + JetExactPtW;
  localparam int unsigned PartBits = 2;
  localparam int unsigned Parts = TauIsoRelW / PartBits;
  localparam int unsigned PartW = JetExactPtW + PartBits;
  localparam int unsigned OneShift = $clog2(TauIsoRelOne);
  localparam logic [JetMembersW-1:0] ProngsMax = JetMembersW'(2 ** TauProngsW - 1);

  // Loop ages at which a request is put into the seed register
  function automatic logic [2**AgeW-1:0] insert_ages();
    logic [2**AgeW-1:0] ages;
    ages = '0;
    for (int unsigned i = 0; i < NumIso; i++) begin
      ages[request_age(i)-1] = 1'b1;
    end
    return ages;
  endfunction

  localparam logic [2**AgeW-1:0] InsertAt = insert_ages();

  function automatic logic [2**TauAgeW-1:0] tau_insert_ages();
    logic [2**TauAgeW-1:0] ages;
    ages = '0;
    for (int unsigned r = 0; r < TauRequests; r++) begin
      ages[request_age(NumIso+r)-1] = 1'b1;
    end
    return ages;
  endfunction

  localparam logic [2**TauAgeW-1:0] TauInsertAt = tau_insert_ages();

  // Beats whose lower and upper halves the configuration fills, padded to the beat count's range
  function automatic logic [2**BeatW-1:0] filled_beats(input bit upper);
    logic [2**BeatW-1:0] filled;
    filled = '0;
    for (int unsigned k = 0; k < CandBeats; k++) begin
      filled[k] = jet_slot_filled(Cfg, 2 * k + int'(upper));
    end
    return filled;
  endfunction

  localparam logic [2**BeatW-1:0] LowerFilled = filled_beats(1'b0);
  localparam logic [2**BeatW-1:0] UpperFilled = filled_beats(1'b1);

  function automatic ym_iso_kind_e entry_kind(input logic [TagW-1:0] entry);
    if (entry < TagW'(IsoFirstG)) return IsoElectron;
    if (entry < TagW'(IsoFirstTau)) return IsoPhoton;
    return IsoTau;
  endfunction

  function automatic ym_tau_mode_e tau_mode(input logic [JetMembersW-1:0] prongs, input logic pi0);
    if (prongs == JetMembersW'(1)) return pi0 ? TauOneProngPi0 : TauOneProng;
    if (prongs == JetMembersW'(3)) return TauThreeProngs;
    return TauOtherProngs;
  endfunction

  typedef struct packed {
    logic           locked;
    logic [PtW-1:0] e_pt;
    logic [PtW-1:0] g_pt;
    logic [PtW-1:0] tau_pt;
  } gate_t;

  typedef struct packed {
    logic [JetDr2W-1:0] eg_cone;
    logic [JetDr2W-1:0] eg_inner;
    logic [JetDr2W-1:0] tau_cone;
    logic [JetDr2W-1:0] tau_inner;
  } bounds_t;

  typedef struct packed {
    logic [CandSlotW-1:0] slot;
    logic [AngleW-1:0]    eta;
    logic [AngleW-1:0]    phi;
  } seed_t;

  typedef struct packed {
    logic                 found;
    logic [CandSlotW-1:0] slot;
    logic [JetDr2W-1:0]   cone_dr2;
    logic [JetDr2W-1:0]   inner_dr2;
    logic [TagW-1:0]      tag;
  } request_t;

  // Settings
  gate_t gate_in;
  gate_t gate_q;
  gate_t gate;
  bounds_t fill_bounds_q;
  bounds_t loop_bounds_q;

  // Seed set
  logic charged;
  logic neutral;
  logic [NumKinds-1:0] hit;
  logic [NumKinds-1:0] kept;
  logic [NumKinds-1:0][SeenW-1:0] seen_base;
  logic [NumKinds-1:0][SeenW-1:0] seen_d;
  logic [NumKinds-1:0][SeenW-1:0] seen_q;
  logic [NumIso-1:0] set_write;
  logic [NumIso-1:0] set_valid_q;
  seed_t lower_seed;
  seed_t upper_seed;
  seed_t set_q[NumIso];

  // Requests and results
  logic run_q;
  logic [AgeW-1:0] age_q;
  logic [TagW-1:0] entry_q;
  logic insert;
  logic pick_found;
  seed_t pick;
  logic request_valid_q;
  request_t request_q;
  ym_iso_kind_e result_kind_q[NumIso];
  logic [CandSlotW-1:0] result_slot_q[NumIso];
  logic [NumIso-1:0] result_ovf_q;
  logic [IsoSumW-1:0] result_sum_q[NumIso];

  // Tau requests and results
  logic tau_run_q;
  logic [TauAgeW-1:0] tau_age_q;
  logic [TauEntryW-1:0] tau_entry_q;
  logic tau_insert;
  logic tau_photon;
  logic [TauTagW-1:0] tau_index;
  logic tau_last_read;
  logic [TagW-1:0] read_entry;
  logic tau_request_valid_q;
  logic tau_request_found_q;
  logic [JetDr2W-1:0] tau_request_signal_q;
  logic tau_request_photon_q;
  logic [TauTagW-1:0] tau_request_tag_q;
  logic tau_all_sum;
  logic tau_photon_sum;
  logic part_valid_q;
  logic [TauTagW-1:0] part_tag_q;
  logic [Parts-1:0][PartW-1:0] part_q;
  logic product_valid_q;
  logic [TauTagW-1:0] product_tag_q;
  logic [ProductW-1:0] product_q;
  logic [ProductW-1:0] iso_scaled;
  logic [NumTaus-1:0] tau_found_q;
  seed_t tau_seed_q[NumTaus];
  logic [JetExactPtW-1:0] iso_exact_q[NumTaus];
  logic [JetExactPtW-1:0] tau_pt_q[NumTaus];
  logic [JetMembersW-1:0] tau_prongs_q[NumTaus];
  logic [NumTaus-1:0] prong_sat_q;
  logic [JetExactPtW-1:0] photon_pt_q[NumTaus];
  logic [NumTaus-1:0] photon_sat_q;
  logic [NumTaus-1:0] pi0_q;
  logic [NumTaus-1:0] isolated_q;

  // Latch the lock and thresholds at the token, which comes with beat 0
  assign gate_in = '{
          locked: locked_i,
          e_pt: bank_i.iso_e_pt,
          g_pt: bank_i.iso_g_pt,
          tau_pt: bank_i.iso_tau_pt
      };
  assign gate = take_i ? gate_in : gate_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      gate_q <= gate_in;
      fill_bounds_q <= '{
          eg_cone: bank_i.iso_eg_cone_dr2,
          eg_inner: bank_i.iso_eg_inner_dr2,
          tau_cone: bank_i.iso_tau_cone_dr2,
          tau_inner: bank_i.iso_tau_inner_dr2
      };
    end
    if (loop_start_i) begin
      loop_bounds_q <= fill_bounds_q;
    end
  end

  // Test the two candidates of the beat
  assign charged = write_i && gate.locked && LowerFilled[beat_i] &&
      cand_i.lower.ctype == CandCharged && cand_i.lower.vertex;
  assign hit[KindE] = charged && cand_i.lower.em && pt_at_least(cand_i.lower.pt, gate.e_pt);
  assign hit[KindTau] = charged && !cand_i.lower.em && pt_at_least(cand_i.lower.pt, gate.tau_pt);
  assign neutral = write_i && gate.locked && UpperFilled[beat_i] &&
      cand_i.upper.ctype == CandNeutral && cand_i.upper.em;
  assign hit[KindG] = neutral && pt_at_least(cand_i.upper.pt, gate.g_pt);

  assign lower_seed = '{slot: {beat_i, 1'b0}, eta: cand_i.lower.eta, phi: cand_i.lower.phi};
  assign upper_seed = '{slot: {beat_i, 1'b1}, eta: cand_i.upper.eta, phi: cand_i.upper.phi};

  // Keep the first seeds of each kind up to its quota
  for (genvar k = 0; k < NumKinds; k++) begin : g_kind
    assign seen_base[k] = take_i ? '0 : seen_q[k];
    assign kept[k] = hit[k] && seen_base[k] < SeenW'(Quota[k]);
    assign seen_d[k] = seen_base[k] + SeenW'(kept[k]);

    for (genvar n = 0; n < Quota[k]; n++) begin : g_entry
      assign set_write[FirstEntry[k]+n] = kept[k] && seen_base[k] == SeenW'(n);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      set_valid_q <= '0;
    end else if (clear_i) begin
      seen_q      <= '0;
      set_valid_q <= '0;
    end else if (write_i) begin
      seen_q      <= seen_d;
      set_valid_q <= (take_i ? '0 : set_valid_q) | set_write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumIso; i++) begin
      if (set_write[i]) begin
        set_q[i] <= (i >= IsoFirstG && i < IsoFirstTau) ? upper_seed : lower_seed;
      end
    end
  end

  // Step through the requests from the loop start
  assign insert = run_q && InsertAt[age_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      age_q   <= '0;
      entry_q <= '0;
    end else if (clear_i) begin
      run_q   <= 1'b0;
      age_q   <= '0;
      entry_q <= '0;
    end else if (loop_start_i) begin
      run_q   <= 1'b1;
      age_q   <= '0;
      entry_q <= '0;
    end else if (run_q) begin
      age_q <= age_q + 1'b1;
      if (insert) begin
        run_q   <= entry_q != TagW'(NumIso - 1);
        entry_q <= entry_q + 1'b1;
      end
    end
  end

  // Step through the tau requests from the loop start, in the free cycles after the last isolation request
  assign tau_insert = tau_run_q && TauInsertAt[tau_age_q];
  assign tau_photon = tau_entry_q >= TauEntryW'(NumTaus);
  assign tau_index = TauTagW'(tau_entry_q % TauEntryW'(NumTaus));
  assign tau_last_read = tau_insert && tau_entry_q == TauEntryW'(TauRequests - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_run_q   <= 1'b0;
      tau_age_q   <= '0;
      tau_entry_q <= '0;
    end else if (clear_i) begin
      tau_run_q   <= 1'b0;
      tau_age_q   <= '0;
      tau_entry_q <= '0;
    end else if (loop_start_i) begin
      tau_run_q   <= 1'b1;
      tau_age_q   <= '0;
      tau_entry_q <= '0;
    end else if (tau_run_q) begin
      tau_age_q <= tau_age_q + 1'b1;
      if (tau_insert) begin
        tau_run_q   <= !tau_last_read;
        tau_entry_q <= tau_entry_q + 1'b1;
      end
    end
  end

  // Read the seed, zero if missing, and send its bounds after it
  assign read_entry   = insert ? entry_q : TagW'(IsoFirstTau + int'(tau_index));
  assign pick_found   = set_valid_q[read_entry];
  assign pick         = pick_found ? set_q[read_entry] : '0;

  assign insert_o     = insert || tau_insert;
  assign insert_eta_o = pick.eta;
  assign insert_phi_o = pick.phi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (clear_i) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= insert;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      request_q.found <= pick_found;
      request_q.slot  <= pick.slot;
      request_q.tag   <= entry_q;
      if (entry_q >= TagW'(IsoFirstTau)) begin
        request_q.cone_dr2  <= loop_bounds_q.tau_cone;
        request_q.inner_dr2 <= loop_bounds_q.tau_inner;
      end else begin
        request_q.cone_dr2  <= loop_bounds_q.eg_cone;
        request_q.inner_dr2 <= loop_bounds_q.eg_inner;
      end
    end
  end

  assign request_valid_o     = request_valid_q;
  assign request_found_o     = request_q.found;
  assign request_slot_o      = request_q.slot;
  assign request_cone_dr2_o  = request_q.cone_dr2;
  assign request_inner_dr2_o = request_q.inner_dr2;
  assign request_tag_o       = request_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_request_valid_q <= 1'b0;
    end else if (clear_i) begin
      tau_request_valid_q <= 1'b0;
    end else begin
      tau_request_valid_q <= tau_insert;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tau_insert) begin
      tau_request_found_q  <= pick_found;
      tau_request_signal_q <= tau_signal_dr2_i;
      tau_request_photon_q <= tau_photon;
      tau_request_tag_q    <= tau_index;
    end
  end

  assign tau_request_valid_o      = tau_request_valid_q;
  assign tau_request_found_o      = tau_request_found_q;
  assign tau_request_signal_dr2_o = tau_request_signal_q;
  assign tau_request_photon_o     = tau_request_photon_q;
  assign tau_request_tag_o        = tau_request_tag_q;

  // Note each seed at its request and saturate its sum
  always_ff @(posedge clk_i) begin
    if (insert) begin
      result_kind_q[entry_q] <= pick_found ? entry_kind(entry_q) : IsoNone;
      result_slot_q[entry_q] <= pick.slot;
    end
    if (sum_valid_i) begin
      result_ovf_q[sum_tag_i] <= sum_pt_i > SumMax;
      result_sum_q[sum_tag_i] <= (sum_pt_i > SumMax) ? '1 : IsoSumW'(sum_pt_i);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumIso; i++) begin
      iso_o[i] = '{
          reserved: '0,
          kind: result_kind_q[i],
          slot: result_slot_q[i],
          ovf: result_ovf_q[i],
          sum: result_sum_q[i]
      };
    end
  end

  // Note each tau seed at its first request and keep the exact isolation sums of the tau seeds
  assign tau_all_sum    = tau_sum_valid_i && !tau_sum_photon_i;
  assign tau_photon_sum = tau_sum_valid_i && tau_sum_photon_i;

  always_ff @(posedge clk_i) begin
    if (tau_insert && !tau_photon) begin
      tau_found_q[tau_index] <= pick_found;
      tau_seed_q[tau_index]  <= pick;
    end
    if (sum_valid_i && sum_tag_i >= TagW'(IsoFirstTau)) begin
      iso_exact_q[TauTagW'(sum_tag_i-TagW'(IsoFirstTau))] <= sum_pt_i;
    end
  end

  // Store the tau and photon sums, and test the photon pT for decay mode 1
  always_ff @(posedge clk_i) begin
    if (tau_all_sum) begin
      tau_pt_q[tau_sum_tag_i]     <= sum_pt_i;
      tau_prongs_q[tau_sum_tag_i] <= sum_count_i;
      prong_sat_q[tau_sum_tag_i]  <= sum_sat_i;
    end
    if (tau_photon_sum) begin
      photon_pt_q[tau_sum_tag_i]  <= sum_pt_i;
      photon_sat_q[tau_sum_tag_i] <= sum_sat_i;
      pi0_q[tau_sum_tag_i]        <= sum_pt_i >= JetExactPtW'(tau_pi0_pt_i);
    end
  end

  // Multiply TAU_ISO_REL by the pT over two stages, then compare in a third. The
  // synthesized adders ripple, so an 8 x 21 product does not fit one stage. Each
  // part takes two bits of TAU_ISO_REL and needs one add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else if (clear_i) begin
      part_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      part_valid_q    <= tau_all_sum;
      product_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tau_all_sum) begin
      part_tag_q <= tau_sum_tag_i;
      for (int unsigned k = 0; k < Parts; k++) begin
        part_q[k] <= (tau_iso_rel_i[PartBits*k] ? PartW'(sum_pt_i) : '0) +
            (tau_iso_rel_i[PartBits*k+1] ? PartW'({sum_pt_i, 1'b0}) : '0);
      end
    end
  end

  // Add the parts in pairs
  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      product_tag_q <= part_tag_q;
      product_q <= (ProductW'(part_q[0]) + (ProductW'(part_q[1]) << PartBits)) +
          ((ProductW'(part_q[2]) << (2 * PartBits)) + (ProductW'(part_q[3]) << (3 * PartBits)));
    end
  end

  assign iso_scaled = ProductW'({iso_exact_q[product_tag_q], OneShift'(0)});

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      isolated_q[product_tag_q] <= iso_scaled <= product_q;
    end
  end

  // Saturate the taus and zero a missing one
  always_comb begin
    for (int unsigned t = 0; t < NumTaus; t++) begin
      tau_o[t] = '0;
      if (tau_found_q[t]) begin
        tau_o[t].pt = (tau_pt_q[t] > PtMax) ? '1 : JetPtW'(tau_pt_q[t]);
        tau_o[t].pt_ovf = tau_pt_q[t] > PtMax;
        tau_o[t].prongs = (tau_prongs_q[t] > ProngsMax) ? '1 : TauProngsW'(tau_prongs_q[t]);
        tau_o[t].mode = tau_mode(tau_prongs_q[t], pi0_q[t]);
        tau_o[t].isolated = isolated_q[t];
        tau_o[t].sat = prong_sat_q[t] || photon_sat_q[t];
        tau_o[t].photon_pt = (photon_pt_q[t] > PtMax) ? '1 : JetPtW'(photon_pt_q[t]);
        tau_o[t].photon_ovf = photon_pt_q[t] > PtMax;
        tau_o[t].slot = tau_seed_q[t].slot;
        tau_o[t].eta = tau_seed_q[t].eta;
        tau_o[t].phi = tau_seed_q[t].phi;
        tau_o[t].iso = result_sum_q[IsoFirstTau+t];
      end
    end
  end

  // Fields the seeds do not use
  logic unused_fields;
  assign unused_fields = ^{bank_i, cand_i};

  // Checks
  for (genvar i = 0; i < NumIso + TauRequests; i++) begin : g_check
    if (request_age(i) % JetLoopCycles == SeedLatency) begin : g_bad_step
      $error("ym_jet_iso: request %0d meets a jet seed in the distance stage", i);
    end
  end

  // The last read may share its cycle with the next event's first write, which lands at its end
  if (OffJetLoop + TauLastAge - 1 > OffCandIn + SlotCycles) begin : g_bad_hold
    $error("ym_jet_iso: the seed set is read after the next event's seeds are written");
  end

  if (OffJetLoop + LastAge + ConeLatency + SumLatency + 2 > OffJets - 1) begin : g_bad_result
    $error("ym_jet_iso: the sums are not ready for the jets at %0d", OffJets);
  end

  if (OffJetLoop + TauLastAge + ConeLatency + SumLatency + 1 + TauStages > OffJets - 1)
  begin : g_bad_tau_result
    $error("ym_jet_iso: the taus are not final before the jets are loaded at %0d", OffJets - 1);
  end

  if (TauLastAge + ConeLatency + 1 >= SumStart) begin : g_bad_tree
    $error("ym_jet_iso: an isolation or tau mask meets the jet sums in the trees");
  end

  if (Parts != 4 || Parts * PartBits != TauIsoRelW) begin : g_bad_parts
    $error("ym_jet_iso: the tau product adds four parts of %0d bits", PartBits);
  end

  if (request_age(NumIso) <= LastAge || NumIsoTau != NumTaus) begin : g_bad_tau_order
    $error("ym_jet_iso: a tau is compared before the isolation sum of its seed");
  end

  if (LoopCycles >= SlotCycles + FirstAge + ConeLatency + 1) begin : g_bad_tree_prev
    $error("ym_jet_iso: an isolation mask meets the last event's jet sums in the pT tree");
  end

  if (TagW != $clog2(NumJets) || NumIsoG > NumIsoE || NumIsoTau > NumIsoE) begin : g_bad_tags
    $error("ym_jet_iso: the isolation entries do not fit the jet tags and counters");
  end

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, take_i, write_i, loop_start_i, sum_valid_i}
  ));

  a_take_with_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> write_i && beat_i == '0);

  // Count the kept seeds of each kind against their flags, so a wrap shows
  for (genvar k = 0; k < NumKinds; k++) begin : g_quota
    a_quota :
    assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q[k] == SeenW'($countones(
        set_valid_q[FirstEntry[k]+:Quota[k]]
    )) && !(kept[k] && seen_base[k] == SeenW'(Quota[k])));
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_start_i |-> !run_q);

  a_set_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> !run_q && (!tau_run_q || tau_last_read));

  a_one_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(insert && tau_insert));

  a_tau_requests_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_start_i && !clear_i ##1 !clear_i [* TauLastAge] |=> !tau_run_q && !tau_insert);

  a_tau_sum_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_sum_valid_i |-> !tau_run_q && !tau_request_valid_q);

  a_tau_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_all_sum && !clear_i ##1 !clear_i |=> product_valid_q && product_q == $past(
      ProductW'(tau_iso_rel_i) * ProductW'(sum_pt_i), 2
  ));

  a_missing_tau_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_sum_valid_i && !tau_found_q[tau_sum_tag_i] |-> sum_pt_i == '0 && sum_count_i == '0 &&
      !sum_sat_i);

  a_tau_has_prong :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_all_sum && tau_found_q[tau_sum_tag_i] && tau_signal_dr2_i != '0 |-> sum_count_i != '0);

  a_requests_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_start_i && !clear_i ##1 !clear_i [* LastAge] |=> !run_q && !insert);

  a_missing_seed_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_i && result_kind_q[sum_tag_i] == IsoNone |-> sum_pt_i == '0);

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> !run_q && age_q == '0 && entry_q == '0 && seen_q == '0 && set_valid_q == '0 &&
      !request_valid_q && !tau_run_q && tau_age_q == '0 && tau_entry_q == '0 &&
      !tau_request_valid_q && !part_valid_q && !product_valid_q);
`endif

endmodule
