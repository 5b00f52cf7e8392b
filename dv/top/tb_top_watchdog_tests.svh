// Watchdog and commit sequences

  // Force one token net for one cycle, to remove its token or to add one
  task automatic upset(ym_stage_e stage, longint at, bit spurious);
    if (!model.add_upset(stage, at, spurious)) begin
      board.error(
          $sformatf(
          "%s token at %0d cannot be %s", StageNames[stage], at, spurious ? "added" : "removed"));
      return;
    end
    $display("tb_top: %s %s token at cycle %0d", spurious ? "adding a" : "removing the",
             StageNames[stage], at);
    wait_cycle(at - 1);
    if (model.cycle != at - 1) begin
      board.error($sformatf("upset at %0d is too late", at));
      return;
    end

    // The units' own checks assume every token arrives, so they rest until the pipeline is new.
    // The release tokens come after the last unit, so their upsets leave the checks on.
    if (stage != StageRelease && stage != StageTopn) begin
      $assertoff(0, u_dut);
      if (at + 2 * PipeDepth > asserts_resume) asserts_resume = at + 2 * PipeDepth;
    end
    if (spurious) force_token(stage, 1'b1);
    else force_token(stage, 1'b0);
    if (stage == StageJet) jet_upset_cycle = at;
    if (stage == StageJet && spurious) jet_cover_now[JetCovTokenSpurious] = 1;

    // Release before the drivers update, since a forced flop would otherwise skip its next value
    @(posedge clk);
    #0;
    if (model.cycle != at)
      board.error($sformatf("token forced in cycle %0d, not %0d", model.cycle, at));
`ifdef YM_NETLIST
    board.error("a netlist has no token nets to force");
`else
    case (stage)
      StageAlign:  release u_dut.align_token_valid;
      StageUnpack: release u_dut.unpack_token_valid;
      StageStore:  release u_dut.store_token_valid;
      StageLink:   release u_dut.link_token_valid;
      StageWeight: release u_dut.weight_token_valid;
      StageCand:   release u_dut.cand_token_valid;
      StageJet:    release u_dut.jets;
      StageMerge:  release u_dut.merge;
      StageMet:    release u_dut.met;
      StageTopn:   release u_dut.release_topn;
      default:     release u_dut.release_full;
    endcase
`endif
  endtask

  // Structs keep their present value apart from the valid bit
  task automatic force_token(ym_stage_e stage, bit value);
`ifndef YM_NETLIST
    case (stage)
      StageAlign:
      if (value) force u_dut.align_token_valid = 1'b1;
      else force u_dut.align_token_valid = 1'b0;
      StageUnpack:
      if (value) force u_dut.unpack_token_valid = 1'b1;
      else force u_dut.unpack_token_valid = 1'b0;
      StageStore:
      if (value) force u_dut.store_token_valid = 1'b1;
      else force u_dut.store_token_valid = 1'b0;
      StageLink:
      if (value) force u_dut.link_token_valid = 1'b1;
      else force u_dut.link_token_valid = 1'b0;
      StageWeight:
      if (value) force u_dut.weight_token_valid = 1'b1;
      else force u_dut.weight_token_valid = 1'b0;
      StageCand:
      if (value) force u_dut.cand_token_valid = 1'b1;
      else force u_dut.cand_token_valid = 1'b0;
      StageJet: begin
        jets_forced = u_dut.jets;
        jets_forced.valid = value;
        force u_dut.jets = jets_forced;
      end
      StageMerge: begin
        merge_forced = u_dut.merge;
        merge_forced.valid = value;
        force u_dut.merge = merge_forced;
      end
      StageMet: begin
        met_forced = u_dut.met;
        met_forced.valid = value;
        force u_dut.met = met_forced;
      end
      StageTopn:
      if (value) force u_dut.release_topn = 1'b1;
      else force u_dut.release_topn = 1'b0;
      default:
      if (value) force u_dut.release_full = 1'b1;
      else force u_dut.release_full = 1'b0;
    endcase
`endif
  endtask

  // Predicted cycle of one stage's token of the event of a slot, once its read-out has started
  task automatic find_token(int slot, ym_stage_e stage, output longint at);
    longint limit = slot_start(slot) + latency + 2 * SlotCycles;
    at = -1;
    wait_cycle(slot_start(slot) + latency - PipeDepth);
    while (at < 0 && model.cycle < limit) begin
      at = model.token_of_slot(slot, stage);
      if (at < 0) @(negedge clk);
    end
  endtask

  // Remove one stage's token of the event of a slot
  task automatic remove_token(int slot, ym_stage_e stage);
    longint at;
    find_token(slot, stage, at);
    $display("tb_top: slot %0d loses its %s token", slot, StageNames[stage]);
    upset(stage, at, 0);
  endtask

  // Add a spurious token of one stage between the tokens of a slot's event, or one cycle after
  // the release of its record
  task automatic add_token(int slot, ym_stage_e stage, bit after_release = 0);
    longint readout = slot_start(slot) + (latency - PipeDepth);
    longint close = readout + OffLocalSums + cascade_window + 3 * chain_pos;
    longint at;
    case (stage)
      StageMerge: at = close + MergeLatency + 8;
      StageMet: at = readout + OffLocalSums + 6;
      default: at = readout + StageOffset[stage] + 16;
    endcase
    if (after_release) at = slot_start(slot) + latency + 1;
    wait_cycle(readout + 1);
    if (after_release)
      $display(
          "tb_top: slot %0d gets a spurious %s token after its release", slot, StageNames[stage]
      );
    else $display("tb_top: slot %0d gets a spurious %s token", slot, StageNames[stage]);
    upset(stage, at, 1);
  endtask

  // After a clear: its count, and the interrupt status read and cleared
  task automatic after_clear();
    while (model.miss_pending) @(negedge clk);
    wait_cycle(model.cycle + 8);
    check_model_counter(AddrWatchdogCount, "WATCHDOG_COUNT");
    service_irq();
  endtask

  // Compare the STALE counters of every link with the model
  task automatic check_stale();
    bit [31:0] rdata;
    for (int link = 0; link < NumLinks; link++) begin
      apb_read(12'(12'h400 + 64 * link + 4 * ReasonStale), rdata);
      $display("tb_top: link %0d DROPS STALE = %0d", link, rdata);
      if (rdata < model.stale_drops[link] ||
          rdata > model.stale_drops[link] + model.stale_open[link])
        board.error($sformatf(
                    "link %0d DROPS STALE is %0d after the clear at %0d, expected %0d to %0d",
                    link,
                    rdata,
                    model.clear_cycles[$],
                    model.stale_drops[link],
                    model.stale_drops[link] + model.stale_open[link]
                    ));
    end
  endtask

  // Misses of the watchdog tests
  task automatic watchdog_sequence();
    case (test_name)
      "watchdog_lost_token": begin
        for (int stage = 0; stage <= StageRelease; stage++) begin
          remove_token(6 + 8 * stage, ym_stage_e'(stage));
          after_clear();
        end
      end
      "watchdog_extra_token": begin
        // Unmask only the watchdog, so irq_o follows its bit alone
        apb_write(AddrIrqMask, 32'(1) << IrqWatchdog);
        upset(StageRelease, slot_start(10) + 30, 1);
        after_clear();

        // A miss in the last cycle of a slot is cleared in the next one
        upset(StageRelease, slot_start(30) + SlotCycles - 1, 1);
        after_clear();
        apb_write(AddrIrqMask, 8'hFF);
      end
      "watchdog_extra_every": begin
        for (int stage = 0; stage <= StageRelease; stage++) begin
          add_token(6 + 8 * stage, ym_stage_e'(stage));
          after_clear();
          check_stale();
        end

        // Hit the record released two cycles before the clear while it is being sent, and
        // while it waits for sums that the clear will drop
        add_token(86, StageCand, 1);
        after_clear();
        check_stale();
        add_token(94, StageMet, 1);
        after_clear();
        check_stale();
      end
      "watchdog_repeat": begin
        remove_token(12, StageAlign);
        remove_token(13, StageAlign);
        after_clear();

        // A missing token in the cycle of the clear is not checked. Take the link token of the
        // first slot whose link step falls in the slot before the release of slot 28, so the
        // clear comes at that release.
        remove_token(28 + (PipeDepth - StageOffset[StageLink] - 1) / SlotCycles, StageLink);
        remove_token(28, StageRelease);
        if (model.clear_cycles[$] != slot_start(28) + latency)
          board.error($sformatf(
                      "clear at %0d, expected it at the release of slot 28 (%0d)",
                      model.clear_cycles[$],
                      slot_start(
                          28
                      ) + latency
                      ));
        after_clear();
      end
      "watchdog_switch": switch_sequence();
      "watchdog_topn_token": topn_token_sequence();
      "watchdog_backpressure": begin
        remove_token(23, StageAlign);
        after_clear();
        remove_token(43, StageMet);
        after_clear();
      end
      default: ;
    endcase
  endtask

  // Rounds of watchdog_topn_token, each moving the top-N release token of one slot by a shift
  // in cycles, where 0 removes it. At L = 384 the token comes 10 cycles before a phase 0, so a
  // shift of 10 puts the spurious token in the cycle of the clear and one of 30 after it.
  localparam int TopnTokenRounds = 6;
  localparam int TopnTokenFirst = 6;
  localparam int TopnTokenStep = 8;
  localparam int TopnTokenShift[TopnTokenRounds] = '{0, -1, 1, -40, 10, 30};

  longint topn_token_clears[$];

  // Remove or move the top-N release token of one slot's event
  task automatic move_topn_token(int slot, int shift);
    longint at;
    longint miss;
    longint clear;
    find_token(slot, StageTopn, at);
    if (at < 0) begin
      board.error($sformatf("slot %0d has no top-N release token to upset", slot));
      return;
    end
    miss  = shift < 0 ? at + shift : at;
    clear = next_phase0(miss);
    topn_token_clears.push_back(clear);
    if (at + shift > clear) topn_token_clears.push_back(next_phase0(at + shift));

    // Hold a top-N record on the bus across the clear: the slot's own record in the first round,
    // and in the second the record before it, so that the slot's record waits across the clear
    if (slot == TopnTokenFirst) topn_stall_plan[slot] = int'(clear - at) + 10;
    if (slot == TopnTokenFirst + TopnTokenStep)
      topn_stall_plan[slot-1] = int'(clear - at) + SlotCycles - 4;
    $display("tb_top: slot %0d top-N release token at %0d %s, clear due at %0d", slot, at,
             shift == 0 ? "removed" : $sformatf("moved by %0d", shift), clear);

    if (shift < 0) upset(StageTopn, at + shift, 1);
    upset(StageTopn, at, 0);
    if (shift > 0) upset(StageTopn, at + shift, 1);
  endtask

  task automatic topn_token_sequence();
    for (int round = 0; round < TopnTokenRounds; round++) begin
      move_topn_token(TopnTokenFirst + TopnTokenStep * round, TopnTokenShift[round]);
      after_clear();
      check_stale();
    end
  endtask

  // Each event lost to a clear sends an empty record, beside a top-N record that stands when it
  // was released by the clear and is empty otherwise. The first event read out at T - 1 or later
  // is whole in both streams, unless the next clear takes it.
  function automatic void check_topn_token_clears();
    ym_cover_e points[6] = '{
        CovTopnTokenLost,
        CovTopnTokenSpurious,
        CovTopnStandsMainEmpty,
        CovTopnEmpty,
        CovTopnClearOnBus,
        CovR22WatchdogRecovery
    };
    bit lost[int];
    if (model.clear_cycles.size() != topn_token_clears.size())
      board.error($sformatf("%0d clears, planned %0d", model.clear_cycles.size(),
                            topn_token_clears.size()));
    foreach (model.clear_cycles[index]) begin
      longint clear = model.clear_cycles[index];
      longint next_clear = -1;
      int standing = 0;
      int emptied = 0;
      int normal = -1;
      if (index + 1 < model.clear_cycles.size()) next_clear = model.clear_cycles[index+1];
      if (index < topn_token_clears.size() && clear != topn_token_clears[index])
        board.error($sformatf("clear at %0d, planned at %0d", clear, topn_token_clears[index]));

      // Lost events in both streams
      for (int slot = 0; slot < num_events; slot++) begin
        longint readout = slot_start(slot) + latency - PipeDepth;
        bit topn_released = slot_start(slot) + latency - TopnLead <= clear;
        if (normal < 0 && readout >= clear - 1) normal = slot;
        if (readout > clear - 2 || slot_start(slot) + latency <= clear || lost.exists(slot))
          continue;
        lost[slot] = 1;
        if (!checked_header.exists(slot) || !checked_header[slot][33])
          board.error($sformatf("slot %0d lost at %0d without an empty record", slot, clear));
        if (!topn_board.headers.exists(slot))
          board.error($sformatf("slot %0d lost at %0d without a top-N record", slot, clear));
        else if (topn_board.headers[slot][33] == topn_released)
          board.error($sformatf("slot %0d lost at %0d: top-N record %s, released %s the clear",
                                slot, clear, topn_board.headers[slot][33] ? "empty" : "not empty",
                                topn_released ? "by" : "after"));
        if (topn_released) standing++;
        else emptied++;
      end

      // Recovery, unless the next clear takes that event too
      if (normal >= 0 && next_clear >= 0 &&
          slot_start(normal) + latency - PipeDepth <= next_clear - 2 &&
          slot_start(normal) + latency > next_clear)
        normal = -1;
      if (normal >= 0 && (!checked_header.exists(normal) || checked_header[normal][33] ||
                          !topn_board.headers.exists(normal) || topn_board.headers[normal][33] ||
                          !topn_board.outcome.exists(normal) || topn_board.outcome[normal] != 0))
        board.error($sformatf("slot %0d after the clear at %0d not whole in both streams", normal,
                              clear));
      $display("tb_top: clear at %0d: %0d lost top-N records stand, %0d empty, %s", clear,
               standing, emptied, normal < 0 ? "the next event lost to the next clear" :
               $sformatf("slot %0d whole in both streams", normal));
      if (standing + emptied == 0)
        board.error($sformatf("clear at %0d lost no event", clear));
    end
    foreach (points[index])
    if (cover_count[points[index]] == 0)
      board.error($sformatf("cover %s not reached", CoverNames[points[index]]));
  endfunction

  // Switching events lost to a clear, named in time and late
  task automatic switch_sequence();
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    int target;
    wait (banks_ready);
    wait_pending_clear();
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written in its own slot", event_of(target));
    remove_token(target, StageWeight);
    after_clear();

    // The switch stays pending until the empty record of the switching event is released
    apb_write(AddrTrkCut, 0, 1);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (!rdata[4] || !expected[4])
      board.error($sformatf("STATUS 0x%0h before the switching event's release", rdata));
    wait_cycle(slot_start(target) + latency + 8);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[4] || expected[4] || rdata[3] != expected[3])
      board.error(
          $sformatf(
          "STATUS 0x%0h after the switching event's release, bank %0d expected", rdata, expected[3]
          ));

    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written after its read-out", event_of(target));
    remove_token(target + 1, StageAlign);
    after_clear();
    wait_pending_clear();
  endtask

  // Commits landing in the named slot and after its read-out
  task automatic commit_sequence();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    int target;
    wait (banks_ready);
    wait_pending_clear();
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    apb_write(AddrTrkCut, 0, 1);
    apb_access(0, AddrWtable, 0, 4'h0, 0, rdata, err, done_cycle);
    if (!err) board.error("weight table read while a switch is pending returned no error");
    $display("tb_top: commit for event %0d written in its own slot", event_of(target));
    wait_pending_clear();
    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written after its read-out", event_of(target));

    // Name an event that is never read out, so the switch completes when the block stops
    wait_pending_clear();
    target = current_slot() + 20000;
    apb_write(AddrCommit, event_of(target));
    apb_write(12'(AddrWtable + 4), 0, 1);
    $display("tb_top: commit for event %0d, which is never read out", event_of(target));
  endtask
