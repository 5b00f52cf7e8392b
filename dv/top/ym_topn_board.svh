// Top-N stream scoreboard

  // Cycles after its release time at which a top-N list is needed by slot s + 2
  localparam int TopnStallBudget = 126;

  class ym_topn_board;
    ym_model      model;
    ym_scoreboard board;
    int           records_seen;
    int           records_cut;
    int           records_dropped;
    int           records_empty;
    int           entries_seen;
    int           cuts_since_reset;
    int           drops_since_reset;

    // Latency of the records first offered on an idle bus
    int           latency_count;
    int           latency_min;
    int           latency_max;

    bit           prev_valid;
    bit           prev_ready;
    bit           prev_last;
    bit    [63:0] prev_data;
    bit    [63:0] beats        [$];
    longint       accepted     [$];
    bit           first_noted;
    longint       first_offer;
    bit           trailer_noted;
    longint       trailer_offer;
    bit           have_prev;
    longint       last_done;
    bit           prev_cut;
    longint       drop_cycles  [$];

    // Whole top-N records by slot, for the check against their main records, and the header
    // and outcome of every record: 0 whole, 1 cut, 2 dropped
    bit    [63:0] whole        [int][$];
    bit    [63:0] headers      [int];
    int           outcome      [int];

    function new(ym_model handle, ym_scoreboard main_board);
      model = handle;
      board = main_board;
      records_seen = 0;
      records_cut = 0;
      records_dropped = 0;
      records_empty = 0;
      entries_seen = 0;
      latency_count = 0;
      latency_min = 0;
      latency_max = 0;
      restart();
    endfunction

    function void restart();
      prev_valid = 0;
      prev_ready = 0;
      prev_last = 0;
      prev_data = '0;
      beats.delete();
      accepted.delete();
      first_noted = 0;
      trailer_noted = 0;
      have_prev = 0;
      last_done = 0;
      prev_cut = 0;
      drop_cycles.delete();
      cuts_since_reset = 0;
      drops_since_reset = 0;
      whole.delete();
    endfunction

    // First cycle of the stall check of a top-N record, -1 while no later slot needs its list
    function longint list_check(ym_topn_record record);
      return model.stall_check_cycle(record.slot, record.release_cycle + TopnStallBudget,
                                     NumTopnBuffers);
    endfunction

    // Stall check made due by a slot after s + 2, because the slots between were not active
    function bit late_check(ym_topn_record record);
      return model.stall_check_owner(record.slot, NumTopnBuffers) > record.slot + NumTopnBuffers;
    endfunction

    // Stall check that applies only after the budget, because no later slot of the same parity
    // had started by then
    function bit past_budget(ym_topn_record record, longint check);
      return check > record.release_cycle + TopnStallBudget;
    endfunction

    // Top-N port, sampled every cycle out of reset
    function void port(bit valid, bit ready, bit [63:0] data, bit last);
      longint cycle = model.cycle;
      if (prev_valid && !prev_ready && (!valid || data != prev_data || last != prev_last))
        board.error("top-N beat changed or withdrawn before it was accepted");
      if (prev_valid && prev_ready && !prev_last && !valid)
        board.error("topn_tvalid_o dropped within a top-N record");
      if (valid && !first_noted) begin
        first_noted = 1;
        first_offer = cycle;
      end
      if (valid && last && !trailer_noted) begin
        trailer_noted = 1;
        trailer_offer = cycle;
      end
      if (valid && ready) begin
        beats.push_back(data);
        accepted.push_back(cycle);
        if (last) finish_record();
      end
      prev_valid = valid;
      prev_ready = ready;
      prev_last  = last;
      prev_data  = data;
    endfunction

    function void finish_record();
      ym_topn_hdr_t header = ym_topn_hdr_t'(beats[0]);
      bit [15:0] slot16 = header.slot;
      int position = -1;
      int beats_sent = beats.size() - 1;
      int expected_beats = TopnBeats - 1;
      int dropped_count = 0;
      int latency_seen;
      bit truncated = 0;
      ym_topn_record expected;
      bit [63:0] sent[$];
      longint release_cycle, offer_due, start, deadline;

      for (int index = 0; index < model.topn_records.size() && index < 8; index++) begin
        if (16'(model.topn_records[index].slot) == slot16) begin
          position = index;
          break;
        end
      end
      if (position < 0) begin
        board.error($sformatf("top-N record for slot %0d was not expected", slot16));
        next_record();
        return;
      end

      // Records left out before this one were dropped whole at release + TopnStallBudget
      for (int index = 0; index < position; index++) begin
        ym_topn_record dropped = model.topn_records.pop_front();
        longint drop_cycle = list_check(dropped);
        records_dropped++;
        drops_since_reset++;
        model.topn_dropped();
        model.cover_now[CovTopnDrop] = 1;
        if (drop_cycle < 0)
          board.error($sformatf(
                      "top-N record of slot %0d dropped although no later slot needed its list",
                      dropped.slot));
        else if (!have_prev || last_done < drop_cycle)
          board.error($sformatf(
                      "top-N record of slot %0d dropped although the bus was free at %0d",
                      dropped.slot, drop_cycle));
        if (drop_cycle >= 0 && late_check(dropped)) model.cover_now[CovTopnStallCheckLate] = 1;
        if (drop_cycle >= 0 && past_budget(dropped, drop_cycle))
          model.cover_now[CovTopnCheckPastBudget] = 1;
        drop_cycles.push_back(drop_cycle);
        outcome[int'(16'(dropped.slot))] = 2;
        model.irq_set(IrqTopnDrop, drop_cycle, drop_cycle + 2);
      end
      expected = model.topn_records.pop_front();
      release_cycle = expected.release_cycle;

      // Release time, and the cycle the record starts
      offer_due = release_cycle;
      if (have_prev && last_done + 1 > offer_due) offer_due = last_done + 1;
      if (first_offer != offer_due)
        board.error($sformatf(
                    "top-N record of slot %0d first offered at %0d, expected %0d (release %0d)",
                    slot16, first_offer, offer_due, release_cycle));
      start = have_prev && last_done >= release_cycle ? last_done : first_offer;
      if (!have_prev || last_done < release_cycle) begin
        latency_seen = int'(first_offer - model.slot_start[expected.slot]);
        if (latency_count == 0 || latency_seen < latency_min) latency_min = latency_seen;
        if (latency_count == 0 || latency_seen > latency_max) latency_max = latency_seen;
        latency_count++;
        if (latency_seen != int'(model.latency) - TopnLead)
          board.error($sformatf("top-N record of slot %0d latency %0d, expected L - %0d = %0d",
                                slot16, latency_seen, TopnLead, int'(model.latency) - TopnLead));
      end

      // Cut from the check while a later slot needs the list
      deadline = list_check(expected);
      if (deadline >= 0 && trailer_offer > deadline) begin
        if (start >= deadline) begin
          board.error($sformatf(
                      "top-N record of slot %0d started at %0d, when it was due for a drop at %0d",
                      slot16, start, deadline));
        end else begin
          truncated = 1;
          expected_beats = 1;
          foreach (accepted[index]) if (accepted[index] < deadline) expected_beats++;
        end
      end
      if (deadline >= 0 && !truncated && accepted[$] == deadline - 1)
        model.cover_now[CovTopnStallAtBudget] = 1;
      if (deadline >= 0 && trailer_offer == deadline)
        model.cover_now[CovTopnTrailerAtCheck] = 1;
      if (deadline >= 0 && (truncated || trailer_offer == deadline) && late_check(expected))
        model.cover_now[CovTopnStallCheckLate] = 1;
      if (deadline >= 0 && (truncated || trailer_offer == deadline) &&
          past_budget(expected, deadline))
        model.cover_now[CovTopnCheckPastBudget] = 1;
      if (truncated) begin
        records_cut++;
        cuts_since_reset++;
        model.cover_now[CovTopnCut] = 1;
        model.irq_set(IrqTopnCut, deadline, deadline + 2);
      end
      if (beats_sent != expected_beats)
        board.error($sformatf("top-N record of slot %0d sent %0d beats before its trailer, expected %0d",
                              slot16, beats_sent, expected_beats));
      while (drop_cycles.size() > 0 && drop_cycles[0] < start) begin
        dropped_count++;
        void'(drop_cycles.pop_front());
      end

      // Bits
      expected.finish(dropped_count, prev_cut, expected_beats, truncated, sent);
      if (sent.size() != beats.size()) board.error("top-N record length differs");
      for (int index = 0; index < beats.size() && index < sent.size(); index++) begin
        if (beats[index] !== sent[index])
          board.error($sformatf("top-N slot %0d beat %0d differs\n  seen     %h\n  expected %h",
                                slot16, index, beats[index], sent[index]));
      end
      if (expected.empty) records_empty++;
      headers[int'(slot16)] = beats[0];
      outcome[int'(slot16)] = truncated;
      entries_seen += expected.entries;
      if (!truncated && !expected.empty) whole[int'(slot16)] = beats;

      if (board.dump_fd != 0) begin
        $fwrite(board.dump_fd, "T %0d %0d\n", slot16, beats.size());
        foreach (beats[index]) $fwrite(board.dump_fd, "%h\n", beats[index]);
      end
      records_seen++;
      if (records_seen % board.progress_every == 0)
        $display("tb_top: %0d top-N records checked, %0d cut, %0d dropped, %0d errors at cycle %0d",
                 records_seen, records_cut, records_dropped, board.errors, model.cycle);
      prev_cut  = truncated;
      have_prev = 1;
      last_done = model.cycle;
      next_record();
    endfunction

    function void next_record();
      beats.delete();
      accepted.delete();
      first_noted   = 0;
      trailer_noted = 0;
    endfunction

    // The entries of a whole top-N record against the candidate slots its main record sent
    function void check_main(ym_beat_t record[$]);
      bit [15:0] slot16 = record[0][31:16];
      ym_beat_t fixed[RecordBeats];
      ym_topn_record formed = new();
      if (!whole.exists(int'(slot16)) || record.size() != RecordBeats || record[0][33]) return;
      foreach (fixed[index]) fixed[index] = record[index];
      formed.slot = slot16;
      formed.fill(fixed);
      for (int rank = 0; rank < TopnEntries; rank++) begin
        if (whole[int'(slot16)][1+rank] !== formed.beats[1+rank])
          board.error($sformatf(
                      "top-N slot %0d entry %0d is %h, its main record's slots give %h",
                      slot16, rank, whole[int'(slot16)][1+rank], formed.beats[1+rank]));
      end
      if (whole[int'(slot16)][0][40:36] != formed.beats[0][40:36])
        board.error($sformatf("top-N slot %0d lists %0d entries, its main record's slots give %0d",
                              slot16, whole[int'(slot16)][0][40:36], formed.entries));
      whole.delete(int'(slot16));
    endfunction

    // Top-N records still owed at the end
    function void final_checks();
      while (model.topn_records.size() > 0) begin
        board.error($sformatf("top-N record of slot %0d never seen", model.topn_records[0].slot));
        void'(model.topn_records.pop_front());
      end
      if (beats.size() != 0) board.error("a top-N record was left unfinished on the bus");
    endfunction
  endclass

  // Ready pattern of the top-N consumer, drawn apart from the simulator's own streams
  class ym_ready_gen;
    bit [31:0] state;

    function new(int seed);
      state = 32'(seed) * 32'h9E37_79B9 ^ 32'h6A09_E667;
      if (state == 0) state = 1;
    endfunction

    // Xorshift step, then a value from 0 to 999
    function int permille();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return int'(state % 1000);
    endfunction
  endclass
