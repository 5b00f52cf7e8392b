// Record packer and output stream

module ym_out_pack
  import ym_pkg::*;
#(
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    parameter type token_t     = ym_pkg::ym_token_t,
    parameter type met_t       = ym_pkg::ym_met_t,
    parameter type jets_t      = ym_pkg::ym_jets_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     pipe_clear_i,
    input  ym_sched_t                sched_i,
    input  ym_static_t               static_i,
    input  cand_beat_t               beat_i,
    input  logic                     token_valid_i,
    input  token_t                   token_i,
    input  met_t                     met_i,
    input  logic                     met_due_i,
    input  jets_t                    jets_i,
    input  logic                     jet_due_i,
    input  logic                     sync_error_i,
    output logic       [RecordW-1:0] tdata_o,
    output logic                     tvalid_o,
    input  logic                     tready_i,
    output logic                     tlast_o,
    output logic                     busy_o,
    output logic                     record_cut_o,
    output logic                     record_drop_o,
    output logic                     release_full_o
);

  localparam int unsigned NumEntries = NumRecordSlots;
  localparam int unsigned LabelW = $clog2(NumEntries);
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned BeatW = 6;
  localparam int unsigned DeadlineCycles = 124;
  localparam int unsigned AgeW = $clog2(DeadlineCycles + 1);
  localparam int unsigned DroppedW = 8;
  localparam int unsigned CrcW = 32;
  localparam logic [AgeW-1:0] Deadline = AgeW'(DeadlineCycles);
  localparam logic [BeatW-1:0] LastCandBeat = BeatW'(CandBeats);
  localparam logic [BeatW-1:0] LastJetBeat = BeatW'(BeatJets + JetBeats - 1);
  localparam logic [RamAddrW-1:0] JetWord = RamAddrW'(BeatJets - 1);
  localparam logic [CrcW-1:0] CrcInit = '1;

  typedef logic [RecordW-1:0] beat_t;
  typedef logic [LabelW-1:0] label_t;

  // Event fields of a stored record
  typedef struct packed {
    logic [SlotW-1:0]               slot;
    logic [EventW-1:0]              event_num;
    logic                           locked;
    logic                           bank;
    logic                           late_commit;
    logic                           vtx_missing;
    logic signed [Z0W-1:0]          vtx_z0;
    ym_link_status_t [NumLinks-1:0] link;
  } entry_t;

  // A released record waiting for the bus
  typedef struct packed {
    logic             valid;
    label_t           label;
    logic [SlotW-1:0] slot;
    logic             empty;
  } pending_t;

  // Jet beat with its reserved bits cleared
  function automatic beat_t jet_beat(input ym_jet_t [JetsPerBeat-1:0] jets);
    ym_jet_t [JetsPerBeat-1:0] fields;
    fields = jets;
    for (int unsigned j = 0; j < JetsPerBeat; j++) begin
      fields[j].reserved = '0;
    end
    return beat_t'(fields);
  endfunction

  function automatic beat_t trailer_beat(input logic [CrcW-1:0] crc, input logic truncated,
                                         input logic [BeatW-1:0] beats_sent);
    ym_trailer_beat_t trailer;
    trailer            = '0;
    trailer.crc        = crc;
    trailer.truncated  = truncated;
    trailer.beats_sent = beats_sent;
    return beat_t'(trailer);
  endfunction

  logic                [NumEntries-1:0][SlotW-1:0] owner_slot_q;

  entry_t              [NumEntries-1:0]            entry_q;
  logic                [NumEntries-1:0]            live_q;
  logic                [NumEntries-1:0]            unreleased_q;
  logic                [NumEntries-1:0]            sums_open_q;
  logic                [NumEntries-1:0]            sums_valid_q;
  logic                [NumEntries-1:0]            jets_valid_q;
  ym_sums_beat_t       [NumEntries-1:0]            sums_q;
  ym_sums_beat_t                                   sums_in;
  ym_event_sums_beat_t [NumEntries-1:0]            event_sums_q;
  ym_event_sums_beat_t                             event_sums_in;
  logic                [NumEntries-1:0][ AgeW-1:0] age_q;
  label_t                                          write_label_q;
  logic                                            writing_q;
  logic                [NumEntries-1:0]            clear_free;
  logic                                            prefetch_q;
  label_t                                          prefetch_label_q;
  logic                                            jet_second_q;
  logic                                            jet_prefetch_q;
  label_t                                          jet_label_q;
  beat_t                                           jet_hold_q;

  pending_t            [NumEntries-1:0]            queue_q;

  logic                                            out_valid_q;
  beat_t                                           out_q;
  logic                [     BeatW-1:0]            beat_q;
  label_t                                          send_label_q;
  logic                [     SlotW-1:0]            send_slot_q;
  logic                                            send_empty_q;
  logic                                            send_prev_cut_q;
  logic                                            send_sums_q;
  logic                                            sums_present;
  logic                                            cut_q;
  logic                [      CrcW-1:0]            crc_q;
  logic                                            sync_flag_q;
  logic                [  DroppedW-1:0]            dropped_q;
  logic                                            prev_cut_q;

  logic                                            token_take;
  logic                                            beat_take;
  logic                                            met_open;
  logic                [     SlotW-1:0]            met_owner_slot;
  logic                                            met_valid;
  logic                                            met_store;
  label_t                                          token_label;
  label_t                                          met_label;
  label_t                                          jet_label;
  logic                                            jet_open;
  logic                [     SlotW-1:0]            jet_owner_slot;
  logic                                            jet_take;
  logic                [  RamAddrW-1:0]            jet_addr;
  beat_t                                           jet_wdata;
  label_t                                          emit_label;
  label_t                                          write_label;
  logic                                            emit_empty;
  logic                                            emit_live;
  logic                [     SlotW-1:0]            emit_stored_slot;
  label_t                                          start_label;
  logic                [NumEntries-1:0]            needed;
  logic                [NumEntries-1:0]            overdue;
  logic                [NumEntries-1:0]            eligible;
  logic                [NumEntries-1:0]            drop_select;
  logic                                            drop_now;
  label_t                                          drop_label;
  logic                                            drop_empty;
  pending_t            [NumEntries-1:0]            queue_d;
  logic                                            queue_overflow;
  logic                                            cut;
  pending_t                                        cand;
  logic                                            cand_from_queue;
  logic                [NumEntries-1:0]            cand_select;
  logic                                            start;
  logic                                            push;
  logic                                            accept;
  logic                                            cut_now;
  logic                                            send_overdue;
  logic                                            send_needed;
  logic                                            load;
  logic                                            send_free;
  beat_t                                           header;
  beat_t                                           next_beat;
  logic                [     BeatW-1:0]            next_index;
  logic                [      CrcW-1:0]            crc_base;
  logic                [      CrcW-1:0]            crc_next;
  beat_t               [NumEntries-1:0]            ram_rdata;
  logic                [NumEntries-1:0]            ram_read;
  logic                [NumEntries-1:0]            ram_write;
  logic                                            send_read;
  logic                                            send_jets;
  logic                [  RamAddrW-1:0]            send_addr;
  label_t                                          read_label;

  // Label the storage by the slot count mod 4. The labels stay in step across
  // the wrap from 65535 to 0, because 2^16 is a multiple of 4.
  assign start_label = sched_i.slot[LabelW-1:0];
  assign token_label = token_i.slot[LabelW-1:0];
  assign met_label   = met_i.slot[LabelW-1:0];
  assign emit_label  = sched_i.emit_slot[LabelW-1:0];
  assign jet_label   = jets_i.slot[LabelW-1:0];

  // Remember the newest active slot of each label
  for (genvar e = 0; e < NumEntries; e++) begin : g_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_slot_q[e] <= '0;
      end else if (sched_i.slot_start && sched_i.accept && (start_label == label_t'(e))) begin
        owner_slot_q[e] <= sched_i.slot;
      end
    end
  end

  assign emit_live = live_q[emit_label];
  assign emit_stored_slot = entry_q[emit_label].slot;
  assign emit_empty = !(emit_live && (emit_stored_slot == sched_i.emit_slot));

  // Take nothing in the clear cycle, and beats only from their own token on
  assign token_take = token_valid_i && !pipe_clear_i;
  assign beat_take = beat_i.valid && !pipe_clear_i && (token_valid_i || writing_q);
  assign write_label = token_take ? token_label : write_label_q;

  // Take a MET only in the cycle the watchdog predicts it. A spurious MET valid
  // would otherwise write into a record that is already released and waiting
  // for its sums.
  assign met_valid = met_i.valid && met_due_i;

  // Keep sums only for the event that owns the storage, up to and including
  // the clear cycle
  assign met_open = sums_open_q[met_label];
  assign met_owner_slot = entry_q[met_label].slot;
  assign met_store = met_valid && met_open && (met_owner_slot == met_i.slot);

  // Sums and event-sums beats as the MET unit delivers them
  always_comb begin
    sums_in                = '0;
    sums_in.local_sums     = met_i.local_sums;
    sums_in.merged         = met_i.merged;
    sums_in.mag            = met_i.met.mag;
    sums_in.angle          = met_i.met.angle;
    sums_in.mag_ovf        = met_i.met.mag_ovf;
    sums_in.saturated      = met_i.saturated;
    sums_in.merged_partial = met_i.merged_partial;
    sums_in.incomplete     = met_i.incomplete;
    sums_in.head           = met_i.head;
  end

  always_comb begin
    event_sums_in               = '0;
    event_sums_in.merged_ht     = met_i.merged_ht;
    event_sums_in.mht_mag       = met_i.mht.mag;
    event_sums_in.mht_angle     = met_i.mht.angle;
    event_sums_in.mht_ovf       = met_i.mht.mag_ovf;
    event_sums_in.ht_saturated  = met_i.ht_saturated;
    event_sums_in.local_ht      = met_i.local_ht.sum;

    event_sums_in.merged_trk    = met_i.merged_trk;
    event_sums_in.trkmet_mag    = met_i.trkmet.mag;
    event_sums_in.trkmet_angle  = met_i.trkmet.angle;
    event_sums_in.trkmet_ovf    = met_i.trkmet.mag_ovf;
    event_sums_in.trk_saturated = met_i.trk_saturated;
    event_sums_in.local_trk     = met_i.local_trk.sum;
  end

  // Take jets only in the cycle the watchdog predicts them, and only for a
  // record that is stored and not yet released
  assign jet_open = unreleased_q[jet_label];
  assign jet_owner_slot = entry_q[jet_label].slot;
  assign jet_take = jets_i.valid && jet_due_i && !pipe_clear_i && jet_open &&
      (jet_owner_slot == jets_i.slot);

  // Write the two jet beats in consecutive cycles, then read candidate beat 0
  // again. The RAM has one port, so the read-ahead made after the candidate
  // beats is repeated once the jet writes are done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_second_q   <= 1'b0;
      jet_prefetch_q <= 1'b0;
      jet_label_q    <= '0;
    end else if (pipe_clear_i) begin
      jet_second_q   <= 1'b0;
      jet_prefetch_q <= 1'b0;
      jet_label_q    <= '0;
    end else begin
      jet_second_q   <= jet_take;
      jet_prefetch_q <= jet_second_q;
      if (jet_take) begin
        jet_label_q <= jet_label;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_take) begin
      jet_hold_q <= jet_beat(jets_i.jet[NumJets-1:JetsPerBeat]);
    end
  end

  assign jet_addr  = jet_second_q ? JetWord + 1'b1 : JetWord;
  assign jet_wdata = jet_second_q ? jet_hold_q : jet_beat(jets_i.jet[JetsPerBeat-1:0]);

  // Store the event fields, and the sums when they arrive
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (token_take && token_label == label_t'(e)) begin
        entry_q[e] <= '{
            slot: token_i.slot,
            event_num: token_i.locked ? token_i.event_num : '0,
            locked: token_i.locked,
            bank: token_i.bank,
            late_commit: token_i.late_commit,
            vtx_missing: token_i.vtx_missing,
            vtx_z0: token_i.vtx_z0,
            link: token_i.link
        };
      end
      if (met_store && met_label == label_t'(e)) begin
        sums_q[e]       <= sums_in;
        event_sums_q[e] <= event_sums_in;
      end
    end
  end

  // A clear frees the storage of every event not yet released, so its release
  // sends an empty record. A record released in the clear cycle keeps it.
  for (genvar e = 0; e < NumEntries; e++) begin : g_clear_free
    assign clear_free[e] = pipe_clear_i && unreleased_q[e] &&
        !(sched_i.emit && emit_label == label_t'(e));
  end

  // Note per storage slot whether its record is still to be released and
  // whether its sums and jets have arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q <= '0;
      sums_open_q  <= '0;
      sums_valid_q <= '0;
      jets_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (sched_i.emit && emit_label == label_t'(e)) begin
          unreleased_q[e] <= 1'b0;
        end
        if (met_store && met_label == label_t'(e)) begin
          sums_valid_q[e] <= 1'b1;
        end
        if (jet_take && jet_label == label_t'(e)) begin
          jets_valid_q[e] <= 1'b1;
        end
        if (pipe_clear_i) begin
          unreleased_q[e] <= 1'b0;
          sums_open_q[e]  <= 1'b0;
        end
        if (clear_free[e]) begin
          sums_valid_q[e] <= 1'b0;
          jets_valid_q[e] <= 1'b0;
        end
        if (token_take && token_label == label_t'(e)) begin
          unreleased_q[e] <= 1'b1;
          sums_open_q[e]  <= 1'b1;
          sums_valid_q[e] <= 1'b0;
          jets_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Follow the beat stream of the token's event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
    end else if (pipe_clear_i) begin
      writing_q <= 1'b0;
    end else if (token_valid_i) begin
      writing_q <= 1'b1;
    end else if (beat_take && beat_i.beat == BeatW'(CandBeats - 1)) begin
      writing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_label_q    <= '0;
      prefetch_q       <= 1'b0;
      prefetch_label_q <= '0;
    end else if (pipe_clear_i) begin
      write_label_q    <= '0;
      prefetch_q       <= 1'b0;
      prefetch_label_q <= '0;
    end else begin
      if (token_take) begin
        write_label_q <= token_label;
      end
      prefetch_q       <= beat_take && (beat_i.beat == BeatW'(CandBeats - 1));
      prefetch_label_q <= write_label;
    end
  end

  // Record deadlines, counted from the release
  for (genvar e = 0; e < NumEntries; e++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[e] <= Deadline;
      end else if (sched_i.emit && emit_label == label_t'(e)) begin
        age_q[e] <= AgeW'(1);
      end else if (age_q[e] != Deadline) begin
        age_q[e] <= age_q[e] + 1'b1;
      end
    end
  end

  // Records 124 cycles past their release
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      overdue[e] = age_q[e] == Deadline;
    end
  end

  // A record is needed back once a later active slot owns its label
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      needed[e]   = owner_slot_q[queue_q[e].label] != queue_q[e].slot;
      eligible[e] = queue_q[e].valid && needed[e] && overdue[queue_q[e].label];
    end
  end

  // Drop at most one waiting record per cycle, the oldest first
  always_comb begin
    drop_select = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (eligible[e]) begin
        drop_select = '0;
        drop_select[e] = 1'b1;
      end
    end
  end

  assign drop_now = |drop_select;

  always_comb begin
    drop_label = '0;
    drop_empty = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (drop_select[e]) begin
        drop_label = queue_q[e].label;
        drop_empty = queue_q[e].empty;
      end
    end
  end

  // Next record to start: the oldest waiting one that stays, else the one
  // released in this cycle
  always_comb begin
    logic found;
    logic blocked;
    found       = 1'b0;
    blocked     = 1'b0;
    cand        = '0;
    cand_select = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (queue_q[e].valid && !drop_select[e] && !found && !blocked) begin
        if (eligible[e]) begin
          blocked = 1'b1;
        end else begin
          found          = 1'b1;
          cand           = queue_q[e];
          cand_select[e] = 1'b1;
        end
      end
    end
    cand_from_queue = found;
    if (!found && !blocked && sched_i.emit) begin
      cand = '{valid: 1'b1, label: emit_label, slot: sched_i.emit_slot, empty: emit_empty};
    end
  end

  // Header of the record about to start
  always_comb begin
    ym_hdr_beat_t fields;
    fields                 = '0;
    fields.slot            = cand.slot;
    fields.empty           = cand.empty;
    fields.dropped_records = dropped_q;
    fields.chain_pos       = static_i.chain_pos;
    fields.version         = RecordVersion;
    if (!cand.empty) begin
      fields.event_num   = entry_q[cand.label].event_num;
      fields.locked      = entry_q[cand.label].locked;
      fields.bank        = entry_q[cand.label].bank;
      fields.late_commit = entry_q[cand.label].late_commit;
      fields.vtx_missing = entry_q[cand.label].vtx_missing;
      fields.sync_error  = sync_flag_q;
      fields.vtx_z0      = entry_q[cand.label].vtx_z0;
    end
    header = beat_t'(fields);
  end

  // Output stream. A record released onto an idle bus is offered in its
  // release cycle, so its header is driven straight from the entry registers.
  assign tvalid_o = out_valid_q || cand.valid;
  assign tdata_o = out_valid_q ? out_q : header;
  assign tlast_o = out_valid_q && (beat_q == BeatW'(BeatTrailer));
  assign accept = tvalid_o && tready_i;
  assign load = !out_valid_q || accept;
  assign start = cand.valid && (!out_valid_q || (accept && tlast_o));
  assign push = sched_i.emit && !(start && !cand_from_queue);

  // Cut the record on the bus once its storage is needed back
  assign send_overdue = overdue[send_label_q];
  assign send_needed = owner_slot_q[send_label_q] != send_slot_q;
  assign cut_now = out_valid_q && !cut_q && (beat_q != BeatW'(BeatTrailer)) && send_overdue &&
      send_needed;

  assign cut = out_valid_q && (cut_q || cut_now);

  // CRC of the beats as they are accepted
  assign crc_base = out_valid_q ? crc_q : CrcInit;

  ym_crc32 #(
      .DataW(RecordW)
  ) u_crc (
      .crc_i (crc_base),
      .data_i(tdata_o),
      .crc_o (crc_next)
  );

  // Next beat after the one accepted now. A record that starts on an idle bus
  // goes on with candidate beat 1, so only the RAM side looks at the record
  // about to start. The sums, status and event-sums beats take the record on
  // the bus, which keeps the queue and drop logic out of their paths.
  always_comb begin
    ym_sums_beat_t               sums;
    ym_status_beat_t             status;
    logic            [BeatW-1:0] index;
    logic                        empty;

    index        = out_valid_q ? beat_q : '0;
    read_label   = out_valid_q ? send_label_q : cand.label;
    empty        = out_valid_q ? send_empty_q : cand.empty;
    sums         = '0;
    status       = '0;
    send_jets    = jets_valid_q[send_label_q];
    send_addr    = RamAddrW'(index + 1'b1);

    // A record whose sums never came, because a clear or a fault removed
    // them, sends a sums beat with only sums_lost set. The bypass compares
    // the record's own slot, which keeps the stored slot of the MET's label
    // out of this path.
    sums_present = 1'b0;
    if (!send_empty_q) begin
      if (met_valid && met_i.slot == send_slot_q && sums_open_q[send_label_q]) begin
        sums         = sums_in;
        sums_present = 1'b1;
      end else if (sums_valid_q[send_label_q]) begin
        sums         = sums_q[send_label_q];
        sums_present = 1'b1;
      end else begin
        sums.sums_lost = 1'b1;
      end
      status.link        = entry_q[send_label_q].link;
      status.vtx_missing = entry_q[send_label_q].vtx_missing;
    end
    status.prev_truncated = send_prev_cut_q;

    // Word w of the storage holds record beat w + 1, so the word read now is
    // the beat after next. A record without jets reads no jet words.
    send_read = accept && !cut && !empty && ((index < BeatW'(CandBeats - 1)) ||
        (send_jets && (index == BeatW'(BeatSums) || index == BeatW'(BeatStatus))));

    next_index = index + 1'b1;
    next_beat = '0;
    if (cut) begin
      next_beat  = trailer_beat(~crc_next, 1'b1, index + 1'b1);
      next_index = BeatW'(BeatTrailer);
    end else if (index == BeatW'(BeatTrailer - 1)) begin
      next_beat = trailer_beat(~crc_next, 1'b0, BeatW'(BeatTrailer));
    end else if (index == BeatW'(BeatSums)) begin
      next_beat = beat_t'(status);
    end else if (index == LastCandBeat) begin
      next_beat = beat_t'(sums);
    end else if (index == LastJetBeat) begin
      next_beat = send_sums_q ? beat_t'(event_sums_q[send_label_q]) : '0;
    end else if (!empty && (index < LastCandBeat || send_jets)) begin
      next_beat = ram_rdata[read_label];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_q           <= '0;
      beat_q          <= '0;
      send_label_q    <= '0;
      send_slot_q     <= '0;
      send_empty_q    <= 1'b0;
      send_prev_cut_q <= 1'b0;
      cut_q           <= 1'b0;
      crc_q           <= CrcInit;
    end else begin
      if (cut_now) begin
        cut_q <= 1'b1;
      end
      if (start && out_valid_q) begin
        crc_q <= CrcInit;
      end else if (accept) begin
        crc_q <= crc_next;
      end else if (start) begin
        crc_q <= CrcInit;
      end
      if (start) begin
        send_label_q    <= cand.label;
        send_slot_q     <= cand.slot;
        send_empty_q    <= cand.empty;
        send_prev_cut_q <= prev_cut_q;
        cut_q           <= 1'b0;
      end
      if (load) begin
        if (start && (out_valid_q || !accept)) begin
          out_valid_q <= 1'b1;
          out_q       <= header;
          beat_q      <= '0;
        end else if (accept && !tlast_o) begin
          out_valid_q <= 1'b1;
          out_q       <= next_beat;
          beat_q      <= next_index;
        end else begin
          out_valid_q <= 1'b0;
        end
      end
    end
  end

  // Send the event sums only behind a sums beat that carried sums. A MET that
  // lands after a sums_lost beat must not fill in the event-sums beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_sums_q <= 1'b0;
    end else if (accept && out_valid_q && beat_q == LastCandBeat) begin
      send_sums_q <= sums_present;
    end
  end

  // Send-time header and status fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_flag_q <= 1'b0;
      dropped_q   <= '0;
      prev_cut_q  <= 1'b0;
    end else begin
      if (start && !cand.empty) begin
        sync_flag_q <= sync_error_i;
      end else if (sync_error_i) begin
        sync_flag_q <= 1'b1;
      end
      if (start) begin
        dropped_q <= DroppedW'(drop_now);
      end else if (drop_now && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
      if (start) begin
        prev_cut_q <= 1'b0;
      end else if (cut_now) begin
        prev_cut_q <= 1'b1;
      end
    end
  end

  // Waiting records in release order
  always_comb begin
    int unsigned count;
    queue_d        = '0;
    queue_overflow = 1'b0;
    count          = 0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (queue_q[e].valid && !drop_select[e] && !(start && cand_select[e])) begin
        queue_d[count] = queue_q[e];
        count++;
      end
    end
    if (push) begin
      if (count < NumEntries) begin
        queue_d[count] = '{
            valid: 1'b1,
            label: emit_label,
            slot: sched_i.emit_slot,
            empty: emit_empty
        };
      end else begin
        queue_overflow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else begin
      queue_q <= queue_d;
    end
  end

  // Storage is in use from the token until the last beat before the trailer
  // is accepted, until the record is cut or dropped, or until a clear before
  // its release. A cut record frees its storage at the cut and must not free
  // it again when its last beats are accepted, because the next event of the
  // label can own the storage by then.
  assign send_free = out_valid_q && !send_empty_q &&
      (cut_now || (accept && !cut_q && beat_q == BeatW'(BeatTrailer - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (send_free && send_label_q == label_t'(e)) begin
          live_q[e] <= 1'b0;
        end
        if (drop_now && drop_label == label_t'(e) && !drop_empty) begin
          live_q[e] <= 1'b0;
        end
        if (clear_free[e]) begin
          live_q[e] <= 1'b0;
        end
        if (token_take && token_label == label_t'(e)) begin
          live_q[e] <= 1'b1;
        end
      end
    end
  end

  // Record storage, one RAM per label
  for (genvar e = 0; e < NumEntries; e++) begin : g_ram
    logic                 send_here;
    logic                 prefetch_here;
    logic                 beat_here;
    logic                 jet_here;
    logic  [RamAddrW-1:0] addr;
    beat_t                wdata;

    assign send_here = send_read && (read_label == label_t'(e));
    assign prefetch_here = (prefetch_q && (prefetch_label_q == label_t'(e))) ||
        (jet_prefetch_q && (jet_label_q == label_t'(e)));
    assign beat_here = beat_take && (write_label == label_t'(e));
    assign jet_here = (jet_take && (jet_label == label_t'(e))) ||
        (jet_second_q && (jet_label_q == label_t'(e)));
    assign ram_write[e] = beat_here || jet_here;
    assign ram_read[e] = send_here || prefetch_here;
    assign wdata = beat_here ? beat_t'({beat_i.upper, beat_i.lower}) : jet_wdata;

    always_comb begin
      if (beat_here) begin
        addr = beat_i.beat;
      end else if (jet_here) begin
        addr = jet_addr;
      end else if (send_here) begin
        addr = send_addr;
      end else begin
        addr = '0;
      end
    end

    ym_ram_1p #(
        .data_t(beat_t),
        .Depth (RamDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_write[e] || ram_read[e]),
        .we_i   (ram_write[e]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(ram_rdata[e])
    );
  end

  assign busy_o        = (|live_q) || out_valid_q || queue_q[0].valid;
  assign record_cut_o  = cut_now;
  assign record_drop_o = drop_now;

  logic unused_signals;
  assign unused_signals = ^{
    queue_overflow, sched_i.running, sched_i.phase, sched_i.readout, sched_i.readout_slot, static_i,
    beat_i.first
  };

  // Watchdog token
  assign release_full_o = sched_i.emit && !emit_empty;

  // Checks

  // Keep the slot count a multiple of the record slots at the wrap
  if (2 ** LabelW != NumEntries) begin : g_label_check
    $error("ym_out_pack: %0d record slots is not a power of two", NumEntries);
  end

`ifndef SYNTHESIS
  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable(
      {tlast_o, tdata_o}
  ));

  a_one_record_per_emit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_overflow);

  logic token_live;
  assign token_live = live_q[token_label];

  a_writer_finds_free_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_take |-> !token_live);

  a_beat_follows_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> beat_i.valid && beat_i.first && (beat_i.beat == '0));

  logic [BeatW-1:0] following_beat;
  assign following_beat = beat_i.beat + 1'b1;

  a_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && (beat_i.beat < BeatW'(CandBeats - 1)) && !pipe_clear_i |=>
      beat_i.valid && (beat_i.beat == $past(
      following_beat
  )));

  for (genvar e = 0; e < NumEntries; e++) begin : g_ram_check
    a_prefetch_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_ram[e].send_here && g_ram[e].prefetch_here));
  end

  a_free_own_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_free |-> entry_q[send_label_q].slot == send_slot_q);

  logic [SlotW-1:0] drop_slot;

  always_comb begin
    drop_slot = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (drop_select[e]) begin
        drop_slot = queue_q[e].slot;
      end
    end
  end

  a_drop_own_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_now && !drop_empty |-> entry_q[drop_label].slot == drop_slot);

  for (genvar e = 0; e < NumEntries; e++) begin : g_write_check
    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_ram[e].beat_here && g_ram[e].jet_here));
  end

  a_jet_writes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jet_take |-> !jet_second_q);

  a_ram_single_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_write & ram_read) == '0);

  a_clear_frees_unreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> unreleased_q == '0 && sums_open_q == '0 && !writing_q);

  logic [SlotW-1:0] started_slot_q;
  logic             started_q;
  logic [SlotW-1:0] slot_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_slot_q <= '0;
      started_q      <= 1'b0;
    end else if (start) begin
      started_slot_q <= cand.slot;
      started_q      <= 1'b1;
    end else if (!busy_o && !sched_i.emit) begin
      started_q <= 1'b0;
    end
  end

  assign slot_step = cand.slot - started_slot_q;

  a_records_in_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && started_q |-> (slot_step != '0) && !slot_step[SlotW-1]);
`endif

endmodule
