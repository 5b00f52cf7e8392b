// Model event assembly

    // Decode, cuts, collections, linking, weights, momenta and local sums
    function void process_event(ym_record record, ym_frame frames[NumLinks], bit use_link[NumLinks],
                                ref int used[NumLinks], input bit event_locked);
      ym_bank settings;
      bit     bank_index;
      bit     late;
      bit     vtx_missing;
      int     vtx_z0;
      ym_mobj_t tracks[$], clusters[$], muons[$];
      bit [127:0] charged[48], neutral[40], muon_cand[8];
      longint sum_px, sum_py, sum_pt;
      ym_msums_t trk_sums;
      bit        track_claims      [48];
      int        claim_of_muon     [ 8];
      int        cluster_link_sum  [40];
      int        cluster_link_count[40];
      int        track_cluster     [48];

      for (int link = 0; link < NumLinks; link++) used[link] = 0;
      foreach (charged[index]) charged[index] = '0;
      foreach (neutral[index]) neutral[index] = '0;
      foreach (muon_cand[index]) muon_cand[index] = '0;

      // Bank of the event
      bank_index = active_bank;
      late = 0;
      // A COMMIT taken while STATUS.busy read clear completes on its own and is never taken here
      if (event_locked && switch_pending && !switch_taken && commit_while_busy && event_at_or_after(
              expected, commit_event
          )) begin
        bank_index = !active_bank;
        active_bank = !active_bank;
        switch_taken = 1;
        switch_slot = record.slot;
        switch_readout = cycle;
        late = expected != commit_event;
        if (late) late_commits++;
        if (late) irq_set(IrqLateCommit, cycle - 1, cycle + 8);
        if (!late && commit_cycle >= slot_start[record.slot]) cover_now[CovCommitInNamedSlot] = 1;
        if (late && 16'(expected - commit_event) == 16'd1) cover_now[CovCommitLate] = 1;
      end
      settings = bank[bank_index];

      // Vertex
      vtx_missing = 1;
      vtx_z0 = sext(longint'(default_z0), 10);
      if (use_link[LinkVtx] && frames[LinkVtx].objects.size() > 0) begin
        vtx_missing = 0;
        vtx_z0 = sext(longint'(frames[LinkVtx].objects[0][47:38]), 10);
        used[LinkVtx] = 1;
      end

      decode_objects(record, frames, use_link, settings, used, tracks, clusters, muons);
      link_objects(settings, tracks, clusters, muons, track_claims, claim_of_muon, cluster_link_sum,
                   cluster_link_count, track_cluster);
      make_candidates(settings, vtx_z0, tracks, clusters, muons, track_claims, claim_of_muon,
                      cluster_link_sum, cluster_link_count, track_cluster, charged, neutral,
                      muon_cand, sum_px, sum_py, sum_pt, trk_sums);

      // Record beats
      foreach (record.beats[index]) record.beats[index] = '0;
      record.beats[BeatHeader][15:0] = event_locked ? expected : 16'd0;
      record.beats[BeatHeader][31:16] = 16'(record.slot);
      record.beats[BeatHeader][32] = event_locked;
      record.beats[BeatHeader][34] = bank_index;
      record.beats[BeatHeader][35] = late;
      record.beats[BeatHeader][36] = vtx_missing;
      record.beats[BeatHeader][50:48] = chain_pos;
      record.beats[BeatHeader][63:56] = RecordVersionValue;
      record.beats[BeatHeader][73:64] = 10'(vtx_z0);
      for (int beat = 0; beat < CandBeats; beat++) begin
        record.beats[1+beat][127:0]   = charged[beat];
        record.beats[1+beat][255:128] = beat < 40 ? neutral[beat] : muon_cand[beat-40];
        for (int half = 0; half < 2; half++) begin
          bit [127:0] cand = record.beats[1+beat][128*half+:128];
          if (cand[1:0] != 0 && quadrant_edge(int'(cand[39:28]))) cover_now[CovSeamQuadrant] = 1;
        end
      end
      record.beats[BeatSums][73:0] = pack_sums(sum_px, sum_py, sum_pt);
      record.local_trk = trk_sums;
      record.pv_dz = settings.pv_dz();

      // Jets from the record's own candidates, calibrated with the table of the event's bank
      record.jet_seed_pt = settings.jet_seed_pt();
      record.jet_cone_dr2 = settings.jet_cone_dr2();
      record.jet_cal_enable = settings.jet_cal_enable();
      record.jet_cal_shift = settings.jet_cal_shift();
      record.jet_cal_table = settings.jtable;
      record.jets.delete();
      if (event_locked) begin
        ym_beat_t cand_beats[$];
        ym_jcal_cases_t cases = '0;
        foreach (record.beats[index]) cand_beats.push_back(record.beats[index]);
        cluster_jets(cand_beats, record.jet_seed_pt, record.jet_cone_dr2, record.jets);
        calibrate_jets(record.jets, record.jet_cal_enable, record.jet_cal_shift,
                       record.jet_cal_table, cases);
        sort_jets(record.jets, cases);
        note_jcal_cases(cases);
      end
      for (int beat = 0; beat < JetBeats; beat++)
      record.beats[BeatJets+beat] = jet_beat(record.jets, beat);

      // HT sums of the jets, with the same bank
      record.ht_jet_pt  = settings.ht_jet_pt();
      record.ht_jet_eta = settings.ht_jet_eta();
      record.local_ht   = ht_sums(record.jets, record.ht_jet_pt, record.ht_jet_eta);

      // Isolation sums from the same candidates and bank
      record.iso = settings.iso();
      if (event_locked) begin
        ym_beat_t cand_beats[$];
        ym_iso_cases_t cases;
        foreach (record.beats[index]) cand_beats.push_back(record.beats[index]);
        record.beats[BeatIso] = iso_beat(cand_beats, record.iso, cases);
        note_iso_cases(cases);
      end

      // Hadronic taus on the isolation's tau seeds, with the same bank
      record.tau = settings.tau();
      if (event_locked) begin
        ym_beat_t cand_beats[$];
        ym_tau_cases_t cases;
        foreach (record.beats[index]) cand_beats.push_back(record.beats[index]);
        record.beats[BeatTau] = tau_beat(cand_beats, record.iso, record.tau, cases);
        note_tau_cases(cases);
      end
    endfunction

    function void note_iso_cases(ym_iso_cases_t cases);
      if (cases.kind[IsoElectron]) cover_now[CovIsoElectron] = 1;
      if (cases.kind[IsoPhoton]) cover_now[CovIsoPhoton] = 1;
      if (cases.kind[IsoTau]) cover_now[CovIsoTau] = 1;
      if (cases.ovf) cover_now[CovIsoOverflow] = 1;
      if (cases.quota_full[IsoElectron]) cover_now[CovIsoQuotaElectron] = 1;
      if (cases.quota_full[IsoPhoton]) cover_now[CovIsoQuotaPhoton] = 1;
      if (cases.quota_full[IsoTau]) cover_now[CovIsoQuotaTau] = 1;
      if (cases.threshold) cover_now[CovIsoSeedThreshold] = 1;
      if (cases.inner_edge) cover_now[CovIsoInnerEdge] = 1;
      if (cases.cone_edge) cover_now[CovIsoConeEdge] = 1;
      if (cases.seam) cover_now[CovIsoSeam] = 1;
      if (cases.inner_past_cone) cover_now[CovIsoInnerPastCone] = 1;
    endfunction

    function void note_jcal_cases(ym_jcal_cases_t cases);
      if (cases.factor_zero) cover_now[CovJcalFactorZero] = 1;
      if (cases.factor_one) cover_now[CovJcalFactorOne] = 1;
      if (cases.factor_unity) cover_now[CovJcalFactorUnity] = 1;
      if (cases.factor_max) cover_now[CovJcalFactorMax] = 1;
      if (cases.pt_bin_edge) cover_now[CovJcalPtBinEdge] = 1;
      if (cases.pt_bin_clamp) cover_now[CovJcalPtBinClamp] = 1;
      if (cases.eta_bin_edge) cover_now[CovJcalEtaBinEdge] = 1;
      if (cases.eta_bin_last) cover_now[CovJcalEtaBinLast] = 1;
      if (cases.zero_pt_jet) cover_now[CovJcalZeroPtJet] = 1;
      if (cases.zero_pt_tie) cover_now[CovJcalZeroPtTie] = 1;
      if (cases.sort_reordered) cover_now[CovJcalSortReordered] = 1;
    endfunction

    function void note_tau_cases(ym_tau_cases_t cases);
      if (cases.mode[TauOneProng]) cover_now[CovTauOneProng] = 1;
      if (cases.mode[TauOneProngPi0]) cover_now[CovTauOneProngPi0] = 1;
      if (cases.mode[TauThreeProngs]) cover_now[CovTauThreeProngs] = 1;
      if (cases.mode[TauOtherProngs]) cover_now[CovTauOtherProngs] = 1;
      if (cases.isolated) cover_now[CovTauIsolated] = 1;
      if (cases.not_isolated) cover_now[CovTauNotIsolated] = 1;
      if (cases.iso_edge) cover_now[CovTauIsoEdge] = 1;
      if (cases.pi0_edge) cover_now[CovTauPi0Edge] = 1;
      if (cases.signal_edge) cover_now[CovTauSignalEdge] = 1;
      if (cases.shared) cover_now[CovTauShared] = 1;
      if (cases.both) cover_now[CovTauBoth] = 1;
      if (cases.sat) cover_now[CovTauSaturated] = 1;
      if (cases.prongs_sat) cover_now[CovTauProngsSaturated] = 1;
      if (cases.near_neutral_hadron) cover_now[CovTauNearNeutralHadron] = 1;
      if (cases.near_muon) cover_now[CovTauNearMuon] = 1;
      if (cases.near_charged_off_vertex) cover_now[CovTauNearOffVertex] = 1;
    endfunction
