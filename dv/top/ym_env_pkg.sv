// yurt-met top-level environment

package ym_env_pkg;

  import ym_pkg::*;
  import ym_model_pkg::*;

  // Link word waiting in a transmitter
  typedef struct {
    bit [63:0] data;
    bit        last;
    bit        user;
    longint    earliest;
    int        gap;
  } ym_tx_word_t;

  // Frame faults a transmitter can add
  typedef enum int {
    FrameNormal,
    FrameCrc,
    FrameShort,
    FrameLostTrailer,
    FrameSilent,
    FrameDuplicate,
    FrameEventOffset,
    FrameGarbage,
    FrameTimeout,
    FrameWindow,
    FrameOvercap,
    FrameResumeMid,
    FrameSlow
  } ym_frame_fault_e;

  typedef struct {
    int              skew;
    ym_frame_fault_e fault;
    int              param;
    int              gap;
  } ym_frame_plan_t;

  // One link transmitter
  class ym_link_tx;
    int          link;
    ym_tx_word_t queue      [$];
    longint      last_sent;
    int          words_sent;

    function new(int link_index);
      link = link_index;
      last_sent = 0;
      words_sent = 0;
    endfunction

    function void flush();
      queue.delete();
    endfunction

    function void push(bit [63:0] data, bit last, bit user, longint earliest, int gap);
      ym_tx_word_t word;
      word.data = data;
      word.last = last;
      word.user = user;
      word.earliest = earliest;
      word.gap = gap;
      queue.push_back(word);
    endfunction

    // Word for the given cycle, if any
    function void drive(longint cycle, output bit valid, output bit [63:0] data, output bit last,
                        output bit user);
      valid = 0;
      data  = '0;
      last  = 0;
      user  = 0;
      if (queue.size() == 0) return;
      if (cycle < queue[0].earliest || cycle <= last_sent + queue[0].gap) return;
      valid = 1;
      data = queue[0].data;
      last = queue[0].last;
      user = queue[0].user;
      last_sent = cycle;
      words_sent++;
      void'(queue.pop_front());
    endfunction

    function bit idle();
      return queue.size() == 0;
    endfunction

    // Queue one frame with its faults
    function void send_frame(bit [2:0] link_id, bit [15:0] event_num, bit [63:0] objects[$],
                             longint start, ym_frame_plan_t plan);
      bit [63:0] header;
      bit [31:0] crc;
      bit [31:0] state;
      int count;
      bit [63:0] words[$];

      if (plan.fault == FrameSilent) return;
      words = objects;
      if (plan.fault == FrameOvercap) begin
        for (int extra = 0; extra < plan.param; extra++)
        words.push_back({$urandom, $urandom} & 64'h000F_FFFF_FFFF_FFFF);
      end
      if (plan.fault == FrameEventOffset) event_num = event_num + 16'(plan.param);
      count = words.size();
      header = '0;
      header[63:48] = HeaderMarker;
      header[42:40] = link_id;
      header[39:24] = event_num;
      header[11:0] = 12'(count);

      state = ym_crc::update('1, RecordW'(header), 8);
      foreach (words[index]) state = ym_crc::update(state, RecordW'(words[index]), 8);
      crc = ~state;
      if (plan.fault == FrameCrc) crc = crc ^ (32'h1 << (plan.param % 32));

      if (plan.fault == FrameGarbage) begin
        for (int extra = 0; extra < plan.param; extra++) push({$urandom, $urandom}, 0, 0, start, 0);
      end

      if (plan.fault != FrameResumeMid) push(header, 0, 1, start, 0);
      foreach (words[index]) begin
        int gap = plan.fault == FrameSlow ? plan.param : plan.gap;
        if (plan.fault == FrameResumeMid && index < plan.param) continue;
        if (plan.fault == FrameTimeout && index == plan.param) gap = 40;
        if (plan.fault == FrameShort && index == plan.param) begin
          push(words[index], 1, 0, start, 0);
          return;
        end
        push(words[index], 0, 0, start, gap);
      end
      if (plan.fault == FrameTimeout && plan.param >= count) begin
        push({32'b0, crc}, 1, 0, start, 40);
        return;
      end

      // A lost trailer is left out, sent without tlast, or followed by the frame again
      if (plan.fault == FrameLostTrailer) begin
        if (plan.param == 1) push({32'b0, crc}, 0, 0, start, 0);
        if (plan.param == 2) begin
          push(header, 0, 1, start, 0);
          foreach (words[index]) push(words[index], 0, 0, start, 0);
          push({32'b0, crc}, 1, 0, start, 0);
        end
        return;
      end
      push({32'b0, crc}, 1, 0, start, 0);
      if (plan.fault == FrameDuplicate) begin
        push(header, 0, 1, start, 0);
        foreach (words[index]) push(words[index], 0, 0, start, 0);
        push({32'b0, crc}, 1, 0, start, 0);
      end
    endfunction
  endclass

  // Events read from a case file
  class ym_case_file;
    string        path;
    int           num_events;
    bit    [63:0] words      [$];
    int           first      [$];
    int           count      [$];

    function new();
      num_events = 0;
    endfunction

    function bit load(string file_path);
      int fd, code, link_count;
      string tag, comment;
      bit [63:0] word;
      path = file_path;
      fd   = $fopen(path, "r");
      if (fd == 0) return 0;
      code = $fgets(comment, fd);
      code = $fscanf(fd, "%s %d", tag, num_events);
      if (code != 2 || tag != "events" || num_events <= 0) begin
        $fclose(fd);
        return 0;
      end
      for (int entry = 0; entry < num_events * NumLinks; entry++) begin
        code = $fscanf(fd, "%s %d", tag, link_count);
        if (code != 2 || tag != "L") begin
          $fclose(fd);
          return 0;
        end
        first.push_back(words.size());
        count.push_back(link_count);
        for (int index = 0; index < link_count; index++) begin
          code = $fscanf(fd, "%h", word);
          words.push_back(word);
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    // Objects of one link, rotated in phi by the given offset
    function void objects(int event_index, int link, int phi_offset, ref bit [63:0] result[$]);
      int entry = (event_index % num_events) * NumLinks + link;
      result.delete();
      for (int index = 0; index < count[entry]; index++) begin
        bit [63:0] word = words[first[entry]+index];
        if (link != LinkVtx) word[37:26] = word[37:26] + 12'(phi_offset);
        result.push_back(word);
      end
    endfunction
  endclass

  typedef bit [31:0] ym_jtab_t[JetCalWords];

  // Calibration tables written to the dump, numbered across the scoreboards of a chain
  int jcal_tables = 0;

  // Calibration settings of one bank, as a test writes them
  class ym_jcal_setting;
    bit        enable;
    int        shift;
    bit [31:0] words  [JetCalWords];

    function new(bit enable_value = 0, int shift_value = JetCalShiftDefault);
      enable = enable_value;
      shift  = shift_value;
      foreach (words[index]) words[index] = '0;
    endfunction

    function bit [31:0] ctrl();
      return (32'(shift) << JetCalShiftLsb) | 32'(enable);
    endfunction

    // Set the factor of one eta and pT bin
    function void set_factor(int eta_bin, int pt_bin, int factor);
      int index = int'(JetCalPtBins) / 2 * eta_bin + pt_bin / 2;
      int lsb = pt_bin % 2 ? JetCalOddLsb : 0;
      words[index][lsb+:JetCalFactorW] = JetCalFactorW'(factor);
    endfunction

    function int table_factor(int eta_bin, int pt_bin);
      int lsb = pt_bin % 2 ? JetCalOddLsb : 0;
      bit [31:0] word = words[int'(JetCalPtBins)/2*eta_bin+pt_bin/2];
      return int'(word[lsb+:JetCalFactorW]);
    endfunction

    // Factor of a jet from its seed eta and exact pT, 1024 when off
    function int factor(int eta, int pt);
      int eta_bin = (eta < 0 ? -eta : eta) >> JetCalEtaShift;
      int pt_bin = pt >> shift;
      if (!enable) return int'(JetCalOne);
      if (eta_bin > int'(JetCalEtaBins) - 1) eta_bin = int'(JetCalEtaBins) - 1;
      if (pt_bin > int'(JetCalPtBins) - 1) pt_bin = int'(JetCalPtBins) - 1;
      return table_factor(eta_bin, pt_bin);
    endfunction

    function string text();
      return $sformatf("JET_CAL_ENABLE %0d JET_CAL_SHIFT %0d", enable, shift);
    endfunction
  endclass

  // Upstream neighbour partials
  class ym_cascade_src;
    ym_casc_out_t queue   [$];
    bit           verbose;

    function void push(longint cycle, ym_casc_bits_t value);
      ym_casc_out_t transfer;
      ym_cascade_t partial = ym_cascade_t'(value);
      int position = queue.size();
      if (verbose) $display("ym_cascade_src: partial %0d for cycle %0d", partial.event_num, cycle);
      transfer.cycle = cycle;
      transfer.value = value;
      for (int index = 0; index < queue.size(); index++) begin
        if (queue[index].cycle > cycle) begin
          position = index;
          break;
        end
      end
      queue.insert(position, transfer);
    endfunction

    function ym_casc_bits_t drive(longint cycle);
      while (queue.size() > 0 && queue[0].cycle < cycle) void'(queue.pop_front());
      if (queue.size() > 0 && queue[0].cycle == cycle) return queue.pop_front().value;
      return '0;
    endfunction
  endclass

  // Cycles after a release at which an unfinished record whose storage is needed is cut
  localparam int StallBudget = 124;

  // Record and cascade checks against the model
  class ym_scoreboard;
    ym_model  model;
    int       errors;
    int       records_seen;
    int       records_cut;
    int       records_dropped;
    int       cascade_seen;
    int       jets_seen;
    int       jets_lost;
    int       iso_seen;
    int       tau_seen;
    int       dump_fd;
    int       progress_every;

    bit       prev_valid;
    bit       prev_ready;
    bit       prev_last;
    ym_beat_t prev_data;
    ym_beat_t beats             [       $];
    longint   accepted          [       $];
    bit       first_noted;
    longint   first_offer;
    bit       trailer_noted;
    longint   trailer_offer;
    bit       have_prev;
    longint   last_done;
    bit       prev_cut;
    longint   drop_cycles       [       $];

    // Since the last reset, for the counter checks
    int       cuts_since_reset;
    int       drops_since_reset;
    longint   dropped_sum       [NumLinks];

    // Interrupt line samples and IRQ_STATUS reads, and the clears recovered from
    longint   irq_cycle         [       $];
    bit       irq_status        [       $];
    int       irq_value         [       $];
    int       irq_checked;
    int       clears_recovered;

    // Calibration table last written to the dump, and its number
    ym_jtab_t jcal_words;
    int       jcal_dumped;

    function new(ym_model handle);
      model = handle;
      errors = 0;
      records_seen = 0;
      records_cut = 0;
      records_dropped = 0;
      cascade_seen = 0;
      jets_seen = 0;
      jets_lost = 0;
      iso_seen = 0;
      tau_seen = 0;
      dump_fd = 0;
      progress_every = 100;
      irq_checked = 0;
      jcal_dumped = -1;
      restart();
    endfunction

    function void restart();
      prev_valid = 0;
      prev_ready = 0;
      prev_last  = 0;
      prev_data  = '0;
      beats.delete();
      accepted.delete();
      first_noted = 0;
      trailer_noted = 0;
      have_prev = 0;
      last_done = 0;
      prev_cut = 0;
      drop_cycles.delete();
      cuts_since_reset  = 0;
      drops_since_reset = 0;
      foreach (dropped_sum[link]) dropped_sum[link] = 0;
      check_irq_samples();
      clears_recovered = 0;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", model.cycle, message);
    endfunction

    // Record port, sampled every cycle out of reset
    function void record_port(bit valid, bit ready, ym_beat_t data, bit last);
      longint cycle = model.cycle;
      if (prev_valid && !prev_ready && (!valid || data != prev_data || last != prev_last))
        error("record beat changed or withdrawn before it was accepted");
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

    // First cycle of the stall check of a record, -1 while no later slot needs its storage
    function longint storage_check(ym_record record);
      return
          model.stall_check_cycle(record.slot, record.release_cycle + StallBudget, NumRecordSlots);
    endfunction

    // Stall check made due by a slot after s + 4, because the slots between were not active
    function bit late_check(ym_record record);
      return model.stall_check_owner(record.slot, NumRecordSlots) > record.slot + NumRecordSlots;
    endfunction

    function void finish_record();
      bit [15:0] slot16 = beats[0][31:16];
      int position = -1;
      int beats_sent = beats.size() - 1;
      int expected_beats = RecordBeats - 1;
      int dropped_count = 0;
      bit truncated = 0;
      bit sync_error = 0;
      ym_record expected;
      ym_beat_t sent[$];
      longint release_cycle, offer_due, start, deadline;

      for (int index = 0; index < model.records.size() && index < 8; index++) begin
        if (16'(model.records[index].slot) == slot16) begin
          position = index;
          break;
        end
      end
      if (position < 0) begin
        error($sformatf("record for slot %0d was not expected", slot16));
        next_record();
        return;
      end

      // Records left out before this one were dropped whole at release + StallBudget, and
      // record_drop reads set within two cycles of that decision and never before it
      for (int index = 0; index < position; index++) begin
        ym_record dropped = model.records.pop_front();
        longint   drop_cycle = storage_check(dropped);
        records_dropped++;
        drops_since_reset++;
        model.record_dropped();
        model.cover_now[CovRecordDrop] = 1;
        if (drop_cycle < 0)
          error($sformatf(
                "record of slot %0d dropped although no later slot needed its storage", dropped.slot
                ));
        else if (!have_prev || last_done < drop_cycle)
          error($sformatf(
                "record of slot %0d dropped although the bus was free at %0d (release + %0d)",
                dropped.slot,
                drop_cycle,
                StallBudget
                ));
        if (drop_cycle >= 0 && late_check(dropped)) model.cover_now[CovStallCheckLate] = 1;
        drop_cycles.push_back(drop_cycle);
        model.irq_set(IrqRecordDrop, drop_cycle, drop_cycle + 2);
        check_recovery(dropped);
      end
      expected = model.records.pop_front();
      release_cycle = expected.release_cycle;
      if (!expected.ready) error($sformatf("model record of slot %0d not complete", slot16));

      // Release time, and the cycle the record starts
      offer_due = release_cycle;
      if (have_prev && last_done + 1 > offer_due) offer_due = last_done + 1;
      if (first_offer != offer_due)
        error($sformatf(
              "record of slot %0d first offered at %0d, expected %0d (release %0d)",
              slot16,
              first_offer,
              offer_due,
              release_cycle
              ));
      start = have_prev && last_done >= release_cycle ? last_done : first_offer;

      // Stall check from release + StallBudget while a later slot needs the storage
      deadline = storage_check(expected);
      if (deadline >= 0 && trailer_offer > deadline) begin
        if (start >= deadline) begin
          error($sformatf(
                "record of slot %0d started at %0d, when it was due for a drop at %0d",
                slot16,
                start,
                deadline
                ));
        end else begin
          truncated = 1;
          expected_beats = 1;
          foreach (accepted[index]) if (accepted[index] < deadline) expected_beats++;
        end
      end
      // Records that used the whole burst budget, and trailers on the bus at the check
      if (deadline >= 0 && !truncated && accepted[$] == deadline - 1)
        model.cover_now[CovStallAtBudget] = 1;
      if (deadline >= 0 && trailer_offer == deadline) begin
        model.cover_now[CovTrailerAtCheck] = 1;
        if (model.verbose)
          $display("tb_top: trailer of slot %0d on the bus at the check, %0d", slot16, deadline);
      end
      if (deadline >= 0 && (truncated || trailer_offer == deadline) && late_check(expected))
        model.cover_now[CovStallCheckLate] = 1;

      // A cut is decided at the deadline, however long its last beat and trailer then take
      if (truncated) begin
        records_cut++;
        cuts_since_reset++;
        model.cover_now[CovRecordCut] = 1;
        model.irq_set(IrqRecordCut, deadline, deadline + 2);
      end
      if (beats_sent != expected_beats)
        error($sformatf(
              "record of slot %0d sent %0d beats before its trailer, expected %0d%s",
              slot16,
              beats_sent,
              expected_beats,
              truncated ? $sformatf(
                  " (cut at release + %0d)", StallBudget
              ) : ""
              ));

      // Fields taken when the record starts; events in that cycle count toward the next.
      // An empty record leaves a sync error pending for the next one.
      while (!expected.empty && model.sync_error_cycles.size() > 0 &&
             model.sync_error_cycles[0] < start) begin
        sync_error = 1;
        void'(model.sync_error_cycles.pop_front());
      end
      while (drop_cycles.size() > 0 && drop_cycles[0] < start) begin
        dropped_count++;
        void'(drop_cycles.pop_front());
      end

      // Sums beat sent after the next event's MET
      if (beats_sent > BeatSums && model.records.size() > 0 &&
          model.records[0].slot == expected.slot + 1 && model.records[0].locked &&
          accepted[BeatSums] > model.records[0].met_cycle)
        model.cover_now[CovDr05SumsAfterNextMet] = 1;

      // Bits
      expected.finish(dropped_count, prev_cut, sync_error, expected_beats, truncated, sent);
      if (sent.size() != beats.size()) error("record length differs");
      for (int index = 0; index < beats.size() && index < sent.size(); index++) begin
        if (beats[index] !== sent[index]) begin
          error($sformatf(
                "slot %0d beat %0d differs\n  seen     %h\n  expected %h\n  xor      %h",
                slot16,
                index,
                beats[index],
                sent[index],
                beats[index] ^ sent[index]
                ));
        end
      end
      structure_checks(slot16, beats_sent, expected.pv_dz);
      check_recovery(expected);

      // The event's jet settings, and whether its jets were lost, go ahead of its beats
      if (!expected.empty) begin
        jets_seen += expected.jets.size();
        if (expected.jets_lost) jets_lost++;
      end
      if (beats_sent > BeatIso)
        for (int entry = 0; entry < NumIso; entry++)
        if (beats[BeatIso][32*entry+24+:2] != 0) iso_seen++;
      if (beats_sent > BeatTau)
        for (int tau = 0; tau < NumTaus; tau++) if (beats[BeatTau][TauW*tau+:TauW] != 0) tau_seen++;
      if (dump_fd != 0) begin
        dump_jcal_table(expected.jet_cal_table);
        $fwrite(dump_fd,
                "J %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                expected.jet_seed_pt, expected.jet_cone_dr2, expected.jets_lost,
                expected.ht_jet_pt, expected.ht_jet_eta, expected.pv_dz, expected.iso.e_pt,
                expected.iso.g_pt, expected.iso.tau_pt, expected.iso.eg_cone,
                expected.iso.eg_inner, expected.iso.tau_cone, expected.iso.tau_inner,
                expected.tau.signal_dr2, expected.tau.pi0_pt, expected.tau.iso_rel,
                expected.jet_cal_enable, expected.jet_cal_shift, jcal_dumped);
        $fwrite(dump_fd, "R %0d %0d\n", slot16, beats.size());
        foreach (beats[index]) $fwrite(dump_fd, "%h\n", beats[index]);
      end
      records_seen++;
      if (records_seen % progress_every == 0)
        $display(
            "tb_top: %0d records checked, %0d cut, %0d dropped, %0d jets, %0d isolation entries, %0d taus, %0d errors at cycle %0d",
            records_seen,
            records_cut,
            records_dropped,
            jets_seen,
            iso_seen,
            tau_seen,
            errors,
            model.cycle
        );
      if (model.verbose)
        $display(
            "tb_top: record of slot %0d done at %0d, phase %0d", slot16, model.cycle, model.phase
        );
      prev_cut  = truncated;
      have_prev = 1;
      last_done = model.cycle;
      next_record();
    endfunction

    // Write a table line when the record's table differs from the last one written
    function void dump_jcal_table(bit [31:0] words[JetCalWords]);
      bit same = jcal_dumped >= 0;
      foreach (words[index]) if (words[index] != jcal_words[index]) same = 0;
      if (same) return;
      jcal_words  = words;
      jcal_dumped = jcal_tables++;
      $fwrite(dump_fd, "K %0d", jcal_dumped);
      foreach (words[index]) $fwrite(dump_fd, " %07h", words[index]);
      $fwrite(dump_fd, "\n");
    endfunction

    function void next_record();
      beats.delete();
      accepted.delete();
      first_noted   = 0;
      trailer_noted = 0;
    endfunction

    // Checks that need only the record itself and the event's PV_DZ
    function void structure_checks(bit [15:0] slot16, int beats_sent, int pv_dz);
      int used[NumLinks];
      longint px, py, trk_sum;
      int vtx_z0;
      if (beats_sent < RecordBeats - 1 || beats[BeatHeader][33]) return;
      foreach (used[link]) used[link] = 0;
      px = 0;
      py = 0;
      trk_sum = 0;
      vtx_z0 = sext(longint'(beats[BeatHeader][73:64]), 10);
      for (int beat = 1; beat <= CandBeats; beat++) begin
        if (beat > 40 && beats[beat][1:0] != CandEmpty && beats[beat][129:128] == CandMuon)
          model.cover_now[CovDr13MuonBeats] = 1;
        for (int half = 0; half < 2; half++) begin
          bit [127:0] cand = beats[beat][128*half+:128];
          if (cand[1:0] != 0 || cand[101]) used[cand[93:91]]++;
          px += sext(longint'(cand[74:59]), 16);
          py += sext(longint'(cand[90:75]), 16);
          if (cand[116]) trk_sum += cand[15:2];
          check_vertex(slot16, 2 * (beat - 1) + half, cand, vtx_z0, pv_dz);
        end
      end
      if (!beats[BeatHeader][36]) used[LinkVtx]++;
      for (int link = 0; link < NumLinks; link++) begin
        int received = int'(beats[BeatStatus][32*link+8+:12]);
        int dropped = int'(beats[BeatStatus][32*link+20+:12]);
        dropped_sum[link] += dropped;
        if (received < 4095 && received != used[link] + dropped)
          error($sformatf(
                "slot %0d link %0d received %0d, used %0d, dropped %0d",
                slot16,
                link,
                received,
                used[link],
                dropped
                ));
      end
      if (!beats[BeatSums][181] && (px != sext(
              longint'(beats[BeatSums][73:49]), 25
          ) || py != sext(
              longint'(beats[BeatSums][48:24]), 25
          )))
        error($sformatf("slot %0d local sums differ from the candidates' sums", slot16));
      if (!beats[BeatSums][181] && trk_sum != longint'(beats[BeatEventSums][255:232]))
        error($sformatf(
              "slot %0d local track pT sum %0d, its vertex candidates give %0d",
              slot16,
              beats[BeatEventSums][255:232],
              trk_sum
              ));
    endfunction

    // Vertex bit of one candidate slot against the record's own z0 fields
    function void check_vertex(bit [15:0] slot16, int slot, bit [127:0] cand, int vtx_z0,
                               int pv_dz);
      bit in_window = abs_int(sext(longint'(cand[49:40]), 10) - vtx_z0) <= pv_dz;
      bit expected = 0;
      if (cand[1:0] == CandCharged) begin
        expected = in_window;
        if (cand[58:51] != (in_window ? 8'(WeightOne) : 8'd0))
          error($sformatf(
                "slot %0d candidate %0d has weight %0d with z0 %0d, vertex %0d, PV_DZ %0d",
                slot16,
                slot,
                cand[58:51],
                sext(
                    longint'(cand[49:40]), 10
                ),
                vtx_z0,
                pv_dz
                ));
      end else if (cand[1:0] == CandMuon && cand[101]) begin
        expected = in_window;
        if (cand[58:51] != 8'(WeightOne))
          error($sformatf("slot %0d claimed muon %0d has weight %0d", slot16, slot, cand[58:51]));
      end
      if (cand[116] != expected)
        error($sformatf(
              "slot %0d candidate %0d (type %0d, claimed %0d) vertex %0d with z0 %0d, vertex %0d, PV_DZ %0d",
              slot16,
              slot,
              cand[1:0],
              cand[101],
              cand[116],
              sext(
                  longint'(cand[49:40]), 10
              ),
              vtx_z0,
              pv_dz
              ));
    endfunction

    // The first normal record after a clear is released P to P + 62 cycles after it
    function void check_recovery(ym_record record);
      longint clear, latest;
      if (clears_recovered >= model.clear_cycles.size()) return;
      clear  = model.clear_cycles[clears_recovered];
      latest = clear + PipeDepth + SlotCycles - 2;
      if (record.release_cycle <= clear) return;

      // A run started after the clear owes no timing to it
      if (model.first_start > clear) begin
        clears_recovered++;
        return;
      end
      if (clears_recovered + 1 < model.clear_cycles.size() &&
          model.clear_cycles[clears_recovered+1] <= latest) begin
        clears_recovered++;
        return;
      end
      if (!record.empty) begin
        $display("tb_top: slot %0d released %0d cycles after the clear at %0d is normal again",
                 record.slot, record.release_cycle - clear, clear);
        if (record.release_cycle < clear + PipeDepth - 1 || record.release_cycle > latest)
          error($sformatf(
                "first normal record after the clear at %0d released at %0d",
                clear,
                record.release_cycle
                ));
        model.cover_now[CovR22WatchdogRecovery] = 1;
        clears_recovered++;
      end else if (record.release_cycle > latest) begin
        error($sformatf(
              "record of slot %0d empty, %0d cycles after the clear at %0d",
              record.slot,
              record.release_cycle - clear,
              clear
              ));
        clears_recovered++;
      end
    endfunction

    // Interrupt line samples, and IRQ_STATUS reads at their setup phase, against the model
    function void irq_sample(bit status, bit [31:0] value, longint at);
      if (model.verbose && status) $display("tb_top: IRQ_STATUS 0x%02h at %0d", value, at);
      irq_cycle.push_back(at);
      irq_status.push_back(status);
      irq_value.push_back(value);
    endfunction

    function void check_irq_samples();
      int expected;
      bit [31:0] value;
      foreach (irq_cycle[index]) begin
        value = irq_value[index];
        if (irq_status[index]) begin
          for (int irq_bit = 0; irq_bit < NumIrq; irq_bit++) begin
            expected = model.irq_bit_expected(irq_bit, irq_cycle[index]);
            if (expected >= 0) irq_checked++;
            if (expected >= 0 && value[irq_bit] != expected[0])
              error($sformatf(
                    "IRQ_STATUS read 0x%02h at %0d, bit %0d expected %0d",
                    value,
                    irq_cycle[index],
                    irq_bit,
                    expected
                    ));
          end
          if (value[31:NumIrq] != 0)
            error($sformatf(
                  "IRQ_STATUS read 0x%0h at %0d, reserved bits set", value, irq_cycle[index]));
        end else begin
          expected = model.irq_line_expected(irq_cycle[index]);
          if (expected >= 0) irq_checked++;
          if (expected >= 0 && value[0] != expected[0])
            error($sformatf("irq_o %0d at %0d, expected %0d", value[0], irq_cycle[index], expected
                  ));
        end
      end
      irq_cycle.delete();
      irq_status.delete();
      irq_value.delete();
    endfunction

    // Expected jets of a slot's record, in record order
    function bit expected_jets(longint slot, ref ym_mjet_t jets[$]);
      return model.jets_of_slot(slot, jets);
    endfunction

    // Output of the jet unit against the model, in a cycle where its token is set
    function void check_jets(ym_jets_t seen);
      ym_record record;
      ym_mjet_t jets[$];
      ym_jets_t expected;
      longint slot = -1;
      if (!seen.valid) return;
      foreach (model.readouts[index])
      if (16'(model.readouts[index].slot) == seen.slot) slot = model.readouts[index].slot;
      if (slot < 0 || !model.jets_of_slot(slot, jets)) begin
        error($sformatf("jets of slot %0d not expected", seen.slot));
        return;
      end
      record = model.readout_of_slot(slot);
      expected = jets_value(jets, slot, record.ht_jet_pt, record.ht_jet_eta);
      expected.iso = ym_iso_beat_t'(record.beats[BeatIso]);
      expected.tau = record.beats[BeatTau][NumTaus*TauW-1:0];
      if (seen != expected)
        error($sformatf(
              "jets of slot %0d differ\n  seen     %h\n  expected %h", seen.slot, seen, expected));
    endfunction

    // Cascade output, sampled every cycle out of reset
    function void cascade_port(ym_casc_bits_t value);
      longint cycle = model.cycle;
      ym_cascade_t transfer_seen = ym_cascade_t'(value);
      bit valid = transfer_seen.valid;
      while (model.cascade_out.size() > 0 && model.cascade_out[0].cycle < cycle) begin
        error($sformatf("cascade_o transfer due at %0d did not come", model.cascade_out[0].cycle));
        void'(model.cascade_out.pop_front());
      end
      if (valid) begin
        if (model.cascade_out.size() > 0 && model.cascade_out[0].cycle == cycle) begin
          ym_casc_out_t transfer = model.cascade_out.pop_front();
          cascade_seen++;
          if (transfer.value != value)
            error($sformatf("cascade_o differs\n  seen     %h\n  expected %h", value, transfer.value
                  ));
        end else begin
          error($sformatf("cascade_o transfer not expected: %h", value));
        end
      end else if (model.cascade_out.size() > 0 && model.cascade_out[0].cycle == cycle) begin
        error($sformatf("cascade_o transfer missing, expected %h", model.cascade_out[0].value));
        void'(model.cascade_out.pop_front());
      end
    endfunction

    // Records still owed at the end
    function void final_checks();
      while (model.records.size() > 0) begin
        error($sformatf("record of slot %0d never seen", model.records[0].slot));
        void'(model.records.pop_front());
      end
      if (beats.size() != 0) error("a record was left unfinished on the bus");
      while (model.cascade_out.size() > 0) begin
        error("cascade_o transfer never seen");
        void'(model.cascade_out.pop_front());
      end
      check_irq_samples();
    endfunction
  endclass

  `include "dv/top/ym_topn_board.svh"

endpackage
