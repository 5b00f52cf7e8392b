// yurt-met isolation model

package ym_model_iso_pkg;

  import ym_pkg::*;

  // Isolation settings of one bank
  typedef struct {
    int e_pt;
    int g_pt;
    int tau_pt;
    int eg_cone;
    int eg_inner;
    int tau_cone;
    int tau_inner;
  } ym_iso_settings_t;

  localparam ym_iso_settings_t IsoSettingsReset = '{
      e_pt: IsoEPtDefault,
      g_pt: IsoGPtDefault,
      tau_pt: IsoTauPtDefault,
      eg_cone: IsoEgConeDefault,
      eg_inner: IsoEgInnerDefault,
      tau_cone: IsoTauConeDefault,
      tau_inner: IsoTauInnerDefault
  };

  // Hadronic tau settings of one bank
  typedef struct {
    int signal_dr2;
    int pi0_pt;
    int iso_rel;
  } ym_tau_settings_t;

  localparam ym_tau_settings_t TauSettingsReset = '{
      signal_dr2: TauSignalDefault,
      pi0_pt: TauPi0PtDefault,
      iso_rel: TauIsoRelDefault
  };

  // Cases one event reached
  typedef struct {
    bit kind[4];
    bit quota_full[4];
    bit ovf;
    bit threshold;
    bit inner_edge;
    bit cone_edge;
    bit seam;
    bit inner_past_cone;
    int entries;
  } ym_iso_cases_t;

  // Seed to candidate distance of the jets, each difference clamped to 511
  function automatic int iso_dr2(int eta_seed, int phi_seed, int eta, int phi, output bit wrapped);
    int deta = eta - eta_seed;
    int dphi = phi - phi_seed;
    wrapped = dphi > 2047 || dphi < -2048;
    if (dphi > 2047) dphi -= 4096;
    if (dphi < -2048) dphi += 4096;
    if (deta < 0) deta = -deta;
    if (dphi < 0) dphi = -dphi;
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Seed kind of one candidate
  function automatic ym_iso_kind_e iso_kind(bit [CandW-1:0] cand, ym_iso_settings_t settings,
                                            output bit at_threshold);
    int pt = int'(cand[15:2]);
    bit charged = cand[1:0] == CandCharged && cand[116];
    bit em = cand[117];
    at_threshold = 0;
    if (charged && em && pt >= settings.e_pt) begin
      at_threshold = pt == settings.e_pt;
      return IsoElectron;
    end
    if (cand[1:0] == CandNeutral && em && pt >= settings.g_pt) begin
      at_threshold = pt == settings.g_pt;
      return IsoPhoton;
    end
    if (charged && !em && pt >= settings.tau_pt) begin
      at_threshold = pt == settings.tau_pt;
      return IsoTau;
    end
    return IsoNone;
  endfunction

  // Isolation beat of a record's candidate beats
  function automatic bit [RecordW-1:0] iso_beat(input bit [RecordW-1:0] beats[$],
                                                input ym_iso_settings_t settings,
                                                output ym_iso_cases_t cases);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots];
    int first[4] = '{0, 0, IsoFirstG, IsoFirstTau};
    int quota[4] = '{0, NumIsoE, NumIsoG, NumIsoTau};
    int taken[4] = '{0, 0, 0, 0};
    bit [RecordW-1:0] beat = '0;
    cases.ovf = 0;
    cases.threshold = 0;
    cases.inner_edge = 0;
    cases.cone_edge = 0;
    cases.seam = 0;
    cases.inner_past_cone = 0;
    cases.entries = 0;
    foreach (cases.kind[index]) begin
      cases.kind[index] = 0;
      cases.quota_full[index] = 0;
    end

    // Slot fields
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [CandW-1:0] cand = beats[1+slot/2][CandW*(slot%2)+:CandW];
      pt[slot]  = int'(cand[15:2]);
      eta[slot] = int'($signed(cand[27:16]));
      phi[slot] = int'(cand[39:28]);
    end

    // Seeds in slot order, up to the quota of each kind
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [CandW-1:0] cand = beats[1+slot/2][CandW*(slot%2)+:CandW];
      bit at_threshold;
      ym_iso_kind_e kind = iso_kind(cand, settings, at_threshold);
      int inner, cone, entry;
      longint  total = 0;
      ym_iso_t value = '0;
      if (kind == IsoNone) continue;
      if (taken[kind] == quota[kind]) begin
        cases.quota_full[kind] = 1;
        continue;
      end
      entry = first[kind] + taken[kind];
      taken[kind]++;
      cases.kind[kind] = 1;
      cases.threshold |= at_threshold;
      inner = kind == IsoTau ? settings.tau_inner : settings.eg_inner;
      cone  = kind == IsoTau ? settings.tau_cone : settings.eg_cone;
      if (inner >= cone) cases.inner_past_cone = 1;

      // Weighted pT around the seed
      for (int other = 0; other < NumCandSlots; other++) begin
        bit wrapped;
        int distance;
        if (other == slot || pt[other] == 0) continue;
        distance = iso_dr2(eta[slot], phi[slot], eta[other], phi[other], wrapped);
        if (distance == cone && inner <= cone) cases.cone_edge = 1;
        if (distance < inner || distance >= cone) continue;
        if (distance == inner && inner > 0) cases.inner_edge = 1;
        if (wrapped) cases.seam = 1;
        total += pt[other];
      end
      value.kind = kind;
      value.slot = CandSlotW'(slot);
      value.ovf  = total > 65535;
      value.sum  = total > 65535 ? 16'hFFFF : 16'(total);
      cases.ovf |= value.ovf;
      cases.entries++;
      beat[32*entry+:32] = 32'(value);
    end
    return beat;
  endfunction

  // Tau cases one event reached
  typedef struct {
    bit mode[4];
    bit isolated;
    bit not_isolated;
    bit iso_edge;
    bit pi0_edge;
    bit signal_edge;
    bit shared;
    bit both;
    bit sat;
    bit prongs_sat;
    bit pt_ovf;
    bit photon_ovf;
    bit iso_ovf;
    bit near_neutral_hadron;
    bit near_muon;
    bit near_charged_off_vertex;
    int taus;
  } ym_tau_cases_t;

  // Exact isolation sum of one seed, before the entry saturates it
  function automatic int iso_exact(int pt[NumCandSlots], int eta[NumCandSlots],
                                   int phi[NumCandSlots], int seed, int inner, int cone);
    int total = 0;
    for (int other = 0; other < NumCandSlots; other++) begin
      bit wrapped;
      int distance;
      if (other == seed || pt[other] == 0) continue;
      distance = iso_dr2(eta[seed], phi[seed], eta[other], phi[other], wrapped);
      if (distance >= inner && distance < cone) total += pt[other];
    end
    return total;
  endfunction

  // Tau beat of a record's candidate beats, tau t from the isolation's tau entry 6 + t
  function automatic bit [RecordW-1:0] tau_beat(
      input bit [RecordW-1:0] beats[$], input ym_iso_settings_t iso_settings,
      input ym_tau_settings_t settings, output ym_tau_cases_t cases);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots];
    bit prong[NumCandSlots], photon[NumCandSlots], sat[NumCandSlots];
    bit neutral_hadron[NumCandSlots], muon[NumCandSlots], off_vertex[NumCandSlots];
    int member_of[NumCandSlots];
    int seeds[$];
    bit [RecordW-1:0] beat = '0;
    cases = '{mode: '{0, 0, 0, 0}, taus: 0, default: 0};

    // Slot fields and member kinds
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [CandW-1:0] cand = beats[1+slot/2][CandW*(slot%2)+:CandW];
      bit at_threshold;
      pt[slot] = int'(cand[15:2]);
      eta[slot] = int'($signed(cand[27:16]));
      phi[slot] = int'(cand[39:28]);
      sat[slot] = cand[99];
      prong[slot] = cand[1:0] == CandCharged && cand[116];
      photon[slot] = cand[1:0] == CandNeutral && cand[117];
      neutral_hadron[slot] = cand[1:0] == CandNeutral && !cand[117];
      muon[slot] = cand[1:0] == CandMuon;
      off_vertex[slot] = cand[1:0] == CandCharged && !cand[116];
      member_of[slot] = 0;
      if (seeds.size() < NumTaus && iso_kind(cand, iso_settings, at_threshold) == IsoTau)
        seeds.push_back(slot);
    end

    foreach (seeds[index]) begin
      int seed = seeds[index];
      longint exact_pt = 0, photon_pt = 0, product;
      int prongs = 0;
      int iso;
      bit any_sat = 0;
      ym_tau_t tau = '0;

      // Members inside the signal cone
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        bit wrapped;
        int distance;
        distance = iso_dr2(eta[seed], phi[seed], eta[slot], phi[slot], wrapped);

        // Note a charged slot without vertex before the pT test, because its weight of 0 always
        // leaves it with pT 0
        if (distance < settings.signal_dr2 && off_vertex[slot]) cases.near_charged_off_vertex = 1;
        if (pt[slot] == 0) continue;
        if (distance == settings.signal_dr2 && (prong[slot] || photon[slot])) cases.signal_edge = 1;
        if (distance >= settings.signal_dr2) continue;
        if (neutral_hadron[slot]) cases.near_neutral_hadron = 1;
        if (muon[slot]) cases.near_muon = 1;
        if (!prong[slot] && !photon[slot]) continue;
        exact_pt += pt[slot];
        any_sat |= sat[slot];
        if (prong[slot]) prongs++;
        if (photon[slot]) photon_pt += pt[slot];
        if (member_of[slot] != 0) cases.shared = 1;
        member_of[slot] |= 1 << index;
      end

      // Decay mode from the exact prong count
      if (prongs == 1) tau.mode = photon_pt >= settings.pi0_pt ? TauOneProngPi0 : TauOneProng;
      else if (prongs == 3) tau.mode = TauThreeProngs;
      else tau.mode = TauOtherProngs;
      if (prongs == 1 && photon_pt == settings.pi0_pt) cases.pi0_edge = 1;

      // Relative isolation with the exact sum
      iso = iso_exact(pt, eta, phi, seed, iso_settings.tau_inner, iso_settings.tau_cone);
      product = longint'(settings.iso_rel) * exact_pt;
      tau.isolated = longint'(TauIsoRelOne) * iso <= product;
      if (longint'(TauIsoRelOne) * iso == product) cases.iso_edge = 1;

      tau.pt = exact_pt > 65535 ? 16'hFFFF : 16'(exact_pt);
      tau.pt_ovf = exact_pt > 65535;
      tau.prongs = prongs > 7 ? 3'd7 : 3'(prongs);
      tau.sat = any_sat;
      tau.photon_pt = photon_pt > 65535 ? 16'hFFFF : 16'(photon_pt);
      tau.photon_ovf = photon_pt > 65535;
      tau.slot = CandSlotW'(seed);
      tau.eta = AngleW'(eta[seed]);
      tau.phi = AngleW'(phi[seed]);
      tau.iso = iso > 65535 ? 16'hFFFF : 16'(iso);
      beat[TauW*index+:TauW] = TauW'(tau);

      cases.mode[tau.mode] = 1;
      if (tau.isolated) cases.isolated = 1;
      else cases.not_isolated = 1;
      cases.sat |= any_sat;
      cases.prongs_sat |= prongs > 7;
      cases.pt_ovf |= tau.pt_ovf;
      cases.photon_ovf |= tau.photon_ovf;
      cases.iso_ovf |= iso > 65535;
      cases.taus++;
    end
    cases.both = seeds.size() == NumTaus;
    return beat;
  endfunction

endpackage
