// yurt-met chain environment

package ym_chain_pkg;

  import ym_pkg::*;
  import ym_model_pkg::*;

  localparam int NumMembers = 8;
  localparam longint MagMax = (longint'(1) << MetW) - 1;
  localparam int PvDzReset = 40;

  // Random numbers of one member, the same in every simulator
  class ym_random;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    // Xorshift with a multiplied output
    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint span = longint'(high) - longint'(low) + 1;
      longint value = longint'(next() >> 33);
      return low + int'(value % span);
    endfunction
  endclass

  // What a hop does to the transfer of one event
  typedef enum bit [1:0] {
    HopPass,
    HopDrop,
    HopDelay,
    HopIncomplete
  } ym_hop_action_e;

  // One cascade hop between two members, with the faults planned on it
  class ym_cascade_hop;
    ym_hop_action_e action[int];
    int             delay[int];
    ym_casc_out_t   replay      [$];
    int             collisions;
    int             altered;

    function new();
      collisions = 0;
      altered = 0;
    endfunction

    function void plan(bit [15:0] event_num, ym_hop_action_e kind, int cycles);
      action[event_num] = kind;
      delay[event_num]  = cycles;
    endfunction

    // Transfer seen by the downstream member in the given cycle
    function ym_casc_bits_t pass(longint cycle, ym_casc_bits_t upstream);
      ym_cascade_t transfer = ym_cascade_t'(upstream);
      ym_cascade_t value = transfer;
      int number = int'(transfer.event_num);
      ym_casc_out_t late;
      if (transfer.valid && action.exists(number)) begin
        case (action[number])
          HopDrop: value = '0;
          HopDelay: begin
            value = '0;
            late.cycle = cycle + delay[number];
            late.value = upstream;
            late.slot = 0;
            replay.push_back(late);
          end
          HopIncomplete: value.incomplete = 1'b1;
          default: ;
        endcase
        if (value != transfer) altered++;
      end
      if (replay.size() > 0 && replay[0].cycle == cycle) begin
        if (value.valid) collisions++;
        value = ym_cascade_t'(replay.pop_front().value);
      end
      return ym_casc_bits_t'(value);
    endfunction

    // Delayed transfer due in the given cycle, if any
    function bit replay_due(longint cycle, output ym_casc_bits_t value);
      value = '0;
      if (replay.size() == 0 || replay[0].cycle != cycle) return 0;
      value = replay[0].value;
      return 1;
    endfunction
  endclass

  // APB transfer of one member's master
  class ym_apb_request;
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    bit        done;
    bit [31:0] rdata;
    bit        err;
  endclass

  // Banked settings of one member that the chain check uses
  typedef struct {
    int seed_pt;
    int cone_dr2;
    int ht_jet_pt;
    int ht_jet_eta;
    int pv_dz;
    int tau_signal_dr2;
    int tau_pi0_pt;
    int tau_iso_rel;
    int iso_tau_cone;
    int iso_tau_inner;
  } ym_jet_settings_t;

  // HT sums over jets formed again from a record's own candidate slots
  typedef struct {
    longint pt;
    longint px;
    longint py;
    int     jets;
    int     below_pt;
    int     beyond_eta;
  } ym_ht_t;

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic ym_ht_t record_ht(ym_beat_t beats[$], ym_jet_settings_t settings);
    int pt[2*CandBeats];
    int eta[2*CandBeats];
    int phi[2*CandBeats];
    int px[2*CandBeats];
    int py[2*CandBeats];
    bit free[2*CandBeats];
    ym_ht_t ht = '{default: 0};

    // Unpack the slots, slot 2k in the lower half of candidate beat k
    for (int slot = 0; slot < 2 * CandBeats; slot++) begin
      bit [CandW-1:0] cand = beats[1+slot/2][CandW*(slot%2)+:CandW];
      pt[slot]   = int'(cand[15:2]);
      eta[slot]  = int'($signed(cand[27:16]));
      phi[slot]  = int'(cand[39:28]);
      px[slot]   = int'($signed(cand[74:59]));
      py[slot]   = int'($signed(cand[90:75]));
      free[slot] = 1;
    end

    for (int jet = 0; jet < NumJets; jet++) begin
      int seed = -1;
      longint jet_pt = 0;
      longint jet_px = 0;
      longint jet_py = 0;

      // Take the hardest free slot over the seed threshold, ties to the lower slot
      for (int slot = 0; slot < 2 * CandBeats; slot++) begin
        if (free[slot] && pt[slot] >= settings.seed_pt && (seed < 0 || pt[slot] > pt[seed]))
          seed = slot;
      end
      if (seed < 0) break;

      // Claim the seed and every free slot with pT inside the cone
      for (int slot = 0; slot < 2 * CandBeats; slot++) begin
        int deta, dphi;
        if (!free[slot]) continue;
        if (slot != seed) begin
          deta = magnitude(eta[slot] - eta[seed]);
          dphi = magnitude((phi[slot] - phi[seed] + 2048 + 4096) % 4096 - 2048);
          if (deta > JetDeltaClamp) deta = JetDeltaClamp;
          if (dphi > JetDeltaClamp) dphi = JetDeltaClamp;
          if (pt[slot] == 0 || deta * deta + dphi * dphi >= settings.cone_dr2) continue;
        end
        free[slot] = 0;
        jet_pt += pt[slot];
        jet_px += px[slot];
        jet_py += py[slot];
      end

      // Keep the jet for HT when it passes both settings
      if (jet_pt < settings.ht_jet_pt) begin
        ht.below_pt++;
      end else if (magnitude(eta[seed]) > settings.ht_jet_eta) begin
        ht.beyond_eta++;
      end else begin
        ht.jets++;
        ht.pt += jet_pt;
        ht.px += jet_px;
        ht.py += jet_py;
      end
    end
    return ht;
  endfunction

  function automatic ym_cand_t slot_cand(ym_beat_t beats[$], int slot);
    return ym_cand_t'(beats[1+slot/2][CandW*(slot%2)+:CandW]);
  endfunction

  // Clamped distance of the Jets section
  function automatic int clamped_dr2(ym_cand_t cand, ym_cand_t seed);
    int deta = magnitude(int'(cand.eta) - int'(seed.eta));
    int dphi = magnitude((int'(cand.phi) - int'(seed.phi) + 2048 + 4096) % 4096 - 2048);
    if (deta > JetDeltaClamp) deta = JetDeltaClamp;
    if (dphi > JetDeltaClamp) dphi = JetDeltaClamp;
    return deta * deta + dphi * dphi;
  endfunction

  // Taus formed again from a record's own candidates and tau isolation entries
  typedef struct {
    ym_tau_t tau[NumTaus];
    bit      entry_ok[NumTaus];
    int      exact_iso[NumTaus];
    int      exact_pt[NumTaus];
    int      exact_prongs[NumTaus];
    int      exact_photon_pt[NumTaus];
  } ym_taus_t;

  function automatic ym_taus_t record_taus(ym_beat_t beats[$], ym_jet_settings_t settings);
    ym_cand_t cand [2*CandBeats];
    ym_taus_t taus;

    for (int slot = 0; slot < 2 * CandBeats; slot++) cand[slot] = slot_cand(beats, slot);

    for (int index = 0; index < NumTaus; index++) begin
      ym_iso_t  entry = ym_iso_t'(beats[BeatIso][32*(IsoFirstTau+index)+:32]);
      ym_cand_t seed;
      ym_tau_t  tau = '0;
      longint   pt = 0;
      longint   photon_pt = 0;
      longint   iso = 0;
      int       prongs = 0;
      bit       sat = 0;

      taus.entry_ok[index] = 1;
      taus.exact_iso[index] = 0;
      taus.exact_pt[index] = 0;
      taus.exact_prongs[index] = 0;
      taus.exact_photon_pt[index] = 0;
      if (entry.kind == IsoNone) begin
        taus.tau[index] = '0;
        continue;
      end
      seed = cand[entry.slot];

      // Add up the isolation ring, then the prongs and photons inside the signal cone
      for (int slot = 0; slot < 2 * CandBeats; slot++) begin
        int dr2 = clamped_dr2(cand[slot], seed);
        bit prong = cand[slot].ctype == CandCharged && cand[slot].vertex;
        bit photon = cand[slot].ctype == CandNeutral && cand[slot].em;
        if (cand[slot].pt == 0) continue;
        if (slot != entry.slot && dr2 >= settings.iso_tau_inner && dr2 < settings.iso_tau_cone)
          iso += cand[slot].pt;
        if (!(prong || photon) || dr2 >= settings.tau_signal_dr2) continue;
        pt += cand[slot].pt;
        sat |= cand[slot].sat;
        if (prong) prongs++;
        if (photon) photon_pt += cand[slot].pt;
      end

      tau.pt = pt > 65535 ? 16'hFFFF : 16'(pt);
      tau.pt_ovf = pt > 65535;
      tau.prongs = prongs > 7 ? 3'd7 : 3'(prongs);
      if (prongs == 1) tau.mode = photon_pt >= settings.tau_pi0_pt ? TauOneProngPi0 : TauOneProng;
      else if (prongs == 3) tau.mode = TauThreeProngs;
      else tau.mode = TauOtherProngs;
      tau.sat = sat;
      tau.photon_pt = photon_pt > 65535 ? 16'hFFFF : 16'(photon_pt);
      tau.photon_ovf = photon_pt > 65535;
      tau.slot = entry.slot;
      tau.eta = seed.eta;
      tau.phi = seed.phi;
      tau.iso = entry.sum;

      tau.isolated = 128 * iso <= longint'(settings.tau_iso_rel) * pt;
      taus.exact_iso[index] = int'(iso);
      taus.entry_ok[index] = entry.ovf == (iso > 65535) && entry.sum == (iso > 65535 ? 16'hFFFF : 16'(iso));

      taus.tau[index] = tau;
      taus.exact_pt[index] = int'(pt);
      taus.exact_prongs[index] = prongs;
      taus.exact_photon_pt[index] = int'(photon_pt);
    end
    return taus;
  endfunction

  // Track sums over the vertex candidates of a record's own slots
  typedef struct {
    longint pt;
    longint px;
    longint py;
    int     vertex;
    int     muons_inside;
    int     muons_outside;
    int     wrong_bits;
    string  first_wrong;
  } ym_trk_t;

  function automatic ym_trk_t record_tracks(ym_beat_t beats[$], int pv_dz);
    int vtx_z0 = int'($signed(beats[BeatHeader][73:64]));
    ym_trk_t trk;
    trk.pt = 0;
    trk.px = 0;
    trk.py = 0;
    trk.vertex = 0;
    trk.muons_inside = 0;
    trk.muons_outside = 0;
    trk.wrong_bits = 0;
    trk.first_wrong = "";

    for (int slot = 0; slot < 2 * CandBeats; slot++) begin
      bit [CandW-1:0] cand = beats[1+slot/2][CandW*(slot%2)+:CandW];
      int z0 = int'($signed(cand[49:40]));
      bit window = magnitude(z0 - vtx_z0) <= pv_dz;
      bit claimed_muon = cand[1:0] == 2'd3 && cand[101];
      bit vertex = (cand[1:0] == 2'd1 && cand[58:51] == 8'(WeightOne)) || (claimed_muon && window);

      // Count the claimed muons on each side of the window
      if (claimed_muon && window) trk.muons_inside++;
      if (claimed_muon && !window) trk.muons_outside++;

      // Note the first slot whose vertex bit breaks the rule
      if (cand[116] != vertex) begin
        if (trk.wrong_bits == 0)
          trk.first_wrong = $sformatf(
              "slot %0d (ctype %0d, claimed %b, z0 %0d, weight %0d) has vertex %b with vtx_z0 %0d",
              slot,
              cand[1:0],
              cand[101],
              z0,
              cand[58:51],
              cand[116],
              vtx_z0
          );
        trk.wrong_bits++;
      end
      if (!vertex) continue;

      trk.vertex++;
      trk.pt += longint'(cand[15:2]);
      trk.px += sext(longint'(cand[74:59]), 16);
      trk.py += sext(longint'(cand[90:75]), 16);
    end
    return trk;
  endfunction

  // Sums and flags of one member's record of one event
  typedef struct {
    bit            present;
    longint        cand_px;
    longint        cand_py;
    longint        cand_pt;
    longint        local_px;
    longint        local_py;
    longint        local_pt;
    longint        merged_px;
    longint        merged_py;
    longint        merged_pt;
    longint        jets_ht_px;
    longint        jets_ht_py;
    longint        jets_ht_pt;
    int            ht_jets;
    longint        local_ht;
    longint        merged_ht_px;
    longint        merged_ht_py;
    longint        merged_ht_pt;
    longint        mht_mag;
    int            mht_angle;
    bit            mht_ovf;
    bit            ht_saturated;
    longint        trk_px;
    longint        trk_py;
    longint        trk_pt;
    longint        local_trk;
    longint        merged_trk_px;
    longint        merged_trk_py;
    longint        merged_trk_pt;
    longint        trkmet_mag;
    int            trkmet_angle;
    bit            trkmet_ovf;
    bit            trk_saturated;
    bit            saturated;
    bit            merged_partial;
    bit            incomplete;
    bit            head;
    bit            vtx_missing;
    bit            status_vtx_missing;
    bit            chain_vtx_missing;
    bit            sent;
    ym_casc_bits_t transfer;
  } ym_member_sums_t;

  class ym_chain_event;
    bit              [15:0] event_num;
    ym_member_sums_t        member    [NumMembers];
    bit                     restart   [NumMembers];
    bit                     vtx_known [NumMembers];
    bit                     vtx_plan  [NumMembers];
    int                     flag_at;

    function new(bit [15:0] number);
      event_num = number;
      flag_at   = NumMembers;
      foreach (member[index]) begin
        member[index].present = 0;
        member[index].sent = 0;
        restart[index] = 0;
        vtx_known[index] = 0;
        vtx_plan[index] = 0;
      end
    endfunction
  endclass

  // Sums across the chain, from the records and cascade transfers of every member
  class ym_chain_check;
    ym_chain_event           events[bit                       [15:0]];
    bit               [15:0] order              [         $];
    int                      errors;
    int                      checked;
    int                      complete;
    int                      full_chain;
    int                      incomplete_seen;
    int                      records;
    longint                  largest;
    ym_jet_settings_t        settings           [NumMembers];
    int                      ht_jets;
    int                      ht_below_pt;
    int                      ht_beyond_eta;
    int                      mht_seen;
    int                      mht_overflows;
    longint                  largest_ht;
    real                     worst_mht_angle;
    int                      vertex_candidates;
    int                      muons_inside;
    int                      muons_outside;
    int                      trkmet_seen;
    int                      trkmet_overflows;
    longint                  largest_trk;
    real                     worst_trkmet_angle;
    int                      vtx_own;
    int                      vtx_inherited;
    int                      vtx_cut_off;
    int                      vtx_own_restart;
    int                      iso_entries        [NumMembers];
    int                      iso_ovf            [NumMembers];
    int                      iso_kinds          [         4];
    int                      taus               [NumMembers];
    int                      tau_modes          [         4];
    int                      tau_isolated;
    int                      tau_iso_ovf;
    int                      tau_pt_ovf;
    int                      tau_photons;
    int                      tau_photon_ovf;
    int                      tau_prongs_capped;
    int                      tau_sat;
    int                      tau_shared;

    function new();
      errors = 0;
      checked = 0;
      complete = 0;
      full_chain = 0;
      incomplete_seen = 0;
      records = 0;
      largest = 0;
      ht_jets = 0;
      ht_below_pt = 0;
      ht_beyond_eta = 0;
      mht_seen = 0;
      mht_overflows = 0;
      largest_ht = 0;
      worst_mht_angle = 0.0;
      vertex_candidates = 0;
      muons_inside = 0;
      muons_outside = 0;
      trkmet_seen = 0;
      trkmet_overflows = 0;
      largest_trk = 0;
      worst_trkmet_angle = 0.0;
      vtx_own = 0;
      vtx_inherited = 0;
      vtx_cut_off = 0;
      vtx_own_restart = 0;
      foreach (iso_kinds[kind]) iso_kinds[kind] = 0;
      foreach (tau_modes[mode]) tau_modes[mode] = 0;
      tau_isolated = 0;
      tau_iso_ovf = 0;
      tau_pt_ovf = 0;
      tau_photons = 0;
      tau_photon_ovf = 0;
      tau_prongs_capped = 0;
      tau_sat = 0;
      tau_shared = 0;
      foreach (iso_entries[member]) begin
        iso_entries[member] = 0;
        iso_ovf[member] = 0;
        taus[member] = 0;
      end
      foreach (settings[member]) begin
        settings[member].seed_pt = JetSeedPtDefault;
        settings[member].cone_dr2 = JetConeDefault;
        settings[member].ht_jet_pt = HtJetPtDefault;
        settings[member].ht_jet_eta = HtJetEtaDefault;
        settings[member].pv_dz = PvDzReset;
        settings[member].tau_signal_dr2 = TauSignalDefault;
        settings[member].tau_pi0_pt = TauPi0PtDefault;
        settings[member].tau_iso_rel = TauIsoRelDefault;
        settings[member].iso_tau_cone = IsoTauConeDefault;
        settings[member].iso_tau_inner = IsoTauInnerDefault;
      end
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 30) $display("ERROR chain: %s", message);
    endfunction

    function ym_chain_event entry(bit [15:0] event_num);
      if (!events.exists(event_num)) begin
        events[event_num] = new(event_num);
        order.push_back(event_num);
      end
      return events[event_num];
    endfunction

    // The chain restarts at every member whose partial is lost or late
    function void expect_break(bit [15:0] event_num, int member);
      ym_chain_event state = entry(event_num);
      state.restart[member] = 1;
    endfunction

    // A member is sent an incomplete flag with otherwise whole sums
    function void expect_flag(bit [15:0] event_num, int member);
      ym_chain_event state = entry(event_num);
      if (member < state.flag_at) state.flag_at = member;
    endfunction

    // Vertex flag that a member's header must show, from the frames sent on its vertex link
    function void expect_vtx(bit [15:0] event_num, int member, bit missing);
      ym_chain_event state = entry(event_num);
      state.vtx_known[member] = 1;
      state.vtx_plan[member]  = missing;
    endfunction

    // Whole record of a locked event
    function void add_record(int member, ym_beat_t beats[$]);
      ym_chain_event state;
      ym_member_sums_t sums;
      ym_beat_t sums_beat;
      ym_beat_t event_sums;
      ym_ht_t ht;
      ym_trk_t trk;
      if (beats.size() != RecordBeats || !beats[BeatHeader][32] || beats[BeatHeader][33]) return;
      records++;
      state = entry(beats[BeatHeader][15:0]);
      if (state.member[member].present)
        error($sformatf("member %0d sent event %0d twice", member, state.event_num));
      sums = state.member[member];
      sums.present = 1;
      sums.cand_px = 0;
      sums.cand_py = 0;
      sums.cand_pt = 0;
      for (int beat = 1; beat <= CandBeats; beat++) begin
        for (int half = 0; half < 2; half++) begin
          bit [127:0] cand = beats[beat][128*half+:128];
          sums.cand_px += sext(longint'(cand[74:59]), 16);
          sums.cand_py += sext(longint'(cand[90:75]), 16);
          sums.cand_pt += longint'(cand[15:2]);
        end
      end
      sums_beat = beats[BeatSums];
      sums.local_px = sext(longint'(sums_beat[73:49]), 25);
      sums.local_py = sext(longint'(sums_beat[48:24]), 25);
      sums.local_pt = longint'(sums_beat[23:0]);
      sums.merged_px = sext(longint'(sums_beat[147:123]), 25);
      sums.merged_py = sext(longint'(sums_beat[122:98]), 25);
      sums.merged_pt = longint'(sums_beat[97:74]);
      sums.saturated = sums_beat[177];
      sums.merged_partial = sums_beat[178];
      sums.incomplete = sums_beat[179];
      sums.head = sums_beat[180];
      sums.chain_vtx_missing = sums_beat[182];
      sums.vtx_missing = beats[BeatHeader][36];
      sums.status_vtx_missing = beats[BeatStatus][192];

      // Tally the isolation entries as sent
      for (int index = 0; index < NumIso; index++) begin
        ym_iso_t iso = ym_iso_t'(beats[BeatIso][32*index+:32]);
        if (iso.kind == IsoNone) continue;
        iso_entries[member]++;
        iso_kinds[iso.kind]++;
        if (iso.ovf) iso_ovf[member]++;
      end

      check_taus(member, state.event_num, beats);

      // HT of the jets formed again, and the event-sums beat
      ht = record_ht(beats, settings[member]);
      sums.jets_ht_pt = ht.pt;
      sums.jets_ht_px = ht.px;
      sums.jets_ht_py = ht.py;
      sums.ht_jets = ht.jets;
      ht_jets += ht.jets;
      ht_below_pt += ht.below_pt;
      ht_beyond_eta += ht.beyond_eta;
      event_sums = beats[BeatEventSums];
      sums.merged_ht_pt = longint'(event_sums[23:0]);
      sums.merged_ht_py = sext(longint'(event_sums[48:24]), 25);
      sums.merged_ht_px = sext(longint'(event_sums[73:49]), 25);
      sums.mht_mag = longint'(event_sums[89:74]);
      sums.mht_angle = int'(event_sums[101:90]);
      sums.mht_ovf = event_sums[102];
      sums.ht_saturated = event_sums[103];
      sums.local_ht = longint'(event_sums[127:104]);

      // Track sums of the vertex candidates, and the track fields of the event-sums beat
      trk = record_tracks(beats, settings[member].pv_dz);
      if (trk.wrong_bits > 0)
        error($sformatf(
              "member %0d event %0d: %0d vertex bits wrong with PV_DZ %0d, first %s",
              member,
              state.event_num,
              trk.wrong_bits,
              settings[member].pv_dz,
              trk.first_wrong
              ));
      vertex_candidates += trk.vertex;
      muons_inside += trk.muons_inside;
      muons_outside += trk.muons_outside;
      sums.trk_pt = trk.pt;
      sums.trk_px = trk.px;
      sums.trk_py = trk.py;
      sums.merged_trk_pt = longint'(event_sums[151:128]);
      sums.merged_trk_py = sext(longint'(event_sums[176:152]), 25);
      sums.merged_trk_px = sext(longint'(event_sums[201:177]), 25);
      sums.trkmet_mag = longint'(event_sums[217:202]);
      sums.trkmet_angle = int'(event_sums[229:218]);
      sums.trkmet_ovf = event_sums[230];
      sums.trk_saturated = event_sums[231];
      sums.local_trk = longint'(event_sums[255:232]);
      state.member[member] = sums;
    endfunction

    // Tau beat against the taus formed again from the record's candidates
    function void check_taus(int member, bit [15:0] event_num, ym_beat_t beats[$]);
      ym_taus_t expected = record_taus(beats, settings[member]);
      ym_tau_t  found = '0;
      for (int index = 0; index < NumTaus; index++) begin
        ym_tau_t seen = ym_tau_t'(beats[BeatTau][TauW*index+:TauW]);
        ym_tau_t want = expected.tau[index];

        if (!expected.entry_ok[index])
          error($sformatf(
                "member %0d event %0d: isolation entry %0d is %h, its candidates give an exact sum of %0d",
                member,
                event_num,
                IsoFirstTau + index,
                beats[BeatIso][32*(IsoFirstTau+index)+:32],
                expected.exact_iso[index]
                ));
        if (seen != want)
          error($sformatf(
                "member %0d event %0d: tau %0d is %h, its candidates give %h (exact pT %0d, %0d prongs, photon pT %0d, signal dR2 %0d, pi0 pT %0d, iso rel %0d)",
                member,
                event_num,
                index,
                seen,
                want,
                expected.exact_pt[index],
                expected.exact_prongs[index],
                expected.exact_photon_pt[index],
                settings[member].tau_signal_dr2,
                settings[member].tau_pi0_pt,
                settings[member].tau_iso_rel
                ));
        if (seen.prongs == 0) continue;

        // Tally what the taus reached
        taus[member]++;
        tau_modes[seen.mode]++;
        if (seen.isolated) tau_isolated++;
        if (expected.exact_iso[index] > 65535) tau_iso_ovf++;
        if (seen.pt_ovf) tau_pt_ovf++;
        if (seen.photon_pt != 0) tau_photons++;
        if (seen.photon_ovf) tau_photon_ovf++;
        if (expected.exact_prongs[index] > 7) tau_prongs_capped++;
        if (seen.sat) tau_sat++;

        // Count the pairs whose seeds sit in each other's signal cone
        if (index > 0 && found.prongs != 0 && clamped_dr2(
                slot_cand(beats, seen.slot), slot_cand(beats, found.slot)
            ) < settings[member].tau_signal_dr2)
          tau_shared++;
        found = seen;
      end
    endfunction

    // Transfer on a member's cascade output
    function void add_transfer(int member, ym_casc_bits_t value);
      ym_cascade_t   transfer = ym_cascade_t'(value);
      ym_chain_event state = entry(transfer.event_num);
      if (state.member[member].sent)
        error($sformatf("member %0d forwarded event %0d twice", member, state.event_num));
      state.member[member].sent = 1;
      state.member[member].transfer = value;
    endfunction

    // Compare every member of every event with the exact sums of the members before it
    function void check_all();
      foreach (order[index]) check_event(events[order[index]]);
    endfunction

    function longint abs_sum(longint value);
      return value < 0 ? -value : value;
    endfunction

    // Magnitude of a merged vector by its shift-and-add rule, and its angle against atan2. The
    // angle error is returned, or -1 for a zero vector.
    function real check_polar(string name, string kind, longint px, longint py, longint seen_mag,
                              int seen_angle, bit seen_ovf);
      longint a = abs_sum(px);
      longint b = abs_sum(py);
      longint larger = a > b ? a : b;
      longint smaller = a > b ? b : a;
      longint scaled = 127 * larger + 24 * smaller;
      longint mag;
      bit overflow;
      real expected_angle, angle_error;

      if (106 * larger + 74 * smaller > scaled) scaled = 106 * larger + 74 * smaller;
      mag = (scaled + 64) >>> 7;
      overflow = mag > MagMax;
      if (overflow) mag = MagMax;
      if (seen_mag != mag || seen_ovf != overflow)
        error($sformatf(
              "%s: %s magnitude %0d overflow %b, expected %0d overflow %b for (%0d, %0d)",
              name,
              kind,
              seen_mag,
              seen_ovf,
              mag,
              overflow,
              px,
              py
              ));

      if (larger == 0) begin
        if (seen_angle != 0)
          error($sformatf("%s: %s angle %0d for a zero vector", name, kind, seen_angle));
        return -1.0;
      end
      expected_angle = $atan2(-real'(py), -real'(px)) / (2.0 * 3.14159265358979323846) * 4096.0;
      angle_error = real'(seen_angle) - expected_angle;
      while (angle_error > 2048.0) angle_error -= 4096.0;
      while (angle_error < -2048.0) angle_error += 4096.0;
      if (angle_error < 0.0) angle_error = -angle_error;
      if (angle_error > 2.0)
        error($sformatf(
              "%s: %s angle %0d for (%0d, %0d), %.2f LSB from atan2",
              name,
              kind,
              seen_angle,
              px,
              py,
              angle_error
              ));
      return angle_error;
    endfunction

    function void check_mht(string name, ym_member_sums_t sums);
      real angle_error = check_polar(
          name,
          "MHT",
          sums.merged_ht_px,
          sums.merged_ht_py,
          sums.mht_mag,
          sums.mht_angle,
          sums.mht_ovf
      );
      if (sums.mht_ovf) mht_overflows++;
      if (angle_error < 0.0) return;
      mht_seen++;
      if (angle_error > worst_mht_angle) worst_mht_angle = angle_error;
    endfunction

    function void check_trkmet(string name, ym_member_sums_t sums);
      real angle_error = check_polar(
          name,
          "track MET",
          sums.merged_trk_px,
          sums.merged_trk_py,
          sums.trkmet_mag,
          sums.trkmet_angle,
          sums.trkmet_ovf
      );
      if (sums.trkmet_ovf) trkmet_overflows++;
      if (angle_error < 0.0) return;
      trkmet_seen++;
      if (angle_error > worst_trkmet_angle) worst_trkmet_angle = angle_error;
    endfunction

    function void check_event(ym_chain_event state);
      int start = 0;
      bit flagged = 0;
      bit whole = 1;
      longint px, py, pt;
      longint ht_px, ht_py, ht_pt;
      longint trk_px, trk_py, trk_pt;
      bit vtx, vtx_upstream;
      for (int member = 0; member < NumMembers; member++) begin
        ym_member_sums_t sums = state.member[member];
        string name = $sformatf("event %0d member %0d", state.event_num, member);
        ym_cascade_t transfer;
        if (state.restart[member] && member > 0) start = member;
        if (member >= state.flag_at) flagged = 1;
        if (!sums.present) begin
          whole = 0;
          start = member + 1;
          if (sums.sent) error({name, ": forwarded a partial without a record"});
          continue;
        end
        checked++;

        // Local sums are the sums of the record's own candidates
        if (sums.local_px != sums.cand_px || sums.local_py != sums.cand_py ||
            sums.local_pt != sums.cand_pt)
          error($sformatf(
                "%s: local sums (%0d, %0d, %0d), candidates add up to (%0d, %0d, %0d)",
                name,
                sums.local_px,
                sums.local_py,
                sums.local_pt,
                sums.cand_px,
                sums.cand_py,
                sums.cand_pt
                ));

        // Local HT is that of the jets formed again
        if (sums.local_ht != sums.jets_ht_pt)
          error($sformatf(
                "%s: local HT %0d, its %0d HT jets add up to %0d",
                name,
                sums.local_ht,
                sums.ht_jets,
                sums.jets_ht_pt
                ));

        // Local track pT sum is that of the vertex candidates
        if (sums.local_trk != sums.trk_pt)
          error($sformatf(
                "%s: local track sum %0d, its vertex candidates add up to %0d",
                name,
                sums.local_trk,
                sums.trk_pt
                ));

        // Exact sums of the members since the chain last restarted
        px = 0;
        py = 0;
        pt = 0;
        ht_px = 0;
        ht_py = 0;
        ht_pt = 0;
        trk_px = 0;
        trk_py = 0;
        trk_pt = 0;
        vtx = 0;
        vtx_upstream = 0;
        for (int other = 0; other < start; other++) begin
          if (state.member[other].present && state.member[other].vtx_missing) vtx_upstream = 1;
        end
        for (int other = start; other <= member; other++) begin
          vtx |= state.member[other].vtx_missing;
          px += state.member[other].cand_px;
          py += state.member[other].cand_py;
          pt += state.member[other].cand_pt;
          ht_px += state.member[other].jets_ht_px;
          ht_py += state.member[other].jets_ht_py;
          ht_pt += state.member[other].jets_ht_pt;
          trk_px += state.member[other].trk_px;
          trk_py += state.member[other].trk_py;
          trk_pt += state.member[other].trk_pt;
        end
        if (sums.merged_px != px || sums.merged_py != py || sums.merged_pt != pt)
          error($sformatf(
                "%s: merged sums (%0d, %0d, %0d), members %0d to %0d add up to (%0d, %0d, %0d)",
                name,
                sums.merged_px,
                sums.merged_py,
                sums.merged_pt,
                start,
                member,
                px,
                py,
                pt
                ));
        if (sums.merged_ht_px != ht_px || sums.merged_ht_py != ht_py || sums.merged_ht_pt != ht_pt)
          error($sformatf(
                "%s: merged HT sums (%0d, %0d, %0d), members %0d to %0d add up to (%0d, %0d, %0d)",
                name,
                sums.merged_ht_px,
                sums.merged_ht_py,
                sums.merged_ht_pt,
                start,
                member,
                ht_px,
                ht_py,
                ht_pt
                ));
        if (sums.merged_trk_px != trk_px || sums.merged_trk_py != trk_py ||
            sums.merged_trk_pt != trk_pt)
          error($sformatf(
                "%s: merged track sums (%0d, %0d, %0d), members %0d to %0d add up to (%0d, %0d, %0d)",
                name,
                sums.merged_trk_px,
                sums.merged_trk_py,
                sums.merged_trk_pt,
                start,
                member,
                trk_px,
                trk_py,
                trk_pt
                ));
        check_mht(name, sums);
        check_trkmet(name, sums);
        if (sums.saturated)
          error({name, ": saturated, although eight members of full-scale candidates fit"});
        if (sums.ht_saturated)
          error({name, ": ht_saturated, although eight members of full-scale jets fit"});
        if (sums.trk_saturated)
          error({name, ": trk_saturated, although eight members of full-scale candidates fit"});
        if (sums.merged_ht_pt > largest_ht) largest_ht = sums.merged_ht_pt;
        if (abs_sum(sums.merged_trk_px) > largest_trk) largest_trk = abs_sum(sums.merged_trk_px);
        if (abs_sum(sums.merged_trk_py) > largest_trk) largest_trk = abs_sum(sums.merged_trk_py);
        if (sums.merged_trk_pt > largest_trk) largest_trk = sums.merged_trk_pt;
        if (sums.head != (member == 0)) error($sformatf("%s: head flag %b", name, sums.head));
        if (sums.merged_partial != (member > start))
          error($sformatf(
                "%s: merged_partial %b, expected %b", name, sums.merged_partial, member > start));
        if (sums.incomplete != (start > 0 || flagged))
          error($sformatf(
                "%s: incomplete %b, expected %b", name, sums.incomplete, start > 0 || flagged));
        if (sums.incomplete) incomplete_seen++;

        // Check the own vertex flag and the OR of those merged
        if (sums.status_vtx_missing != sums.vtx_missing)
          error($sformatf(
                "%s: vtx_missing %b in the header, %b in the status beat",
                name,
                sums.vtx_missing,
                sums.status_vtx_missing
                ));
        if (state.vtx_known[member] && sums.vtx_missing != state.vtx_plan[member])
          error($sformatf(
                "%s: vtx_missing %b, the vertex link sent %0s",
                name,
                sums.vtx_missing,
                state.vtx_plan[member] ? "no vertex" : "a vertex"
                ));
        if (sums.chain_vtx_missing != vtx)
          error($sformatf(
                "%s: chain_vtx_missing %b, expected %b from the headers of members %0d to %0d",
                name,
                sums.chain_vtx_missing,
                vtx,
                start,
                member
                ));
        if (sums.vtx_missing) vtx_own++;
        if (vtx && !sums.vtx_missing) vtx_inherited++;
        if (member > 0 && start == member && sums.incomplete) begin
          if (vtx_upstream) vtx_cut_off++;
          if (sums.vtx_missing) vtx_own_restart++;
        end
        if (abs_sum(sums.merged_px) > largest) largest = abs_sum(sums.merged_px);
        if (abs_sum(sums.merged_py) > largest) largest = abs_sum(sums.merged_py);
        if (sums.merged_pt > largest) largest = sums.merged_pt;

        // The forwarded partial carries the record's merged sums and flags
        transfer = ym_cascade_t'(sums.transfer);
        if (!sums.sent) begin
          error({name, ": no cascade transfer"});
        end else if (transfer.sums.px != SumXyW'(sums.merged_px) ||
                     transfer.sums.py != SumXyW'(sums.merged_py) ||
                     transfer.sums.sum != SumPtW'(sums.merged_pt) ||
                     transfer.ht.px != HtSumXyW'(sums.merged_ht_px) ||
                     transfer.ht.py != HtSumXyW'(sums.merged_ht_py) ||
                     transfer.ht.sum != HtSumPtW'(sums.merged_ht_pt) ||
                     transfer.trk.px != SumXyW'(sums.merged_trk_px) ||
                     transfer.trk.py != SumXyW'(sums.merged_trk_py) ||
                     transfer.trk.sum != SumPtW'(sums.merged_trk_pt) ||
                     transfer.incomplete != sums.incomplete ||
                     transfer.saturated != sums.saturated ||
                     transfer.trk_saturated != sums.trk_saturated ||
                     transfer.vtx_missing != sums.chain_vtx_missing) begin
          error($sformatf("%s: cascade transfer %h differs from the record", name, sums.transfer));
        end
      end
      complete++;
      if (whole && start == 0 && !flagged) full_chain++;
    endfunction
  endclass

endpackage
