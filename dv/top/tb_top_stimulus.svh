// Stimulus and settings of the top-level tests

  // Test thread helpers, run on the falling edge

  task automatic wait_cycle(longint target);
    while (model.cycle < target) @(negedge clk);
  endtask

  // Queue a transfer without waiting, so several can run back to back
  function automatic int apb_post(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                  longint setup_cycle);
    apb_req_t request;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.setup_cycle = setup_cycle;
    apb_queue.push_back(request);
    apb_issued++;
    return apb_issued - 1;
  endfunction

  // Collect a transfer, with the model's own view of the register at its setup phase
  task automatic apb_collect(int ticket, output bit [31:0] rdata, output bit err,
                             output longint done_cycle, output bit [31:0] model_word,
                             output longint setup);
    while (apb_done <= ticket) @(negedge clk);
    rdata = apb_rdata[ticket];
    err = apb_err[ticket];
    done_cycle = apb_cycle[ticket];
    model_word = apb_state_word[ticket];
    setup = apb_setup[ticket];
    apb_rdata.delete(ticket);
    apb_err.delete(ticket);
    apb_cycle.delete(ticket);
    apb_state_word.delete(ticket);
    apb_setup.delete(ticket);
  endtask

  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                            longint setup_cycle, output bit [31:0] rdata, output bit err,
                            output longint done_cycle);
    bit [31:0] model_word;
    longint setup;
    int ticket = apb_post(write, addr, data, strb, setup_cycle);
    apb_collect(ticket, rdata, err, done_cycle, model_word, setup);
  endtask

  // Read a register whose value the model gives only at the setup phase
  task automatic apb_read_model(bit [11:0] addr, output bit [31:0] rdata,
                                output bit [31:0] model_word, output longint setup);
    bit err;
    longint done_cycle;
    int ticket = apb_post(0, addr, 0, 4'h0, 0);
    apb_collect(ticket, rdata, err, done_cycle, model_word, setup);
  endtask

  task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    apb_access(1, addr, data, 4'hF, 0, rdata, err, done_cycle);
    if (err != expect_err)
      board.error($sformatf("write 0x%08h to 0x%03h returned pslverr %b", data, addr, err));
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    longint done_cycle;
    apb_access(0, addr, 0, 4'h0, 0, rdata, err, done_cycle);
  endtask

  // Weight table entry of the tests
  function automatic bit [31:0] weight_word(int index, int variant);
    bit [31:0] word;
    for (int zone = 0; zone < 4; zone++) begin
      int value = (index * (zone + 3) + 37 * zone + 11 * variant) % 176;
      word[8*zone+:8] = 8'(value);
    end
    return word;
  endfunction

  // Jet settings of a bank variant. The ties events of gen_events.py are built for those of
  // jets_ties.
  function automatic void jet_settings(int variant, output int seed_pt, output int cone_dr2);
    seed_pt  = JetSeedPtDefault;
    cone_dr2 = JetConeDefault;
    if (test_name == "jets_ties") begin
      seed_pt  = 50;
      cone_dr2 = 10001;
    end else if (test_name == "jcal_edges") begin
      seed_pt = 1;
    end else if (test_name != "jets_seam" && test_name != "jets_saturated" && !ht_test()) begin
      case (variant)
        0: ;
        1: begin
          seed_pt  = test_name == "jets_settings" ? 120 : 40;
          cone_dr2 = test_name == "jets_settings" ? 10001 : 40000;
        end
        2: begin
          seed_pt  = 1;
          cone_dr2 = JetConeMax;
        end
        default: begin
          seed_pt  = 150;
          cone_dr2 = 10001;
        end
      endcase
    end
  endfunction

  function automatic bit ht_test();
    return test_name.substr(0, 5) == "ht_mht";
  endfunction

  // HT settings of a bank variant. Variant 0 keeps the reset values except in ht_mht_edges,
  // whose events are built around HtEdgePt and HtEdgeEta.
  function automatic void ht_settings(int variant, output int pt_min, output int eta_max);
    pt_min  = HtJetPtDefault;
    eta_max = HtJetEtaDefault;
    if (ht_pt_of.exists(variant)) begin
      pt_min  = ht_pt_of[variant];
      eta_max = ht_eta_of[variant];
    end else if (test_name == "ht_mht_edges") begin
      case (variant)
        0: begin
          pt_min  = HtEdgePt;
          eta_max = HtEdgeEta;
        end
        1: begin
          pt_min  = 0;
          eta_max = HtEtaMax;
        end
        2: begin
          pt_min  = HtPtMax;
          eta_max = HtEtaMax;
        end
        default: begin
          pt_min  = 0;
          eta_max = 0;
        end
      endcase
    end else if (test_name == "ht_mht_switch") begin
      case (variant % 3)
        0: ;
        1: begin
          pt_min  = 0;
          eta_max = HtEtaMax;
        end
        default: begin
          pt_min  = HtPtMax;
          eta_max = HtEtaMax;
        end
      endcase
    end
  endfunction

  // Draw random HT settings for a new bank variant
  function automatic void draw_ht_settings(int variant);
    int roll = $urandom_range(99, 0);
    ht_pt_of[variant] = roll < 50 ? $urandom_range(400, 0) : roll < 70 ? $urandom_range(3000, 0) :
        roll < 85 ? 0 : roll < 93 ? $urandom_range(HtPtMax, 0) : HtPtMax;
    roll = $urandom_range(99, 0);
    ht_eta_of[variant] = roll < 50 ? $urandom_range(HtEtaMax, 0) :
        roll < 75 ? $urandom_range(800, 0) : HtEtaMax;
  endfunction

  function automatic bit trkmet_test();
    return test_name.substr(0, 6) == "trkmet_";
  endfunction

  // PV_DZ of a bank variant. The track tests keep the edge of their case files in variant 0.
  function automatic int pv_setting(int variant);
    if (pv_of.exists(variant)) return pv_of[variant];
    if (variant == 0 || trkmet_test()) return PvDzEdge;
    return 25;
  endfunction

  // Draw a random PV_DZ for a new bank variant
  function automatic void draw_pv_setting(int variant);
    int roll = $urandom_range(99, 0);
    pv_of[variant] = roll < 50 ? $urandom_range(120, 0) :
        roll < 70 ? $urandom_range(PvDzMax, 0) : roll < 80 ? 0 : roll < 90 ? PvDzMax : PvDzEdge + 1;
  endfunction

  // Banked settings of the tests
  task automatic write_bank(int variant);
    bit [31:0] cut_trk, cut_clu, cut_mu;
    int seed_pt, cone_dr2;
    int ht_pt, ht_eta;
    cut_trk = variant == 0 ? {1'b0, 11'd1800, 1'b0, 3'd1, 2'b0, 14'd4} :
        {1'b0, 11'd1500, 1'b0, 3'd2, 2'b0, 14'd10};
    cut_clu = variant == 0 ? {1'b0, 11'd1900, 1'b0, 3'd0, 2'b0, 14'd4} :
        {1'b0, 11'd1700, 1'b0, 3'd1, 2'b0, 14'd20};
    cut_mu = {1'b0, 11'd1700, 1'b0, 3'd1, 2'b0, 14'd8};

    // Open the |eta| cuts to 2047 for the seeds at the eta limits
    if (test_name == "iso_seam" || test_name == "jcal_edges") begin
      cut_trk[30:20] = 11'd2047;
      cut_clu[30:20] = 11'd2047;
      cut_mu[30:20]  = 11'd2047;
    end

    // Take tracks down to pT 1, for the jets at the bin edges of JET_CAL_SHIFT 0
    if (test_name == "jcal_edges") cut_trk[13:0] = 14'd1;
    apb_write(AddrTrkCut, cut_trk);
    apb_write(AddrCluCut, cut_clu);
    apb_write(AddrMuCut, cut_mu);
    apb_write(AddrZ0Range,
              variant == 0 ? {6'b0, 10'd400, 6'b0, 10'(-400)} : {6'b0, 10'd300, 6'b0, 10'(-350)});
    apb_write(AddrLinkDr2, tau_exact_bank() ? 0 : variant == 0 ? 1024 : 600);
    apb_write(AddrEnergyMargin, variant == 0 ? 400 : 100);
    apb_write(AddrMuonDr2, 256);
    apb_write(AddrPvDz, pv_setting(variant));
    apb_write(AddrConeDr2, tau_exact_bank() ? 0 : variant == 0 ? 16384 : 9000);
    apb_write(AddrMinDr2, variant == 0 ? 16 : 0);
    apb_write(AddrZoneEta01, {5'b0, 11'd1000, 5'b0, 11'd500});
    apb_write(AddrZoneEta2, 1500);
    apb_write(AddrLogOffset, variant == 0 ? 200 : 180);
    jet_settings(variant, seed_pt, cone_dr2);
    apb_write(AddrJetSeedPt, seed_pt);
    apb_write(AddrJetConeDr2, cone_dr2);
    ht_settings(variant, ht_pt, ht_eta);
    apb_write(AddrHtJetPt, ht_pt);
    apb_write(AddrHtJetEta, ht_eta);
    write_iso(iso_settings(variant));
    if (tau_test()) write_tau(tau_settings(variant));
    if (jcal_writes()) write_jcal(jcal_settings(variant));
    for (int index = 0; index < 256; index++)
      apb_write(12'(AddrWtable + 4 * index), weight_word(index, variant));
  endtask

  // Read back every banked register and a few table words
  task automatic read_bank();
    bit [31:0] rdata;
    for (int index = 0; index < NumBankRegs; index++)
      apb_read(12'(AddrBankFirst + 4 * index), rdata);
    for (int index = 0; index < 256; index += 37) apb_read(12'(AddrWtable + 4 * index), rdata);
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_ni = 0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1;
  endtask

  // Static settings, range checks and the first bank
  task automatic configure();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    apb_read(AddrId, rdata);
    if (tau_test()) check_tau_reset();
    if (test_name == "jcal_apb") check_tau_read(AddrJetCalCtrl, JetCalCtrlReset, "JET_CAL_CTRL");
    apb_write(AddrLatency, LatencyMin - 1, 1);
    apb_write(AddrLatency, LatencyMax + 1, 1);
    apb_write(AddrRelock, 0, 1);
    apb_write(AddrCascadeWindow, CascadeWindowMax + 1, 1);
    apb_write(12'h044, 32'h1234, 1);
    apb_read(12'h044, rdata);

    // Refuse writes to read-only registers, read write-only ones as zero
    apb_write(AddrId, 32'h0, 1);
    apb_write(AddrStatus, 32'h1F, 1);
    apb_write(AddrSlotCount, 32'h5, 1);
    apb_write(12'h404, 32'h1, 1);
    apb_read(AddrCommit, rdata);
    apb_read(AddrCounterClear, rdata);
    apb_read(12'(AddrId + 2), rdata);

    // Check the range after the byte lanes are merged: 0x101 is below the minimum
    apb_access(1, AddrLatency, 32'h0000_0001, 4'b0001, 0, rdata, err, done_cycle);
    if (!err) board.error("LATENCY written with 0x101 after the byte merge");
    apb_write(AddrLatency, latency);
    apb_write(AddrLinkEnable, link_enable_map);
    apb_write(AddrLinkId, link_id_map);
    apb_write(AddrChainPos, chain_pos);
    apb_write(AddrCascadeWindow, cascade_window);
    apb_write(AddrRelock, relock);
    apb_write(AddrTimeout, timeout_cycles);
    apb_write(AddrSatPolicy, sat_policy);
    apb_write(AddrDefaultZ0, 10'(NoVertexZ0[0]));

    // Write one byte lane only, then restore
    apb_access(1, AddrDefaultZ0, 32'h0000_0105, 4'b0010, 0, rdata, err, done_cycle);
    apb_read(AddrDefaultZ0, rdata);
    apb_write(AddrDefaultZ0, 10'(NoVertexZ0[0]));
    apb_write(AddrIrqStatus, 32'hFF);
    apb_write(AddrIrqMask, 8'hFF);
    apb_read(AddrId, rdata);
    apb_read(AddrLatency, rdata);
    apb_read(AddrLinkId, rdata);
    apb_read(AddrLinkEnable, rdata);
    write_bank(0);
    read_bank();
    apb_write(AddrCommit, first_event);
  endtask

  // Enable and find the first slot start
  task automatic enable_block();
    bit [31:0] rdata;
    bit err;
    longint done_cycle, sync;
    wait_cycle(model.cycle + 1);
    sync = SyncBase + SlotCycles * ((model.cycle - SyncBase) / SlotCycles + 1);
    wait_cycle(sync + 20);
    apb_access(1, AddrCtrl, 1, 4'hF, 0, rdata, err, done_cycle);
    first_start = SyncBase + SlotCycles * ((done_cycle + SlotCycles - SyncBase) / SlotCycles);
  endtask

  function automatic longint slot_start(int slot);
    return first_start + longint'(SlotCycles) * slot;
  endfunction

  function automatic bit [15:0] event_of(int slot);
    return first_event + 16'(slot);
  endfunction

  // Frame plan of one link in one slot
  function automatic ym_frame_plan_t plan_for(int slot, int link);
    ym_frame_plan_t plan;
    int roll = $urandom_range(99, 0);
    plan.skew  = $urandom_range(31, 0);
    plan.fault = FrameNormal;
    plan.param = 0;
    plan.gap   = 0;
    if (test_name == "fault_silent" && slot < 3) plan.fault = FrameSilent;

    // Two unlocked events at the start
    if (test_name == "topn_few" && slot < 2) plan.fault = FrameSilent;
    if (slot < 3 && test_name != "fault_lock_majority") return plan;
    case (test_name)
      "fault_crc":
      if (roll < 15) begin
        plan.fault = FrameCrc;
        plan.param = $urandom_range(31, 0);
      end else if (roll < 25) begin
        plan.fault = FrameGarbage;
        plan.param = $urandom_range(3, 1);
      end
      "fault_short":
      if (roll < 12) begin
        plan.fault = FrameShort;
        plan.param = $urandom_range(20, 0);
      end else if (roll < 20) begin
        plan.fault = FrameTimeout;
        plan.param = $urandom_range(20, 0);
      end else if (roll < 24 && link != LinkVtx && slot < num_events - 8) begin
        // A slow frame outlasts its read-out, so none is sent near the end, where its late
        // objects would reach no record
        plan.fault = FrameSlow;
        plan.param = 6;
      end
      "fault_lost_trailer":
      if (roll < 21) begin
        plan.fault = FrameLostTrailer;
        plan.param = roll % 3;
        if (plan.param == 2) while (plan.skew > 8) plan.skew -= 8;
      end
      "fault_silent": begin
        if (link == 2 && slot >= 10 && slot < 14) plan.fault = FrameSilent;
        if (link == 2 && slot == 14) begin
          plan.fault = FrameResumeMid;
          plan.param = 3;
        end
        if (link == 0 && slot % 7 == 3) begin
          plan.fault = FrameWindow;
          plan.skew  = $urandom_range(50, 32);
        end
        if (link != 2 && roll < 5) plan.fault = FrameSilent;
      end
      "fault_skew": plan.skew = (slot + 7 * link) % 32;
      "fault_duplicate":
      if (roll < 12) begin
        plan.fault = FrameDuplicate;
        plan.skew  = $urandom_range(6, 0);
      end else if (roll < 18) begin
        plan.fault = FrameEventOffset;
        plan.param = roll < 15 ? $urandom_range(5, 1) : -$urandom_range(5, 1);
      end
      "trkmet_no_vertex":
      if (link == LinkVtx && roll < 30) begin
        plan.fault = FrameSilent;
      end else if (link == LinkVtx && roll < 45) begin
        plan.fault = FrameCrc;
        plan.param = $urandom_range(31, 0);
      end else if (link == LinkVtx && roll < 60) begin
        plan.fault = FrameShort;
      end
      "fault_lock_majority": begin
        if (link == 3) begin
          plan.fault = FrameEventOffset;
          plan.param = -1;
        end
        if (slot >= 20 && slot < 40 && link < 3) begin
          plan.fault = FrameEventOffset;
          plan.param = 1000;
        end
      end
      "fault_overcap":
      if (roll < 12) begin
        plan.fault = FrameOvercap;
        plan.param = $urandom_range(3, 1);

        // Some over-cap frames outlast their read-out. They delay the link's next frames
        // for several slots, so none is sent near the end, where a late object would
        // reach no record and the counters would not add up. The frames of the reduced
        // build are short, so they take the longest gap that does not time out.
        if (roll < 3 && slot < num_events - 16)
          plan.gap = Cfg == YmCfgFull ? 6 : timeout_cycles - 1;
      end
      default: ;
    endcase
    if (test_name == "fault_lock_majority" && link == 3) plan.skew = 0;
    return plan;
  endfunction

  // Queue the frames and the partial of one slot
  task automatic send_slot(int slot);
    longint start = slot_start(slot);
    bit [63:0] objects[$];
    ym_frame_plan_t plan;
    int case_index = slot % cases.num_events;
    int phi_offset = (slot / cases.num_events) * phi_step;
    for (int link = 0; link < NumLinks; link++) begin
      plan = plan_for(slot, link);
      if (test_name == "empty") objects.delete();
      else cases.objects(case_index, link, phi_offset, objects);
      if (plan.fault == FrameDuplicate) while (objects.size() > 8) void'(objects.pop_back());

      // A good vertex frame with no object also leaves the event on DEFAULT_Z0
      if (test_name == "trkmet_no_vertex" && link == LinkVtx && plan.fault == FrameNormal &&
          slot >= 3 && slot % 4 == 1)
        objects.delete();
      if (plan.fault == FrameOvercap) begin
        while (objects.size() < model.link_cap(link))
            objects.push_back(objects.size() > 0 ? objects[0] : 64'h1_0001);
      end
      tx[link].send_frame(link_id_map[3*link+:3], event_of(slot), objects, start + plan.skew, plan);
    end
    if (chain_pos > 0) send_partial(slot);
  endtask

  // Upstream partial of one slot
  task automatic send_partial(int slot);
    longint complete = slot_start(slot) + (latency - PipeDepth) + OffLocalSums;
    longint close = complete + cascade_window + 3 * chain_pos;
    ym_cascade_t value = '0;
    int mode = 0;
    value.valid = 1;
    value.event_num = event_of(slot);
    value.sums.px = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.py = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.sum = SumPtW'($urandom_range(200000, 0));
    value.ht.px = HtSumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.py = HtSumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.sum = HtSumPtW'($urandom_range(value.sums.sum, 0));
    value.trk.px = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.py = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.sum = SumPtW'($urandom_range(value.sums.sum, 0));
    value.incomplete = $urandom_range(19, 0) == 0;
    value.saturated = $urandom_range(19, 0) == 0;
    value.vtx_missing = $urandom_range(4, 0) == 0;
    if (test_name == "cascade_chain") begin
      mode = $urandom_range(6, 0);
      $display("tb_top: slot %0d partial mode %0d, window %0d to %0d", slot, mode, complete, close);
    end

    // Push a few merged sums past the range of the record's fields. Calibrated HT sums can pass
    // the candidate sums, and the wider HT sums of the cascade hold them exactly. The HT values
    // stay within 2^25, so no merge wraps the 26-bit and 27-bit sums.
    if ($urandom_range(19, 0) == 0) value.sums.px = SumXyW'(25'h0FF_FFF0);
    if ($urandom_range(19, 0) == 0) value.sums.py = SumXyW'(25'h100_0010);
    if ($urandom_range(19, 0) == 0) value.sums.sum = SumPtW'(24'hFF_FFF0);
    if ($urandom_range(19, 0) == 0) value.ht.px = HtSumXyW'(-(1 << 24) + 4);
    if ($urandom_range(19, 0) == 0) value.ht.py = HtSumXyW'((1 << 24) - 4);
    if ($urandom_range(19, 0) == 0) begin
      value.sums.sum = SumPtW'(24'hFF_FFF8);
      value.ht.sum   = HtSumPtW'((1 << 24) - 8);
    end
    if ($urandom_range(19, 0) == 0) begin
      value.ht.sum = HtSumPtW'($urandom_range(1 << 25, 1 << 24));
      value.ht.px  = HtSumXyW'(int'($urandom_range(1 << 25, 0)) - (1 << 24));
      value.ht.py  = HtSumXyW'(int'($urandom_range(1 << 25, 0)) - (1 << 24));
    end

    // Track sums near full scale, so the track MET saturates, and a track sum that saturated up
    // the chain. The track sums are part of the candidate sums, so those saturate with them.
    if ($urandom_range(trkmet_test() ? 3 : 19, 0) == 0) begin
      value.trk.px = SumXyW'(int'($urandom_range(1 << 23, 0)) - (1 << 22));
      value.trk.py = SumXyW'(int'($urandom_range(1 << 23, 0)) - (1 << 22));
    end
    if ($urandom_range(19, 0) == 0) value.trk.px = SumXyW'(25'h0FF_FFF8);
    if ($urandom_range(19, 0) == 0) value.trk.py = SumXyW'(25'h100_0008);
    if ($urandom_range(19, 0) == 0) begin
      value.sums.sum = '1;
      value.trk.sum = '1;
      value.saturated = 1;
      value.trk_saturated = 1;
    end

    // A partial that arrives at the next event's C, where it is held or discarded, and an early
    // one for the event after it
    if (test_name == "latency_max" && slot % 8 == 5) mode = 7;
    if (test_name == "latency_max" && slot % 8 == 6) mode = 1;

    // Keep the MET of a record released at a clear four cycles or more away from the clear.
    // The slots whose sum tree or MET token is removed take their partial at the close, where
    // the token's cycle does not depend on the merge, and the MET clear comes a slot later.
    if (test_name == "iso_watchdog" || test_name == "tau_watchdog" ||
        (test_name.len() > 9 && test_name.substr(0, 8) == "watchdog_")) begin
      mode = $urandom_range(1, 0) ? 8 : 9;
      // The records of tau_watchdog released at a clear take their partial at the close
      if (test_name == "tau_watchdog" && (slot == 9 || slot == 29 || slot == 44)) mode = 6;
      if (test_name == "watchdog_lost_token" && (slot == 6 + 8 * StageMerge ||
                                                 slot == 6 + 8 * StageMet))
        mode = 6;
      if (test_name == "watchdog_backpressure" && slot == 43) mode = 6;
      // The sums of slot 94 are due after the clear that its spurious MET token causes
      if (test_name == "watchdog_extra_every" && slot == 94) mode = 6;
    end
    case (mode)
      7: upstream.push(complete + SlotCycles, value);
      1: upstream.push(complete - $urandom_range(25, 1), value);
      2: upstream.push(close + $urandom_range(8, 1), value);
      3: begin
        value.event_num = value.event_num + 16'd1;
        upstream.push(complete + $urandom_range(cascade_window, 0), value);
      end
      4: begin
        upstream.push(complete - $urandom_range(25, 10), value);
        value.sums.px = value.sums.px + 1;
        value.ht.py   = value.ht.py - 1;
        upstream.push(complete - $urandom_range(8, 1), value);
      end
      5: begin
        upstream.push(complete + $urandom_range(5, 0), value);
        upstream.push(close - $urandom_range(3, 0), value);
      end
      6: upstream.push(close, value);
      8: upstream.push(complete + $urandom_range(16, 0), value);
      9: upstream.push(close - $urandom_range(2, 0), value);
      default: upstream.push(complete + $urandom_range(cascade_window + 3 * chain_pos, 0), value);
    endcase
  endtask

  // Run slots from first to first + count - 1, with the disable in the last. One process runs
  // the loop for every caller, because Verilator copies a task into each process that calls it,
  // and the loop with every test's slot actions is large.
  int slot_run_first;
  int slot_run_count;
  bit slot_run_disable;
  bit slot_run_busy = 0;

  initial
    forever begin
      wait (slot_run_busy);
      run_slot_loop(slot_run_first, slot_run_count, slot_run_disable);
      slot_run_busy = 0;
    end

  task automatic run_slots(int first, int count, bit disable_at_end);
    wait (!slot_run_busy);
    slot_run_first = first;
    slot_run_count = count;
    slot_run_disable = disable_at_end;
    slot_run_busy = 1;
    wait (!slot_run_busy);
  endtask

  task automatic run_slot_loop(int first, int count, bit disable_at_end);
    for (int slot = first; slot < first + count; slot++) begin
      wait_cycle(slot_start(slot) - 24);
      send_slot(slot);
      if (slot == first + 1 && model.first_start != first_start)
        board.error($sformatf("timer started at %0d, expected %0d", model.first_start, first_start
                    ));
      fork
        slot_actions(slot);
      join_none
    end
    if (disable_at_end) begin
      wait_cycle(slot_start(first + count - 1) + 10);
      apb_write(AddrCtrl, 0);

      // Refuse a static write until the last record has left
      apb_write(AddrTimeout, timeout_cycles, 1);
    end
  endtask

  // Settings changes and stalls tied to slots
  task automatic slot_actions(int slot);
    // Leave IRQ_STATUS to bank_switch_drop, whose own reads expect the bits of each switch, and
    // the APB port to the reads that jcal_switch and jcal_apb place in given cycles
    if (slot % 16 == 8 && test_name != "bank_switch_drop" && test_name != "jcal_switch" &&
        test_name != "jcal_apb") begin
      wait_cycle(slot_start(slot) + 40);
      service_irq();
    end
    case (test_name)
      "commit_slot": begin
        if (slot == 4) commit_sequence();
      end
      "jets_random": begin
        if (slot == 30) switch_jet_bank(2);
        if (slot == 70) switch_jet_bank(3);
      end
      "jets_settings": if (slot == 4) jet_settings_sequence();
      "ht_mht_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_ht_bank(slot / 12 + 1, slot % 36 == 30);
      "ht_mht_edges": begin
        if (slot == 4) ht_range_probes();
        if (slot > 0 && slot % 15 == 0 && slot < num_events - 10) switch_ht_bank(slot / 15, 0);
      end
      "ht_mht_switch": begin
        if (slot == 4) switch_ht_bank(1, 0);
        if (slot == 20) switch_ht_bank(2, 1);
        if (slot == 36) switch_ht_bank(3, 0);
        if (slot == 50) switch_ht_bank(4, 1);
      end
      "trkmet_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_pv_bank(slot / 12 + 1, slot % 36 == 30);
      "trkmet_pv_switch": begin
        if (slot == 4) switch_pv_bank(1, 0);
        if (slot == 20) switch_pv_bank(2, 1);
        if (slot == 36) switch_pv_bank(3, 0);
        if (slot == 50) switch_pv_bank(4, 1);
      end
      "backpressure_budget": begin
        if (slot == 2) begin
          // A burst of the whole budget, then the long-run budget on top of it for eight slots
          stall_plan[10] = BurstBudget;
          for (int record = 11; record <= 18; record++)
          stall_plan[record] = SlotCycles - RecordBeats;
          for (int record = 10; record <= 18; record++) budget_expect[record] = 0;

          // One cycle past: the trailer is on the bus at the check. Two past is the first burst
          // that cuts. Then a burst long enough to cut one record and drop the next.
          stall_plan[30] = BurstBudget + 1;
          stall_plan[42] = BurstBudget + 2;
          stall_plan[54] = StallBudget + SlotCycles + 2;
          budget_expect[30] = 0;
          budget_expect[42] = 1;
          budget_expect[54] = 1;
          budget_expect[55] = 2;
          $display("tb_top: bursts of %0d stall cycles keep a record whole, %0d cut it",
                   BurstBudget, BurstBudget + 2);
        end

        // Interrupt bits around the two cuts and the drop
        if (slot == 42 || slot == 54) probe_record_irq(slot, IrqRecordCut);
        if (slot == 55) probe_record_irq(slot, IrqRecordDrop);
      end
      "bank_switch_drop": if (slot == 2) switch_drop_sequence();
      "stall_check_late": if (slot == 2) stall_check_late_sequence();
      "iso_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_iso_bank(slot / 12 + 1, slot % 36 == 30);
      "iso_edges": begin
        if (slot == 4) iso_range_probes();
        if (slot == 20) switch_iso_bank(1, 0);
        if (slot == 40) switch_iso_bank(2, 1);
      end
      "iso_switch": begin
        if (slot == 4) switch_iso_bank(1, 0);
        if (slot == 20) switch_iso_bank(2, 1);
        if (slot == 36) switch_iso_bank(3, 0);
        if (slot == 50) switch_iso_bank(4, 1);
      end
      "iso_watchdog": if (slot == 2) iso_watchdog_sequence();
      "tau_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_tau_bank(slot / 12 + 1, slot % 36 == 30);
      "tau_edges": begin
        if (slot == 4) tau_range_probes();
        if (slot == 20) switch_tau_bank(1, 0);
        if (slot == 40) switch_tau_bank(2, 1);
        if (slot == 60) switch_tau_bank(3, 0);
      end
      "tau_switch": begin
        if (slot == 4) switch_tau_bank(1, 0);
        if (slot == 20) switch_tau_bank(2, 0);
        if (slot == 36) switch_tau_bank(3, 1);
        if (slot == 50) switch_tau_bank(4, 1);
      end
      "tau_watchdog": if (slot == 2) tau_watchdog_sequence();
      "jcal_random", "jcal_off", "jcal", "jcal_edges": if (slot == 2) jcal_switch_runs();
      "jcal_switch": if (slot == 2) jcal_switch_sequence();
      "jcal_apb": if (slot == 2) jcal_apb_sequence();
      "jcal_watchdog": begin
        if (slot == 2) jcal_watchdog_sequence();
        if (slot == 36) switch_jcal_bank(1, 0);
      end
      "topn_backpressure": begin
        if (slot == 2) topn_backpressure_plan();
        if (slot == num_events - 1) topn_busy_probe();
      end
      "topn_watchdog", "topn_watchdog_late": if (slot == 2) topn_watchdog_sequence();
      "topn_check_late": if (slot == 2) topn_check_late_sequence();
      "fault_silent": if (slot == 20) extra_sync = slot_start(20) + 20;
      "watchdog_lost_token", "watchdog_extra_token", "watchdog_repeat", "watchdog_switch":
      if (slot == 2) watchdog_sequence();
      "watchdog_extra_every", "watchdog_topn_token": if (slot == 2) watchdog_sequence();
      "backpressure_cut", "watchdog_backpressure": begin
        if (slot == 2 && test_name == "watchdog_backpressure") watchdog_sequence();
        if (slot == 20) begin
          stall_from  = slot_start(18) + latency + 20;
          stall_until = stall_from + 420;
        end
        if (slot == 45) begin
          stall_from  = slot_start(43) + latency + 10;
          stall_until = stall_from + 100;
        end
      end
      default: ;
    endcase
  endtask

  // Read and clear the interrupt status, as a handler would
  task automatic service_irq();
    bit [31:0] rdata;
    apb_read(AddrIrqStatus, rdata);
    if (rdata[NumIrq-1:0] != 0) apb_write(AddrIrqStatus, rdata);
  endtask
