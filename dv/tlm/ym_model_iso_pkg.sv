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

endpackage
