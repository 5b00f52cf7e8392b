// Link disable, chain position and short reset sequences

  localparam int OwedFirstSlots = 10;
  localparam int OwedSlots = 3;
  localparam int OwedLostSlots = 4;
  localparam int OwedObjects = 12;

  // A slow frame sends an object every OwedGap + 1 cycles, and the disable lands after
  // OwedBeforeDisable of them
  localparam int OwedGap = 6;
  localparam int OwedBeforeDisable = 4;

  localparam int HandoverSlots = 4;
  localparam int HandoverSecond = 20;

  localparam int PulseSlots = 6;
  localparam int PulseSlot = 4;
  localparam int PulseRounds = 11;
  localparam int PulseOffsets[PulseRounds] = '{10, 40, 60, 72, 84, 96, 108, 120, 130, 170, 240};

  // Wait until the timer has stopped after the last record of a run
  task automatic wait_stopped();
    longint limit = model.cycle + latency + 10 * SlotCycles;
    while ((model.busy() || model.running) && model.cycle < limit) @(negedge clk);
    wait_cycle(model.cycle + 8);
    if (model.busy() || model.running)
      board.error($sformatf("block still busy or running at cycle %0d", model.cycle));
  endtask

  // Link words that carry no header or trailer flag, so any value is an object
  function automatic void owed_objects(int count, ref bit [63:0] objects[$]);
    objects.delete();
    for (int index = 0; index < count; index++)
    objects.push_back({$urandom, $urandom} & 64'h000F_FFFF_FFFF_FFFF);
  endfunction

  // Queue a frame on a link while the timer is stopped, so its objects are WINDOW drops
  task automatic send_stopped_frame(int link, int count, int gap, output longint start);
    bit [63:0] objects[$];
    ym_frame_plan_t plan = '{skew: 0, fault: FrameNormal, param: 0, gap: 0};
    if (gap > 0) begin
      plan.fault = FrameSlow;
      plan.param = gap;
    end
    owed_objects(count, objects);
    start = model.cycle + 4;
    tx[link].send_frame(link_id_map[3*link+:3], 16'h5A00 + 16'(count), objects, start, plan);
  endtask

  task automatic write_link_enable(bit [5:0] map);
    apb_write(AddrLinkEnable, 32'(map));
    $display("tb_top: LINK_ENABLE 0x%02h at cycle %0d", map, model.cycle);
  endtask

  // Objects of one link in the frame that send_slot gives a slot of a run
  function automatic int slot_objects(int slot, int link);
    bit [63:0] objects[$];
    cases.objects(slot % cases.num_events, link, (slot / cases.num_events) * phi_step, objects);
    return objects.size();
  endfunction

  // Check the model's first record of a run against the objects the test counted for link 0,
  // and hand it to the scoreboard, which compares the record port with it
  task automatic check_owed(string label, int link, int owed, bit enabled);
    ym_record record = null;
    int expected;
    bit [7:0] faults;
    wait_cycle(first_start + model.delay_d() + 2);
    foreach (model.records[index])
      if (model.records[index].slot == 0) record = model.records[index];
    if (record == null) begin
      board.error($sformatf("%s: no record for the first slot of the run", label));
      return;
    end
    expected = owed + (enabled ? slot_objects(0, link) : 0);
    faults   = record.beats[BeatStatus][32*link+:8];
    $display("tb_top: %s, link %0d of the first record received %0d, dropped %0d, faults 0x%02h",
             label, link, record.received[link], record.dropped[link], faults);
    if (record.received[link] != expected)
      board.error($sformatf(
                  "%s: model received %0d on link %0d, expected %0d",
                  label,
                  record.received[link],
                  link,
                  expected
                  ));
    if (!enabled && (record.dropped[link] != owed || faults != 0))
      board.error($sformatf(
                  "%s: model dropped %0d with faults 0x%02h on link %0d, expected %0d",
                  label,
                  record.dropped[link],
                  faults,
                  link,
                  owed
                  ));
  endtask

  // One run of a few slots, with the first record checked for the objects owed to it
  task automatic owed_run(string label, int slots_before, int link, int owed, bit enabled);
    restart_block(slots_before);
    fork
      run_slots(0, OwedSlots, 1);
      check_owed(label, link, owed, enabled);
    join
    wait_stopped();
  endtask

  task automatic link_disable_sequence();
    longint start;
    int owed, lost;
    fork
      run_slots(0, OwedFirstSlots, 1);
      finish_banks();
    join
    wait_stopped();

    // Disable link 0 with objects waiting and one frame half received
    $display("tb_top: objects wait on link 0, which is disabled in mid-frame");
    send_stopped_frame(0, OwedObjects, 0, start);
    wait_cycle(start + OwedObjects + 8);
    send_stopped_frame(0, OwedObjects, OwedGap, start);
    apb_write_at(AddrLinkEnable, 32'h3E, start + (OwedGap + 1) * OwedBeforeDisable + 3);
    wait_cycle(start + (OwedGap + 1) * (OwedObjects + 2));
    owed_run("disabled link", OwedFirstSlots, 0, OwedObjects + OwedBeforeDisable, 0);

    // Enable it again before the next read-out
    $display("tb_top: link 0 disabled and enabled again while objects wait");
    write_link_enable(6'h3F);
    send_stopped_frame(0, OwedObjects, 0, start);
    wait_cycle(start + OwedObjects + 8);
    write_link_enable(6'h3E);
    write_link_enable(6'h3F);
    owed_run("enabled again", OwedSlots, 0, OwedObjects, 1);

    // Disable another link while objects wait on link 0
    $display("tb_top: link 1 disabled while objects wait on link 0");
    send_stopped_frame(0, OwedObjects, 0, start);
    wait_cycle(start + OwedObjects + 8);
    write_link_enable(6'h3D);
    owed_run("other link disabled", OwedSlots, 0, OwedObjects, 1);

    // Lose every event of a run to a clear, then disable link 0 before the next read-out
    $display("tb_top: the events of a run are lost to a clear, then link 0 is disabled");
    write_link_enable(6'h3F);
    restart_block(OwedSlots);
    fork
      run_slots(0, OwedLostSlots, 1);
      remove_token(OwedLostSlots - 1, StageAlign);
    join
    wait_stopped();
    lost = 0;
    for (int slot = 0; slot < OwedLostSlots; slot++) lost += slot_objects(slot, 0);
    write_link_enable(6'h3E);
    owed_run("carried through a clear", OwedLostSlots, 0, lost, 0);
    write_link_enable(6'h3F);
  endtask

  // Write with its access phase in a given cycle
  task automatic apb_write_at(bit [11:0] addr, bit [31:0] data, longint access);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    apb_access(1, addr, data, 4'hF, access - 1, rdata, err, done_cycle);
    $display("tb_top: 0x%08h written to 0x%03h in cycle %0d", data, addr, done_cycle);
    if (err) board.error($sformatf("write of 0x%0h to 0x%03h refused", data, addr));
    if (done_cycle != access)
      board.error($sformatf("access phase at %0d, planned at %0d", done_cycle, access));
  endtask

  function automatic ym_casc_bits_t handover_partial(bit [15:0] number);
    ym_cascade_t value = '0;
    value.valid = 1;
    value.event_num = number;
    value.sums.px = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.py = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.sum = SumPtW'($urandom_range(200000, 60000));
    value.ht.px = HtSumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.py = HtSumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.sum = HtSumPtW'($urandom_range(60000, 1));
    value.trk.px = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.py = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.sum = SumPtW'($urandom_range(60000, 1));
    value.vtx_missing = $urandom_range(1, 0);
    return ym_casc_bits_t'(value);
  endfunction

  task automatic read_discards(output bit [31:0] count);
    bit [31:0] expected;
    longint setup;
    apb_read_model(AddrCascadeDiscards, count, expected, setup);
    $display("tb_top: CASCADE_DISCARDS = %0d at %0d, model %0d", count, setup, expected);
    if (count != expected)
      board.error($sformatf("CASCADE_DISCARDS is %0d, expected %0d at %0d", count, expected, setup
                  ));
  endtask

  // Require the model's count of discards to have moved as the rule states
  function automatic void check_discard_step(string label, int model_before, int step);
    if (model.cascade_discards != model_before + step)
      board.error($sformatf(
                  "%s: model counted %0d discards, expected %0d",
                  label,
                  model.cascade_discards - model_before,
                  step
                  ));
  endfunction

  task automatic handover_run();
    restart_block(HandoverSlots);
    run_slots(0, HandoverSlots, 1);
    wait_stopped();
  endtask

  // CHAIN_POS written with a partial in its access cycle or the next. The first partial carries
  // the number of the next run's first event, so a partial held by the write merges there.
  task automatic handover_write(int position, int apart);
    bit [31:0] discards;
    int model_before;
    string label = $sformatf(
        "CHAIN_POS %0d to %0d, partial %0d cycles after the write", chain_pos, position, apart
    );
    longint access;
    bit [15:0] number = event_of(HandoverSlots);
    $display("tb_top: %s", label);
    read_discards(discards);
    model_before = model.cascade_discards;
    access = model.cycle + 40;
    upstream.push(access + apart, handover_partial(number));
    if (position > 0) upstream.push(access + HandoverSecond, handover_partial(number + 16'd77));
    apb_write_at(AddrChainPos, 32'(position), access);
    chain_pos = position;
    wait_cycle(access + HandoverSecond + 10);
    read_discards(discards);
    check_discard_step(label, model_before, position > 0 ? 1 : 0);
    handover_run();
  endtask

  // A partial held while CHAIN_POS is 1, then CHAIN_POS 0 and a run, which discards it
  task automatic handover_held(bit matching);
    bit [31:0] discards;
    int model_before;
    string label = matching ? "held partial of the first event" : "held partial of another event";
    bit [15:0] number = event_of(HandoverSlots) + (matching ? 16'd0 : 16'd500);
    $display("tb_top: %s, then CHAIN_POS 0", label);
    apb_write(AddrChainPos, 1);
    read_discards(discards);
    model_before = model.cascade_discards;
    upstream.push(model.cycle + 10, handover_partial(number));
    wait_cycle(model.cycle + 20);
    apb_write(AddrChainPos, 0);
    chain_pos = 0;
    check_discard_step(label, model_before, 0);
    handover_run();
    read_discards(discards);
    check_discard_step(label, model_before, 1);
  endtask

  task automatic chain_pos_sequence();
    fork
      run_slots(0, HandoverSlots, 1);
      finish_banks();
    join
    wait_stopped();
    handover_write(1, 0);
    apb_write(AddrChainPos, 0);
    chain_pos = 0;
    handover_write(1, 1);
    handover_write(0, 0);
    apb_write(AddrChainPos, 1);
    chain_pos = 1;
    handover_write(0, 1);
    handover_held(1);
    handover_held(0);
  endtask

  // Pulse rst_ni low and high again between two rising clock edges, in the low half of the
  // cycle or across its falling edge, so the cycle ending at edge at is the first in reset
  task automatic short_reset_pulse(longint at, bit across_fall);
    if (across_fall) begin
      wait_cycle(at - 2);
      @(posedge clk);
      #0.6;
    end else begin
      wait_cycle(at - 1);
      #0.2;
    end
    rst_ni = 0;
    reset_pulsed = 1;
    #0.5;
    rst_ni = 1;
  endtask

  task automatic short_pulse_sweep();
    longint at;
    for (int round = 0; round < PulseRounds; round++) begin
      run_slots(0, PulseSlots, 0);
      at = slot_start(PulseSlot) + model.delay_d() + PulseOffsets[round];
      $display("tb_top: round %0d, reset pulse at R + %0d of slot %0d (cycle %0d)%s", round,
               PulseOffsets[round], PulseSlot, at, round % 2 ? ", across the falling edge" : "");
      short_reset_pulse(at, round % 2);
      for (int link = 0; link < NumLinks; link++) tx[link].flush();
      upstream.queue.delete();
      wait_cycle(at + 4);
      if (model.in_reset) board.error($sformatf("model still in reset at %0d", model.cycle));
      first_event = first_event + 16'd1000;
      start_run();
    end
  endtask
