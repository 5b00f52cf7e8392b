// Model records

  // Expected top-N record
  class ym_topn_record;
    longint    slot;
    longint    release_cycle;
    bit        empty;
    int        entries;
    int        candidates;
    int        next_pt;
    bit [63:0] beats[TopnBeats-1];

    // Hardest candidates of a record's slots: descending pt, ties to the lower slot, pt 0 left out
    function void fill(ym_beat_t record_beats[RecordBeats]);
      int order[$];
      int pt;
      ym_topn_hdr_t header = '0;
      foreach (beats[index]) beats[index] = '0;

      // Sort on one key that puts the higher pt first and then the lower slot
      for (int slot_index = 0; slot_index < NumCandSlots; slot_index++) begin
        pt = cand_pt(record_beats, slot_index);
        if (pt > 0) order.push_back((int'(PtSaturated) - pt) * 128 + slot_index);
      end
      order.sort();
      candidates = order.size();
      entries = candidates < TopnEntries ? candidates : TopnEntries;
      next_pt = candidates > TopnEntries ? int'(PtSaturated) - order[TopnEntries] / 128 : 0;
      for (int rank = 0; rank < entries; rank++)
      beats[1+rank] = topn_entry(cand_of_record(record_beats, order[rank] % 128), order[rank] % 128);

      header.event_num = record_beats[BeatHeader][15:0];
      header.slot = 16'(slot);
      header.locked = record_beats[BeatHeader][32];
      header.bank = record_beats[BeatHeader][34];
      header.entries = TopnEntriesW'(entries);
      header.version = RecordVersionValue;
      beats[0] = header;
      empty = 0;
    endfunction

    // Only the slot and the fixed fields remain
    function void make_empty();
      ym_topn_hdr_t header = '0;
      foreach (beats[index]) beats[index] = '0;
      header.slot = 16'(slot);
      header.empty = 1;
      header.version = RecordVersionValue;
      beats[0] = header;
      entries = 0;
      candidates = 0;
      next_pt = 0;
      empty = 1;
    endfunction

    // Fill the fields taken when the record starts and return the beats sent
    function void finish(int dropped_records, bit prev_truncated, int beats_sent, bit truncated,
                         ref bit [63:0] sent[$]);
      ym_topn_hdr_t header = ym_topn_hdr_t'(beats[0]);
      ym_topn_trailer_t trailer = '0;
      header.prev_truncated = prev_truncated;
      header.dropped_records = 8'(dropped_records > 255 ? 255 : dropped_records);
      beats[0] = header;
      sent.delete();
      for (int index = 0; index < beats_sent; index++) sent.push_back(beats[index]);
      trailer.crc = crc_of_words(sent, beats_sent);
      trailer.truncated = truncated;
      trailer.beats_sent = TopnEntriesW'(beats_sent);
      sent.push_back(trailer);
    endfunction
  endclass

  // Expected record
  class ym_record;
    ym_topn_record topn;
    longint    slot;
    longint    release_cycle;
    longint    met_cycle;
    bit        ready;
    bit        locked;
    int        num_tracks;
    int        num_clusters;
    ym_beat_t  beats         [RecordBeats];

    // Watchdog view of the event
    longint    readout_at;
    longint    token_cycle   [  NumStages];
    int        received      [   NumLinks];
    int        dropped       [   NumLinks];
    int        early_drops   [   NumLinks];
    int        late_link     [          $];
    longint    late_cycle    [          $];
    int        late_stage    [          $];
    int        cut_stage;
    bit        cut;
    bit        empty;
    bit        sums_lost;
    bit        sums_missing;
    bit        jets_lost;
    int        jet_seed_pt;
    int        jet_cone_dr2;
    int        ht_jet_pt;
    int        ht_jet_eta;
    ym_iso_settings_t iso;
    ym_tau_settings_t tau;
    bit        jet_cal_enable;
    int        jet_cal_shift;
    bit [31:0] jet_cal_table [JetCalWords];
    bit        chain_vtx_missing;
    ym_mjet_t  jets          [          $];
    ym_msums_t local_ht;
    ym_msums_t merged_ht;
    ym_msums_t local_trk;
    int        pv_dz;
    longint    sums_cycle;
    bit        irq_pending;
    longint    merge_first;
    longint    merge_last;
    longint    merge_seen;

    function new();
      foreach (token_cycle[stage]) token_cycle[stage] = -1;
      cut = 0;
      empty = 0;
      sums_lost = 0;
      sums_missing = 0;
      jets_lost = 0;
      jet_seed_pt = JetSeedPtDefault;
      jet_cone_dr2 = JetConeDefault;
      ht_jet_pt = HtJetPtDefault;
      ht_jet_eta = HtJetEtaDefault;
      iso = IsoSettingsReset;
      tau = TauSettingsReset;
      jet_cal_enable = 0;
      jet_cal_shift = JetCalShiftDefault;
      chain_vtx_missing = 0;
      local_ht = '{px: 0, py: 0, sum: 0};
      merged_ht = '{px: 0, py: 0, sum: 0};
      local_trk = '{px: 0, py: 0, sum: 0};
      pv_dz = int'(BankReset[7]);
      sums_cycle = -1;
      irq_pending = 0;
      merge_first = -1;
      merge_last = -1;
      merge_seen = -1;
    endfunction

    // Received and dropped counts of the status beat
    function void write_counts();
      for (int link = 0; link < NumLinks; link++) begin
        beats[BeatStatus][32*link+8+:12]  = 12'(received[link] > 4095 ? 4095 : received[link]);
        beats[BeatStatus][32*link+20+:12] = 12'(dropped[link] > 4095 ? 4095 : dropped[link]);
      end
    endfunction

    // Objects of a lost event not yet dropped for another reason by the clear
    function int stale_objects(int link, longint clear);
      int count = received[link] - early_drops[link];
      foreach (late_link[index]) begin
        if (late_link[index] != link || late_cycle[index] > clear) continue;
        if (cut && late_stage[index] > cut_stage) continue;
        count--;
      end
      return count;
    endfunction

    // Drops counted as done by stale_objects that units after a spurious token may have skipped
    function int open_drops(int link, longint clear, longint extra, ym_stage_e stage);
      int count = 0;
      if (extra < 0) return 0;
      foreach (late_link[index]) begin
        if (late_link[index] != link || late_cycle[index] > clear) continue;
        if (cut && late_stage[index] > cut_stage) continue;
        if (late_cycle[index] >= extra && late_stage[index] > stage) count++;
      end
      return count;
    endfunction

    // Only the slot and the fixed fields remain
    function void make_empty(bit [2:0] chain_pos);
      foreach (beats[index]) beats[index] = '0;
      beats[BeatHeader][31:16] = 16'(slot);
      beats[BeatHeader][33] = 1;
      beats[BeatHeader][50:48] = chain_pos;
      beats[BeatHeader][63:56] = RecordVersionValue;
      empty = 1;
      ready = 1;
      jets.delete();
      local_ht  = '{px: 0, py: 0, sum: 0};
      merged_ht = '{px: 0, py: 0, sum: 0};
      local_trk = '{px: 0, py: 0, sum: 0};
      foreach (token_cycle[stage]) token_cycle[stage] = -1;
      merge_first = -1;
    endfunction

    // Jets that never reached the packer leave both jet beats, the isolation beat and the tau beat
    // zero. Their HT sums never reach the sum tree either, so the event's local HT sums are taken
    // as zero.
    function void lose_jets();
      for (int beat = 0; beat < JetBeats; beat++) beats[BeatJets+beat] = '0;
      beats[BeatIso] = '0;
      beats[BeatTau] = '0;
      jets.delete();
      local_ht  = '{px: 0, py: 0, sum: 0};
      jets_lost = 1;
    endfunction

    // Lost sums take the event sums with them
    function void lose_sums();
      beats[BeatSums] = '0;
      beats[BeatSums][181] = 1;
      beats[BeatEventSums] = '0;
      sums_lost = 1;
      ready = 1;
    endfunction

    // Fill the fields taken when the record starts and return the beats sent
    function void finish(int dropped_records, bit prev_truncated, bit sync_error, int beats_sent,
                         bit truncated, ref ym_beat_t sent[$]);
      ym_beat_t trailer = '0;
      sent.delete();
      beats[BeatHeader][37]    = sync_error;
      beats[BeatHeader][47:40] = 8'(dropped_records > 255 ? 255 : dropped_records);
      beats[BeatStatus][193]   = prev_truncated;
      for (int index = 0; index < beats_sent; index++) sent.push_back(beats[index]);
      trailer[31:0] = crc_of_beats(sent, beats_sent);
      trailer[32] = truncated;
      trailer[38:33] = 6'(beats_sent);
      sent.push_back(trailer);
    endfunction
  endclass

  // Event between read-out and its cascade close
  class ym_event;
    ym_record        record;
    bit              locked;
    bit       [15:0] event_num;
    longint          complete_cycle;
    longint          close_cycle;
    longint          local_px;
    longint          local_py;
    longint          local_sum;
    bit              merged;
    bit              done;
  endclass
