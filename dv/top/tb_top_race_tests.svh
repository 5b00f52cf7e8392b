// Races at the timer start, the record start and a counter clear

  localparam int RaceSlots = 6;

  // Commits from two cycles before to two cycles after the timer start, each read twice
  localparam int CommitReach = 2;
  localparam int CommitReads = 5;
  localparam int CommitEventAhead = 1000;

  // Extra syncs around the start of a record on an idle bus and behind a stalled record
  localparam int SyncSlots = 24;
  localparam int SyncStall = 20;
  localparam int SyncRounds = 6;
  localparam bit SyncStalled[SyncRounds] = '{0, 0, 0, 1, 1, 1};
  localparam int SyncSlotOf[SyncRounds] = '{4, 6, 8, 12, 15, 18};
  localparam int SyncOffset[SyncRounds] = '{-2, -1, 1, -1, 0, 1};

  // Drop counters around a COUNTER_CLEAR: the kinds, their links and reasons, the clears from
  // ClearBefore cycles before the increment to one after, and the probe reads
  typedef enum int {
    ClearGarbage,
    ClearWindow,
    ClearSilent,
    ClearIncomplete,
    NumClearKinds
  } clear_kind_e;

  localparam int ClearLink[NumClearKinds] = '{2, 1, 4, 0};
  localparam int ClearReason[NumClearKinds] = '{14, 8, 15, 9};
  localparam string ClearNames[NumClearKinds] = '{
      "DROPS[2][GARBAGE]",
      "DROPS[1][WINDOW]",
      "DROPS[4][SILENT]",
      "DROPS[0][INCOMPLETE]"
  };
  localparam int ClearBefore = 5;
  localparam int ClearReadGap = 20;
  localparam int ProbeReads = 30;
  localparam int IncompleteObjects = 4;

  // Record port as the races see it: header, first offer and trailer of each slot
  bit [63:0] race_header[int];
  longint race_offer[int];
  longint race_trailer[int];
  bit race_open;
  int race_slot;

  always @(negedge clk) begin
    if (model == null || model.in_reset) begin
      race_open = 0;
    end else if (rec_tvalid_o === 1'b1) begin
      if (!race_open) begin
        race_open = 1;
        race_slot = int'(rec_tdata_o[31:16]);
        race_header[race_slot] = rec_tdata_o[63:0];
        race_offer[race_slot] = model.cycle + 1;
      end
      if (rec_tready_i === 1'b1 && rec_tlast_o === 1'b1) begin
        race_trailer[race_slot] = model.cycle + 1;
        race_open = 0;
      end
    end
  end

  function automatic void race_forget();
    race_header.delete();
    race_offer.delete();
    race_trailer.delete();
  endfunction

  // Wait until every record of the run has left and STATUS.busy has cleared
  task automatic race_wait_idle(string what);
    longint limit = model.cycle + latency + 8 * SlotCycles + 600;
    while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
    wait_cycle(model.cycle + 4);
    if (model.records.size() > 0 || model.busy())
      board.error($sformatf("%s still owes records at cycle %0d", what, model.cycle));
  endtask

  // STATUS after a COMMIT in cycle access, with the timer started in cycle start
  function automatic bit [31:0] commit_status(longint setup, longint start, longint access,
                                              bit bank_before);
    bit idle = access <= start;
    bit pending = idle ? setup == access + 1 : setup > access;
    bit flipped = idle && setup >= access + 2;
    return {27'b0, pending, bank_before ^ flipped, setup > start, 1'b0, setup >= start};
  endfunction

  // One run with a COMMIT at an offset from the timer start
  task automatic commit_start_round(int offset, int parity);
    bit [31:0] rdata, status, status_model, expected;
    bit err, bank_before, bank_event;
    longint start, access, setup, done_cycle;
    int commit_ticket, write_ticket;
    int read_tickets[$];

    apb_read_model(AddrStatus, status, status_model, setup);
    bank_before = status[3];
    if (status[4] || status[2] || status != status_model)
      board.error($sformatf("STATUS 0x%0h before the run, model 0x%0h", status, status_model));
    race_forget();
    first_event = event_of(RaceSlots);
    enable_block();
    start  = first_start;
    access = start + offset;
    $display("tb_top: timer starts at %0d, COMMIT at %0d (%0d from the start), bank %0d active",
             start, access, offset, bank_before);

    fork
      run_slots(0, RaceSlots, 1);
      begin
        // Queue the commit, STATUS reads back to back, then a banked write
        commit_ticket =
            apb_post(1, AddrCommit, 32'(first_event + 16'(CommitEventAhead)), 4'hF, access - 1);
        read_tickets.push_back(apb_post(0, AddrStatus, 0, 4'h0, access + 1 + parity));
        for (int index = 1; index < CommitReads; index++)
        read_tickets.push_back(apb_post(0, AddrStatus, 0, 4'h0, 0));
        write_ticket = apb_post(1, AddrMinDr2, 16, 4'hF, 0);

        apb_collect(commit_ticket, rdata, err, done_cycle, status_model, setup);
        if (err || done_cycle != access)
          board.error(
              $sformatf(
              "COMMIT completed at %0d with pslverr %b, planned at %0d", done_cycle, err, access));
        foreach (read_tickets[index]) begin
          apb_collect(read_tickets[index], status, err, done_cycle, status_model, setup);
          expected = commit_status(setup, start, access, bank_before);
          if (status != expected || status != status_model)
            board.error($sformatf(
                        "STATUS 0x%02h at %0d after the timer start, COMMIT at %0d, expected 0x%02h",
                        status,
                        setup - start,
                        offset,
                        expected
                        ));
        end
        apb_collect(write_ticket, rdata, err, done_cycle, status_model, setup);
        if (err != (access > start))
          board.error($sformatf(
                      "MIN_DR2 write at %0d after the timer start returned pslverr %b, COMMIT at %0d",
                      setup - start,
                      err,
                      offset
                      ));
      end
    join
    race_wait_idle($sformatf("commit run at %0d", offset));

    // Every event of the run uses the bank the commit left active
    bank_event = access <= start ? !bank_before : bank_before;
    for (int slot = 0; slot < RaceSlots; slot++) begin
      if (!race_header.exists(slot))
        board.error($sformatf("no record of slot %0d after a COMMIT at %0d", slot, offset));
      else if (race_header[slot][34] != bank_event)
        board.error($sformatf(
                    "record of slot %0d used bank %0d after a COMMIT at %0d, expected %0d",
                    slot,
                    race_header[slot][34],
                    offset,
                    bank_event
                    ));
    end

    // The switch is complete once the run is over, whichever way it went
    apb_read_model(AddrStatus, status, status_model, setup);
    if (status[4] || status[3] == bank_before || status != status_model)
      board.error($sformatf(
                  "STATUS 0x%0h after the run with a COMMIT at %0d, model 0x%0h",
                  status,
                  offset,
                  status_model
                  ));
  endtask

  task automatic commit_start_sweep();
    cycle_limit += 2 * (2 * CommitReach + 1) * 1500 + 4000;

    // Let the first switch complete, then fill the staging bank while the block is idle
    run_slots(0, RaceSlots, 1);
    race_wait_idle("first run");
    write_bank(1);
    for (int offset = -CommitReach; offset <= CommitReach; offset++)
      for (int parity = 0; parity < 2; parity++) commit_start_round(offset, parity);
    restart_block(RaceSlots);
  endtask

  // Start of a record: its first offer, or the cycle the trailer before it is accepted
  function automatic longint race_start(int slot);
    if (race_trailer.exists(slot - 1) && race_trailer[slot-1] >= slot_start(slot) + latency)
      return race_trailer[slot-1];
    return race_offer.exists(slot) ? race_offer[slot] : -1;
  endfunction

  longint sync_pulses[SyncRounds];

  // Extra syncs at planned cycles, with SYNC_ERRORS and IRQ_STATUS read after each
  task automatic sync_race_pulses();
    longint planned;
    int slot;
    for (int round = 0; round < SyncRounds; round++) begin
      slot = SyncSlotOf[round];
      planned = slot_start(slot) + latency;
      if (SyncStalled[round])
        planned = slot_start(slot - 1) + latency + RecordBeats - 1 + SyncStall;
      sync_pulses[round] = planned + SyncOffset[round];
      wait_cycle(sync_pulses[round] - 8);
      extra_sync = sync_pulses[round];
      $display("tb_top: record of slot %0d to start at %0d%s, extra sync at %0d (phase %0d)", slot,
               planned, SyncStalled[round] ? " behind a stall" : "", sync_pulses[round],
               (sync_pulses[round] - first_start) % SlotCycles);
      wait_cycle(sync_pulses[round] + 10);
      check_model_counter(AddrSyncErrors, "SYNC_ERRORS");
      service_irq();
    end
  endtask

  task automatic sync_race_sweep();
    longint start;
    bit [31:0] rdata;
    int slot;
    bit early;
    cycle_limit += SyncSlots * SlotCycles + 4000;
    for (int round = 0; round < SyncRounds; round++)
      if (SyncStalled[round]) stall_plan[SyncSlotOf[round]-1] = SyncStall;
    race_forget();
    fork
      run_slots(0, SyncSlots, 1);
      sync_race_pulses();
    join
    race_wait_idle("sync run");

    // Each sync belongs to the record that starts after it
    for (int round = 0; round < SyncRounds; round++) begin
      slot  = SyncSlotOf[round];
      start = race_start(slot);
      if (start < 0 || !race_header.exists(slot + 1)) begin
        board.error($sformatf("records of slots %0d and %0d not seen", slot, slot + 1));
        continue;
      end
      if (sync_pulses[round] - start != SyncOffset[round])
        board.error($sformatf(
                    "record of slot %0d started at %0d, planned %0d",
                    slot,
                    start,
                    sync_pulses[round] - SyncOffset[round]
                    ));
      early = sync_pulses[round] < start;
      $display("tb_top: sync %0d cycles from the start of slot %0d, sync_error %b then %b",
               sync_pulses[round] - start, slot, race_header[slot][37], race_header[slot+1][37]);
      if (race_header[slot][37] != early || race_header[slot+1][37] != !early)
        board.error($sformatf(
                    "sync %0d cycles from the start of record %0d: sync_error %b then %b, expected %b then %b",
                    sync_pulses[round] - start,
                    slot,
                    race_header[slot][37],
                    race_header[slot+1][37],
                    early,
                    !early
                    ));
    end
    apb_read(AddrSyncErrors, rdata);
    if (rdata != SyncRounds)
      board.error($sformatf("SYNC_ERRORS %0d after %0d extra syncs", rdata, SyncRounds));
    restart_block(SyncSlots);
  endtask

  // Queue a valid header, objects from the given cycles on and a trailer
  function automatic void race_frame(int link, longint header_at, int objects, int object_gap,
                                     longint trailer_at);
    bit [63:0] header = '0;
    bit [31:0] state;
    header[63:48] = HeaderMarker;
    header[42:40] = link_id_map[3*link+:3];
    header[11:0] = 12'(objects);
    state = ym_crc::update('1, RecordW'(header), 8);
    tx[link].push(header, 0, 1, header_at, 0);
    for (int index = 0; index < objects; index++) begin
      state = ym_crc::update(state, RecordW'(64'h1_0001), 8);
      tx[link].push(64'h1_0001, 0, 0, header_at + 1, object_gap);
    end
    tx[link].push({32'b0, ~state}, 1, 0, trailer_at, 0);
  endfunction

  // Cause one drop of a kind in the slot that starts at start; give its cycle and its count
  function automatic void clear_cause(clear_kind_e kind, longint start, output longint cause,
                                      output int amount);
    longint readout = start + latency - PipeDepth;
    amount = 1;
    case (kind)
      ClearGarbage: begin
        cause = start + 40;
        tx[2].push(64'h0123_4567_89AB_CDEF, 0, 0, cause, 0);
      end
      ClearWindow: begin
        cause = start + 41;
        race_frame(1, start + 40, 1, 0, start + 42);
      end
      ClearSilent: cause = readout;

      // Objects every 16 cycles from phase 28, and the trailer five cycles after the read-out
      default: begin
        cause  = readout;
        amount = IncompleteObjects;
        race_frame(0, readout - 16 * IncompleteObjects - 8, IncompleteObjects, 15, readout + 5);
      end
    endcase
  endfunction

  function automatic bit [11:0] clear_counter(clear_kind_e kind);
    return 12'(12'h400 + 64 * ClearLink[kind] + 4 * ClearReason[kind]);
  endfunction

  // Read the counter back to back around one drop, and give the last cycle that still holds the
  // old value
  task automatic clear_probe(clear_kind_e kind, int parity, output longint held_last,
                             output longint cause);
    bit [31:0] values[$];
    longint setups[$];
    int tickets[$];
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup, start;
    int amount;
    start = slot_start(current_slot() + 2);
    clear_cause(kind, start, cause, amount);
    tickets.push_back(apb_post(0, clear_counter(kind), 0, 4'h0, cause - 4 + parity));
    for (int index = 1; index < ProbeReads; index++)
      tickets.push_back(apb_post(0, clear_counter(kind), 0, 4'h0, 0));
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      values.push_back(rdata);
      setups.push_back(setup);
    end
    held_last = -1;
    for (int index = 1; index < values.size(); index++) begin
      if (values[index] == values[index-1]) continue;
      if (held_last >= 0 || values[index] != values[0] + amount)
        board.error($sformatf(
                    "%s went from %0d to %0d at %0d after one drop",
                    ClearNames[kind],
                    values[index-1],
                    values[index],
                    setups[index] - cause
                    ));
      held_last = setups[index-1];
    end
    if (held_last < 0)
      board.error(
          $sformatf(
          "%s did not move from %0d around the drop at %0d", ClearNames[kind], values[0], cause));
  endtask

  // COUNTER_CLEAR in the given cycle from a drop's increment, and the counter read afterwards
  task automatic clear_round(clear_kind_e kind, int delay, int offset);
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup, start, cause, access;
    int amount, clear_ticket, read_ticket;
    int expected;
    start = slot_start(current_slot() + 2);
    clear_cause(kind, start, cause, amount);
    access = cause + delay + offset;
    clear_ticket = apb_post(1, AddrCounterClear, 1, 4'hF, access - 1);
    read_ticket = apb_post(0, clear_counter(kind), 0, 4'h0, access + ClearReadGap);
    apb_collect(clear_ticket, rdata, err, done_cycle, model_word, setup);
    if (err || done_cycle != access)
      board.error(
          $sformatf(
          "COUNTER_CLEAR completed at %0d with pslverr %b, planned at %0d", done_cycle, err, access
          ));
    apb_collect(read_ticket, rdata, err, done_cycle, model_word, setup);

    // A clear keeps every increment in its own cycle or later
    expected = offset <= 0 ? amount : 0;
    $display("tb_top: %s reads %0d after a clear %0d cycles from its increment", ClearNames[kind],
             rdata, offset);
    if (rdata != expected)
      board.error($sformatf(
                  "%s reads %0d after a COUNTER_CLEAR %0d cycles from its increment, expected %0d",
                  ClearNames[kind],
                  rdata,
                  offset,
                  expected
                  ));
  endtask

  task automatic clear_edge_sweep();
    longint held_last[2];
    longint cause[2];
    int delay;
    cycle_limit += NumClearKinds * (ClearBefore + 4) * 2 * SlotCycles + 6000;
    for (int kind = 0; kind < NumClearKinds; kind++) begin
      // Find the increment of one drop from reads in every cycle around it
      for (int parity = 0; parity < 2; parity++)
      clear_probe(clear_kind_e'(kind), parity, held_last[parity], cause[parity]);
      if (held_last[0] < 0 || held_last[1] < 0) continue;
      delay = int'(held_last[0] - cause[0]);
      if (held_last[1] - cause[1] > delay) delay = int'(held_last[1] - cause[1]);
      if (held_last[0] - cause[0] + held_last[1] - cause[1] != 2 * delay - 1)
        board.error($sformatf(
                    "%s increments %0d and %0d cycles after its drop in two probes",
                    ClearNames[kind],
                    held_last[0] - cause[0],
                    held_last[1] - cause[1]
                    ));
      $display("tb_top: %s increments at the edge %0d cycles after its drop", ClearNames[kind],
               delay);

      // Clear from several cycles before that edge to the cycle after it
      for (int offset = -ClearBefore; offset <= 1; offset++)
      clear_round(clear_kind_e'(kind), delay, offset);
    end

    // Reset before the normal run, since the drop totals of the model are not cleared
    apb_write(AddrCtrl, 0);
    race_wait_idle("counter run");
    for (int link = 0; link < NumLinks; link++) tx[link].flush();
    reset_block(3);
    first_event = first_event + 16'd1000;
    start_run();
  endtask
