// Isolation sequences

  function automatic bit iso_test();
    return test_name.substr(0, 3) == "iso_";
  endfunction

  // Isolation settings of a bank variant. Tests other than the isolation tests keep the reset
  // values in every variant.
  function automatic ym_iso_settings_t iso_settings(int variant);
    ym_iso_settings_t settings = IsoSettingsReset;
    if (iso_of.exists(variant)) return iso_of[variant];
    if (test_name == "iso_edges") begin
      settings = '{
          e_pt: IsoEdgeEPt,
          g_pt: IsoEdgeGPt,
          tau_pt: IsoEdgeTauPt,
          eg_cone: IsoEdgeEgCone,
          eg_inner: IsoEdgeEgInner,
          tau_cone: IsoEdgeTauCone,
          tau_inner: IsoEdgeTauInner
      };
      case (variant)
        0: ;
        1: begin
          settings.eg_inner  = 0;
          settings.tau_inner = settings.tau_cone;
        end
        default: begin
          settings.e_pt      = 1;
          settings.g_pt      = 1;
          settings.tau_pt    = 1;
          settings.eg_inner  = settings.eg_cone + 100;
          settings.tau_inner = 0;
          settings.tau_cone  = JetConeMax;
        end
      endcase
    end else if (test_name == "iso_switch") begin
      case (variant % 4)
        0: ;
        1: settings = '{
            e_pt: 20,
            g_pt: 20,
            tau_pt: 30,
            eg_cone: 65536,
            eg_inner: 0,
            tau_cone: 160000,
            tau_inner: 100
        };
        2: settings = '{
            e_pt: 150,
            g_pt: 150,
            tau_pt: 250,
            eg_cone: 2500,
            eg_inner: 400,
            tau_cone: 10000,
            tau_inner: 2500
        };
        default: settings = '{
            e_pt: 40,
            g_pt: 40,
            tau_pt: 60,
            eg_cone: 36864,
            eg_inner: 40000,
            tau_cone: 1,
            tau_inner: 0
        };
      endcase
    end
    return settings;
  endfunction

  // Isolation settings of the event of a slot, from the switches the bench made
  function automatic ym_iso_settings_t iso_settings_of_slot(int slot);
    int variant = 0;
    foreach (iso_switch_target[index]) begin
      int first = iso_switch_late[index] ? iso_switch_target[index] + 1 : iso_switch_target[index];
      if (slot >= first) variant = iso_switch_after[index];
    end
    return iso_settings(variant);
  endfunction

  // Random legal settings: mostly low thresholds and cones of a few hundred counts, with the
  // limits and an inner bound at or past the cone now and then
  function automatic int draw_iso_threshold();
    int roll = $urandom_range(99, 0);
    if (roll < 60) return $urandom_range(120, 1);
    if (roll < 85) return $urandom_range(400, 1);
    if (roll < 95) return $urandom_range(16383, 1);
    return roll < 97 ? 1 : 16383;
  endfunction

  function automatic int draw_iso_cone();
    int roll = $urandom_range(99, 0);
    if (roll < 50) return $urandom_range(80000, 1);
    if (roll < 75) return $urandom_range(JetConeMax, 1);
    if (roll < 85) return JetConeMax;
    if (roll < 95) return $urandom_range(5000, 1);
    return 1;
  endfunction

  function automatic int draw_iso_inner(int cone);
    int roll = $urandom_range(99, 0);
    if (roll < 50) return $urandom_range(cone - 1, 0);
    if (roll < 70) return 0;
    if (roll < 85) return $urandom_range(2000, 0);
    if (roll < 95) return cone;
    return $urandom_range(JetConeMax, cone);
  endfunction

  function automatic void draw_iso_settings(int variant);
    ym_iso_settings_t settings;
    settings.e_pt = draw_iso_threshold();
    settings.g_pt = draw_iso_threshold();
    settings.tau_pt = draw_iso_threshold();
    settings.eg_cone = draw_iso_cone();
    settings.eg_inner = draw_iso_inner(settings.eg_cone);
    settings.tau_cone = draw_iso_cone();
    settings.tau_inner = draw_iso_inner(settings.tau_cone);
    iso_of[variant] = settings;
  endfunction

  function automatic string iso_text(ym_iso_settings_t settings);
    return $sformatf(
        "ISO_E_PT %0d ISO_G_PT %0d ISO_TAU_PT %0d EG cone %0d inner %0d, tau cone %0d inner %0d",
        settings.e_pt,
        settings.g_pt,
        settings.tau_pt,
        settings.eg_cone,
        settings.eg_inner,
        settings.tau_cone,
        settings.tau_inner
    );
  endfunction

  task automatic write_iso(ym_iso_settings_t settings);
    apb_write(AddrIsoEPt, settings.e_pt);
    apb_write(AddrIsoGPt, settings.g_pt);
    apb_write(AddrIsoTauPt, settings.tau_pt);
    apb_write(AddrIsoEgConeDr2, settings.eg_cone);
    apb_write(AddrIsoEgInnerDr2, settings.eg_inner);
    apb_write(AddrIsoTauConeDr2, settings.tau_cone);
    apb_write(AddrIsoTauInnerDr2, settings.tau_inner);
  endtask

  // Switch the isolation settings alone at a later event, committed in its slot or after its
  // read-out. The other banked settings are those of variant 0 in both banks.
  task automatic switch_iso_bank(int variant, bit late);
    int target;
    wait (banks_ready);
    wait_pending_clear();
    if (test_name == "iso_random") draw_iso_settings(variant);
    write_iso(iso_settings(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    iso_switch_target.push_back(target);
    iso_switch_before.push_back(iso_variant);
    iso_switch_after.push_back(variant);
    iso_switch_late.push_back(late);
    iso_variant = variant;
    $display("tb_top: event %0d %s %s", event_of(target), late ? "is named too late for" : "takes",
             iso_text(iso_settings(variant)));
  endtask

  // Records around each isolation switch: bank, late flag and the isolation beat formed from the
  // record's own candidates with the bench's settings of the old and the new variant
  function automatic void check_iso_switches();
    foreach (iso_switch_target[index]) begin
      int first = iso_switch_late[index] ? iso_switch_target[index] + 1 : iso_switch_target[index];
      int visible = 0;
      for (int slot = first - 2; slot <= first + 1; slot++) begin
        int variant = slot < first ? iso_switch_before[index] : iso_switch_after[index];
        int other = slot < first ? iso_switch_after[index] : iso_switch_before[index];
        ym_iso_cases_t cases;
        ym_beat_t expected, alternative;
        if (!checked_header.exists(slot) || !iso_records.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the isolation switch check",
                                slot));
          continue;
        end
        expected = iso_beat(iso_records[slot], iso_settings(variant), cases);
        alternative = iso_beat(iso_records[slot], iso_settings(other), cases);
        if (expected != alternative) visible++;
        if (iso_records[slot][BeatIso] != expected)
          board.error($sformatf(
                      "slot %0d isolation beat %h, expected %h with %s",
                      slot,
                      iso_records[slot][BeatIso],
                      expected,
                      iso_text(
                          iso_settings(variant)
                      )
                      ));
        if (slot == first && checked_header[slot][35] != iso_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after an isolation commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      iso_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the isolation switch", slot));
      end
      if (test_name == "iso_switch" && visible == 0)
        board.error($sformatf("no record around slot %0d tells the isolation settings apart",
                              first));
      $display("tb_top: isolation switch for slot %0d checked from slot %0d, %0d records differ",
               iso_switch_target[index], first, visible);
    end
  endfunction

  // Isolation settings outside their ranges, at their limits, with reserved bits and after a
  // byte merge
  task automatic iso_range_probes();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    bit [11:0] addr[7] = '{
        AddrIsoEPt,
        AddrIsoGPt,
        AddrIsoTauPt,
        AddrIsoEgConeDr2,
        AddrIsoEgConeDr2,
        AddrIsoTauConeDr2,
        AddrIsoTauInnerDr2
    };
    bit [31:0] value[7] = '{0, 32'h0000_4000, 0, 0, JetConeMax + 1, 0, JetConeMax + 1};
    wait (banks_ready);
    wait_pending_clear();

    // Refuse each value outside the range
    foreach (addr[index]) begin
      apb_access(1, addr[index], value[index], 4'hF, 0, rdata, err, done_cycle);
      if (!err) board.error($sformatf("write of 0x%0h to 0x%03h was taken", value[index],
                                      addr[index]));
      apb_read(addr[index], rdata);
    end

    // Take the limits, and the inner bounds at 0
    apb_write(AddrIsoEPt, 16383);
    apb_write(AddrIsoGPt, 1);
    apb_write(AddrIsoEgConeDr2, JetConeMax);
    apb_write(AddrIsoEgInnerDr2, 0);
    apb_write(AddrIsoTauInnerDr2, JetConeMax);

    // Reserved bits around an in-range field are ignored, and the field alone reads back
    apb_write(AddrIsoTauConeDr2, 32'hFFFC_0000 | 32'd1000);
    apb_read(AddrIsoTauConeDr2, rdata);
    if (rdata != 1000) board.error($sformatf("ISO_TAU_CONE_DR2 reads 0x%0h, expected 1000", rdata));
    apb_write(AddrIsoTauPt, 32'hFFFF_C000 | 32'(IsoEdgeTauPt));

    // Check the range after the byte merge: 0xFFFF with 3 in byte 2 is above 261121
    apb_write(AddrIsoEgConeDr2, 32'hFFFF);
    apb_access(1, AddrIsoEgConeDr2, 32'h0003_0000, 4'b0100, 0, rdata, err, done_cycle);
    if (!err) board.error("ISO_EG_CONE_DR2 took 0x3FFFF after the byte merge");
    apb_access(1, AddrIsoEgInnerDr2, 32'h0000_0100, 4'b0010, 0, rdata, err, done_cycle);
    for (int index = 0; index < 7; index++) apb_read(12'(AddrIsoEPt + 4 * index), rdata);

    // Restore the staging copy of the current variant
    write_iso(iso_settings(iso_variant));
    $display("tb_top: isolation setting range probes done at cycle %0d", model.cycle);
  endtask

  // Watchdog clears that land while the jet loop of an event runs and its isolation requests
  // are under way. The link token of the next slot is removed, and the clear comes at the
  // phase 0 after it.
  task automatic iso_watchdog_sequence();
    int lost[2] = '{10, 30};
    foreach (lost[index]) begin
      longint readout = slot_start(lost[index]) + (latency - PipeDepth);
      remove_token(lost[index] + 1, StageLink);
      after_clear();
      $display("tb_top: clear at %0d, %0d cycles after the read-out of slot %0d",
               model.clear_cycles[$], model.clear_cycles[$] - readout, lost[index]);
      if (model.clear_cycles[$] != readout + IsoClearOffset)
        board.error($sformatf(
                    "clear at %0d, expected %0d cycles after the read-out of slot %0d",
                    model.clear_cycles[$],
                    IsoClearOffset,
                    lost[index]
                    ));
      iso_clear_slots.push_back(lost[index]);
    end
  endtask

  // The event caught in its jet loop leaves an empty record, and the first event read out after
  // the clear leaves a whole record with isolation entries
  function automatic void check_iso_clears();
    if (iso_clear_slots.size() == 0) board.error("no clear in iso_watchdog");
    foreach (iso_clear_slots[index]) begin
      int lost = iso_clear_slots[index];
      int clean = lost + 3;
      int entries = 0;
      if (!checked_header.exists(lost) || !checked_header[lost][33])
        board.error($sformatf("record of slot %0d, lost in its jet loop, is not empty", lost));
      if (!checked_header.exists(clean) || checked_header[clean][33] ||
          !iso_records.exists(clean)) begin
        board.error($sformatf("no correct whole record of slot %0d after the clear", clean));
        continue;
      end
      for (int entry = 0; entry < NumIso; entry++)
      if (iso_records[clean][BeatIso][32*entry+24+:2] != 0) entries++;
      if (entries == 0)
        board.error($sformatf("record of slot %0d after the clear has no isolation entry", clean));
      $display("tb_top: slot %0d empty after the clear, slot %0d whole with %0d isolation entries",
               lost, clean, entries);
    end
  endfunction

  // Cases the events of a case file are built for must all reach the block
  function automatic void check_iso_case(ym_cover_e point);
    if (cover_count[point] == 0)
      board.error($sformatf("cover point %s was never hit", CoverNames[point]));
  endfunction
