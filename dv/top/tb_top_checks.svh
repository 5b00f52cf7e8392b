// Record content checks of the top-level testbench

  // |dz| and the vertex bit of every charged candidate and claimed muon of a record
  function automatic void keep_vertex_dz(ym_beat_t beats[$]);
    int slot16 = int'(beats[BeatHeader][31:16]);
    int vtx_z0 = sext(longint'(beats[BeatHeader][73:64]), 10);
    vertex_dz[slot16].delete();
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = cand_of_slot(beats, slot);
      if (cand[1:0] != CandCharged && !(cand[1:0] == CandMuon && cand[101])) continue;
      vertex_dz[slot16].push_back(2 * abs_int(sext(longint'(cand[49:40]), 10) - vtx_z0
                                  ) + int'(cand[116]));
    end
  endfunction

  // Seed to candidate distance, with the seam wrap and the clamp noted
  function automatic int jet_distance(int eta_seed, int phi_seed, int eta, int phi,
                                      output bit wrapped, output bit clamped);
    int deta = eta - eta_seed;
    int dphi = phi - phi_seed;
    wrapped = dphi > 2047 || dphi < -2048;
    if (dphi > 2047) dphi -= 4096;
    if (dphi < -2048) dphi += 4096;
    if (deta < 0) deta = -deta;
    if (dphi < 0) dphi = -dphi;
    clamped = deta > int'(JetDeltaClamp) || dphi > int'(JetDeltaClamp);
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Cluster the record's candidate slots, calibrate the jets, note the jet cases, and compare with
  // its jet beats
  function automatic void check_record_jets(ym_beat_t beats[$], int seed_pt, int cone_dr2,
                                            ym_jcal_setting calibration);
    bit [JetW-1:0] expected[NumJets];
    bit [15:0] slot16 = beats[BeatHeader][31:16];
    form_record_jets(beats, seed_pt, cone_dr2, calibration, 1, expected);
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] seen = beats[BeatJets+index/JetsPerBeat][JetW*(index%JetsPerBeat)+:JetW];
      if (seen != expected[index])
        board.error($sformatf(
                    "slot %0d jet %0d is %h, the seeded-cone jets of its candidates give %h with %s",
                    slot16,
                    index,
                    seen,
                    expected[index],
                    calibration.text()
                    ));
    end
  endfunction

  // Jet entries of a record formed again from its candidate slots with the given calibration,
  // noting the jet cases when asked
  function automatic void form_record_jets(ym_beat_t beats[$], int seed_pt, int cone_dr2,
                                           ym_jcal_setting calibration, bit note,
                                           ref bit [JetW-1:0] expected[NumJets]);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots], kind[NumCandSlots];
    bit sat[NumCandSlots], claimed[NumCandSlots];
    int jet_pt[$], jet_seed[$], jet_members[$], jet_factor[$], jet_cal[$], order[$];
    bit jet_sat[$];
    jet_cover_t cases = '0;

    // Slot fields
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = beats[1+slot/2][128*(slot%2)+:128];
      pt[slot] = int'(cand[15:2]);
      eta[slot] = int'($signed(cand[27:16]));
      phi[slot] = int'(cand[39:28]);
      kind[slot] = int'(cand[1:0]);
      sat[slot] = cand[99];
      claimed[slot] = 0;
    end

    // Form the jets hardest seed first
    for (int count = 0; count < NumJets; count++) begin
      int seed = -1;
      int tied = -1;
      int total, members;
      bit any_sat;
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] < seed_pt) continue;
        if (seed < 0 || pt[slot] > pt[seed]) begin
          seed = slot;
          tied = -1;
        end else if (pt[slot] == pt[seed] && tied < 0) begin
          tied = slot;
        end
      end
      if (seed < 0) break;
      if (tied >= 0) cases[JetCovSeedTie] = 1;
      if (tied >= 0 && seed % 2 == 0 && tied % 2 == 1) cases[JetCovSeedTieChargedFirst] = 1;
      if (tied >= 0 && seed % 2 == 1 && tied % 2 == 0) cases[JetCovSeedTieUpperFirst] = 1;
      if (pt[seed] == seed_pt) cases[JetCovSeedThreshold] = 1;
      claimed[seed] = 1;
      total = pt[seed];
      members = 1;
      any_sat = sat[seed];
      if (kind[seed] == CandNeutral) cases[JetCovNeutralMember] = 1;
      if (kind[seed] == CandMuon) cases[JetCovMuonMember] = 1;

      // Members inside the cone
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        bit wrapped, clamped;
        int distance;
        if (claimed[slot]) continue;
        distance = jet_distance(eta[seed], phi[seed], eta[slot], phi[slot], wrapped, clamped);
        if (pt[slot] == 0) begin
          if (distance < cone_dr2 && kind[slot] != CandEmpty) cases[JetCovZeroPtInCone] = 1;
          continue;
        end
        if (distance == cone_dr2 - 1) cases[JetCovConeInside] = 1;
        if (distance == cone_dr2) cases[JetCovConeOutside] = 1;
        if (clamped && cone_dr2 == int'(JetConeMax)) cases[JetCovConeClamp] = 1;
        if (distance >= cone_dr2) continue;
        claimed[slot] = 1;
        total += pt[slot];
        members++;
        any_sat |= sat[slot];
        if (wrapped) cases[JetCovSeam] = 1;
        if (kind[slot] == CandNeutral) cases[JetCovNeutralMember] = 1;
        if (kind[slot] == CandMuon) cases[JetCovMuonMember] = 1;
      end
      if (any_sat) cases[JetCovSatMember] = 1;
      jet_pt.push_back(total);
      jet_seed.push_back(seed);
      jet_members.push_back(members);
      jet_sat.push_back(any_sat);
    end
    if (jet_pt.size() == NumJets) begin
      cases[JetCovEight] = 1;
      for (int slot = 0; slot < NumCandSlots; slot++)
      if (!claimed[slot] && pt[slot] >= seed_pt) cases[JetCovMoreSeeds] = 1;
    end

    // Calibrate: the factor of the seed's eta bin and the pT bin, and the product rounded at 10
    // fraction bits
    foreach (jet_pt[index]) begin
      int factor = calibration.factor(eta[jet_seed[index]], jet_pt[index]);
      int calibrated = int'((longint'(jet_pt[index]) * factor + 512) >>> 10);
      jet_factor.push_back(factor);
      jet_cal.push_back(calibrated);
      if (calibrated > 65535) cases[JetCovPtOverflow] = 1;
      if (note) note_jcal_jet(calibration, jet_pt[index], eta[jet_seed[index]], factor, calibrated);
    end
    if (note) note_jcal_event(calibration, jet_cal);

    // Record order: descending calibrated pT, ties to the jet formed first
    foreach (jet_cal[index]) begin
      int position = order.size();
      for (int other = 0; other < order.size(); other++) begin
        if (jet_cal[index] > jet_cal[order[other]]) begin
          position = other;
          break;
        end
      end
      if (position < order.size()) cases[JetCovSortReordered] = 1;
      foreach (order[other]) if (jet_cal[order[other]] == jet_cal[index]) cases[JetCovPtTie] = 1;
      order.insert(position, index);
    end

    // Jet entries, zero past the last jet
    for (int index = 0; index < NumJets; index++) begin
      expected[index] = '0;
      if (index < order.size()) begin
        int jet = order[index];
        expected[index][15:0] = jet_cal[jet] > 65535 ? 16'hFFFF : 16'(jet_cal[jet]);
        expected[index][27:16] = 12'(eta[jet_seed[jet]]);
        expected[index][39:28] = 12'(phi[jet_seed[jet]]);
        expected[index][46:40] = 7'(jet_members[jet]);
        expected[index][47] = jet_sat[jet];
        expected[index][48] = jet_cal[jet] > 65535;
        expected[index][60:49] = 12'(jet_factor[jet]);
      end
    end
    if (note) jet_cover_now |= cases;
  endfunction

  // HT of the jets in two jet beats, or -1 where a clamped jet pT hides it
  function automatic longint beats_ht(ym_beat_t first, ym_beat_t second, int ht_pt, int ht_eta);
    longint total = 0;
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] jet = index < JetsPerBeat ? first[JetW*index+:JetW] :
          second[JetW*(index-JetsPerBeat)+:JetW];
      if (jet[46:40] == 0) continue;
      if (jet[48]) return -1;
      if (int'(jet[15:0]) >= ht_pt && abs_int(int'($signed(jet[27:16]))) <= ht_eta)
        total += jet[15:0];
    end
    return total;
  endfunction

  // Local HT from the record's own jet beats, with the HT cases noted
  function automatic void check_record_ht(ym_beat_t beats[$], int ht_pt, int ht_eta);
    bit [15:0] slot16 = beats[BeatHeader][31:16];
    longint total = 0;
    longint seen = longint'(beats[BeatEventSums][127:104]);
    int jets = 0;
    int taken = 0;
    bit overflow = 0;
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] jet = beats[BeatJets+index/JetsPerBeat][JetW*(index%JetsPerBeat)+:JetW];
      int pt = int'(jet[15:0]);
      int eta = abs_int(int'($signed(jet[27:16])));
      if (jet[46:40] == 0) continue;
      jets++;
      overflow |= jet[48];
      if (pt == ht_pt && eta <= ht_eta) jet_cover_now[JetCovHtPtEqual] = 1;
      if (pt == ht_pt - 1 && eta <= ht_eta) jet_cover_now[JetCovHtPtBelow] = 1;
      if (eta == ht_eta && pt >= ht_pt) jet_cover_now[JetCovHtEtaEqual] = 1;
      if (eta == ht_eta + 1 && pt >= ht_pt) jet_cover_now[JetCovHtEtaAbove] = 1;
      if (pt < ht_pt || eta > ht_eta) continue;
      taken++;
      total += pt;
    end
    if (jets >= 2 && taken == jets) jet_cover_now[JetCovHtEveryJet] = 1;
    if (jets >= 2 && taken == 0) jet_cover_now[JetCovHtNoJet] = 1;
    record_ht[int'(slot16)] = seen;
    for (int beat = 0; beat < JetBeats; beat++)
    checked_jets[JetBeats*int'(slot16)+beat] = beats[BeatJets+beat];

    // A jet of pT above 65535 is sent clamped, so its HT cannot be formed from the beats
    if (!overflow && seen != total)
      board.error($sformatf(
                  "slot %0d local HT %0d, its jet beats give %0d with HT_JET_PT %0d HT_JET_ETA %0d",
                  slot16,
                  seen,
                  total,
                  ht_pt,
                  ht_eta
                  ));
  endfunction
