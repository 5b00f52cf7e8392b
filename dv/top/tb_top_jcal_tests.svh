// Jet energy calibration sequences

  function automatic bit jcal_test();
    return test_name == "jcal" || (test_name.len() > 5 && test_name.substr(0, 4) == "jcal_");
  endfunction

  // Tests that write the calibration registers. The others leave both banks at their reset
  // values, with calibration off and the tables never read.
  function automatic bit jcal_writes();
    return jcal_test() || test_name == "throughput";
  endfunction

  // Factors spread over the whole range, near 1.0, and at 0, 1, 1024 and 4095 now and then
  function automatic int draw_factor();
    int roll = $urandom_range(99, 0);
    if (roll < 4) return 0;
    if (roll < 6) return 1;
    if (roll < 12) return JetCalOne;
    if (roll < 16) return JetCalFactorMax;
    if (roll < 50) return $urandom_range(JetCalOne + 256, JetCalOne - 256);
    return $urandom_range(JetCalFactorMax, 0);
  endfunction

  // Random table, and a shift that mostly spreads the jets of the case files over the pT bins
  function automatic ym_jcal_setting draw_jcal(bit enable);
    ym_jcal_setting setting = new(enable);
    int roll = $urandom_range(99, 0);
    setting.shift = roll < 60 ? $urandom_range(7, 3) : roll < 80 ? $urandom_range(15, 0) :
        roll < 90 ? 0 : 15;
    for (int eta_bin = 0; eta_bin < JetCalEtaBins; eta_bin++)
    for (int pt_bin = 0; pt_bin < JetCalPtBins; pt_bin++)
    setting.set_factor(eta_bin, pt_bin, draw_factor());
    return setting;
  endfunction

  // Table of jcal_edges. Eta bin 2 holds factor 0 and bin 3 factor 1, so their jets calibrate
  // to pT 0 and tie. Bins 0, 1 and 14 change the factor at every pT bin, and bin 15 alternates
  // 1024 and 4095, so a jet placed one bin off shows.
  function automatic ym_jcal_setting edges_jcal(int variant);
    int shifts[4] = '{5, 0, 15, 5};
    ym_jcal_setting setting = new(1, shifts[variant%4]);
    for (int eta_bin = 0; eta_bin < JetCalEtaBins; eta_bin++) begin
      for (int pt_bin = 0; pt_bin < JetCalPtBins; pt_bin++) begin
        int factor;
        case (eta_bin)
          0: factor = JetCalOne + 61 * pt_bin + 7 * variant;
          1: factor = JetCalFactorMax - 97 * pt_bin - 5 * variant;
          2: factor = 0;
          3: factor = 1;
          14: factor = 600 + 83 * pt_bin + 11 * variant;
          15: factor = pt_bin % 2 ? JetCalFactorMax : JetCalOne;
          default: factor = (331 * eta_bin + 577 * pt_bin + 149 * variant) % (JetCalFactorMax + 1);
        endcase
        setting.set_factor(eta_bin, pt_bin, factor);
      end
    end
    return setting;
  endfunction

  // Calibration of a bank variant, drawn or built on first use
  function automatic ym_jcal_setting jcal_settings(int variant);
    if (jcal_of.exists(variant)) return jcal_of[variant];
    case (test_name)
      "jcal_edges": jcal_of[variant] = edges_jcal(variant);
      "jcal_off": jcal_of[variant] = draw_jcal(0);
      "jcal_switch": jcal_of[variant] = draw_jcal(variant % 2 == 0);
      "throughput": begin
        jcal_of[variant] = draw_jcal(1);
        jcal_of[variant].shift = JetCalShiftDefault;
      end
      default: jcal_of[variant] = draw_jcal(1);
    endcase
    return jcal_of[variant];
  endfunction

  function automatic bit [11:0] jcal_address(int index);
    return 12'(AddrJetCal + 4 * index);
  endfunction

  function automatic bit [31:0] merge_strobes(bit [31:0] old_value, bit [31:0] data,
                                              bit [3:0] strobe);
    bit [31:0] value = old_value;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[8*lane+:8] = data[8*lane+:8];
    return value;
  endfunction

  // Write JET_CAL_CTRL and the table to the staging bank, the table words back to back
  task automatic write_jcal(ym_jcal_setting setting);
    int tickets[$];
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup;
    apb_write(AddrJetCalCtrl, setting.ctrl());
    foreach (setting.words[index])
    tickets.push_back(apb_post(1, jcal_address(index), setting.words[index], 4'hF, 0));
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      if (err) board.error($sformatf("JET_CAL[%0d] write refused at %0d", index, done_cycle));
    end
  endtask

  // Switch the calibration alone at a later event, committed in its slot or after its read-out
  task automatic switch_jcal_bank(int variant, bit late);
    int target;
    wait (banks_ready);
    wait_pending_clear();
    write_jcal(jcal_settings(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    note_jcal_switch(target, variant, late);
  endtask

  // Switches one after the other while the run leaves room for the records around them, every
  // third named late. jcal_edges spaces its three switches so that each calibration sees every
  // event of its case file.
  task automatic jcal_switch_runs();
    int variant = 1;
    wait (banks_ready);
    while (current_slot() + JcalSwitchSlots < num_events) begin
      if (test_name == "jcal_edges") begin
        if (variant > 3) break;
        while (current_slot() < JcalEdgeSpan * variant) @(negedge clk);
      end
      switch_jcal_bank(variant, variant % 3 == 2);
      variant++;
    end
  endtask

  function automatic void note_jcal_switch(int target, int variant, bit late);
    jcal_switch_target.push_back(target);
    jcal_switch_before.push_back(jcal_variant);
    jcal_switch_after.push_back(variant);
    jcal_switch_late.push_back(late);
    jcal_variant = variant;
    $display("tb_top: event %0d %s %s", event_of(target), late ? "is named too late for" : "takes",
             jcal_settings(variant).text());
  endfunction

  // Records around each switch: bank, late flag and jet beats formed with the old and the new
  // calibration
  function automatic void check_jcal_switches();
    int seed_pt, cone_dr2;
    jet_settings(0, seed_pt, cone_dr2);
    foreach (jcal_switch_target[index]) begin
      int first = jcal_switch_late[index] ? jcal_switch_target[index] + 1 :
          jcal_switch_target[index];
      int visible = 0;
      for (int slot = first - 1; slot <= first; slot++) begin
        int variant = slot < first ? jcal_switch_before[index] : jcal_switch_after[index];
        int other = slot < first ? jcal_switch_after[index] : jcal_switch_before[index];
        bit [JetW-1:0] expected[NumJets], alternative[NumJets];
        if (!checked_header.exists(slot) || !jcal_records.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the calibration switch check",
                                slot));
          continue;
        end
        if (jcal_records[slot].size() != RecordBeats || !jcal_records[slot][BeatHeader][32] ||
            jcal_records[slot][BeatHeader][33])
          continue;
        form_record_jets(jcal_records[slot], seed_pt, cone_dr2, jcal_settings(variant), 0,
                         expected);
        form_record_jets(jcal_records[slot], seed_pt, cone_dr2, jcal_settings(other), 0,
                         alternative);
        foreach (expected[jet]) if (expected[jet] != alternative[jet]) visible++;
        for (int jet = 0; jet < NumJets; jet++) begin
          bit [JetW-1:0] seen =
              jcal_records[slot][BeatJets+jet/JetsPerBeat][JetW*(jet%JetsPerBeat)+:JetW];
          if (seen != expected[jet])
            board.error($sformatf(
                        "slot %0d jet %0d is %h, expected %h with %s",
                        slot,
                        jet,
                        seen,
                        expected[jet],
                        jcal_settings(
                            variant
                        ).text()
                        ));
        end
        if (slot == first && checked_header[slot][35] != jcal_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after a calibration commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      jcal_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the calibration switch", slot));
      end
      if ((test_name == "jcal_switch" || test_name == "jcal_edges") && visible == 0)
        board.error($sformatf("no record around slot %0d tells the two calibrations apart",
                              first));
      $display("tb_top: calibration switch for slot %0d checked from slot %0d, %0d records differ",
               jcal_switch_target[index], first, visible);
    end
  endfunction

  // Calibration cases of one jet of a checked record, counted by name
  function automatic void note_jcal_jet(ym_jcal_setting calibration, int pt, int eta, int factor,
                                        int calibrated);
    int shift = calibration.shift;
    int bin_at = pt >> shift;
    int bin_next = (pt + 1) >> shift;
    if (!calibration.enable) return;
    jcal_seen["jets"]++;
    if (factor != int'(JetCalOne)) jcal_seen["factor not 1024"]++;
    if (factor == 0 || factor == 1 || factor == int'(JetCalOne) || factor == JetCalFactorMax)
      jcal_seen[$sformatf("factor %0d", factor)]++;
    if (bin_at > 0 && bin_at < int'(JetCalPtBins) && pt == bin_at << shift)
      jcal_seen[$sformatf("pt %0d at bin %0d", shift, bin_at)]++;
    if (bin_next > 0 && bin_next < int'(JetCalPtBins) && pt + 1 == bin_next << shift)
      jcal_seen[$sformatf("pt %0d below bin %0d", shift, bin_next)]++;
    if (bin_at > int'(JetCalPtBins) - 1) jcal_seen[$sformatf("pt %0d past bin 31", shift)]++;
    foreach (JcalEdgeEta[index])
    if (eta == JcalEdgeEta[index]) jcal_seen[$sformatf("eta %0d", eta)]++;
    if (calibrated == 0) jcal_seen["pt 0"]++;
  endfunction

  function automatic void note_jcal_event(ym_jcal_setting calibration, int calibrated[$]);
    int zeros = 0;
    if (!calibration.enable) return;
    foreach (calibrated[index]) if (calibrated[index] == 0) zeros++;
    if (zeros > 1) jcal_seen["tie at pt 0"]++;
  endfunction

  // Every edge that the events of jcal_edges are built for must have reached a checked record
  function automatic void check_jcal_edges();
    string wanted[$];
    int missing = 0;
    for (int bin = 1; bin < JetCalPtBins; bin++) begin
      wanted.push_back($sformatf("pt 5 at bin %0d", bin));
      wanted.push_back($sformatf("pt 5 below bin %0d", bin));
      wanted.push_back($sformatf("pt 0 at bin %0d", bin));
    end
    wanted.push_back("pt 5 past bin 31");
    wanted.push_back("pt 0 past bin 31");
    wanted.push_back("pt 15 at bin 1");
    wanted.push_back("pt 15 below bin 1");
    foreach (JcalEdgeEta[index]) wanted.push_back($sformatf("eta %0d", JcalEdgeEta[index]));
    wanted.push_back("factor 0");
    wanted.push_back("factor 1");
    wanted.push_back($sformatf("factor %0d", JetCalOne));
    wanted.push_back($sformatf("factor %0d", JetCalFactorMax));
    wanted.push_back("tie at pt 0");
    foreach (wanted[index]) begin
      if (jcal_seen.exists(wanted[index])) continue;
      missing++;
      board.error($sformatf("no checked record has a jet with %s", wanted[index]));
    end
    $display("tb_top: %0d of %0d calibration edges reached checked records", wanted.size() - missing,
             wanted.size());
    check_model_tau_cases('{CovJcalFactorZero, CovJcalFactorOne, CovJcalFactorUnity,
                          CovJcalFactorMax, CovJcalPtBinEdge, CovJcalPtBinClamp, CovJcalEtaBinEdge,
                          CovJcalEtaBinLast, CovJcalZeroPtJet, CovJcalZeroPtTie});
  endfunction

  function automatic void report_jcal();
    $display("tb_top: %0d calibrated jets checked, %0d with a factor other than 1024, %0d at pT 0",
             jcal_seen.exists("jets") ? jcal_seen["jets"] : 0,
             jcal_seen.exists("factor not 1024") ? jcal_seen["factor not 1024"] : 0,
             jcal_seen.exists("pt 0") ? jcal_seen["pt 0"] : 0);
    if (test_name == "jcal_off")
      $display("tb_top: %0d records equal to the uncalibrated jets and sums",
               jcal_seen.exists("uncalibrated") ? jcal_seen["uncalibrated"] : 0);
    if (test_name == "jcal_random") check_model_tau_cases('{CovJcalSortReordered});
    if (test_name == "jcal_off" && !jcal_seen.exists("uncalibrated"))
      board.error("no record was compared with the uncalibrated jets");
    if (test_name != "jcal_off" && !jcal_seen.exists("factor not 1024"))
      board.error("no checked jet took a factor other than 1024");
    if (test_name == "jcal_switch" && !jcal_seen.exists("switch probes"))
      board.error("the switch probes did not finish");
    if (test_name == "jcal_apb" && !jcal_seen.exists("apb sequence"))
      board.error("the register sequence did not finish");
  endfunction

  // With calibration off, the jets, their order, the HT sums and the MHT of a record equal those
  // of the model without calibration, and each formed jet's word is that of the release before
  // with 0x400 in its factor field. The test runs at chain position 0, so the merged sums are
  // the local ones.
  function automatic void check_uncalibrated(ym_beat_t beats[$], int seed_pt, int cone_dr2,
                                             int ht_pt, int ht_eta, ym_jcal_setting calibration);
    bit [15:0] slot16 = beats[BeatHeader][31:16];
    ym_mjet_t jets[$];
    ym_jcal_cases_t cases = '0;
    ym_msums_t ht;
    int mag;
    bit overflow;
    bit [127:0] expected_sums = '0;
    if (calibration.enable)
      board.error($sformatf("slot %0d calibrated, although both banks hold JET_CAL_ENABLE 0",
                            slot16));
    cluster_jets(beats, seed_pt, cone_dr2, jets);
    sort_jets(jets, cases);
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] seen = beats[BeatJets+index/JetsPerBeat][JetW*(index%JetsPerBeat)+:JetW];
      bit [JetW-1:0] expected = index < jets.size() ? pack_jet(jets[index]) : '0;
      if (index < jets.size() && expected[60:49] != 12'(JetCalOne))
        board.error($sformatf("slot %0d jet %0d formed with factor %0d", slot16, index,
                              expected[60:49]));
      if (seen != expected)
        board.error($sformatf("slot %0d jet %0d is %h, the uncalibrated jets give %h", slot16,
                              index, seen, expected));
    end

    // Local and merged HT, the MHT magnitude and angle, ht_saturated clear
    ht = ht_sums(jets, ht_pt, ht_eta);
    met_magnitude(ht.px, ht.py, mag, overflow);
    expected_sums[73:0] = pack_sums(ht.px, ht.py, ht.sum);
    expected_sums[89:74] = 16'(mag);
    expected_sums[101:90] = 12'(cordic_angle(ht.px, ht.py));
    expected_sums[102] = overflow;
    expected_sums[127:104] = 24'(ht.sum);
    if (beats[BeatEventSums][127:0] != expected_sums)
      board.error($sformatf("slot %0d HT and MHT %h, the uncalibrated jets give %h", slot16,
                            beats[BeatEventSums][127:0], expected_sums));
    jcal_seen["uncalibrated"]++;
  endfunction

  // Commits in the named slot and late, each to a bank with another table and enable, with the
  // table read in every cycle from the switching read-out to JcalReadSpan cycles after it and
  // around the release. Each pair of switches reads on even and then odd cycles.
  task automatic jcal_switch_sequence();
    int plan_variant[4] = '{1, 2, 3, 4};
    bit plan_late[4] = '{0, 0, 1, 1};
    int plan_parity[4] = '{0, 1, 0, 1};
    bit covered[int];
    wait (banks_ready);
    foreach (plan_variant[index])
      jcal_switch_probe(plan_variant[index], plan_late[index], plan_parity[index], covered);
    for (int late = 0; late < 2; late++)
    for (int offset = 0; offset <= JcalReadSpan; offset++)
    if (!covered.exists(JcalReadSpan * 2 * late + offset))
      board.error($sformatf("no table read set up %0d cycles after a %s switching read-out",
                            offset, late ? "late" : "named"));
    jcal_seen["switch probes"] = $size(plan_variant);
  endtask

  task automatic jcal_switch_probe(int variant, bit late, int parity, ref bit covered[int]);
    ym_jcal_setting staging_after = jcal_settings(jcal_variant);
    int target, switching, refused, accepted;
    int tickets[$], index_of[$];
    longint planned[$];
    longint readout, release_at;
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup;
    wait_pending_clear();
    write_jcal(jcal_settings(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    note_jcal_switch(target, variant, late);
    switching = late ? target + 1 : target;
    readout = slot_start(switching) + (latency - PipeDepth);
    release_at = slot_start(switching) + latency;

    // Queue the reads back to back, each set up in its planned cycle
    for (longint cycle = readout + parity; cycle <= readout + JcalReadSpan; cycle += 2)
    planned.push_back(cycle);
    for (longint cycle = release_at - JcalReleaseReach + parity;
         cycle <= release_at + JcalReleaseReach; cycle += 2)
    planned.push_back(cycle);
    foreach (planned[index]) begin
      index_of.push_back((37 * index + 11 * variant) % JetCalWords);
      tickets.push_back(apb_post(0, jcal_address(index_of[index]), 0, 4'h0, planned[index]));
    end

    // Refused while the switch is pending, up to its release, then the staging bank's word,
    // which is the table of the bank that was active before the switch
    refused  = 0;
    accepted = 0;
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      if (setup != planned[index]) begin
        board.error($sformatf("table read set up at %0d, planned at %0d", setup, planned[index]));
        continue;
      end
      if (setup <= release_at) begin
        refused++;
        if (!err || rdata != 0)
          board.error($sformatf(
                      "JET_CAL[%0d] read set up at %0d, %0d cycles after the read-out, returned 0x%08h with pslverr %b while the switch is pending",
                      index_of[index],
                      setup,
                      setup - readout,
                      rdata,
                      err
                      ));
      end else begin
        accepted++;
        if (err || rdata != staging_after.words[index_of[index]])
          board.error($sformatf(
                      "JET_CAL[%0d] read set up at %0d, after the release, returned 0x%08h with pslverr %b, expected 0x%08h",
                      index_of[index],
                      setup,
                      rdata,
                      err,
                      staging_after.words[index_of[index]]
                      ));
      end
      if (setup >= readout && setup <= readout + JcalReadSpan)
        covered[JcalReadSpan*2*late+int'(setup-readout)] = 1;
    end
    if (refused == 0 || accepted == 0)
      board.error($sformatf("switch for slot %0d: %0d reads refused and %0d accepted", target,
                            refused, accepted));
    $display("tb_top: switch for slot %0d, %0d table reads refused up to the release at %0d, %0d accepted after it",
             target, refused, release_at, accepted);
  endtask

  // Both banks written with every byte strobe and read back, refusals while a switch is
  // pending, JET_CAL_CTRL taking every value, then every register read with its setup phase at
  // phase 63
  task automatic jcal_apb_sequence();
    bit [31:0] staging[JetCalWords];
    bit [31:0] active[JetCalWords];
    bit [31:0] words[JetCalWords];
    wait (banks_ready);
    wait_pending_clear();
    staging = jcal_settings(0).words;
    active  = jcal_settings(0).words;

    // First bank
    jcal_strobe_writes(staging, 0);
    jcal_read_table(staging, "staging bank after the strobe writes");
    jcal_ctrl_probes(jcal_settings(0));

    // Switch, refusals while pending, then the other bank
    jcal_commit_probe();
    wait_pending_clear();
    words = staging;
    staging = active;
    active = words;
    jcal_read_table(staging, "second bank as the configuration wrote it");
    jcal_strobe_writes(staging, 1);
    jcal_read_table(staging, "second bank after the strobe writes");

    // Switch back and find the first bank as it was left
    jcal_commit_probe();
    wait_pending_clear();
    words = staging;
    staging = active;
    active = words;
    jcal_read_table(staging, "first bank after two switches");
    jcal_boundary_reads();
    jcal_seen["apb sequence"] = 1;
  endtask

  // One word per byte strobe pattern, then whole words with every reserved bit set
  task automatic jcal_strobe_writes(ref bit [31:0] words[JetCalWords], input int pass);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    for (int strobe = 0; strobe < 16; strobe++) begin
      int index = 16 * strobe + 3 + 5 * pass;
      bit [31:0] data = $urandom;
      apb_access(1, jcal_address(index), data, 4'(strobe), 0, rdata, err, done_cycle);
      if (err) board.error($sformatf("JET_CAL[%0d] write with strobe %b refused", index, strobe));
      words[index] = merge_strobes(words[index], data, 4'(strobe)) & JetCalWordMask;
    end
    for (int count = 0; count < 8; count++) begin
      int index = 32 * count + 17 + pass;
      bit [31:0] data = $urandom | ~JetCalWordMask;
      apb_write(jcal_address(index), data);
      words[index] = data & JetCalWordMask;
    end
  endtask

  // Read the whole staging table back to back
  task automatic jcal_read_table(bit [31:0] expected[JetCalWords], string label);
    int tickets[JetCalWords];
    int wrong = 0;
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup;
    foreach (tickets[index]) tickets[index] = apb_post(0, jcal_address(index), 0, 4'h0, 0);
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      if (!err && rdata == expected[index]) continue;
      wrong++;
      if (wrong <= 4)
        board.error($sformatf("%s: JET_CAL[%0d] reads 0x%08h with pslverr %b, expected 0x%08h",
                              label, index, rdata, err, expected[index]));
    end
    $display("tb_top: %s, %0d of %0d words as written", label, JetCalWords - wrong, JetCalWords);
  endtask

  // Every value of JET_CAL_CTRL is taken, byte strobes merge, and reserved bits read as zero
  task automatic jcal_ctrl_probes(ym_jcal_setting setting);
    bit [31:0] data[7] = '{
        32'hFFFF_FFFF,
        32'h0000_0300,
        32'h0000_00FE,
        32'hFFFF_0000,
        32'h0000_0000,
        32'h0000_0F00,
        32'h0000_0001
    };
    bit [3:0] strobe[7] = '{4'hF, 4'b0010, 4'b0001, 4'b1100, 4'hF, 4'hF, 4'b0001};
    bit [31:0] value = setting.ctrl();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    foreach (data[index]) begin
      apb_access(1, AddrJetCalCtrl, data[index], strobe[index], 0, rdata, err, done_cycle);
      if (err)
        board.error($sformatf("JET_CAL_CTRL write of 0x%08h with strobe %b refused", data[index],
                              strobe[index]));
      value = merge_strobes(value, data[index], strobe[index]) & BankMask[BankJetCal];
      apb_read(AddrJetCalCtrl, rdata);
      if (rdata != value)
        board.error($sformatf("JET_CAL_CTRL reads 0x%08h after 0x%08h with strobe %b, expected 0x%08h",
                              rdata, data[index], strobe[index], value));
    end
    apb_write(AddrJetCalCtrl, setting.ctrl());
    $display("tb_top: JET_CAL_CTRL probes done at cycle %0d", model.cycle);
  endtask

  // Commit for the event two slots on, and the table and JET_CAL_CTRL accesses it refuses
  task automatic jcal_commit_probe();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    int target = current_slot() + 2;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    apb_access(0, jcal_address(7), 0, 4'h0, 0, rdata, err, done_cycle);
    if (!err || rdata != 0)
      board.error($sformatf("JET_CAL[7] read 0x%08h with pslverr %b while a switch is pending",
                            rdata, err));
    apb_access(1, jcal_address(7), 32'h0ABC_0DEF, 4'hF, 0, rdata, err, done_cycle);
    if (!err) board.error("JET_CAL[7] written while a switch is pending");
    apb_access(1, AddrJetCalCtrl, 32'h0000_0A01, 4'hF, 0, rdata, err, done_cycle);
    if (!err) board.error("JET_CAL_CTRL written while a switch is pending");
    apb_access(0, AddrJetCalCtrl, 0, 4'h0, 0, rdata, err, done_cycle);
    if (err) board.error("JET_CAL_CTRL read refused while a switch is pending");
    $display("tb_top: commit for event %0d, table and JET_CAL_CTRL refused while it is pending",
             event_of(target));
  endtask

  // Every register of the map, and the first and last words of both tables, read with the setup
  // phase at phase 63, and SLOT_COUNT also at phases 62, 0 and 1
  task automatic jcal_boundary_reads();
    bit [11:0] addresses[$];
    int reads = 0;
    for (int address = 0; address <= 'h14; address += 4) addresses.push_back(12'(address));
    for (int address = 'h20; address <= 'h44; address += 4) addresses.push_back(12'(address));
    for (int address = 'h50; address <= 'h6C; address += 4) addresses.push_back(12'(address));
    for (int index = 0; index < NumBankRegs; index++)
    addresses.push_back(12'(AddrBankFirst + 4 * index));
    for (int link = 0; link < NumLinks; link++)
    for (int reason = 0; reason < NumReasons; reason++)
    addresses.push_back(12'(12'h400 + 64 * link + 4 * reason));
    addresses.push_back(AddrWtable);
    addresses.push_back(12'hBFC);
    addresses.push_back(AddrJetCal);
    addresses.push_back(12'hFFC);
    foreach (addresses[index]) begin
      jcal_boundary_read(addresses[index], SlotCycles - 1);
      reads++;
      if (index % 16 == 0) begin
        jcal_boundary_read(AddrSlotCount, SlotCycles - 2);
        jcal_boundary_read(AddrSlotCount, SlotCycles - 1);
        jcal_boundary_read(AddrSlotCount, 0);
        jcal_boundary_read(AddrSlotCount, 1);
        reads += 4;
      end
    end
    $display("tb_top: %0d registers read with the setup phase at phase 63, %0d reads in all",
             addresses.size(), reads);
  endtask

  // One read set up at the given phase of the next slot that still allows it
  task automatic jcal_boundary_read(bit [11:0] address, int phase);
    longint planned = slot_start(current_slot()) + phase;
    longint slot_number;
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup;
    int ticket;
    while (planned <= model.cycle + 1) planned += SlotCycles;
    ticket = apb_post(0, address, 0, 4'h0, planned);
    apb_collect(ticket, rdata, err, done_cycle, model_word, setup);
    slot_number = (setup - first_start) / SlotCycles;
    if (setup != planned)
      board.error($sformatf("read of 0x%03h set up at %0d, planned at %0d", address, setup, planned
                  ));
    else if (address == AddrSlotCount && rdata != 32'(16'(slot_number)))
      board.error($sformatf("SLOT_COUNT read set up at phase %0d of slot %0d returned %0d",
                            phase, slot_number, rdata));
    if (address == AddrStatus || address == AddrSlotCount || address == AddrSyncErrors ||
        address == AddrCascadeDiscards || address == AddrWatchdogCount) begin
      if (rdata != model_word)
        board.error($sformatf("0x%03h read set up at %0d returned 0x%0h, expected 0x%0h", address,
                              setup, rdata, model_word));
    end
  endtask

  // Clears of jcal_watchdog. The align token of slot s + 3 goes missing, so the clear lands at
  // R + 220 of slot s, while the jets of slot s are in the calibration stages.
  task automatic jcal_watchdog_sequence();
    int lost_slots[2] = '{10, 30};
    foreach (lost_slots[index]) begin
      int lost = lost_slots[index];
      longint readout = slot_start(lost) + (latency - PipeDepth);
      longint offset;
      remove_token(lost + 3, StageAlign);
      after_clear();
      offset = model.clear_cycles[$] - readout;
      $display("tb_top: clear at %0d, %0d cycles after the read-out of slot %0d",
               model.clear_cycles[$], offset, lost);
      if (offset < JcalFirstSum || offset > JcalLastAdd)
        board.error($sformatf(
                    "clear %0d cycles after the read-out of slot %0d, outside the calibration stages",
                    offset,
                    lost
                    ));
      jcal_clear_slots.push_back(lost);
    end
  endtask

  // The event caught in its calibration sends an empty record, and the first one read out after
  // the clear sends calibrated jets
  function automatic void check_jcal_clears();
    if (jcal_clear_slots.size() == 0) board.error("no clear in jcal_watchdog");
    foreach (jcal_clear_slots[index]) begin
      int lost = jcal_clear_slots[index];
      int clean = lost + NumRecordSlots;
      bit calibrated = 0;
      if (!checked_header.exists(lost) || !checked_header[lost][33])
        board.error($sformatf("record of slot %0d, lost in its calibration, is not empty", lost));
      if (!jcal_records.exists(clean)) begin
        board.error($sformatf("no correct record of slot %0d after the clear", clean));
        continue;
      end
      for (int jet = 0; jet < NumJets; jet++) begin
        bit [JetW-1:0] value = jcal_records[clean][BeatJets+jet/JetsPerBeat][JetW*(jet%JetsPerBeat)+:JetW];
        if (value[46:40] != 0 && value[60:49] != 12'(JetCalOne)) calibrated = 1;
      end
      if (!calibrated)
        board.error($sformatf("record of slot %0d after the clear has no jet of factor other than 1024",
                              clean));
      else $display("tb_top: slot %0d empty after the clear, slot %0d with calibrated jets", lost,
                    clean);
    end
  endfunction
