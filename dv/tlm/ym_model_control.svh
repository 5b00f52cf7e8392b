// Model timer and release

    function new(ym_cfg_t sizes = YmCfgFull);
      cfg = sizes;
      bank[0] = new();
      bank[1] = new();
      for (int index = 0; index < 256; index++) begin
        bank[0].wtable[index] = '0;
        bank[1].wtable[index] = '0;
      end
      cycle = 0;
      reset_history = '0;
      verbose = 0;
      setup_in_reset = 0;
      setup_cycle = 0;
      setup_rdata = 0;
      setup_state = 0;
      do_reset();
    endfunction

    function void do_reset();
      enable = 0;
      latency = 9'(LatencyDefault);
      link_enable = 6'h3F;
      link_id = 18'h2C688;
      chain_pos = 0;
      relock = 4;
      timeout = 16;
      sat_policy = 0;
      cascade_window = 6'(CascadeWindowDefault);
      default_z0 = 0;
      irq_mask = 0;
      bank[0].reset_regs();
      bank[1].reset_regs();
      active_bank = 0;
      switch_pending = 0;
      switch_taken = 0;
      switch_readout = -ReadoutCycles;
      commit_event = 0;
      commit_cycle = 0;
      commit_while_busy = 0;
      setup_pending = 0;
      running = 0;
      busy_previous = 0;
      busy_status = 0;
      phase = 0;
      slot = -1;
      slot_active.delete();
      slot_start.delete();
      outstanding = 0;
      sync_error_cycles.delete();
      sync_errors = 0;
      for (int link = 0; link < NumLinks; link++) begin
        current[link] = null;
        last_word[link] = 0;
        pending_received[link] = 0;
        silent_run[link] = 0;
        resume_armed[link] = 0;
      end
      slot_frame.delete();
      locked = 0;
      lock_cycle = 0;
      expected = 0;
      relock_run = 0;
      events.delete();
      held_valid = 0;
      cascade_discards = 0;
      discard_before_merge = 0;
      last_readout = null;
      records.delete();
      topn_records.delete();
      topn_outstanding = 0;
      releasing.delete();
      cascade_out.delete();
      readouts.delete();
      upsets.delete();
      clear_cycles.delete();
      miss_pending   = 0;
      watchdog_count = 0;
      stale_due      = -1;
      extra_cycle    = -1;
      for (int link = 0; link < NumLinks; link++) begin
        carry[link] = 0;
        stale_drops[link] = 0;
        stale_pending[link] = 0;
        stale_open[link] = 0;
        stale_open_pending[link] = 0;
        dropped_total[link] = 0;
      end
      irq_writes.push_back('{clear: '1, mask_write: 1, mask: '0, cycle: cycle});
    endfunction

    function int delay_d();
      return int'(latency) - PipeDepth;
    endfunction

    function int link_cap(int link);
      if (link == LinkVtx) return VtxLinkCap;
      if (link == LinkMu) return int'(cfg.mu_link_cap);
      if (link >= LinkClu0) return int'(cfg.clu_link_cap);
      return int'(cfg.trk_link_cap);
    endfunction

    function bit busy();
      return outstanding > 0 || topn_outstanding > 0;
    endfunction

    // First cycle of a stall check due at cycle due for slot s: once a later active slot that
    // shares the storage (s + period, s + 2 * period, ...) has started, from the cycle after its
    // phase 0. -1 while none has.
    function longint stall_check_cycle(longint slot_number, longint due, int period);
      longint later = stall_check_owner(slot_number, period);
      if (later < 0) return -1;
      return slot_start[later] + 1 > due ? slot_start[later] + 1 : due;
    endfunction

    // First later active slot that shares the storage of slot s, or -1 while none has started
    function longint stall_check_owner(longint slot_number, int period);
      for (longint later = slot_number + period; slot_start.exists(later); later += period)
      if (slot_active[later]) return later;
      return -1;
    endfunction

    // A record dropped whole never shows a trailer
    function void record_dropped();
      if (outstanding > 0) outstanding--;
    endfunction

    // Called once per clock edge with the sampled inputs
    function ym_apb_expect_t step(ym_sample_t in);
      ym_apb_expect_t response = '{default: 0};
      bit was_busy;
      bit was_stopped;
      cycle++;
      cover_now = '0;
      reset_history = {reset_history[1:0], in.rst_n};
      if (!in.rst_n || reset_history != 3'b111) begin
        if (!in_reset) do_reset();
        in_reset = 1;
        if (in.psel && !in.penable) setup_in_reset = 1;
        return response;
      end
      in_reset = 0;

      // The block is still busy in the cycle its last trailer is accepted
      was_busy = busy();
      was_stopped = !running;
      if (in.rec_done && outstanding > 0) outstanding--;
      if (in.topn_done && topn_outstanding > 0) topn_outstanding--;
      base_sync = sync_errors;
      base_discards = cascade_discards;
      base_watchdog = watchdog_count;
      base_stale = stale_drops;
      base_stale_open = stale_open;
      step_timer(in.slot_sync);
      step_watchdog();
      step_release();
      step_readout();

      // STATUS.busy still reads set in the cycle of the last trailer and the one after it, and
      // reads clear in the cycle that starts the timer
      busy_status = (busy() && !(running && was_stopped)) || was_busy || busy_previous;

      // Apply a write ahead of the link words and the partial of its access cycle
      if (in.psel && in.penable && !setup_in_reset) begin
        response = apb(in);
        response.setup_cycle = setup_cycle;
        if (!in.pwrite) begin
          response.rdata = setup_rdata;
          response.state = setup_state;
        end
      end
      step_links(in);
      step_cascade(in.cascade);

      // A transfer whose setup phase fell in reset waits one cycle and reads the reset values
      if (in.psel && in.penable && setup_in_reset) begin
        response.access = 1;
        response.wait_state = 1;
        setup_in_reset = 0;
        take_read(in);
      end else if (in.psel && !in.penable) begin
        setup_in_reset = 0;
        setup_pending  = switch_pending;
        take_read(in);
      end
      // STATUS.busy clears two cycles after the last trailer, and the timer runs up to then
      if (running && !enable && !busy_previous) running = 0;
      busy_previous = was_busy;

      // Unlock in the cycle after the timer stops, so STATUS.locked clears one cycle after
      // STATUS.running. A timer started again in that cycle does not keep the lock.
      if (was_stopped) locked = 0;

      // Complete a switch that no read-out took, but never in the cycle of its COMMIT, because a
      // transfer whose setup phase is in the next cycle must still see it pending. A COMMIT taken
      // while STATUS.busy read clear completes in that next cycle whatever STATUS.busy shows.
      if (switch_pending && !switch_taken && cycle > commit_cycle &&
          (!busy_status || !commit_while_busy)) begin
        if (commit_while_busy) cover_now[CovR24CommitUnreadEvent] = 1;
        active_bank = !active_bank;
        switch_pending = 0;
      end
      return response;
    endfunction

    // Slot timer
    function void step_timer(bit sync);
      if (running) begin
        phase = (phase + 1) % SlotCycles;
        if (sync && phase != 0) begin
          sync_error_cycles.push_back(cycle);
          sync_errors++;
          irq_set(IrqSyncError, cycle - 1, cycle + 4);
          cover_now[CovDr09SyncOffPhase] = 1;
        end
        if (phase == 0) begin
          slot++;
          slot_start[slot]  = cycle;
          slot_active[slot] = enable;
          if (enable) outstanding++;
          if (enable) topn_outstanding++;
        end
      end else if (enable && !busy() && sync) begin
        // Count the slots afresh, as the timer does
        slot_start.delete();
        slot_active.delete();
        running = 1;
        phase = 0;
        slot = 0;
        first_start = cycle;
        slot_start[slot] = cycle;
        slot_active[slot] = 1;
        outstanding++;
        topn_outstanding++;
      end
    endfunction

    // Watchdog: misses from the injected upsets, and the clear at the next phase 0

    // Release bookkeeping. A switch still reads pending in the release cycle of its switching
    // record and is complete from the next, as one that no read-out took is pending in the cycle
    // STATUS.busy first reads clear.
    function void step_release();
      while (releasing.size() > 0 && releasing[0].release_cycle < cycle) begin
        ym_record record = releasing.pop_front();
        if (switch_pending && switch_taken && switch_slot == record.slot) begin
          switch_pending = 0;
          switch_taken   = 0;
        end
      end
    endfunction
