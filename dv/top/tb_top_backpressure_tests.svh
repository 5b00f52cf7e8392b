// Backpressure checks

  // Planned outcome of a record's stall burst against its trailer
  function automatic void check_budget_outcome(ym_beat_t beats[$]);
    int slot = int'(beats[0][31:16]);
    bit truncated = beats[$][32];
    if (!budget_expect.exists(slot)) return;
    if (budget_expect[slot] == 2 || truncated != (budget_expect[slot] == 1))
      board.error($sformatf(
                  "record of slot %0d %s, expected it %s",
                  slot,
                  truncated ? "cut" : "whole",
                  budget_expect[slot] == 2 ? "dropped" : budget_expect[slot] == 1 ? "cut" : "whole"
                  ));
    else
      $display("tb_top: record of slot %0d %s after its stall burst, with %0d beats", slot,
               truncated ? "cut" : "whole", beats.size());
    budget_expect.delete(slot);
  endfunction

  // Bank switches whose records are dropped and cut
  task automatic switch_drop_sequence();
    bit [31:0] rdata;
    bit bank;
    int target;
    wait (banks_ready);
    wait_pending_clear();
    apb_read(AddrStatus, rdata);
    bank = !rdata[3];

    // Cut the record before the switching one, so the switching record behind it is dropped
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrIrqStatus, 32'hFF);
    apb_write(AddrCommit, event_of(target));
    stall_plan[target-1] = StallBudget + SlotCycles + 2;
    budget_expect[target-1] = 1;
    budget_expect[target] = 2;
    $display("tb_top: commit for event %0d written in its own slot, its record to be dropped",
             event_of(target));
    check_switch_status(!bank, "before the switching read-out");
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 40);
    pending_refusals(target, bank);
    probe_release(target, -2, 1, bank);
    check_switch_outcome(target, 1, 0, bank, 1, 1);

    // Name an event already read out, so the next one switches late and is cut
    wait_pending_clear();
    bank = !bank;
    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrIrqStatus, 32'hFF);
    apb_write(AddrCommit, event_of(target));
    target++;
    stall_plan[target] = BurstBudget + SlotCycles / 2;
    budget_expect[target] = 1;
    $display("tb_top: commit for event %0d written after its read-out, record of slot %0d to be cut",
             event_of(target - 1), target);
    check_switch_status(!bank, "before the late switching read-out");
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 40);
    pending_refusals(target, bank);
    probe_release(target, -1, 0, bank);
    check_switch_outcome(target, 0, 1, bank, 2, 1);
  endtask

  // STATUS with the switch pending, against the model
  task automatic check_switch_status(bit bank, string when);
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (!rdata[4] || rdata[3] != bank || rdata[4:3] != expected[4:3])
      board.error($sformatf(
                  "STATUS 0x%0h %s, expected bank %0d active with the switch pending, model 0x%0h",
                  rdata,
                  when,
                  bank,
                  expected
                  ));
  endtask

  // Accesses refused between the switching read-out and the release
  task automatic pending_refusals(int slot, bit bank);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    check_switch_status(bank, "after the switching read-out");
    apb_access(0, AddrWtable, 0, 4'h0, 0, rdata, err, done_cycle);
    if (!err) board.error("weight table read while a switch is pending returned no error");
    apb_write(AddrCommit, event_of(slot + 20), 1);
    apb_write(AddrLogOffset, 190, 1);
    if (model.cycle >= slot_start(slot) + latency - 20)
      board.error($sformatf("refusals of slot %0d ran up to its release", slot));
  endtask

  // STATUS reads and LOG_OFFSET writes set up around the release of a switching record, two
  // cycles apart, which is as close as the master runs them. The switch completes in the release
  // cycle and reads clear from the next, so a read set up in the release cycle still shows it
  // pending and a write set up then is refused.
  task automatic probe_release(int slot, int first_offset, bit first_write, bit bank);
    longint release_cycle = slot_start(slot) + latency;
    int ticket[4];
    bit write[4];
    longint planned[4];
    bit [31:0] rdata, expected;
    bit err, pending;
    longint done_cycle, setup;
    int offset;
    int written = -1;
    wait_cycle(release_cycle + first_offset - 12);
    if (apb_queue.size() > 0 || apb_state != 0)
      board.error($sformatf("APB busy before the release probes of slot %0d", slot));
    for (int index = 0; index < 4; index++) begin
      write[index] = first_write ^ index[0];
      planned[index] = release_cycle + first_offset + 2 * index;
      ticket[index] = apb_post(write[index], write[index] ? AddrLogOffset : AddrStatus,
                               32'(300 + index), write[index] ? 4'hF : 4'h0, planned[index]);
    end

    // Check each against the release and the model
    for (int index = 0; index < 4; index++) begin
      apb_collect(ticket[index], rdata, err, done_cycle, expected, setup);
      offset  = int'(setup - release_cycle);
      pending = setup <= release_cycle;
      if (setup != planned[index])
        board.error($sformatf("probe %0d set up at %0d, planned at %0d", index, setup,
                              planned[index]));
      if (write[index]) begin
        if (err != pending)
          board.error($sformatf(
                      "LOG_OFFSET write set up %0d cycles from the release of slot %0d returned pslverr %b",
                      offset,
                      slot,
                      err
                      ));
        if (!err) written = 300 + index;
        $display("tb_top: LOG_OFFSET write set up %0d cycles from the release of slot %0d, pslverr %b",
                 offset, slot, err);
      end else begin
        if (rdata[4] != pending || rdata[3] != bank || rdata[4:3] != expected[4:3])
          board.error($sformatf(
                      "STATUS 0x%0h set up %0d cycles from the release of slot %0d, expected bank %0d and pending %b, model 0x%0h",
                      rdata,
                      offset,
                      slot,
                      bank,
                      pending,
                      expected
                      ));
        $display("tb_top: STATUS 0x%0h set up %0d cycles from the release of slot %0d", rdata,
                 offset, slot);
      end
    end

    // Read back the staging copy, now the bank the switch left
    apb_read(AddrLogOffset, rdata);
    if (written < 0 || rdata != 32'(written))
      board.error($sformatf("LOG_OFFSET reads %0d after the release probes, expected %0d", rdata,
                            written));
  endtask

  // Records, interrupt bits and counters once the record after the switching one is checked
  task automatic check_switch_outcome(int slot, bit dropped, bit late, bit bank, int cuts,
                                      int drops);
    longint limit = slot_start(slot + 1) + latency + 4 * SlotCycles;
    bit [31:0] rdata;
    while (!checked_header.exists(slot + 1) && model.cycle < limit) @(negedge clk);
    if (!checked_header.exists(slot + 1)) begin
      board.error($sformatf("no correct record of slot %0d after the switch", slot + 1));
      return;
    end

    // Switching record dropped or cut, and the new bank after it
    if (dropped && checked_header.exists(slot))
      board.error($sformatf("switching record of slot %0d was sent", slot));
    if (!dropped && (!checked_header.exists(slot) || checked_header[slot][34] != bank ||
                     checked_header[slot][35] != late))
      board.error($sformatf("switching record of slot %0d missing or without bank %0d, late %b",
                            slot, bank, late));
    if (!checked_header.exists(slot - 1) || checked_header[slot-1][34] == bank)
      board.error($sformatf("record of slot %0d before the switch missing or with bank %0d",
                            slot - 1, bank));
    if (checked_header[slot+1][34] != bank || checked_header[slot+1][35])
      board.error($sformatf("record of slot %0d after the switch has header 0x%0h", slot + 1,
                            checked_header[slot+1]));
    if (checked_header[slot+1][47:40] != 8'(dropped))
      board.error($sformatf("record of slot %0d shows %0d dropped records, expected %0d",
                            slot + 1, checked_header[slot+1][47:40], dropped));
    if (!dropped && (!checked_prev_cut.exists(slot + 1) || !checked_prev_cut[slot+1]))
      board.error($sformatf("record of slot %0d does not show the cut before it", slot + 1));

    // Interrupt bits of the switch, kept since the clear before its commit
    apb_read(AddrIrqStatus, rdata);
    $display("tb_top: IRQ_STATUS 0x%0h after the switch of slot %0d", rdata, slot);
    if (rdata[IrqLateCommit] != late || !rdata[IrqRecordCut] || rdata[IrqRecordDrop] != dropped)
      board.error($sformatf(
                  "IRQ_STATUS 0x%0h after the switch of slot %0d, expected late_commit %b, record_cut 1, record_drop %b",
                  rdata,
                  slot,
                  late,
                  dropped
                  ));
    apb_write(AddrIrqStatus, 32'hFF);

    // Counters since reset
    check_counter(AddrRecordCuts, cuts, "RECORD_CUTS");
    check_counter(AddrRecordDrops, drops, "RECORD_DROPS");
    $display("tb_top: switch of slot %0d %s, bank %0d from the record after it", slot,
             dropped ? "with its record dropped" : "with its record cut", bank);
  endtask

  // IRQ_STATUS around the cut or drop decision of a record, made at release + StallBudget
  task automatic probe_record_irq(int slot, int irq_bit);
    probe_irq(slot, irq_bit, slot_start(slot) + latency + StallBudget);
  endtask

  localparam string IrqNames[NumIrq] = '{
      "sync_error",
      "late_commit",
      "record_cut",
      "record_drop",
      "cascade_incomplete",
      "watchdog",
      "topn_cut",
      "topn_drop"
  };

  // IRQ_STATUS around a cut or drop decision on either port. Every bit is cleared first, so
  // irq_o rises with this one. The bit must read clear with the setup phase before the decision
  // and set from the third cycle after it.
  task automatic probe_irq(int slot, int irq_bit, longint decision);
    int offsets[3] = '{-1, 1, 3};
    int tickets[3];
    int clear_ticket;
    string name = IrqNames[irq_bit];
    bit [31:0] rdata;
    bit [31:0] model_word;
    bit err;
    longint done_cycle;
    longint setup;

    // Queue the clear and the three reads back to back
    wait_cycle(decision - 16);
    clear_ticket = apb_post(1, AddrIrqStatus, 32'hFF, 4'hF, decision - 8);
    foreach (offsets[index])
    tickets[index] = apb_post(0, AddrIrqStatus, 0, 4'h0, decision + offsets[index]);
    apb_collect(clear_ticket, rdata, err, done_cycle, model_word, setup);

    // Compare each read with the decision cycle
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      if (setup < decision && rdata[irq_bit])
        board.error($sformatf(
                    "slot %0d: IRQ_STATUS.%s set at setup %0d, before its decision at %0d", slot,
                    name, setup, decision));
      else if (setup > decision + 2 && !rdata[irq_bit])
        board.error($sformatf(
                    "slot %0d: IRQ_STATUS.%s clear at setup %0d, %0d cycles after its decision",
                    slot, name, setup, setup - decision));
      else
        $display("tb_top: slot %0d IRQ_STATUS.%s reads %0d at decision %s%0d", slot, name,
                 rdata[irq_bit], setup < decision ? "-" : "+",
                 setup < decision ? decision - setup : setup - decision);
    end
  endtask

  // Gaps of one inactive slot in stall_check_late, each slot 12 of a run of 16, so that the
  // reads of the interrupt service every 16 slots stay clear of the decisions
  localparam int LateGaps = 3;
  localparam int LateGapFirst = 12;
  localparam int LateGapStep = 16;
  localparam ym_cover_e CoverLate[9] = '{
      CovStallCheckLate,
      CovTopnStallCheckLate,
      CovRecordCut,
      CovRecordDrop,
      CovTrailerAtCheck,
      CovTopnCut,
      CovTopnDrop,
      CovTopnTrailerAtCheck,
      CovTopnBothStalled
  };

  // Records and top-N records whose storage only the slot after a gap needs. Slot g is not
  // active, so the record of slot g - 4 is checked from the cycle after the start of slot g + 4
  // and the top-N record of slot g - 2 from 126 cycles after its release, once slot g + 2 has
  // started.
  task automatic stall_check_late_sequence();
    longint margin = 8 * SlotCycles - latency - StallBudget;
    int cuts = 0;
    int drops = 0;
    int topn_cuts = 0;
    int topn_drops = 0;
    for (int index = 0; index < LateGaps; index++) begin
      int gap = LateGapFirst + LateGapStep * index;
      longint record_check = slot_start(gap + 4) + 1;
      longint topn_check = slot_start(gap - 2) + latency - TopnLead + TopnStallBudget;
      case (index)
        0: begin
          // Trailer on the bus at the later check, which keeps the record whole
          stall_plan[gap-4] = BurstBudget + int'(margin) + 2;
          budget_expect[gap-4] = 0;
          topn_stall_plan[gap-2] = TopnStallBudget - TopnBeats + 2;
          topn_budget_expect[gap-2] = 1;
          topn_cuts++;
        end
        1: begin
          // One cycle more cuts the record, and a long top-N burst cuts the record before the
          // gap's and drops that one
          stall_plan[gap-4] = BurstBudget + int'(margin) + 3;
          budget_expect[gap-4] = 1;
          cuts++;
          topn_stall_plan[gap-3] = TopnStallBudget + SlotCycles + 2;
          topn_budget_expect[gap-3] = 1;
          topn_budget_expect[gap-2] = 2;
          topn_budget_expect[gap-1] = 0;
          topn_cuts++;
          topn_drops++;
        end
        default: begin
          // A record held behind a cut one until past the later check is dropped. The cut
          // record's trailer is accepted one cycle after that check, so the 57 beats of the next
          // record put its trailer on the bus in the cycle of its own check.
          stall_plan[gap-5] = StallBudget + SlotCycles + int'(margin) + 1;
          budget_expect[gap-5] = 1;
          budget_expect[gap-4] = 2;
          budget_expect[gap-3] = 0;
          cuts++;
          drops++;
          topn_stall_plan[gap-2] = TopnStallBudget - TopnBeats + 1;
          topn_budget_expect[gap-2] = 0;
        end
      endcase
      $display("tb_top: slot %0d to be inactive, checks of slot %0d at %0d and top-N slot %0d at %0d",
               gap, gap - 4, record_check, gap - 2, topn_check);
      late_gap(gap);

      // Interrupt bits at the two decisions made late
      case (index)
        0: probe_irq(gap - 2, IrqTopnCut, topn_check);
        1: begin
          probe_irq(gap - 4, IrqRecordCut, record_check);
          probe_irq(gap - 2, IrqTopnDrop, topn_check);
        end
        default: probe_irq(gap - 4, IrqRecordDrop, record_check);
      endcase

      // Counters once the records of the gap have left
      wait_cycle(slot_start(gap + 6));
      check_counter(AddrRecordCuts, cuts, "RECORD_CUTS");
      check_counter(AddrRecordDrops, drops, "RECORD_DROPS");
      check_counter(AddrTopnCuts, topn_cuts, "TOPN_CUTS");
      check_counter(AddrTopnDrops, topn_drops, "TOPN_DROPS");
      service_irq();
    end
  endtask

  // Disable for slot g alone while the records of the slots before it are owed
  task automatic late_gap(int gap);
    bit [31:0] rdata;
    bit [31:0] expected;
    bit err;
    longint done_cycle;
    longint setup;
    wait_cycle(slot_start(gap - 1) + 2);
    apb_access(1, AddrCtrl, 0, 4'hF, slot_start(gap - 1) + 10, rdata, err, done_cycle);
    if (err || done_cycle <= slot_start(gap - 1) || done_cycle >= slot_start(gap))
      board.error($sformatf("CTRL cleared at %0d, outside slot %0d", done_cycle, gap - 1));

    // Check that the timer runs on through the gap, still locked and busy
    wait_cycle(slot_start(gap) + 4);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[4:0] != expected[4:0] || rdata[2:0] != 3'b111)
      board.error($sformatf("STATUS 0x%0h in inactive slot %0d, expected 0x%0h", rdata, gap,
                            expected));
    apb_access(1, AddrCtrl, 1, 4'hF, slot_start(gap) + 10, rdata, err, done_cycle);
    if (err || done_cycle <= slot_start(gap) || done_cycle >= slot_start(gap + 1))
      board.error($sformatf("CTRL set at %0d, outside slot %0d", done_cycle, gap));
    wait_cycle(slot_start(gap + 1) + 1);
    if (!model.slot_active[gap-1] || model.slot_active[gap] || !model.slot_active[gap+1])
      board.error($sformatf("slots %0d to %0d not active, inactive and active", gap - 1, gap + 1));
    else $display("tb_top: slot %0d inactive, slot %0d active again", gap, gap + 1);
  endtask

  // Planned outcomes on both ports
  function automatic void check_late_outcomes();
    string names[3] = '{"whole", "cut", "dropped"};
    foreach (budget_expect[slot]) begin
      if (budget_expect[slot] != 2) continue;
      if (checked_header.exists(slot))
        board.error($sformatf("record of slot %0d sent, expected it dropped", slot));
      else if (!checked_header.exists(slot + 1) || checked_header[slot+1][47:40] != 8'd1)
        board.error($sformatf("record of slot %0d does not count the drop before it", slot + 1));
      else $display("tb_top: record of slot %0d dropped, counted by the next record", slot);
    end
    check_topn_plan();
    foreach (CoverLate[index])
    if (cover_count[CoverLate[index]] == 0)
      board.error($sformatf("cover %s not reached", CoverNames[CoverLate[index]]));
  endfunction
