// STATUS through a stop and a restart

  localparam int StopSlots = 8;
  localparam int StopRounds = 12;

  // The first run lasts until the second bank is written
  localparam int StopFirstSlots = 24;

  // Offsets from the later trailer that every kind of stop must read
  localparam int StopReachBefore = 3;
  localparam int StopReachAfter = 6;

  // Reads through a restart, past the read-out of the first slot
  localparam int StartReadMargin = 40;

  // One stop: the phase of the disable in the last slot, the stalls of the last record and of
  // the last top-N record, and whether the round cuts and drops a record on each port
  typedef struct {
    int disable_phase;
    int record_stall;
    int topn_stall;
    bit drop;
  } stop_plan_t;

  // Later trailer of the last slot: 0 the record, 1 the top-N record, 2 both in one cycle
  localparam string StopKinds[3] = '{"record later", "top-N later", "same cycle"};

  bit stop_covered[3][int];

  // A top-N stall of 113 cycles puts both trailers of the last slot in one cycle, 56 cycles
  // after the release
  function automatic stop_plan_t stop_plan(int round);
    case (round)
      0: return '{1, 0, 0, 0};
      1: return '{31, 1, 0, 0};
      2: return '{62, 7, 0, 0};
      3: return '{63, 8, 0, 0};
      4: return '{10, 0, 151, 0};
      5: return '{40, 0, 120, 0};
      6: return '{50, 0, 121, 0};
      7: return '{20, 0, 113, 0};
      8: return '{21, 3, 116, 0};
      9: return '{5, 0, 114, 0};
      10: return '{25, 1, 113, 0};
      default: return '{1, 0, 0, 1};
    endcase
  endfunction

  function automatic int stop_slots(int round);
    return round == 0 ? StopFirstSlots : StopSlots;
  endfunction

  // Queue reads of STATUS back to back from a setup phase on, and collect them
  task automatic status_reads(longint first_setup, int count, output bit [31:0] values[$],
                              output longint setups[$]);
    int tickets[$];
    bit [31:0] rdata, model_word;
    bit err;
    longint done_cycle, setup;
    values.delete();
    setups.delete();
    tickets.push_back(apb_post(0, AddrStatus, 0, 4'h0, first_setup));
    for (int index = 1; index < count; index++)
      tickets.push_back(apb_post(0, AddrStatus, 0, 4'h0, 0));
    foreach (tickets[index]) begin
      apb_collect(tickets[index], rdata, err, done_cycle, model_word, setup);
      values.push_back(rdata);
      setups.push_back(setup);
    end
    for (int index = 1; index < setups.size(); index++)
      if (setups[index] != setups[index-1] + 2)
        board.error($sformatf("STATUS reads not back to back at %0d", setups[index]));
  endtask

  // Enable, and read STATUS from the enable through the first slot start and its read-out
  task automatic status_start(int slots, int count, int round);
    bit [31:0] values[$];
    longint setups[$];
    longint readout;
    longint first_set[3] = '{-1, -1, -1};
    longint last_clear[3] = '{-1, -1, -1};
    first_event = event_of(slots);
    enable_block();
    readout = first_start + latency - PipeDepth;
    $display("tb_top: enabled again, first slot starts at %0d, read-out at %0d", first_start,
             readout);
    fork
      run_slots(0, count, 0);
      status_reads(model.cycle + 2 + round % 2,
                   int'((readout + StartReadMargin - model.cycle) / 2), values, setups);
    join

    // Check the order of the bits against the slot start and the read-out
    foreach (values[index]) begin
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        if (values[index][bit_index] && first_set[bit_index] < 0)
          first_set[bit_index] = setups[index];
        if (!values[index][bit_index] && first_set[bit_index] < 0)
          last_clear[bit_index] = setups[index];
      end
      if (setups[index] < first_start && values[index][2:0] != 0)
        board.error($sformatf("STATUS 0x%0h at %0d, before the first slot start %0d",
                              values[index], setups[index], first_start));
      if (setups[index] >= first_start && !values[index][0])
        board.error($sformatf("STATUS 0x%0h at phase %0d of the first active slot (%0d)",
                              values[index], setups[index] - first_start, setups[index]));
      if (setups[index] == first_start && values[index][2])
        board.error($sformatf("STATUS 0x%0h at phase 0 of the first active slot (%0d), busy set",
                              values[index], setups[index]));
      if (setups[index] > first_start && !values[index][2])
        board.error($sformatf("STATUS 0x%0h at phase %0d of the first active slot (%0d), busy clear",
                              values[index], setups[index] - first_start, setups[index]));
      if (setups[index] < readout && values[index][1])
        board.error($sformatf("STATUS 0x%0h at %0d, locked before the first read-out %0d",
                              values[index], setups[index], readout));
      if (setups[index] >= readout + ReadoutCycles && !values[index][1])
        board.error($sformatf("STATUS 0x%0h at %0d, not locked after the first read-out at %0d",
                              values[index], setups[index], readout));
    end
    $display("tb_top: slot start at %0d, running clear at %0d and set at %0d, busy %0d and %0d",
             first_start, last_clear[0], first_set[0], last_clear[2], first_set[2]);
    $display("tb_top: read-out at %0d, locked read clear at %0d and set at %0d", readout,
             last_clear[1], first_set[1]);
  endtask

  // Disable in the last slot, then read STATUS through the stop and the unlock
  task automatic status_stop_round(int round);
    stop_plan_t plan = stop_plan(round);
    int last = stop_slots(round) - 1;
    int kind, drops, topn_drops, offset;
    longint release_cycle;
    longint predicted, first_read, stop, record_done, topn_done;
    bit [31:0] values[$];
    bit [31:0] expected;
    bit [31:0] rdata;
    longint setups[$];
    bit err;
    longint done_cycle;

    // Stall both ports, and cut and drop a record on each in the round that plans it
    drops = board.records_dropped;
    topn_drops = topn_board.records_dropped;
    if (plan.record_stall > 0) stall_plan[last] = plan.record_stall;
    if (plan.topn_stall > 0) topn_stall_plan[last] = plan.topn_stall;
    if (plan.drop) begin
      stall_plan[last-5] = StallBudget + SlotCycles + 2;
      topn_stall_plan[last-3] = TopnStallBudget + SlotCycles + 2;
    end
    if (round == 0) begin
      fork
        run_slots(0, StopFirstSlots, 0);
        finish_banks();
      join
    end else begin
      status_start(stop_slots(round - 1), StopSlots, round);
    end
    release_cycle = slot_start(last) + latency;

    // Disable at the planned phase of the last slot
    wait_cycle(slot_start(last) + plan.disable_phase - 8);
    apb_access(1, AddrCtrl, 0, 4'hF, slot_start(last) + plan.disable_phase - 1, rdata, err,
               done_cycle);
    if (done_cycle != slot_start(last) + plan.disable_phase)
      board.error($sformatf("CTRL write at %0d, planned at phase %0d of the slot at %0d",
                            done_cycle, plan.disable_phase, slot_start(last)));

    // Read back to back from well before the later trailer, with the parity of the reads
    // against it changing from round to round
    predicted = release_cycle + RecordBeats - 1 + plan.record_stall;
    if (plan.drop) predicted += SlotCycles;
    if (release_cycle - TopnLead + TopnBeats - 1 + plan.topn_stall > predicted)
      predicted = release_cycle - TopnLead + TopnBeats - 1 + plan.topn_stall;
    first_read = release_cycle + 20;
    if ((predicted - first_read) % 2 != round % 2) first_read++;
    wait_cycle(first_read - 8);
    status_reads(first_read, int'((predicted + 40 - first_read) / 2), values, setups);

    // Find the later trailer once both ports are idle
    while (model.busy() && model.cycle < predicted + 8 * SlotCycles) @(negedge clk);
    wait_cycle(model.cycle + 8);
    if (model.busy()) begin
      board.error($sformatf("round %0d still owes records at cycle %0d", round, model.cycle));
      return;
    end
    record_done = board.last_done;
    topn_done = topn_board.last_done;
    stop = record_done > topn_done ? record_done : topn_done;
    kind = record_done > topn_done ? 0 : record_done < topn_done ? 1 : 2;
    $display("tb_top: stop round %0d, disable at phase %0d, trailers at %0d and %0d (%s)", round,
             plan.disable_phase, record_done, topn_done, StopKinds[kind]);
    $display("tb_top: later trailer at phase %0d", (stop - first_start) % SlotCycles);
    if (stop != predicted)
      $display("tb_top: later trailer at %0d, %0d cycles from its prediction", stop,
               stop - predicted);

    // Busy, running and locked clear from the second, third and fourth cycle after the trailer
    if (setups[0] > stop - StopReachBefore || setups[$] < stop + StopReachAfter)
      board.error($sformatf("STATUS reads from %0d to %0d miss the stop at %0d", setups[0],
                            setups[$], stop));
    foreach (values[index]) begin
      offset = int'(setups[index] - stop);
      expected = {27'b0, 1'b0, values[index][3], offset < 2, offset < 4, offset < 3};
      if (values[index] != expected)
        board.error($sformatf("STATUS 0x%0h %0d cycles after the later trailer, expected 0x%0h",
                              values[index], offset, expected));
      if (offset >= -StopReachBefore && offset <= StopReachAfter) stop_covered[kind][offset] = 1;
    end

    // The timer still runs in the first cycle that is not busy, so its phase 0 counts
    apb_read(AddrSlotCount, rdata);
    if (rdata != 32'(16'((stop + 2 - first_start) / SlotCycles)))
      board.error($sformatf("SLOT_COUNT %0d after a stop at %0d, slot start %0d", rdata, stop,
                            first_start));
    check_model_counter(AddrSlotCount, "SLOT_COUNT");

    // Require the planned cut and drop on each port
    if (plan.drop && (board.records_dropped != drops + 1 ||
                      topn_board.records_dropped != topn_drops + 1))
      board.error($sformatf("round %0d dropped %0d records and %0d top-N records, not one each",
                            round, board.records_dropped - drops,
                            topn_board.records_dropped - topn_drops));
    if (stall_plan.size() > 0 || topn_stall_plan.size() > 0)
      board.error($sformatf("round %0d left %0d record and %0d top-N stall bursts unused", round,
                            stall_plan.size(), topn_stall_plan.size()));
  endtask

  // Every stop plan, then a check that each kind of stop was read at every offset
  task automatic status_stop_sweep();
    for (int round = 0; round < StopRounds; round++) status_stop_round(round);
    for (int kind = 0; kind < 3; kind++)
      for (int offset = -StopReachBefore; offset <= StopReachAfter; offset++)
        if (!stop_covered[kind].exists(offset))
          board.error($sformatf("no STATUS read %0d cycles after the later trailer (%s)", offset,
                                StopKinds[kind]));
  endtask
