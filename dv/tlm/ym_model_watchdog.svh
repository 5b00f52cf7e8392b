// Model watchdog and interrupts

    function void step_watchdog();
      bit cleared = 0;
      ym_record record;

      // The stale objects of a clear are counted three cycles after it
      if (cycle == stale_due) begin
        for (int link = 0; link < NumLinks; link++) begin
          stale_drops[link] += stale_pending[link];
          stale_pending[link] = 0;
          stale_open[link] += stale_open_pending[link];
          stale_open_pending[link] = 0;
        end
      end
      if (miss_pending && cycle > miss_cycle && (!running || phase == 0)) begin
        watchdog_clear();
        cleared = 1;
      end
      for (int index = upsets.size() - 1; index >= 0; index--)
      if (upsets[index].cycle < cycle) upsets.delete(index);
      foreach (upsets[index]) begin
        if (upsets[index].cycle != cycle) continue;
        if (!upsets[index].spurious) remove_token(upsets[index].stage);
        if (upsets[index].spurious && upsets[index].stage == StageTopn)
          cover_now[CovTopnTokenSpurious] = 1;
        if (upsets[index].spurious && !cleared && extra_cycle < 0) begin
          extra_cycle = cycle;
          extra_stage = upsets[index].stage;
        end
        if (cleared || miss_pending) continue;
        miss_pending = 1;
        miss_cycle   = cycle;
        if (verbose)
          $display(
              "ym_model: cycle %0d watchdog miss on %s", cycle, StageNames[upsets[index].stage]
          );
      end

      // Interrupts of incomplete merges that reached the control unit. The sum tree reports
      // at its token, so a clear before the close no longer stops the interrupt.
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.irq_pending && record.merge_first >= 0 &&
            record.token_cycle[StageMerge] == cycle)
          irq_set(IrqCascadeIncomplete, cycle - 2, record.merge_last + 2);
      end
      while (readouts.size() > 0 && readouts[0].readout_at + 4 * PipeDepth < cycle)
      void'(readouts.pop_front());
    endfunction

    function bit clear_now();
      return clear_cycles.size() > 0 && clear_cycles[$] == cycle;
    endfunction

    // A removed token: the units after it never see the event
    function void remove_token(ym_stage_e stage);
      ym_record record;
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.token_cycle[stage] != cycle) continue;
        record.token_cycle[stage] = -1;
        if (stage == StageTopn) cover_now[CovTopnTokenLost] = 1;

        // The top-N sorter starts on the rotation's token, so the list is never written
        if (stage <= StageCand) begin
          record.topn.make_empty();
          cover_now[CovTopnEmpty] = 1;
        end

        // The jet unit feeds only the packer, which then leaves the jet beats zero
        if (stage == StageJet) begin
          record.lose_jets();
        end else begin
          if (!record.cut || stage < record.cut_stage) begin
            record.cut = 1;
            record.cut_stage = stage;
          end
          if (stage <= StageMet) record.sums_missing = 1;
          if (stage <= StageMerge) record.merge_first = -1;

          // Sums that can no longer reach the packer are sent as lost, whether or not a clear
          // comes before the sums beat
          if (stage == StageMerge || stage == StageMet) record.lose_sums();
          for (int later = stage + 1; later < NumStages; later++) begin
            if (stage <= StageCand || (stage == StageMerge && later == StageMet))
              record.token_cycle[later] = -1;
          end
        end
        if (verbose)
          $display(
              "ym_model: cycle %0d %s token of slot %0d removed",
              cycle,
              StageNames[stage],
              record.slot
          );
        return;
      end
    endfunction

    // Clear in this cycle
    function void watchdog_clear();
      int lost = 0;
      int sums_lost = 0;
      int open_total = 0;
      ym_record record;
      miss_pending = 0;
      clear_cycles.push_back(cycle);
      stale_due   = cycle + 3;
      if (watchdog_count < WatchdogCountMax) watchdog_count++;
      irq_set(IrqWatchdog, cycle, cycle + 2);
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.empty) continue;
        if (record.readout_at <= cycle - 2 && record.release_cycle > cycle) begin
          for (int link = 0; link < NumLinks; link++) begin
            int open_count = record.open_drops(link, cycle, extra_cycle, extra_stage);
            stale_pending[link] += record.stale_objects(link, cycle);
            stale_open_pending[link] += open_count;
            open_total += open_count;
            carry[link] += record.received[link];
            dropped_total[link] -= record.dropped[link];
            record.received[link] = 0;
            record.dropped[link]  = 0;
          end
          record.make_empty(chain_pos);
          abandon_event(record);
          clear_topn(record);
          lost++;
        end else if (record.release_cycle <= cycle && !record.sums_lost &&
                     (record.sums_missing || record.sums_cycle < 0 || record.sums_cycle > cycle)) begin
          // Sums whose MET arrives in the cycle of the clear or earlier are kept
          record.lose_sums();
          abandon_event(record);
          sums_lost++;
        end
        if (record.readout_at <= cycle - 2) begin
          foreach (record.token_cycle[stage])
          if (record.token_cycle[stage] >= cycle) record.token_cycle[stage] = -1;
          if (record.merge_seen < 0) record.merge_first = -1;
          if (record.merge_seen + MetMagLatency >= cycle) record.merge_seen = -1;
        end
      end
      $display(
          "ym_model: cycle %0d watchdog clear after the miss at %0d, %0d events lost, %0d sums lost",
          cycle, miss_cycle, lost, sums_lost);
      if (open_total > 0)
        $display(
            "ym_model: %0d drops after the spurious %s token at %0d may be counted as STALE",
            open_total,
            StageNames[extra_stage],
            extra_cycle
        );
      extra_cycle = -1;
    endfunction

    // Work of an event that stops at the clear: no more merges or transfers
    function void abandon_event(ym_record record);
      foreach (events[index]) begin
        if (events[index].record != record) continue;
        events.delete(index);
        break;
      end
      for (int index = cascade_out.size() - 1; index >= 0; index--) begin
        if (cascade_out[index].slot == record.slot && cascade_out[index].cycle > cycle)
          cascade_out.delete(index);
      end
    endfunction

    // Upset that the testbench will inject; false if it does not fit the tokens
    function bit add_upset(ym_stage_e stage, longint at, bit spurious);
      bit predicted = token_predicted(stage, at);
      if (at <= cycle || predicted == spurious) return 0;
      upsets.push_back('{stage: stage, cycle: at, spurious: spurious});
      return 1;
    endfunction

    function bit token_predicted(ym_stage_e stage, longint at);
      foreach (readouts[index]) if (readouts[index].token_cycle[stage] == at) return 1;
      return 0;
    endfunction

    // Predicted cycle of a stage's token for the event of a slot, or -1
    // Search from the newest read-out, since a short run that follows another soon after its
    // stop starts again at slot 0 while the read-outs of the run before are still kept
    function longint token_of_slot(longint record_slot, ym_stage_e stage);
      for (int index = readouts.size() - 1; index >= 0; index--)
      if (readouts[index].slot == record_slot) return readouts[index].token_cycle[stage];
      return -1;
    endfunction

    // Record of a slot's recent read-out, or null
    function ym_record readout_of_slot(longint record_slot);
      for (int index = readouts.size() - 1; index >= 0; index--)
      if (readouts[index].slot == record_slot) return readouts[index];
      return null;
    endfunction

    // Expected jets of a slot's record, false if the slot has no recent read-out
    function bit jets_of_slot(longint record_slot, ref ym_mjet_t jets[$]);
      jets.delete();
      for (int index = readouts.size() - 1; index >= 0; index--) begin
        if (readouts[index].slot != record_slot) continue;
        jets = readouts[index].jets;
        return 1;
      end
      return 0;
    endfunction

    // Tokens expected on the nets in this cycle, and the stages that can be checked. The sum
    // tree's token is taken anywhere in its event's interval, as the watchdog takes it, and the
    // MET token is expected MetMagLatency cycles after it.
    function ym_stages_t tokens_due(ym_stages_t seen, bit [15:0] seen_slot,
                                    output ym_stages_t care);
      ym_stages_t due = '0;
      ym_record   record;
      bit         matched = 0;
      bit         missed = 0;
      care = '1;
      foreach (readouts[index]) begin
        record = readouts[index];
        for (int stage = 0; stage < StageMerge; stage++)
        due[stage] |= record.token_cycle[stage] == cycle;
        due[StageRelease] |= record.token_cycle[StageRelease] == cycle;
        due[StageTopn] |= record.token_cycle[StageTopn] == cycle;
        if (record.merge_seen >= 0 && record.merge_seen + MetMagLatency == cycle) due[StageMet] = 1;
        if (record.merge_first < 0 || record.merge_seen >= 0 || cycle < record.merge_first ||
            cycle > record.merge_last)
          continue;
        if (seen[StageMerge] && seen_slot == 16'(record.slot)) begin
          record.merge_seen = cycle;
          matched = 1;
        end else if (cycle == record.merge_last) begin
          missed = 1;
        end
      end
      due[StageMerge] = missed ? !seen[StageMerge] : seen[StageMerge] && matched;

      // Nothing is predicted between a miss and its clear, except the upset itself
      if (miss_pending || clear_now()) care = '0;
      foreach (upsets[index]) begin
        if (upsets[index].cycle != cycle) continue;
        care[upsets[index].stage] = 1;
        due[upsets[index].stage]  = upsets[index].spurious;
      end
      return due;
    endfunction

    // Interrupt status as checked afterwards: 1, 0, or -1 where a set or a clear was too close
    bit irq_sets_sorted = 0;

    function void irq_set(int irq_bit, longint first, longint last);
      if (verbose)
        $display(
            "ym_model: cycle %0d interrupt bit %0d set from %0d to %0d", cycle, irq_bit, first, last
        );
      irq_sets.push_back('{irq_bit, first, last});
      irq_sets_sorted = 0;
    endfunction

    // Last write at or before a cycle, or -1
    function int irq_write_before(longint at);
      int low = 0;
      int high = irq_writes.size() - 1;
      int found = -1;
      int middle;
      while (low <= high) begin
        middle = (low + high) / 2;
        if (irq_writes[middle].cycle <= at) begin
          found = middle;
          low   = middle + 1;
        end else begin
          high = middle - 1;
        end
      end
      return found;
    endfunction

    function int irq_bit_expected(int irq_bit, longint at);
      longint settled = -1;
      longint unsettled = -1;
      bit set_sure = 0;
      int last_write;
      ym_irq_set_t entry;
      if (!irq_sets_sorted) begin
        irq_sets.sort() with (item.first);
        irq_sets_sorted = 1;
      end

      // Clears that surely took effect before this cycle, and any that may not have yet
      last_write = irq_write_before(at);
      for (int index = last_write; index >= 0; index--) begin
        if (!irq_writes[index].clear[irq_bit]) continue;
        if (irq_writes[index].cycle + 2 < at) begin
          settled = irq_writes[index].cycle;
          break;
        end
        if (unsettled < 0) unsettled = irq_writes[index].cycle;
      end

      // Sets after the last settled clear
      for (int index = irq_sets.size() - 1; index >= 0; index--) begin
        entry = irq_sets[index];
        if (entry.first < settled - 4 * longint'(PipeDepth)) break;
        if (entry.irq_bit != irq_bit || entry.first > at || entry.last < settled) continue;
        if (entry.first <= settled + 2 || entry.last >= at) return -1;
        if (unsettled >= 0 && unsettled + 2 >= entry.first) return -1;
        set_sure = 1;
      end
      return set_sure ? 1 : 0;
    endfunction

    function int irq_line_expected(longint at);
      int last_write = irq_write_before(at);
      bit [NumIrq-1:0] mask = '0;
      bit unknown = 0;
      int value;
      for (int index = last_write; index >= 0; index--) begin
        if (!irq_writes[index].mask_write) continue;
        if (irq_writes[index].cycle + 1 >= at) return -1;
        mask = irq_writes[index].mask;
        break;
      end
      for (int irq_bit = 0; irq_bit < NumIrq; irq_bit++) begin
        if (!mask[irq_bit]) continue;
        value = irq_bit_expected(irq_bit, at);
        if (value == 1) return 1;
        if (value < 0) unknown = 1;
      end
      return unknown ? -1 : 0;
    endfunction
