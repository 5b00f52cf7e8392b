// Hadronic tau sequences

  function automatic bit tau_test();
    return test_name.substr(0, 3) == "tau_";
  endfunction

  // Tests whose events need exact weighted pT: no track links to a cluster it does not sit on,
  // and no cluster has a pile-up sum
  function automatic bit tau_exact_bank();
    return test_name == "tau_edges" || test_name == "tau_seam" || test_name == "tau_switch";
  endfunction

  // Tau settings of a bank variant. Tests other than the tau tests keep the reset values.
  function automatic ym_tau_settings_t tau_settings(int variant);
    ym_tau_settings_t settings = TauSettingsReset;
    if (tau_of.exists(variant)) return tau_of[variant];
    if (test_name == "tau_edges") begin
      settings = '{signal_dr2: TauEdgeSignal, pi0_pt: TauEdgePi0, iso_rel: TauEdgeRel};
      case (variant)
        0: ;
        1: settings = '{signal_dr2: 1, pi0_pt: 1, iso_rel: 0};
        2: settings = '{signal_dr2: JetConeMax, pi0_pt: TauPi0Max, iso_rel: TauIsoRelMax};
        default: settings.iso_rel = TauIsoRelMax;
      endcase
    end else if (test_name == "tau_switch") begin
      case (variant % 4)
        0: ;
        1: settings = '{signal_dr2: TauEdgeSignal, pi0_pt: TauEdgePi0, iso_rel: 128};
        2: settings = '{signal_dr2: TauSignalReset, pi0_pt: 1, iso_rel: 0};
        default: settings = '{signal_dr2: 10001, pi0_pt: 200, iso_rel: TauIsoRelMax};
      endcase
    end
    return settings;
  endfunction

  // Random legal settings: mostly cones of a few tens of counts, with the limits now and then
  function automatic void draw_tau_settings(int variant);
    ym_tau_settings_t settings;
    int roll = $urandom_range(99, 0);
    settings.signal_dr2 = roll < 50 ? $urandom_range(8000, 1) : roll < 70 ?
        $urandom_range(JetConeMax, 1) : roll < 80 ? TauSignalReset : roll < 90 ? JetConeMax : 1;
    roll = $urandom_range(99, 0);
    settings.pi0_pt = roll < 60 ? $urandom_range(200, 1) : roll < 85 ?
        $urandom_range(2000, 1) : roll < 95 ? $urandom_range(TauPi0Max, 1) :
        roll < 97 ? 1 : TauPi0Max;
    roll = $urandom_range(99, 0);
    settings.iso_rel = roll < 40 ? $urandom_range(TauIsoRelMax, 0) : roll < 60 ? 128 :
        roll < 70 ? 0 : roll < 80 ? TauIsoRelMax : $urandom_range(64, 16);
    tau_of[variant] = settings;
  endfunction

  function automatic string tau_text(ym_tau_settings_t settings);
    return $sformatf("TAU_SIGNAL_DR2 %0d TAU_PI0_PT %0d TAU_ISO_REL %0d", settings.signal_dr2,
                     settings.pi0_pt, settings.iso_rel);
  endfunction

  task automatic write_tau(ym_tau_settings_t settings);
    apb_write(AddrTauSignalDr2, settings.signal_dr2);
    apb_write(AddrTauPi0Pt, settings.pi0_pt);
    apb_write(AddrTauIsoRel, settings.iso_rel);
  endtask

  // Tau settings of the event of a slot, from the switches the bench made
  function automatic ym_tau_settings_t tau_settings_of_slot(int slot);
    int variant = 0;
    foreach (tau_switch_target[index]) begin
      int first = tau_switch_late[index] ? tau_switch_target[index] + 1 : tau_switch_target[index];
      if (slot >= first) variant = tau_switch_after[index];
    end
    return tau_settings(variant);
  endfunction

  // Switch the tau settings alone at a later event, committed in its slot or after its read-out.
  // The other banked settings are those of variant 0 in both banks.
  task automatic switch_tau_bank(int variant, bit late);
    int target;
    wait (banks_ready);
    wait_pending_clear();
    if (test_name == "tau_random") draw_tau_settings(variant);
    write_tau(tau_settings(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    tau_switch_target.push_back(target);
    tau_switch_before.push_back(tau_variant);
    tau_switch_after.push_back(variant);
    tau_switch_late.push_back(late);
    tau_variant = variant;
    $display("tb_top: event %0d %s %s", event_of(target), late ? "is named too late for" : "takes",
             tau_text(tau_settings(variant)));
  endtask

  // Exact isolation sum of a tau seed
  function automatic int tau_iso_exact(ym_beat_t beats[$], int seed, ym_iso_settings_t bounds);
    bit [127:0] centre = cand_of_slot(beats, seed);
    int total = 0;
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = cand_of_slot(beats, slot);
      bit wrapped, clamped;
      int distance;
      if (slot == seed || cand[15:2] == 0) continue;
      distance = jet_distance(int'($signed(centre[27:16])), int'(centre[39:28]),
                              int'($signed(cand[27:16])), int'(cand[39:28]), wrapped, clamped);
      if (distance >= bounds.tau_inner && distance < bounds.tau_cone)
        total += int'(cand[15:2]);
    end
    return total;
  endfunction

  // Taus of a record formed from its own candidates and isolation entries 6 and 7, with the tau
  // cases noted
  function automatic ym_beat_t record_tau_beat(ym_beat_t beats[$], ym_tau_settings_t settings,
                                        ym_iso_settings_t bounds, output tau_cover_t cases);
    ym_beat_t result = '0;
    cases = '0;
    if (settings.iso_rel == 0) cases[TauCovIsoRelZero] = 1;
    if (settings.iso_rel == 128) cases[TauCovIsoRelOne] = 1;
    if (settings.iso_rel == TauIsoRelMax) cases[TauCovIsoRelMax] = 1;
    for (int tau = 0; tau < NumTaus; tau++) begin
      bit [31:0] entry = beats[BeatIso][32*(IsoFirstTau+tau)+:32];
      bit [127:0] seed_cand, value;
      int seed, pt, photon_pt, prongs, iso, mode;
      bit sat;
      if (entry[25:24] != 2'(IsoTau)) continue;
      seed = int'(entry[23:17]);
      seed_cand = cand_of_slot(beats, seed);
      pt = 0;
      photon_pt = 0;
      prongs = 0;
      sat = 0;
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        bit [127:0] cand = cand_of_slot(beats, slot);
        bit prong = cand[1:0] == CandCharged && cand[116];
        bit photon = cand[1:0] == CandNeutral && cand[117];
        bit wrapped, clamped;
        int distance = jet_distance(int'($signed(seed_cand[27:16])), int'(seed_cand[39:28]),
                                    int'($signed(cand[27:16])), int'(cand[39:28]), wrapped,
                                    clamped);
        if (cand[1:0] == CandEmpty) continue;
        if (!prong && !photon) continue;
        if (cand[15:2] == 0) continue;
        if (distance == settings.signal_dr2 - 1) cases[TauCovSignalInside] = 1;
        if (distance == settings.signal_dr2) cases[TauCovSignalOutside] = 1;
        if (distance >= settings.signal_dr2) continue;
        if (wrapped) cases[TauCovSeam] = 1;
        pt += int'(cand[15:2]);
        sat |= cand[99];
        if (prong) prongs++;
        else photon_pt += int'(cand[15:2]);
      end
      iso = tau_iso_exact(beats, seed, bounds);
      if ((iso > 65535 ? 16'hFFFF : 16'(iso)) != entry[15:0] || (iso > 65535) != entry[16])
        board.error($sformatf("tau seed %0d isolation entry 0x%08h, its candidates give %0d", seed,
                              entry, iso));
      mode = prongs == 1 ? (photon_pt >= settings.pi0_pt ? 1 : 0) : prongs == 3 ? 2 : 3;
      value[15:0] = pt > 65535 ? 16'hFFFF : 16'(pt);
      value[16] = pt > 65535;
      value[19:17] = prongs > 7 ? 3'd7 : 3'(prongs);
      value[21:20] = 2'(mode);
      value[22] = longint'(TauIsoRelOne) * iso <= longint'(settings.iso_rel) * pt;
      value[23] = sat;
      value[39:24] = photon_pt > 65535 ? 16'hFFFF : 16'(photon_pt);
      value[40] = photon_pt > 65535;
      value[47:41] = 7'(seed);
      value[59:48] = seed_cand[27:16];
      value[71:60] = seed_cand[39:28];
      value[87:72] = entry[15:0];
      value[127:88] = '0;
      result[TauW*tau+:TauW] = value;

      if (longint'(TauIsoRelOne) * iso == longint'(settings.iso_rel) * pt && iso > 0)
        cases[TauCovIsoEqual] = 1;
      if (prongs == 1 && photon_pt == settings.pi0_pt) cases[TauCovPi0Equal] = 1;
      if (prongs == 1 && photon_pt == settings.pi0_pt - 1) cases[TauCovPi0Below] = 1;
      if (prongs == 2) cases[TauCovTwoProngs] = 1;
      if (prongs == 4) cases[TauCovFourProngs] = 1;
      if (pt > 65535) cases[TauCovPtOverflow] = 1;
      if (photon_pt > 65535) cases[TauCovPhotonOverflow] = 1;
      if (sat) cases[TauCovSatMember] = 1;
      if (settings.signal_dr2 == 1) cases[TauCovSignalMin] = 1;
      if (settings.signal_dr2 == int'(JetConeMax)) cases[TauCovSignalMax] = 1;
    end
    if (beats[BeatIso][32*IsoFirstTau+24+:2] == 0) cases[TauCovNoSeed] = 1;
    return result;
  endfunction

  // Tau beat of a whole record against the taus of its own candidates, with the bench's settings
  function automatic void check_record_taus(ym_beat_t beats[$]);
    tau_cover_t cases;
    int slot = int'(beats[BeatHeader][31:16]);
    ym_tau_settings_t settings = tau_settings_of_slot(slot);
    ym_beat_t expected = record_tau_beat(beats, settings, iso_settings_of_slot(slot), cases);
    if (beats[BeatTau] != expected) begin
      board.error($sformatf(
                  "slot %0d tau beat %h, the taus of its candidates give %h with %s",
                  slot,
                  beats[BeatTau],
                  expected,
                  tau_text(
                      settings
                  )
                  ));
      return;
    end
    tau_cover_now |= cases;
    tau_records[slot] = beats;
  endfunction

  // Records around each tau switch: bank, late flag and the tau beat formed with the settings of
  // the old and the new variant
  function automatic void check_tau_switches();
    foreach (tau_switch_target[index]) begin
      int first = tau_switch_late[index] ? tau_switch_target[index] + 1 : tau_switch_target[index];
      int visible = 0;
      for (int slot = first - 2; slot <= first + 1; slot++) begin
        int variant = slot < first ? tau_switch_before[index] : tau_switch_after[index];
        int other = slot < first ? tau_switch_after[index] : tau_switch_before[index];
        tau_cover_t cases;
        ym_beat_t expected, alternative;
        if (!checked_header.exists(slot) || !tau_records.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the tau switch check", slot));
          continue;
        end
        expected = record_tau_beat(tau_records[slot], tau_settings(variant), iso_settings_of_slot(slot),
                            cases);
        alternative = record_tau_beat(tau_records[slot], tau_settings(other), iso_settings_of_slot(slot),
                               cases);
        if (expected != alternative) visible++;
        if (tau_records[slot][BeatTau] != expected)
          board.error($sformatf(
                      "slot %0d tau beat %h, expected %h with %s",
                      slot,
                      tau_records[slot][BeatTau],
                      expected,
                      tau_text(
                          tau_settings(variant)
                      )
                      ));
        if (slot == first && checked_header[slot][35] != tau_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after a tau commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      tau_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the tau switch", slot));
      end
      if (test_name == "tau_switch" && visible == 0)
        board.error($sformatf("no record around slot %0d tells the tau settings apart", first));
      $display("tb_top: tau switch for slot %0d checked from slot %0d, %0d records differ",
               tau_switch_target[index], first, visible);
      if (test_name == "tau_switch" && tau_settings(tau_switch_before[index]).iso_rel == 128 &&
          tau_settings(tau_switch_after[index]).iso_rel == 0)
        check_tau_held(first - 1);
    end
  endfunction

  // The tau of pT 400 and isolation sum 100 before a switch from TAU_ISO_REL 128 to 0 stays
  // isolated, and the one of the switching event is not
  function automatic void check_tau_held(int last);
    for (int slot = last; slot <= last + 1; slot++) begin
      bit found = 0;
      if (!tau_records.exists(slot)) continue;
      for (int tau = 0; tau < NumTaus; tau++) begin
        bit [TauW-1:0] value = tau_records[slot][BeatTau][TauW*tau+:TauW];
        if (value[15:0] != TauHeldPt || value[87:72] != TauHeldIso) continue;
        found = 1;
        if (value[22] != (slot == last))
          board.error($sformatf(
                      "slot %0d tau of pT %0d and isolation %0d has isolated %0d across the switch",
                      slot,
                      TauHeldPt,
                      TauHeldIso,
                      value[22]
                      ));
        else if (slot == last) tau_cover_now[TauCovSettingsHeld] = 1;
      end
      if (!found)
        board.error($sformatf("slot %0d has no tau of pT %0d and isolation %0d", slot, TauHeldPt,
                              TauHeldIso));
      else
        $display("tb_top: slot %0d tau of pT %0d and isolation %0d checked %s the switch", slot,
                 TauHeldPt, TauHeldIso, slot == last ? "before" : "at");
    end
  endfunction

  // Clears of tau_watchdog. The align token of slot s + 3 goes missing, so the clear lands at
  // R + 220 of slot s, in its jet loop after the tau requests. Then the jet token of a later slot
  // goes missing at R + 248, so the clear lands at its release, R + 284, and the record is kept.
  task automatic tau_watchdog_sequence();
    int loop_clear[2] = '{10, 30};
    foreach (loop_clear[index]) begin
      int lost = loop_clear[index];
      longint readout = slot_start(lost) + (latency - PipeDepth);
      remove_token(lost + 3, StageAlign);
      after_clear();
      $display("tb_top: clear at %0d, %0d cycles after the read-out of slot %0d",
               model.clear_cycles[$], model.clear_cycles[$] - readout, lost);
      if (model.clear_cycles[$] != readout + TauLoopClearOffset)
        board.error($sformatf(
                    "clear at %0d, expected %0d cycles after the read-out of slot %0d",
                    model.clear_cycles[$],
                    TauLoopClearOffset,
                    lost
                    ));
      tau_clear_slots.push_back(lost);
    end
    begin
      int kept = 44;
      remove_token(kept, StageJet);
      after_clear();
      if (model.clear_cycles[$] != slot_start(kept) + latency)
        board.error($sformatf(
                    "clear at %0d, expected it at the release of slot %0d (%0d)",
                    model.clear_cycles[$],
                    kept,
                    slot_start(
                        kept
                    ) + latency
                    ));
      tau_kept_slots.push_back(kept);
    end
  endtask

  // A record caught in its jet loop is empty, the first one after the clear is whole with taus,
  // and the record kept at the clear has zero jet, isolation and tau beats although its storage
  // last held a record with taus
  function automatic void check_tau_clears();
    if (tau_clear_slots.size() == 0 || tau_kept_slots.size() == 0)
      board.error("no clear in tau_watchdog");
    foreach (tau_clear_slots[index]) begin
      int lost = tau_clear_slots[index];
      int clean = lost + NumRecordSlots;
      if (!checked_header.exists(lost) || !checked_header[lost][33])
        board.error($sformatf("record of slot %0d, lost in its jet loop, is not empty", lost));
      if (!tau_records.exists(clean) || tau_records[clean][BeatTau] == 0)
        board.error($sformatf("no correct whole record with taus of slot %0d after the clear",
                              clean));
      else $display("tb_top: slot %0d empty after the clear, slot %0d whole with taus", lost, clean);
    end
    foreach (tau_kept_slots[index]) begin
      int kept = tau_kept_slots[index];
      int stored = kept - NumRecordSlots;
      if (!tau_records.exists(kept)) begin
        board.error($sformatf("no correct record of slot %0d, kept at the clear", kept));
        continue;
      end
      if (!tau_records.exists(stored) || tau_records[stored][BeatTau] == 0)
        board.error($sformatf("record of slot %0d, in the same storage, has no taus", stored));
      if (tau_records[kept][BeatHeader][33] || !tau_records[kept][BeatHeader][32] ||
          tau_records[kept][BeatJets] != 0 || tau_records[kept][BeatJets+1] != 0 ||
          tau_records[kept][BeatIso] != 0 || tau_records[kept][BeatTau] != 0)
        board.error($sformatf("record of slot %0d, whose jets were lost, is not locked with zero jet, isolation and tau beats",
                              kept));
      else begin
        tau_cover_now[TauCovJetsLost] = 1;
        $display("tb_top: slot %0d kept at the clear with a zero tau beat", kept);
      end
    end
  endfunction

  // Cases the events of a case file are built for must all reach the block
  function automatic void check_tau_cases(tau_cover_e points[$]);
    foreach (points[index])
    if (tau_cover_count[points[index]] == 0)
      board.error($sformatf("cover point %s was never hit", TauCoverNames[points[index]]));
  endfunction

  function automatic void check_model_tau_cases(ym_cover_e points[$]);
    foreach (points[index])
    if (cover_count[points[index]] == 0)
      board.error($sformatf("cover point %s was never hit", CoverNames[points[index]]));
  endfunction
