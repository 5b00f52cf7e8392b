// Model cascade and sum tree

    function void step_cascade(ym_casc_bits_t partial);
      ym_cascade_t arriving = ym_cascade_t'(partial);
      ym_cascade_t held = ym_cascade_t'(held_value);
      // Events reaching their local sums; a held partial meets the next locked event and
      // leaves the hold register free for a partial that arrives in the same cycle
      foreach (events[index]) begin
        ym_event state = events[index];
        if (state.done || state.complete_cycle != cycle) continue;
        if (chain_pos == 0) begin
          // A partial held from before CHAIN_POS was set to 0 is discarded, whatever its number
          if (state.locked && held_valid) begin
            held_valid = 0;
            discard_partial(held_value, "head");
          end
          finish_event(state, own_sums(state), state.record.local_ht, state.record.local_trk, 0, 0,
                       0, 0);
          if (state.locked) send_cascade(cycle + HopLatency, state, 0, 0, 0);
        end else if (state.locked && held_valid) begin
          held_valid = 0;
          if (held.event_num == state.event_num) merge_partial(state, held_value);
          else discard_partial(held_value, "held");
        end
      end

      // A partial merges into the open window of its event, or waits in the hold register
      if (chain_pos != 0 && arriving.valid) begin
        ym_event window = null;
        foreach (events[index]) begin
          ym_event state = events[index];
          if (state.locked && !state.merged && !state.done && cycle >= state.complete_cycle &&
              cycle <= state.close_cycle && state.event_num == arriving.event_num &&
              window == null)
            window = state;
        end
        if (window != null) begin
          merge_partial(window, partial);
        end else if (!held_valid) begin
          held_valid = 1;
          held_value = partial;
          if (verbose) $display("ym_model: cycle %0d partial %0d held", cycle, arriving.event_num);
        end else begin
          discard_partial(partial, "arriving");
        end
      end

      // Windows closing now
      foreach (events[index]) begin
        ym_event state = events[index];
        if (state.done || chain_pos == 0 || state.close_cycle != cycle) continue;
        finish_event(state, own_sums(state), state.record.local_ht, state.record.local_trk, 0,
                     state.locked, 0, 0);
        if (state.locked) send_cascade(cycle + HopLatency, state, 1, 0, 0);
      end

      while (events.size() > 0 && events[0].done && events[0].close_cycle < cycle)
      void'(events.pop_front());
    endfunction

    function void discard_partial(ym_casc_bits_t partial, string reason);
      ym_cascade_t value = ym_cascade_t'(partial);
      cascade_discards++;
      discard_before_merge = 1;
      if (verbose)
        $display("ym_model: cycle %0d partial %0d discarded (%s)", cycle, value.event_num, reason);
    endfunction

    function ym_msums_t own_sums(ym_event state);
      return '{px: state.local_px, py: state.local_py, sum: state.local_sum};
    endfunction

    // The three sets merge as one. The candidate and track sums saturate with their own flags,
    // and the HT sums are added at their full width.
    function void merge_partial(ym_event state, ym_casc_bits_t partial);
      ym_cascade_t value = ym_cascade_t'(partial);
      ym_msums_t merged, merged_ht, merged_trk;
      bit saturated = 0;
      bit trk_saturated = 0;
      if (verbose) $display("ym_model: cycle %0d partial %0d merged", cycle, value.event_num);
      merged = merge_sums(own_sums(state), sums_of(value.sums), saturated);
      merged_ht = merge_ht(state.record.local_ht, ht_sums_of(value.ht));
      merged_trk = merge_sums(state.record.local_trk, sums_of(value.trk), trk_saturated);
      if (saturated) cover_now[CovSaturatedChainSum] = 1;
      if (trk_saturated) cover_now[CovTrkSaturatedChainSum] = 1;
      if (value.trk_saturated && state.locked) cover_now[CovTrkSaturatedUpstream] = 1;
      if (discard_before_merge) cover_now[CovDr08FaultyPartialInChain] = 1;
      discard_before_merge = 0;
      state.merged = 1;
      finish_event(state, merged, merged_ht, merged_trk, 1, value.incomplete,
                   saturated | value.saturated, trk_saturated | value.trk_saturated,
                   value.vtx_missing);
      send_cascade(cycle + HopLatency, state, value.incomplete, saturated | value.saturated,
                   trk_saturated | value.trk_saturated);
    endfunction

    function void finish_event(ym_event state, ym_msums_t merged, ym_msums_t merged_ht,
                               ym_msums_t merged_trk, bit merged_partial, bit incomplete,
                               bit saturated, bit trk_saturated, bit vtx_missing_up = 0);
      ym_record  record = state.record;
      ym_msums_t local_ht = record.local_ht;
      ym_msums_t local_trk = record.local_trk;
      int mag, mht_mag, trkmet_mag;
      bit overflow, mht_overflow, trkmet_overflow, ht_saturated;
      incomplete |= record.jets_lost;
      if (!state.locked) begin
        merged = '{px: 0, py: 0, sum: 0};
        merged_ht = '{px: 0, py: 0, sum: 0};
        merged_trk = '{px: 0, py: 0, sum: 0};
        local_ht = '{px: 0, py: 0, sum: 0};
        local_trk = '{px: 0, py: 0, sum: 0};
        incomplete = 0;
        saturated = 0;
        trk_saturated = 0;
        merged_partial = 0;
      end
      record.merged_ht = merged_ht;

      // Sums beat
      met_magnitude(merged.px, merged.py, mag, overflow);
      record.beats[BeatSums][147:74] = pack_sums(merged.px, merged.py, merged.sum);
      record.beats[BeatSums][163:148] = 16'(mag);
      record.beats[BeatSums][175:164] = 12'(cordic_angle(merged.px, merged.py));
      record.beats[BeatSums][176] = overflow;
      record.beats[BeatSums][177] = saturated;
      record.beats[BeatSums][178] = merged_partial;
      record.beats[BeatSums][179] = incomplete;
      record.beats[BeatSums][180] = chain_pos == 0;

      // The merged vtx_missing starts from the header's own, also for an unlocked event
      record.chain_vtx_missing = record.beats[BeatHeader][36] | vtx_missing_up;
      record.beats[BeatSums][182] = record.chain_vtx_missing;

      // Event-sums beat. Only the merged HT fields saturate, and the MHT takes the full sums.
      met_magnitude(merged_ht.px, merged_ht.py, mht_mag, mht_overflow);
      if (mht_overflow) cover_now[CovMhtOverflow] = 1;
      record.beats[BeatEventSums] = '0;
      record.beats[BeatEventSums][73:0] = record_ht_fields(merged_ht, ht_saturated);
      if (merged_partial && ht_saturated) cover_now[CovHtSaturatedChainSum] = 1;
      if (merged_partial && saturated != ht_saturated) cover_now[CovHtSaturatedApart] = 1;
      record.beats[BeatEventSums][89:74] = 16'(mht_mag);
      record.beats[BeatEventSums][101:90] = 12'(cordic_angle(merged_ht.px, merged_ht.py));
      record.beats[BeatEventSums][102] = mht_overflow;
      record.beats[BeatEventSums][103] = ht_saturated;
      record.beats[BeatEventSums][127:104] = 24'(local_ht.sum);

      // Track sums and track MET
      met_magnitude(merged_trk.px, merged_trk.py, trkmet_mag, trkmet_overflow);
      if (trkmet_overflow) cover_now[CovTrkMetOverflow] = 1;
      record.beats[BeatEventSums][201:128] =
          pack_sums(merged_trk.px, merged_trk.py, merged_trk.sum);
      record.beats[BeatEventSums][217:202] = 16'(trkmet_mag);
      record.beats[BeatEventSums][229:218] = 12'(cordic_angle(merged_trk.px, merged_trk.py));
      record.beats[BeatEventSums][230] = trkmet_overflow;
      record.beats[BeatEventSums][231] = trk_saturated;
      record.beats[BeatEventSums][255:232] = 24'(local_trk.sum);
      record.ready = 1;
      if (verbose)
        $display(
            "ym_model: cycle %0d slot %0d sums done, incomplete %0d, saturated %0d %0d %0d",
            cycle,
            record.slot,
            incomplete,
            saturated,
            ht_saturated,
            trk_saturated
        );

      // The sums go on to the MET two cycles after the merge or the close
      if (state.locked) begin
        record.sums_cycle = cycle + MetLatency;
        record.token_cycle[StageMerge] = cycle + MergeLatency;
        record.token_cycle[StageMet] = cycle + MetLatency;
        record.irq_pending = incomplete;
      end
      state.done = 1;
      events_done++;
    endfunction

    function void send_cascade(longint when, ym_event state, bit incomplete, bit saturated,
                               bit trk_saturated);
      ym_casc_out_t transfer;
      ym_cascade_t  value = '0;
      value.valid = 1;
      value.event_num = state.event_num;
      value.sums = ym_sums_t'(state.record.beats[BeatSums][147:74]);
      value.ht = ht_sums_value(state.record.merged_ht);
      value.trk = ym_sums_t'(state.record.beats[BeatEventSums][201:128]);
      value.incomplete = incomplete || state.record.jets_lost;
      value.saturated = saturated;
      value.trk_saturated = trk_saturated;
      if (state.record.merged_ht.sum > (longint'(1) <<< SumPtW) - 1)
        cover_now[CovJcalHtPastField] = 1;
      value.vtx_missing = state.record.chain_vtx_missing;
      transfer.cycle = when;
      transfer.value = ym_casc_bits_t'(value);
      transfer.slot = state.record.slot;

      // Windows never overlap with W + 3k at most 56, but two transfers due in one cycle would
      // still leave the newer one a cycle later
      foreach (cascade_out[index]) begin
        if (cascade_out[index].cycle != when) continue;
        if (cascade_out[index].slot < transfer.slot) transfer.cycle = when + 1;
        else cascade_out[index].cycle = when + 1;
        if (verbose) $display("ym_model: cycle %0d two transfers due at %0d", cycle, when);
      end
      cascade_out.push_back(transfer);
      for (int index = cascade_out.size() - 1; index > 0; index--) begin
        if (cascade_out[index-1].cycle <= cascade_out[index].cycle) break;
        transfer = cascade_out[index-1];
        cascade_out[index-1] = cascade_out[index];
        cascade_out[index] = transfer;
      end
    endfunction

    // Register access
