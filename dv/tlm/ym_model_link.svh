// Model link reception and alignment

    // Words of every link in one cycle. A disabled link drops the frame it was in, and the rest
    // of that frame is garbage if the link is enabled again.
    function void step_links(ym_sample_t in);
      for (int link = 0; link < NumLinks; link++) begin
        if (!link_enable[link]) begin
          current[link] = null;
          continue;
        end
        if (in.tvalid[link]) begin
          receive(link, in.tdata[link], in.tlast[link], in.tuser[link]);
          last_word[link] = cycle;
        end else if (current[link] != null && cycle - last_word[link] > longint'(timeout)) begin
          end_frame(link, OutTimeout);
        end
      end
    endfunction

    // Frame reception
    function bit valid_header(int link, bit [63:0] data, bit last, bit user);
      return user && !last && data[63:48] == HeaderMarker && data[42:40] == link_id[3*link+:3];
    endfunction

    function void receive(int link, bit [63:0] data, bit last, bit user);
      ym_frame frame = current[link];
      bit header = valid_header(link, data, last, user);
      if (frame == null) begin
        if (header) start_frame(link, data);
        else count_garbage(link);
        return;
      end
      if (frame.seen < frame.count) begin
        if (header) begin
          end_frame(link, OutShort);
          start_frame(link, data);
        end else if (last) begin
          end_frame(link, OutShort);
        end else begin
          take_object(link, frame, data);
        end
      end else begin
        if (header) begin
          cover_now[CovLostTrailerMerge] = 1;
          end_frame(link, OutLong);
          start_frame(link, data);
        end else if (!last) begin
          end_frame(link, OutLong);
          count_garbage(link);
        end else if (data[31:0] != ~frame.crc_state) begin
          end_frame(link, OutCrc);
        end else begin
          end_frame(link, OutGood);
        end
      end
    endfunction

    // A link back after silent read-outs sends the rest of a frame as garbage first
    function void count_garbage(int link);
      garbage[link]++;
      cover_now[CovDropGarbage] = 1;
      if (silent_run[link] >= 2) resume_armed[link] = 1;
    endfunction

    function void start_frame(int link, bit [63:0] data);
      ym_frame frame = new();
      longint  key;
      frame.event_num = data[39:24];
      frame.count = int'(data[11:0]);
      frame.overcap = frame.count > link_cap(link);
      frame.seen = 0;
      frame.received_early = 0;
      frame.outcome = OutOpen;
      frame.crc_state = ym_crc::update('1, RecordW'(data), 8);
      frame.slot = slot;
      if (running && phase < WindowCycles && slot_active.exists(slot) && slot_active[slot]) begin
        key = slot * 8 + link;
        if (slot_frame.exists(key)) begin
          frame.role = RoleDuplicate;
          cover_now[CovDropDuplicate] = 1;
        end else begin
          frame.role = RoleSlot;
          slot_frame[key] = frame;
        end
      end else begin
        frame.role = RoleWindow;
        if (running && phase >= WindowCycles) cover_now[CovDropWindow] = 1;
      end
      current[link] = frame;
    endfunction

    function void take_object(int link, ym_frame frame, bit [63:0] data);
      frame.crc_state = ym_crc::update(frame.crc_state, RecordW'(data), 8);
      frame.seen++;
      if (frame.role == RoleSlot && cycle < slot_start[frame.slot] + delay_d()) begin
        frame.received_early++;
        if (!frame.overcap) frame.objects.push_back(data);
      end else begin
        pending_received[link]++;
        if (frame.role == RoleSlot) cover_now[CovR25LateObjects] = 1;
      end
    endfunction

    function void end_frame(int link, ym_outcome_e outcome);
      if (current[link].overcap) cover_now[CovDropOvercap] = 1;
      else
        case (outcome)
          OutCrc:     cover_now[CovDropCrc] = 1;
          OutShort:   cover_now[CovDropShort] = 1;
          OutLong:    cover_now[CovDropLong] = 1;
          OutTimeout: cover_now[CovDropTimeout] = 1;
          default:    ;
        endcase
      if (outcome == OutGood && resume_armed[link]) cover_now[CovSilentResumeMidFrame] = 1;
      resume_armed[link] = 0;
      current[link].outcome = outcome;
      current[link].end_cycle = cycle;
      current[link] = null;
    endfunction

    // Read-out of the slot whose start was D cycles ago
    function void step_readout();
      longint readout_slot;
      if (slot < 0) return;
      for (readout_slot = slot; readout_slot >= 0 && readout_slot >= slot - 4; readout_slot--) begin
        if (slot_start.exists(readout_slot) && slot_start[readout_slot] + delay_d() == cycle) begin
          if (slot_active[readout_slot]) readout(readout_slot);
        end
      end
    endfunction

    // Good and complete at the read-out
    function bit frame_good(ym_frame frame);
      return frame != null && !frame.overcap && frame.outcome == OutGood && frame.end_cycle < cycle;
    endfunction

    // Majority number: ties go to the lowest link among the tied groups
    function void majority(ym_frame frames[NumLinks], bit exclude_valid, bit [15:0] exclude,
                           output int best_count, output bit [15:0] best_num);
      best_count = 0;
      best_num   = 0;
      for (int link = 0; link < NumLinks; link++) begin
        int count = 0;
        if (!link_enable[link] || !frame_good(frames[link])) continue;
        if (exclude_valid && frames[link].event_num == exclude) continue;
        for (int other = 0; other < NumLinks; other++) begin
          if (link_enable[other] && frame_good(
                  frames[other]
              ) && frames[other].event_num == frames[link].event_num)
            count++;
        end
        if (count > best_count) begin
          best_count = count;
          best_num   = frames[link].event_num;
        end
      end
    endfunction

    function void readout(longint readout_slot);
      ym_frame       frames  [NumLinks];
      int            received[NumLinks];
      int            used    [NumLinks];
      bit      [7:0] faults  [NumLinks];
      bit            use_link[NumLinks];
      int count, other_count, match_count;
      bit [15:0] number, other_num;
      bit       event_locked;
      ym_record record;
      ym_event  state;
      int       contribution;

      // Contributions
      for (int link = 0; link < NumLinks; link++) begin
        longint key = readout_slot * 8 + link;
        frames[link] = slot_frame.exists(key) ? slot_frame[key] : null;
        if (slot_frame.exists(key)) slot_frame.delete(key);
        received[link] = pending_received[link] + (frames[link] != null ?
                                                   frames[link].received_early : 0);
        pending_received[link] = 0;
      end

      // Lock and relock
      if (!locked) begin
        majority(frames, 0, 0, count, number);
        if (count > 0) begin
          locked = 1;
          lock_cycle = cycle;
          expected = number;
          relock_run = 0;
          expected_slot = readout_slot;
        end
      end else begin
        // The expected number advances with the slot count, also across slots not active
        expected = expected + 16'(readout_slot - expected_slot);
        expected_slot = readout_slot;
        match_count = 0;
        for (int link = 0; link < NumLinks; link++) begin
          if (link_enable[link] && frame_good(frames[link]) && frames[link].event_num == expected)
            match_count++;
        end
        majority(frames, 1, expected, other_count, other_num);
        if (other_count > match_count) begin
          relock_run++;
          if (relock_run >= int'(relock)) begin
            expected = other_num;
            relock_run = 0;
            cover_now[CovR21Relock] = 1;
          end
        end else begin
          relock_run = 0;
        end
      end
      event_locked = locked;

      for (int link = 0; link < NumLinks; link++) begin
        bit [15:0] diff;
        faults[link]   = '0;
        use_link[link] = 0;
        if (!link_enable[link]) continue;
        silent_run[link] = frames[link] == null ? silent_run[link] + 1 : 0;
        if (frames[link] != null && frames[link].overcap &&
            (frames[link].outcome == OutOpen || frames[link].end_cycle >= cycle))
          cover_now[CovDr12OvercapPastReadout] = 1;
        if (frames[link] == null) faults[link][6] = 1;
        else if (frames[link].overcap) faults[link][4] = 1;
        else if (frames[link].outcome != OutOpen && frames[link].end_cycle < cycle &&
                 frames[link].outcome != OutGood) begin
          case (frames[link].outcome)
            OutCrc:   faults[link][0] = 1;
            OutShort: faults[link][1] = 1;
            OutLong:  faults[link][2] = 1;
            default:  faults[link][3] = 1;
          endcase
        end else if (!frame_good(frames[link])) faults[link][7] = 1;
        else if (!event_locked) faults[link][5] = 1;
        else begin
          diff = frames[link].event_num - expected;
          if (diff != 0) faults[link][5] = 1;
          else use_link[link] = 1;
          if (diff != 0 && !diff[15]) cover_now[CovDropSkipped] = 1;
          if (diff[15]) cover_now[CovDropStale] = 1;
          if (diff[15]) stale_drops[link] += frames[link].received_early;
        end
        if (faults[link][6]) cover_now[CovDropSilent] = 1;
        if (faults[link][7]) cover_now[CovDropIncomplete] = 1;
      end

      record = new();
      record.slot = readout_slot;
      record.release_cycle = slot_start[readout_slot] + int'(latency);
      record.locked = event_locked;
      record.ready = 0;
      process_event(record, frames, use_link, used, event_locked);

      // Status beat
      for (int link = 0; link < NumLinks; link++) begin
        int dropped = received[link] - used[link];
        record.beats[BeatStatus][32*link+:8] = faults[link];
        record.beats[BeatStatus][32*link+8+:12] =
            12'(received[link] > 4095 ? 4095 : received[link]);
        record.beats[BeatStatus][32*link+20+:12] = 12'(dropped > 4095 ? 4095 : dropped);
      end
      record.beats[BeatStatus][192] = record.beats[BeatHeader][36];

      // Objects carried from events lost to a clear count as received and dropped
      record.readout_at = cycle;
      for (int link = 0; link < NumLinks; link++) begin
        contribution = use_link[link] ? frames[link].objects.size() : 0;
        record.received[link] = received[link] + carry[link];
        record.dropped[link] = received[link] - used[link] + carry[link];
        record.early_drops[link] = received[link] - contribution + carry[link];
        dropped_total[link] += record.dropped[link];
        carry[link] = 0;
      end
      record.write_counts();
      new_topn(record);
      for (int stage = 0; stage < NumStages; stage++) begin
        if (StageOffset[stage] >= 0) record.token_cycle[stage] = cycle + StageOffset[stage];
      end
      readouts.push_back(record);
      records.push_back(record);
      releasing.push_back(record);

      state = new();
      state.record = record;
      state.locked = event_locked;
      state.event_num = event_locked ? expected : 16'd0;
      state.complete_cycle = cycle + OffLocalSums;
      state.close_cycle = chain_pos == 0 ? state.complete_cycle :
          state.complete_cycle + int'(cascade_window) + 3 * int'(chain_pos);
      state.local_px = sext(longint'(record.beats[BeatSums][73:49]), 25);
      state.local_py = sext(longint'(record.beats[BeatSums][48:24]), 25);
      state.local_sum = longint'(record.beats[BeatSums][23:0]);
      state.merged = 0;
      state.done = 0;
      events.push_back(state);
      record.met_cycle = state.close_cycle + MetLatency;

      // The sum tree's token falls between C + 2 and close + 2, and an unlocked event passes
      // at C + 2 whatever its window
      if (event_locked) begin
        record.merge_first = state.complete_cycle + MergeLatency;
        record.merge_last  = state.close_cycle + MergeLatency;
      end else begin
        record.merge_first = state.complete_cycle + MergeLatency;
        record.merge_last = record.merge_first;
        record.token_cycle[StageMerge] = state.complete_cycle + MergeLatency;
        record.token_cycle[StageMet] = state.complete_cycle + MetLatency;
        record.sums_cycle = state.complete_cycle + MetLatency;
      end

      // Back-to-back events that share the linker and the candidate buffer
      if (last_readout != null && last_readout.slot + 1 == readout_slot && last_readout.locked &&
          event_locked) begin
        if (last_readout.num_tracks > int'(SlotCycles + OffClusterLoad - OffTrackStream) &&
            record.num_clusters > 0)
          cover_now[CovDr01LinkerOverlap] = 1;
        if (last_readout.num_tracks + last_readout.num_clusters > 0 &&
            record.num_tracks + record.num_clusters > 0)
          cover_now[CovDr02CandBufOverlap] = 1;
      end
      last_readout = record;
    endfunction

    // Decode, cuts, collections, linking, weights, momenta and local sums
