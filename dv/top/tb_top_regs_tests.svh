// Register and busy-edge sequences

  // Static writes around the cycle STATUS.busy clears, one offset per disable
  task automatic busy_edge_sweep();
    bit [31:0] rdata;
    bit err;
    bit expect_err;
    bit [7:0] held;
    bit [7:0] value;
    longint predicted, trailer, write_cycle, status_setup, limit;
    bit [31:0] status;
    bit [31:0] status_model;
    int offset;
    bit covered[int];
    held = 8'(timeout_cycles);
    for (int round = 0; round <= 2 * BusyEdgeReach; round++) begin
      offset = round - BusyEdgeReach;
      if (!model.enable) restart_block();
      run_slots(0, BusyEdgeSlots, 1);

      // Place the access phase at the offset from the expected last trailer
      predicted = slot_start(BusyEdgeSlots - 1) + latency + RecordBeats - 1;
      value = held == 8'(timeout_cycles) ? 8'(timeout_cycles + 4) : 8'(timeout_cycles);
      apb_access(1, AddrTimeout, 32'(value), 4'hF, predicted + offset - 1, rdata, err, write_cycle);
      apb_read(AddrTimeout, rdata);
      apb_read_model(AddrStatus, status, status_model, status_setup);

      // Find the real last trailer once every record of the round has left
      limit = predicted + 8 * SlotCycles;
      while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
      wait_cycle(model.cycle + 4);
      if (model.records.size() > 0 || model.busy()) begin
        board.error($sformatf("round %0d still owes records at cycle %0d", round, model.cycle));
        return;
      end
      trailer = board.last_done;
      covered[int'(write_cycle-trailer)] = 1;
      $display("tb_top: round %0d, last trailer at %0d (predicted %0d), write %0d cycles after it",
               round, trailer, predicted, write_cycle - trailer);

      // Check the write, its read-back and STATUS.busy against the trailer cycle
      expect_err = write_cycle < trailer + 2;
      if (err != expect_err)
        board.error($sformatf(
                    "TIMEOUT write %0d cycles after the last trailer returned pslverr %b",
                    write_cycle - trailer,
                    err
                    ));
      if (!err) held = value;
      if (rdata != 32'(held))
        board.error($sformatf(
                    "TIMEOUT reads %0d after a write %0d cycles after the last trailer, expected %0d",
                    rdata,
                    write_cycle - trailer,
                    held
                    ));

      // A read shows STATUS as it stood in its setup phase
      if (status[2] != (status_setup < trailer + 2) || status_model[2] != status[2])
        board.error($sformatf(
                    "STATUS.busy %b with the setup phase %0d cycles after the last trailer",
                    status[2],
                    status_setup - trailer
                    ));
    end

    // Require a write in every cycle of the sweep
    for (int gap = -BusyEdgeReach; gap <= BusyEdgeReach; gap++)
      if (!covered.exists(gap))
        board.error($sformatf("no static write %0d cycles after the last trailer", gap));
  endtask

  // Start the next run, whose events continue the numbers
  task automatic restart_block(int slots = BusyEdgeSlots);
    first_event = event_of(slots);
    enable_block();
    $display("tb_top: enabled again, first slot starts at cycle %0d", first_start);
  endtask

  // Commits around the cycle STATUS.busy clears, each followed by a banked write and a STATUS read
  task automatic commit_edge_sweep();
    bit [31:0] rdata, status, status_model, bank_status, bank_model;
    bit commit_err, write_err, read_err, expect_err, bank_before;
    bit expect_pending, expect_flipped;
    longint predicted, trailer, commit_cycle, write_cycle, done_cycle, status_setup, setup, limit;
    longint settle;
    int commit_ticket, write_ticket, status_ticket, offset;
    bit covered[int];

    // Fill the staging bank while the block is idle, since the weight table is not reset
    write_bank(1);
    for (int round = 0; round <= 2 * BusyEdgeReach; round++) begin
      offset = round - BusyEdgeReach;
      restart_block();
      apb_read_model(AddrStatus, bank_status, bank_model, setup);
      if (bank_status[4] || bank_status[3] != bank_model[3])
        board.error($sformatf("STATUS 0x%0h before commit round %0d", bank_status, round));
      bank_before = bank_status[3];
      run_slots(0, BusyEdgeSlots, 1);

      // Queue the commit at the offset and the two transfers right behind it
      predicted = slot_start(BusyEdgeSlots - 1) + latency + RecordBeats - 1;
      commit_ticket = apb_post(1, AddrCommit, 32'(event_of(BusyEdgeSlots) + 16'd20000), 4'hF,
                               predicted + offset - 1);
      write_ticket = apb_post(1, AddrLogOffset, 32'(round + 1), 4'hF, 0);
      status_ticket = apb_post(0, AddrStatus, 0, 4'h0, 0);
      apb_collect(commit_ticket, rdata, commit_err, commit_cycle, status_model, setup);
      apb_collect(write_ticket, rdata, write_err, write_cycle, status_model, setup);
      apb_collect(status_ticket, status, read_err, done_cycle, status_model, status_setup);

      // Find the real last trailer once every record of the round has left
      limit = predicted + 8 * SlotCycles;
      while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
      wait_cycle(model.cycle + 4);
      if (model.records.size() > 0 || model.busy()) begin
        board.error($sformatf("commit round %0d still owes records at cycle %0d", round, model.cycle
                    ));
        return;
      end
      trailer = board.last_done;
      covered[int'(commit_cycle-trailer)] = 1;
      $display("tb_top: commit round %0d, last trailer at %0d, commit %0d cycles after it", round,
               trailer, commit_cycle - trailer);
      $display("tb_top: LOG_OFFSET write at %0d pslverr %b, STATUS 0x%0h read from %0d",
               write_cycle, write_err, status, status_setup);

      // Find the cycle the switch completes in, the first after the commit in which STATUS.busy
      // reads clear. The switch still reads pending in it, and the bank is switched from the next.
      settle = commit_cycle + 1 >= trailer + 2 ? commit_cycle + 1 : trailer + 2;
      if (commit_err)
        board.error(
            $sformatf(
            "COMMIT %0d cycles after the last trailer returned pslverr", commit_cycle - trailer));
      expect_err = settle >= write_cycle - 1;
      if (write_err != expect_err)
        board.error($sformatf(
                    "LOG_OFFSET write after a commit %0d cycles after the last trailer returned pslverr %b",
                    commit_cycle - trailer,
                    write_err
                    ));
      expect_pending = status_setup > commit_cycle && status_setup <= settle;
      expect_flipped = status_setup > settle;
      if (status[4] != expect_pending || status[4] != status_model[4] ||
          status[3] != (bank_before ^ expect_flipped) || status[3] != status_model[3] ||
          status[2] != (status_setup < trailer + 2) || status[2] != status_model[2])
        board.error($sformatf(
                    "STATUS 0x%0h read %0d cycles after a commit %0d cycles after the trailer, model 0x%0h",
                    status,
                    status_setup - commit_cycle,
                    commit_cycle - trailer,
                    status_model
                    ));

      // Check the settled bank and the staging copy of the banked register
      apb_read_model(AddrStatus, status, status_model, setup);
      if (status[4] || status[3] == bank_before || status[3] != status_model[3])
        board.error(
            $sformatf(
            "STATUS 0x%0h after commit round %0d, bank %0d expected", status, round, !bank_before));
      apb_read(AddrLogOffset, rdata);

      // Restore the staging copy, so a disputed write does not spread into later records
      apb_write(AddrLogOffset, 180);
    end

    // Require a commit in every cycle of the sweep
    for (int gap = -BusyEdgeReach; gap <= BusyEdgeReach; gap++)
      if (!covered.exists(gap))
        board.error($sformatf("no commit %0d cycles after the last trailer", gap));
  endtask

  function automatic int current_slot();
    return int'((model.cycle - first_start) / SlotCycles);
  endfunction

  task automatic wait_pending_clear();
    bit [31:0] rdata;
    do apb_read(AddrStatus, rdata); while (rdata[4]);
  endtask

  // Second bank after the first switch has finished
  task automatic finish_banks();
    banks_ready = 0;
    wait_pending_clear();
    write_bank(0);
    banks_ready = 1;
  endtask

  // Tau settings outside their ranges, at their limits, with reserved bits and after a byte merge
  task automatic tau_range_probes();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    bit [11:0] addr[4] = '{AddrTauSignalDr2, AddrTauSignalDr2, AddrTauPi0Pt, AddrTauPi0Pt};
    bit [31:0] value[4] = '{0, JetConeMax + 1, 0, TauPi0Max + 1};
    wait (banks_ready);
    wait_pending_clear();

    // Refuse each value outside the range, and keep the staging value
    foreach (addr[index]) begin
      apb_access(1, addr[index], value[index], 4'hF, 0, rdata, err, done_cycle);
      if (!err)
        board.error($sformatf("write of 0x%0h to 0x%03h was taken", value[index], addr[index]));
      apb_read(addr[index], rdata);
    end

    // Take the limits and read them back
    apb_write(AddrTauSignalDr2, 1);
    apb_write(AddrTauPi0Pt, TauPi0Max);
    apb_write(AddrTauIsoRel, 0);
    check_tau_read(AddrTauSignalDr2, 1, "TAU_SIGNAL_DR2");
    check_tau_read(AddrTauPi0Pt, TauPi0Max, "TAU_PI0_PT");
    check_tau_read(AddrTauIsoRel, 0, "TAU_ISO_REL");
    apb_write(AddrTauSignalDr2, JetConeMax);
    apb_write(AddrTauPi0Pt, 1);
    apb_write(AddrTauIsoRel, TauIsoRelMax);
    check_tau_read(AddrTauSignalDr2, JetConeMax, "TAU_SIGNAL_DR2");
    check_tau_read(AddrTauPi0Pt, 1, "TAU_PI0_PT");
    check_tau_read(AddrTauIsoRel, TauIsoRelMax, "TAU_ISO_REL");

    // Ignore reserved bits around an in-range field, and read the field alone back
    apb_write(AddrTauSignalDr2, 32'hFFFC_0000 | 32'd2000);
    check_tau_read(AddrTauSignalDr2, 2000, "TAU_SIGNAL_DR2");
    apb_write(AddrTauPi0Pt, 32'hFFFF_C000 | 32'd77);
    check_tau_read(AddrTauPi0Pt, 77, "TAU_PI0_PT");
    apb_write(AddrTauIsoRel, 32'hFFFF_FF00 | 32'd200);
    check_tau_read(AddrTauIsoRel, 200, "TAU_ISO_REL");

    // Every value of the TAU_ISO_REL field is in range, so 256 is taken as 0
    apb_write(AddrTauIsoRel, TauIsoRelMax + 1);
    check_tau_read(AddrTauIsoRel, 0, "TAU_ISO_REL");

    // Check the range after the byte merge: 0xFFFF with 3 in byte 2 is above 261121, and a
    // zero low byte of 0x100 leaves TAU_PI0_PT at 0x100
    apb_write(AddrTauSignalDr2, 32'hFFFF);
    apb_access(1, AddrTauSignalDr2, 32'h0003_0000, 4'b0100, 0, rdata, err, done_cycle);
    if (!err) board.error("TAU_SIGNAL_DR2 took 0x3FFFF after the byte merge");
    check_tau_read(AddrTauSignalDr2, 32'hFFFF, "TAU_SIGNAL_DR2");
    apb_write(AddrTauPi0Pt, 32'h0000_0101);
    apb_access(1, AddrTauPi0Pt, 32'h0000_0000, 4'b0001, 0, rdata, err, done_cycle);
    if (err) board.error("TAU_PI0_PT refused 0x100 after the byte merge");
    check_tau_read(AddrTauPi0Pt, 32'h100, "TAU_PI0_PT");
    apb_write(AddrTauPi0Pt, 32'h0000_0100);
    apb_access(1, AddrTauPi0Pt, 32'h0000_0000, 4'b0010, 0, rdata, err, done_cycle);
    if (!err) board.error("TAU_PI0_PT took 0 after the byte merge");

    // Restore the staging copy of the current variant
    write_tau(tau_settings(tau_variant));
    $display("tb_top: tau setting range probes done at cycle %0d", model.cycle);
  endtask

  task automatic check_tau_read(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] rdata;
    apb_read(addr, rdata);
    if (rdata != expected)
      board.error($sformatf("%s reads 0x%0h, expected 0x%0h", name, rdata, expected));
  endtask

  // Reset values of both banks, read from the staging bank before and after the first commit
  task automatic check_tau_reset();
    check_tau_read(AddrTauSignalDr2, TauSignalReset, "TAU_SIGNAL_DR2");
    check_tau_read(AddrTauPi0Pt, TauPi0Reset, "TAU_PI0_PT");
    check_tau_read(AddrTauIsoRel, TauIsoRelReset, "TAU_ISO_REL");
  endtask
