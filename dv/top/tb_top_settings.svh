// Settings of each top-level test

  task automatic set_defaults();
    num_events = 200;
    latency = LatencyDefault;
    chain_pos = 2;
    cascade_window = 20;
    stall_permille = 100;
    relock = 4;
    timeout_cycles = 16;
    sat_policy = 0;
    stall_from = 0;
    stall_until = 0;
    topn_stall_permille = 100;
    topn_stall_from = 0;
    topn_stall_until = 0;
    phi_step = 409;
    link_id_map = 18'h2C688;
    link_enable_map = 6'h3F;
    case_dir = "dv/tests/cases";
    case (test_name)
      "clean_full": ;
      "clean_random", "random_init", "reset_mid", "fault_crc", "fault_short",
          "fault_lost_trailer", "fault_silent", "fault_skew", "fault_duplicate",
          "fault_lock_majority", "fault_overcap", "cascade_chain", "commit_slot",
          "watchdog_extra_token", "watchdog_repeat", "watchdog_switch":
      num_events = 80;
      "watchdog_lost_token": num_events = 88;
      "watchdog_extra_every": num_events = 104;
      "regs_busy_edge": begin
        num_events = 20;
        stall_permille = 0;
      end
      "status_stop": begin
        num_events = 16;
        stall_permille = 0;
      end
      "empty": begin
        num_events = 40;
        chain_pos  = 0;
      end
      "latency_min": begin
        num_events = 80;
        latency = LatencyMin;
        chain_pos = 0;
      end
      "latency_max": begin
        num_events = 80;
        latency = LatencyMax;
        chain_pos = 7;
        cascade_window = CascadeWindowMax;
      end
      "seam": num_events = 36;
      "jets_random", "jets_settings", "ht_mht_random": num_events = 120;
      "ht_mht_edges", "ht_mht_switch": num_events = 60;
      "trkmet_random": num_events = 120;
      "trkmet_pileup", "trkmet_pv_switch": num_events = 60;
      "trkmet_no_vertex": num_events = 30;
      "iso_random": num_events = 120;
      "iso_edges", "iso_switch": num_events = 60;
      "iso_seam": begin
        num_events = 48;
        phi_step   = 0;
      end
      "iso_watchdog": begin
        num_events = 60;
        latency = PipeDepth + IsoClearDelay;
      end
      "tau_random": num_events = 120;
      "tau_edges": num_events = 80;
      "tau_switch": num_events = 64;
      "tau_seam": begin
        num_events = 48;
        phi_step   = 0;
      end
      "tau_watchdog": num_events = 60;
      "tau_pileup": num_events = 64;
      "backpressure_budget": begin
        num_events = 70;
        stall_permille = 0;
      end
      "bank_switch_drop": begin
        num_events = 80;
        stall_permille = 0;
      end
      "stall_check_late": begin
        num_events = 56;
        stall_permille = 0;
      end
      "commit_timer_start", "sync_before_start", "counter_clear_edge": begin
        num_events = 16;
        stall_permille = 0;
      end
      "jets_ties": num_events = 48;
      "jets_saturated": num_events = 60;
      "jets_seam": begin
        num_events = 60;
        phi_step   = 0;
      end
      "fault_saturated": begin
        num_events = 60;
        sat_policy = 6'b010101;
      end
      "backpressure_cut", "watchdog_backpressure": begin
        num_events = 70;
        stall_permille = 30;
      end
      "throughput": begin
        num_events = 10000;
        stall_permille = 50;
      end
      "topn_random": num_events = 120;
      "topn_ties", "topn_few": num_events = 48;
      "topn_saturated": num_events = 60;
      "topn_backpressure": begin
        num_events = 70;
        stall_permille = 0;
      end
      "topn_watchdog": begin
        num_events = 60;
        latency = TopnClearLatency;
      end
      "topn_watchdog_late": begin
        num_events = 60;
        latency = TopnLateClearLatency;
      end
      "topn_check_late": begin
        num_events = 80;
        latency = LatencyMin;
        stall_permille = 0;
      end
      "watchdog_topn_token": num_events = 64;
      "jcal_random": num_events = 120;
      "jcal_edges": begin
        num_events = 100;
        phi_step   = 0;
      end
      "jcal_switch": num_events = JcalSwitchEvents;
      "jcal_apb": num_events = JcalApbEvents;
      "jcal_watchdog": num_events = 60;
      "jcal_off": begin
        num_events = 120;
        chain_pos  = 0;
      end
      "jcal": num_events = 60;
      "link_disable_owed", "cascade_pos_write": begin
        num_events = 16;
        stall_permille = 0;
        chain_pos = 0;
      end
      "reset_short_pulse": num_events = 24;
      default: begin
        $display("FAIL tb_top %s: unknown test", test_name);
        $fatal(1, "tb_top: unknown test %s", test_name);
      end
    endcase
    if (stall_permille == 0) topn_stall_permille = 0;
    if (test_name == "fault_lock_majority") relock = 3;
    if (test_name == "cascade_chain") chain_pos = 3;

    // Read-outs start two cycles before phase 0, so a clear abandons one in progress and the
    // next normal record comes P + 62 cycles after the clear
    if (test_name == "watchdog_extra_token") latency = PipeDepth + 190;
    if (test_name == "watchdog_extra_every") latency = PipeDepth + 190;

    // A disabled cluster link, and ids other than the link numbers
    if (test_name == "fault_crc") link_enable_map = 6'h3B;
    if (test_name == "fault_duplicate") link_id_map = {3'd1, 3'd6, 3'd0, 3'd7, 3'd2, 3'd5};
    void'($value$plusargs("events=%d", num_events));
    void'($value$plusargs("cases=%s", case_dir));
    if (num_events >= LongRunSlots && stall_permille > LongRunStallPermille)
      stall_permille = LongRunStallPermille;
  endtask

  function automatic string case_file();
    string prefix = Cfg == YmCfgFull ? "/" : "/reduced_";
    case (test_name)
      "clean_full", "latency_min", "latency_max", "fault_overcap", "throughput",
          "fault_skew", "backpressure_cut", "watchdog_backpressure", "backpressure_budget":
      return {case_dir, prefix, "full.txt"};
      "reset_short_pulse": return {case_dir, prefix, "full.txt"};
      "ht_mht_random", "ht_mht_switch": return {case_dir, prefix, "jets.txt"};
      "ht_mht_edges": return {case_dir, prefix, "ht_edges.txt"};
      "trkmet_pileup", "trkmet_pv_switch": return {case_dir, prefix, "trkmet_pileup.txt"};
      "trkmet_no_vertex": return {case_dir, prefix, "trkmet_no_vertex.txt"};
      "seam": return {case_dir, prefix, "seam.txt"};
      "jets_random", "jets_settings": return {case_dir, prefix, "jets.txt"};
      "jets_seam": return {case_dir, prefix, "jets_seam.txt"};
      "jets_ties": return {case_dir, prefix, "jets_ties.txt"};
      "jets_saturated": return {case_dir, prefix, "jets_saturated.txt"};
      "fault_saturated": return {case_dir, prefix, "saturated.txt"};
      "iso_random", "iso_switch", "iso_watchdog": return {case_dir, prefix, "iso.txt"};
      "iso_edges": return {case_dir, prefix, "iso_edges.txt"};
      "iso_seam": return {case_dir, prefix, "iso_seam.txt"};
      "topn_ties": return {case_dir, prefix, "topn_ties.txt"};
      "topn_few": return {case_dir, prefix, "topn_few.txt"};
      "topn_saturated": return {case_dir, prefix, "jets_saturated.txt"};
      "topn_backpressure": return {case_dir, prefix, "full.txt"};
      "tau_random", "tau_watchdog": return {TauCaseDir, "/tau.txt"};
      "tau_edges": return {TauCaseDir, "/tau_edges.txt"};
      "tau_seam": return {TauCaseDir, "/tau_seam.txt"};
      "tau_switch": return {TauCaseDir, "/tau_switch.txt"};
      "tau_pileup": return {case_dir, prefix, "taus.txt"};
      "jcal_edges": return {case_dir, prefix, "jcal_edges.txt"};
      "jcal_off": return {case_dir, prefix, "jets.txt"};
      default: return {case_dir, prefix, "random.txt"};
    endcase
  endfunction

  // Frames of the case file must fit the link caps of the build
  function automatic bit cases_fit();
    bit [63:0] objects[$];
    for (int event_index = 0; event_index < cases.num_events; event_index++) begin
      for (int link = 0; link < NumLinks; link++) begin
        cases.objects(event_index, link, 0, objects);
        if (objects.size() > model.link_cap(link)) begin
          $display("tb_top: case file event %0d has %0d objects on link %0d, above its cap %0d",
                   event_index, objects.size(), link, model.link_cap(link));
          return 0;
        end
      end
    end
    return 1;
  endfunction

  task automatic start_run();
    configure();
    $display("tb_top: configured at cycle %0d", model.cycle);
    enable_block();
    $display("tb_top: enabled, first slot starts at cycle %0d", first_start);
  endtask
