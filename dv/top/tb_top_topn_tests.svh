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
