// Top-N sequences and checks

  function automatic bit topn_test();
    return test_name.len() > 5 && test_name.substr(0, 4) == "topn_";
  endfunction

  // Stall of the last top-N record, long past its main record
  localparam int TopnLastStall = 200;

  // Cycle after the read-out start at which a top-N list is written
  localparam int TopnListOffset = 208;

  // Bursts on the top-N port at and past its budgets, with the record port stalled at the same
  // time on the same slots
  task automatic topn_backpressure_plan();
    stall_plan[10] = BurstBudget;
    topn_stall_plan[10] = TopnStallBudget - TopnBeats;
    for (int record = 11; record <= 18; record++) begin
      stall_plan[record] = SlotCycles - RecordBeats;
      topn_stall_plan[record] = SlotCycles - TopnBeats;
    end
    for (int record = 10; record <= 18; record++) begin
      budget_expect[record] = 0;
      topn_budget_expect[record] = 0;
    end

    // Past the long-run budget after the burst: one cycle more leaves the trailer on the bus at
    // the check, and a second one in the next slot cuts
    topn_stall_plan[19] = SlotCycles - TopnBeats + 1;
    topn_stall_plan[20] = SlotCycles - TopnBeats + 1;
    stall_plan[19] = SlotCycles - RecordBeats;
    stall_plan[20] = SlotCycles - RecordBeats;
    topn_budget_expect[19] = 0;
    topn_budget_expect[20] = 1;
    budget_expect[19] = 0;
    budget_expect[20] = 0;

    // A record cut on its own port leaves the top-N record of its slot untouched
    stall_plan[36] = BurstBudget + 2;
    budget_expect[36] = 1;
    topn_budget_expect[36] = 0;

    // A header held from its first offer past the check is cut alone, and the next record is
    // whole once the port is ready again
    topn_stall_from = slot_start(62) + latency - TopnLead - 4;
    topn_stall_until = topn_stall_from + TopnStallBudget + 8;
    topn_budget_expect[62] = 1;
    topn_budget_expect[63] = 0;

    // No later slot needs the last list, so its record is never cut however long it waits
    topn_stall_plan[num_events-1] = TopnLastStall;
    topn_budget_expect[num_events-1] = 0;

    // One cycle past leaves the trailer on the bus at the check, two past cuts with the last
    // entry on the bus, and a longer burst cuts after the first entry and drops the next record
    topn_stall_plan[30] = TopnStallBudget - TopnBeats + 1;
    topn_stall_plan[42] = TopnStallBudget - TopnBeats + 2;
    topn_stall_plan[54] = TopnStallBudget + SlotCycles + 2;
    stall_plan[42] = BurstBudget + 2;
    stall_plan[54] = BurstBudget;
    topn_budget_expect[30] = 0;
    topn_budget_expect[42] = 1;
    topn_budget_expect[54] = 1;
    topn_budget_expect[55] = 2;
    budget_expect[42] = 1;
    budget_expect[54] = 0;
    $display("tb_top: top-N bursts of %0d stall cycles keep a record whole, %0d cut it",
             TopnStallBudget - TopnBeats, TopnStallBudget - TopnBeats + 2);
  endtask

  // The trailer of the last top-N record ends STATUS.busy. A static write with its access phase
  // in the cycle after it is refused, and STATUS read from the next cycle shows busy clear.
  task automatic topn_busy_probe();
    longint release_cycle = slot_start(num_events - 1) + latency - TopnLead;
    longint trailer = release_cycle + TopnLastStall + TopnBeats - 1;
    bit [31:0] rdata;
    bit [31:0] status;
    bit [31:0] status_model;
    bit [31:0] write_model;
    bit err;
    bit read_err;
    longint done_cycle;
    longint read_done;
    longint write_setup;
    longint setup;
    int write_ticket, read_ticket;

    // Queue both together, so the read follows the write without an idle cycle
    wait_cycle(trailer - 8);
    write_ticket = apb_post(1, AddrTimeout, 32'(timeout_cycles), 4'hF, trailer);
    read_ticket = apb_post(0, AddrStatus, 0, 4'h0, 0);
    apb_collect(write_ticket, rdata, err, done_cycle, write_model, write_setup);
    apb_collect(read_ticket, status, read_err, read_done, status_model, setup);
    if (topn_board.last_done != trailer)
      board.error($sformatf("last top-N trailer accepted at %0d, expected %0d",
                            topn_board.last_done, trailer));
    if (done_cycle != trailer + 1 || !err)
      board.error($sformatf("static write accessed at %0d returned pslverr %b, top-N trailer %0d",
                            done_cycle, err, trailer));
    if (setup != trailer + 2 || status[2] || status_model[2])
      board.error($sformatf("STATUS 0x%0h with its setup phase at %0d, top-N trailer %0d",
                            status, setup, trailer));
    $display("tb_top: last top-N trailer at %0d, %0d cycles after its main record's, ends busy",
             trailer, trailer - board.last_done);
  endtask

  // Planned outcome of every top-N stall burst, and the interrupt bits of the last ones
  task automatic check_topn_outcomes();
    bit [31:0] rdata;
    check_topn_plan();

    // The cut and the drop after the last interrupt service are still pending
    apb_read(AddrIrqStatus, rdata);
    if (rdata[IrqTopnDrop:IrqTopnCut] != 2'b11)
      board.error($sformatf("IRQ_STATUS 0x%02h at the end, expected topn_cut and topn_drop set",
                            rdata));
    else $display("tb_top: IRQ_STATUS 0x%02h shows the last top-N cut and drop", rdata);
  endtask

  function automatic void check_topn_plan();
    string names[3] = '{"whole", "cut", "dropped"};
    foreach (topn_budget_expect[slot]) begin
      if (!topn_board.outcome.exists(slot))
        board.error($sformatf("top-N record of slot %0d has no outcome", slot));
      else if (topn_board.outcome[slot] != topn_budget_expect[slot])
        board.error($sformatf("top-N record of slot %0d %s, expected it %s", slot,
                              names[topn_board.outcome[slot]], names[topn_budget_expect[slot]]));
      else
        $display("tb_top: top-N record of slot %0d %s after its stall burst", slot,
                 names[topn_budget_expect[slot]]);
    end
  endfunction

  // First phase 0 after a cycle
  function automatic longint next_phase0(longint at);
    return first_start + SlotCycles * ((at - first_start) / SlotCycles + 1);
  endfunction

  // Clears that land while a stalled top-N record is on the bus, in the release cycle of the
  // next one and before the release of the one after. A token removed before the rotation
  // brings the clear at the next phase 0.
  task automatic topn_watchdog_sequence();
    ym_stage_e stages[3] = '{StageAlign, StageUnpack, StageLink};
    for (int round = 0; round < 3; round++) begin
      int slot = 8 + 16 * round;
      longint readout = slot_start(slot) + (latency - PipeDepth);
      longint clear = next_phase0(readout + StageOffset[stages[round]]);
      int on_bus = int'((clear - 1 - first_start - (latency - TopnLead)) / SlotCycles);
      longint on_bus_release = slot_start(on_bus) + latency - TopnLead;
      topn_stall_plan[on_bus] = int'(clear - on_bus_release) + 16;
      topn_clears.push_back(clear);
      topn_clear_bus.push_back(on_bus);
      $display("tb_top: clear due at %0d with the top-N record of slot %0d on the bus", clear,
               on_bus);
      remove_token(slot, stages[round]);
      after_clear();
    end
  endtask

  // The stalled record and one released at the clear stand beside empty main records, and the
  // next one is empty in both streams, even when its list was written before the clear
  function automatic void check_topn_clears();
    foreach (topn_clears[index]) begin
      int on_bus = topn_clear_bus[index];
      int after = on_bus + 1;
      longint written;
      if (slot_start(after) + latency - TopnLead <= topn_clears[index]) after++;
      written = slot_start(after) + latency - PipeDepth + TopnListOffset;
      if (test_name == "topn_watchdog_late" && written > topn_clears[index])
        board.error($sformatf("slot %0d: list written at %0d, after the clear at %0d", after,
                              written, topn_clears[index]));
      for (int slot = on_bus; slot < after; slot++) begin
        if (!topn_board.headers.exists(slot) || topn_board.headers[slot][33] ||
            !checked_header.exists(slot) || !checked_header[slot][33])
          board.error($sformatf("slot %0d: expected a standing top-N record and an empty record",
                                slot));
      end
      if (!topn_board.headers.exists(after) || !topn_board.headers[after][33] ||
          !checked_header.exists(after) || !checked_header[after][33])
        board.error($sformatf("slot %0d: expected an empty top-N record and an empty record",
                              after));
      $display(
          "tb_top: clear at %0d: top-N of slots %0d to %0d stand, slot %0d empty in both streams",
          topn_clears[index], on_bus, after - 1, after);
    end
    foreach (topn_watchdog_cover[index]) begin
      if (test_name == "topn_watchdog_late" && topn_watchdog_cover[index] == CovTopnReleaseAtClear)
        continue;
      if (cover_count[topn_watchdog_cover[index]] == 0)
        board.error($sformatf("cover %s not reached", CoverNames[topn_watchdog_cover[index]]));
    end
  endfunction

  // Top-N records offered on an idle bus all come at L - 74
  function automatic void check_topn_latency();
    if (topn_board.latency_count == 0 || topn_board.latency_min != latency - TopnLead ||
        topn_board.latency_max != latency - TopnLead)
      board.error($sformatf("top-N latency %0d to %0d on %0d records, expected exactly %0d",
                            topn_board.latency_min, topn_board.latency_max,
                            topn_board.latency_count, latency - TopnLead));
    else
      $display("tb_top: top-N latency %0d = L - %0d on all %0d records offered on an idle bus",
               latency - TopnLead, TopnLead, topn_board.latency_count);
  endfunction

  // Cases a top-N test is built for must all reach the block
  function automatic void check_topn_cases();
    ym_cover_e points[$];
    case (test_name)
      "topn_random": points = '{CovTopnFull, CovTopnFew};
      "topn_ties":
      points = '{CovTopnTie, CovTopnTieInBeat, CovTopnTieAcrossBeats, CovTopnTieAtLast};
      "topn_few": points = '{CovTopnFew, CovTopnNone, CovTopnUnlocked};
      "topn_saturated": points = '{CovTopnSaturated, CovTopnTie};
      "topn_backpressure":
      points = '{CovTopnCut, CovTopnDrop, CovTopnStallAtBudget, CovTopnTrailerAtCheck,
                 CovTopnBothStalled};
      default: ;
    endcase
    foreach (points[index])
    if (cover_count[points[index]] == 0)
      board.error($sformatf("cover %s not reached", CoverNames[points[index]]));
  endfunction

  // Runs of topn_check_late. Slots s + 1 to s + 6 are not active, so the top-N check of slot s
  // applies from the cycle after the start of slot s + 8, and that of slot s - 1 from the cycle
  // after the start of slot s + 7. At L = 352 both come 235 cycles after the release instead of
  // 126. Each run takes 16 slots, so the interrupt service every 16 slots misses the decisions.
  localparam int TopnLateRuns = 4;
  localparam int TopnLateFirst = 12;
  localparam int TopnLateStep = 16;
  localparam int TopnLateGap = 6;

  // Flags expected in the header of the first top-N record sent after each run
  int topn_late_dropped[int];
  bit topn_late_cut[int];

  task automatic topn_check_late_sequence();
    int cuts = 0;
    int drops = 0;
    for (int run = 0; run < TopnLateRuns; run++) begin
      int slot = TopnLateFirst + TopnLateStep * run;
      int resume = slot + TopnLateGap + 1;
      longint release_cycle = slot_start(slot) + latency - TopnLead;
      longint check = slot_start(slot + TopnLateGap + 2) + 1;
      longint prev_check = slot_start(resume) + 1;
      longint model_check;
      longint model_prev_check;
      int burst = int'(check - release_cycle) - TopnBeats;

      // Plan the bursts: the trailer accepted in the last cycle before the check, the trailer
      // on the bus at the check, one cycle more, and the record before held past both checks
      topn_late_dropped[resume] = 0;
      topn_late_cut[resume] = 0;
      case (run)
        0, 1: begin
          topn_stall_plan[slot] = burst + run;
          topn_budget_expect[slot] = 0;
        end
        2: begin
          topn_stall_plan[slot] = burst + 2;
          topn_budget_expect[slot] = 1;
          topn_late_cut[resume] = 1;
          cuts++;
        end
        default: begin
          topn_stall_plan[slot-1] = int'(check - release_cycle) + SlotCycles + 8;
          topn_budget_expect[slot-1] = 1;
          topn_budget_expect[slot] = 2;
          topn_late_dropped[resume] = 1;
          topn_late_cut[resume] = 1;
          cuts++;
          drops++;
        end
      endcase
      $display("tb_top: slots %0d to %0d inactive, top-N check of slot %0d at release + %0d",
               slot + 1, slot + TopnLateGap, slot, check - release_cycle);
      topn_gap(slot);

      // Interrupt bits around the decisions
      case (run)
        0, 1: probe_irq_quiet(slot, check);
        2: probe_irq(slot, IrqTopnCut, check);
        default: begin
          probe_irq(slot - 1, IrqTopnCut, prev_check);
          probe_irq(slot, IrqTopnDrop, check);
        end
      endcase

      // Check cycles, counters and active slots once the run is over
      wait_cycle(slot_start(slot + TopnLateGap + 4));
      model_check = model.stall_check_cycle(slot, release_cycle + TopnStallBudget, NumTopnBuffers);
      model_prev_check = model.stall_check_cycle(slot - 1, release_cycle - SlotCycles +
                                                 TopnStallBudget, NumTopnBuffers);
      if (model_check != check || model_prev_check != prev_check)
        board.error($sformatf("model checks slots %0d and %0d at %0d and %0d, expected %0d and %0d",
                              slot - 1, slot, model_prev_check, model_check, prev_check, check));
      for (int later = slot; later <= resume; later++)
      if (model.slot_active[later] != (later == slot || later == resume))
        board.error($sformatf("slot %0d %s", later, model.slot_active[later] ? "active" :
                              "not active"));
      check_counter(AddrRecordCuts, 0, "RECORD_CUTS");
      check_counter(AddrRecordDrops, 0, "RECORD_DROPS");
      check_counter(AddrTopnCuts, cuts, "TOPN_CUTS");
      check_counter(AddrTopnDrops, drops, "TOPN_DROPS");
      service_irq();
    end
  endtask

  // Disable the block from slot s + 1 to s + 6 while the top-N records of slots s - 1 and s
  // are owed, so the timer runs on, locked and busy
  task automatic topn_gap(int slot);
    bit [31:0] rdata;
    bit [31:0] expected;
    bit err;
    longint done_cycle;
    longint setup;
    wait_cycle(slot_start(slot) + 2);
    apb_access(1, AddrCtrl, 0, 4'hF, slot_start(slot) + 10, rdata, err, done_cycle);
    if (err || done_cycle <= slot_start(slot) || done_cycle >= slot_start(slot + 1))
      board.error($sformatf("CTRL cleared at %0d, outside slot %0d", done_cycle, slot));

    wait_cycle(slot_start(slot + 1) + 4);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[4:0] != expected[4:0] || rdata[2:0] != 3'b111)
      board.error($sformatf("STATUS 0x%0h in inactive slot %0d, expected 0x%0h", rdata, slot + 1,
                            expected));

    apb_access(1, AddrCtrl, 1, 4'hF, slot_start(slot + TopnLateGap) + 10, rdata, err, done_cycle);
    if (err || done_cycle <= slot_start(slot + TopnLateGap) ||
        done_cycle >= slot_start(slot + TopnLateGap + 1))
      board.error($sformatf("CTRL set at %0d, outside slot %0d", done_cycle, slot + TopnLateGap));
  endtask

  // IRQ_STATUS cleared before a check that keeps the record whole, and read after it, where
  // neither top-N bit may be set
  task automatic probe_irq_quiet(int slot, longint decision);
    bit [31:0] rdata;
    bit [31:0] model_word;
    bit err;
    longint done_cycle;
    longint setup;
    int clear_ticket;
    int read_ticket;
    wait_cycle(decision - 16);
    clear_ticket = apb_post(1, AddrIrqStatus, 32'hFF, 4'hF, decision - 8);
    read_ticket = apb_post(0, AddrIrqStatus, 0, 4'h0, decision + 3);
    apb_collect(clear_ticket, rdata, err, done_cycle, model_word, setup);
    apb_collect(read_ticket, rdata, err, done_cycle, model_word, setup);
    if (rdata[IrqTopnDrop:IrqTopnCut] != 2'b00)
      board.error($sformatf("slot %0d: IRQ_STATUS 0x%02h %0d cycles after a check that keeps it",
                            slot, rdata, setup - decision));
    else
      $display("tb_top: slot %0d IRQ_STATUS 0x%02h at check + %0d", slot, rdata, setup - decision);
  endtask

  // Outcome of every burst, and the flags of the first top-N header after each run
  function automatic void check_topn_late_outcomes();
    ym_cover_e points[6] = '{
        CovTopnCheckPastBudget,
        CovTopnStallCheckLate,
        CovTopnCut,
        CovTopnDrop,
        CovTopnStallAtBudget,
        CovTopnTrailerAtCheck
    };
    check_topn_plan();
    foreach (topn_late_dropped[slot]) begin
      if (!topn_board.headers.exists(slot)) begin
        board.error($sformatf("no top-N record of slot %0d after the gap", slot));
        continue;
      end
      if (topn_board.headers[slot][55:48] != 8'(topn_late_dropped[slot]) ||
          topn_board.headers[slot][35] != topn_late_cut[slot])
        board.error($sformatf("top-N header of slot %0d shows %0d dropped, prev_truncated %b, %s",
                              slot, topn_board.headers[slot][55:48], topn_board.headers[slot][35],
                              $sformatf("expected %0d and %b", topn_late_dropped[slot],
                                        topn_late_cut[slot])));
      else
        $display("tb_top: top-N header of slot %0d shows %0d dropped and prev_truncated %b", slot,
                 topn_late_dropped[slot], topn_late_cut[slot]);
    end
    foreach (points[index])
    if (cover_count[points[index]] == 0)
      board.error($sformatf("cover %s not reached", CoverNames[points[index]]));
  endfunction
