// Record stream egress

module ym_stream_egress
  import ym_pkg::*;
#(
    parameter int unsigned DataW = RecordW,
    parameter int unsigned NumLabels = NumRecordSlots,
    parameter int unsigned NumBeats = RecordBeats,
    parameter int unsigned DeadlineCycles = 124,
    parameter int unsigned MaxOpen = 2,
    parameter type trailer_t = ym_trailer_beat_t,
    // Width of the beat index and of the trailer's beats_sent field
    parameter int unsigned IndexW = $clog2(NumBeats),
    localparam int unsigned LabelW = $clog2(NumLabels),
    localparam int unsigned DroppedW = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                open_i,
    input  logic [  LabelW-1:0] open_label_i,
    input  logic                release_i,
    input  logic [   SlotW-1:0] release_slot_i,
    input  logic                release_empty_i,
    output logic                cand_valid_o,
    output logic [  LabelW-1:0] cand_label_o,
    output logic [   SlotW-1:0] cand_slot_o,
    output logic                cand_empty_o,
    input  logic [   DataW-1:0] header_i,
    output logic [  IndexW-1:0] index_o,
    output logic [  LabelW-1:0] label_o,
    output logic                empty_o,
    input  logic [   DataW-1:0] beat_i,
    output logic                out_valid_o,
    output logic [  IndexW-1:0] beat_o,
    output logic [  LabelW-1:0] send_label_o,
    output logic [   SlotW-1:0] send_slot_o,
    output logic                send_empty_o,
    output logic                start_o,
    output logic                accept_o,
    output logic                cut_o,
    output logic                cut_now_o,
    output logic                cut_held_o,
    output logic                drop_o,
    output logic [   SlotW-1:0] drop_slot_o,
    output logic                drop_empty_o,
    output logic [DroppedW-1:0] dropped_o,
    output logic                prev_cut_o,
    output logic [   DataW-1:0] tdata_o,
    output logic                tvalid_o,
    input  logic                tready_i,
    output logic                tlast_o,
    output logic                busy_o
);

  localparam int unsigned NumEntries = NumLabels;
  localparam int unsigned AgeW = $clog2(DeadlineCycles + 1);
  localparam int unsigned OpenW = $clog2(MaxOpen + 1);
  localparam int unsigned CrcW = 32;
  localparam logic [AgeW-1:0] Deadline = AgeW'(DeadlineCycles);
  localparam logic [IndexW-1:0] TrailerBeat = IndexW'(NumBeats - 1);
  localparam logic [IndexW-1:0] LastBeat = IndexW'(NumBeats - 2);
  localparam logic [CrcW-1:0] CrcInit = '1;

  typedef logic [DataW-1:0] beat_t;
  typedef logic [LabelW-1:0] label_t;

  // A released record waiting for the bus. Its label is its slot count mod
  // the number of labels, which stays in step across the wrap from 65535 to 0.
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    logic             empty;
  } pending_t;

  function automatic beat_t trailer_beat(input logic [CrcW-1:0] crc, input logic truncated,
                                         input logic [IndexW-1:0] beats_sent);
    trailer_t trailer;
    trailer            = '0;
    trailer.crc        = crc;
    trailer.truncated  = truncated;
    trailer.beats_sent = beats_sent;
    return beat_t'(trailer);
  endfunction

  logic     [ NumLabels-1:0][OpenW-1:0] open_q;
  logic     [ NumLabels-1:0][ AgeW-1:0] age_q;
  logic     [ NumLabels-1:0]            due_q;
  logic     [ NumLabels-1:0][OpenW-1:0] open_d;
  pending_t [NumEntries-1:0]            queue_q;

  logic                                 out_valid_q;
  beat_t                                out_q;
  logic     [    IndexW-1:0]            beat_q;
  label_t                               send_label_q;
  logic     [     SlotW-1:0]            send_slot_q;
  logic                                 send_empty_q;
  logic                                 cut_q;
  logic     [      CrcW-1:0]            crc_q;
  logic     [  DroppedW-1:0]            dropped_q;
  logic                                 prev_cut_q;

  label_t                               release_label;
  logic     [ NumLabels-1:0]            needed;
  logic     [ NumLabels-1:0]            overdue;
  logic     [NumEntries-1:0]            eligible;
  logic     [NumEntries-1:0]            drop_select;
  logic                                 drop_now;
  pending_t [NumEntries-1:0]            queue_d;
  logic                                 queue_overflow;
  logic                                 cut;
  pending_t                             cand;
  label_t                               cand_label;
  logic                                 cand_from_queue;
  logic     [NumEntries-1:0]            cand_select;
  logic                                 blocked;
  logic                                 start;
  logic                                 push;
  logic                                 accept;
  logic                                 cut_now;
  logic                                 load;
  beat_t                                next_beat;
  logic     [    IndexW-1:0]            index;
  logic     [    IndexW-1:0]            next_index;
  logic     [      CrcW-1:0]            crc_base;
  logic     [      CrcW-1:0]            crc_next;

  assign release_label = release_slot_i[LabelW-1:0];

  // Count the started active slots of each label not yet released. Releases
  // come in slot order, so after the release of a record a nonzero count means
  // that a later active slot needs its storage. Slot counts are not compared,
  // because they repeat after 65536 slots.
  for (genvar l = 0; l < NumLabels; l++) begin : g_open
    logic opened;
    logic closed;

    assign opened = open_i && (open_label_i == label_t'(l));
    assign closed = release_i && (release_label == label_t'(l));

    always_comb begin
      open_d[l] = open_q[l];
      if (opened != closed) begin
        open_d[l] = opened ? open_q[l] + 1'b1 : open_q[l] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[l] <= '0;
      end else begin
        open_q[l] <= open_d[l];
      end
    end

    assign needed[l] = open_q[l] != '0;
  end

  // Record deadlines, counted from the release
  for (genvar l = 0; l < NumLabels; l++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[l] <= Deadline;
      end else if (release_i && release_label == label_t'(l)) begin
        age_q[l] <= AgeW'(1);
      end else if (age_q[l] != Deadline) begin
        age_q[l] <= age_q[l] + 1'b1;
      end
    end

    assign overdue[l] = age_q[l] == Deadline;
  end

  // Note a label that will be overdue and needed in the next cycle, so that
  // the drop, start and cut decisions take one register per label instead of
  // the age compare and the open count
  for (genvar l = 0; l < NumLabels; l++) begin : g_due
    logic overdue_next;

    assign overdue_next = !(release_i && release_label == label_t'(l)) &&
        (age_q[l] == Deadline || age_q[l] == Deadline - 1'b1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q[l] <= 1'b0;
      end else begin
        due_q[l] <= overdue_next && (open_d[l] != '0);
      end
    end
  end

  // Waiting records that are overdue and whose storage is needed back
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      eligible[e] = queue_q[e].valid && due_q[queue_q[e].slot[LabelW-1:0]];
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
    drop_slot_o  = '0;
    drop_empty_o = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (drop_select[e]) begin
        drop_slot_o  = queue_q[e].slot;
        drop_empty_o = queue_q[e].empty;
      end
    end
  end

  // Next record to start: the oldest waiting one that stays, else the one
  // released in this cycle. A waiting record that is due for a drop blocks
  // both until it goes.
  always_comb begin
    logic found;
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
    if (!found && !blocked && release_i) begin
      cand = '{valid: 1'b1, slot: release_slot_i, empty: release_empty_i};
    end
  end

  assign cand_label = cand.slot[LabelW-1:0];

  // Output stream. A record released onto an idle bus is offered in its
  // release cycle, so its header comes straight from the user's registers.
  assign tvalid_o = out_valid_q || cand.valid;
  assign tdata_o = out_valid_q ? out_q : header_i;
  assign tlast_o = out_valid_q && (beat_q == TrailerBeat);
  assign accept = tvalid_o && tready_i;
  assign load = !out_valid_q || accept;
  assign start = cand.valid && (!out_valid_q || (accept && tlast_o));
  assign push = release_i && !(start && !cand_from_queue);

  // Cut the record on the bus once its storage is needed back
  assign cut_now = out_valid_q && !cut_q && (beat_q != TrailerBeat) && due_q[send_label_q];

  assign cut = out_valid_q && (cut_q || cut_now);

  // CRC of the beats as they are accepted
  assign crc_base = out_valid_q ? crc_q : CrcInit;

  ym_crc32 #(
      .DataW(DataW)
  ) u_crc (
      .crc_i (crc_base),
      .data_i(tdata_o),
      .crc_o (crc_next)
  );

  // Next beat after the one accepted now. A record that starts on an idle bus
  // goes on with its beat 1, so the user looks at the record about to start
  // only where it must. Beats other than the trailer come from the user.
  assign index = out_valid_q ? beat_q : '0;

  always_comb begin
    next_index = index + 1'b1;
    if (cut) begin
      next_beat  = trailer_beat(~crc_next, 1'b1, index + 1'b1);
      next_index = TrailerBeat;
    end else if (index == LastBeat) begin
      next_beat = trailer_beat(~crc_next, 1'b0, TrailerBeat);
    end else begin
      next_beat = beat_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      beat_q       <= '0;
      send_label_q <= '0;
      send_slot_q  <= '0;
      send_empty_q <= 1'b0;
      cut_q        <= 1'b0;
      crc_q        <= CrcInit;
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
        send_label_q <= cand_label;
        send_slot_q  <= cand.slot;
        send_empty_q <= cand.empty;
        cut_q        <= 1'b0;
      end
      if (load) begin
        if (start && (out_valid_q || !accept)) begin
          out_valid_q <= 1'b1;
          out_q       <= header_i;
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

  // Send-time header fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q  <= '0;
      prev_cut_q <= 1'b0;
    end else begin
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

  // Waiting records in release order. At most two records leave in a cycle,
  // the oldest eligible one by a drop and entry 0 or 1 by a start, and each
  // position then takes one of the next two entries. The queue is built for
  // both outcomes of start, and start selects one last to keep tready_i off
  // the shifts.
  logic     [  NumEntries:0] due_upto;
  logic     [NumEntries+1:0] first_free;
  pending_t [NumEntries+1:0] queue_ext;
  pending_t [NumEntries-1:0] queue_held;
  pending_t [NumEntries-1:0] queue_started;
  pending_t                  released;

  assign released = '{valid: 1'b1, slot: release_slot_i, empty: release_empty_i};

  // Mark the positions at or past the drop
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      seen        = seen || eligible[e];
      due_upto[e] = seen;
    end
    due_upto[NumEntries] = seen;
  end

  // Find the first free entry, one past the end when full
  always_comb begin
    queue_ext                 = '0;
    queue_ext[NumEntries-1:0] = queue_q;
    first_free[0]             = !queue_ext[0].valid;
    for (int unsigned e = 1; e < NumEntries + 2; e++) begin
      first_free[e] = queue_ext[e-1].valid && !queue_ext[e].valid;
    end
  end

  // Shift over the leaving entries and append the release
  always_comb begin
    for (int unsigned p = 0; p < NumEntries; p++) begin
      queue_held[p]    = due_upto[p] ? queue_ext[p+1] : queue_ext[p];
      queue_started[p] = due_upto[p+1] ? queue_ext[p+2] : queue_ext[p+1];
      if (release_i && (drop_now ? first_free[p+1] : first_free[p])) begin
        queue_held[p] = released;
      end
      if (release_i && cand_from_queue && (drop_now ? first_free[p+2] : first_free[p+1])) begin
        queue_started[p] = released;
      end
    end
  end

  assign queue_d = start ? queue_started : queue_held;

  // A start out of a full queue always frees an entry for the release
  assign queue_overflow = release_i && !start && !drop_now && queue_q[NumEntries-1].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else begin
      queue_q <= queue_d;
    end
  end

  assign cand_valid_o = cand.valid;
  assign cand_label_o = cand_label;
  assign cand_slot_o = cand.slot;
  assign cand_empty_o = cand.empty;
  assign index_o = index;
  assign label_o = out_valid_q ? send_label_q : cand_label;
  assign empty_o = out_valid_q ? send_empty_q : cand.empty;
  assign out_valid_o = out_valid_q;
  assign beat_o = beat_q;
  assign send_label_o = send_label_q;
  assign send_slot_o = send_slot_q;
  assign send_empty_o = send_empty_q;
  assign start_o = start;
  assign accept_o = accept;
  assign cut_o = cut;
  assign cut_now_o = cut_now;
  assign cut_held_o = cut_q;
  assign drop_o = drop_now;
  assign dropped_o = dropped_q;
  assign prev_cut_o = prev_cut_q;
  assign busy_o = out_valid_q || queue_q[0].valid;

  logic unused_signals;
  assign unused_signals = ^{queue_overflow, blocked};

  // Checks

  if (NumLabels < 2 || 2 ** LabelW != NumLabels) begin : g_bad_labels
    $error("ym_stream_egress: %0d labels are not a power of two above 1", NumLabels);
  end

  if ($bits(trailer_t) != DataW || NumBeats < 3 || NumBeats > 2 ** IndexW) begin : g_bad_beats
    $error("ym_stream_egress: a %0d-beat record does not fit %0d-bit beats", NumBeats, DataW);
  end

`ifndef SYNTHESIS
  localparam int unsigned OwedW = $clog2(NumEntries + 1) + 1;
  localparam int unsigned SeqW = $clog2(NumEntries + 2);

  beat_t                                trailer_rest;
  logic     [    IndexW-1:0]            sent_q;
  logic     [     OwedW-1:0]            owed_q;
  logic     [     OwedW-1:0]            waiting_count;
  logic     [ NumLabels-1:0]            kept_label;
  logic                                 queue_packed;
  logic                                 open_in_range;
  logic     [      SeqW-1:0]            released_q;
  logic     [      SeqW-1:0]            retired_q;
  logic     [      SeqW-1:0]            cand_seq;
  logic     [ NumLabels-1:0][ SeqW-1:0] label_seq_q;
  logic     [ NumLabels-1:0][OpenW-1:0] opened_tag_q;
  logic     [ NumLabels-1:0][OpenW-1:0] released_tag_q;
  logic     [ NumLabels-1:0]            needed_by_owner;
  logic                                 send_decided;
  logic                                 queue_needed_as_owner;
  pending_t [NumEntries-1:0]            queue_reference;
  logic                                 overflow_reference;
  logic                                 free_entries_clear;

  assign trailer_rest = tdata_o & ~trailer_beat('1, 1'b0, '0);

  // Waiting records, the labels that keep one, and the order of the queue
  always_comb begin
    waiting_count = '0;
    kept_label    = '0;
    queue_packed  = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      waiting_count = waiting_count + OwedW'(queue_q[e].valid);
      if (queue_q[e].valid && !drop_select[e]) begin
        kept_label[queue_q[e].slot[LabelW-1:0]] = 1'b1;
      end
      if (e > 0 && queue_q[e].valid && !queue_q[e-1].valid) begin
        queue_packed = 1'b0;
      end
    end
  end

  // Compact the queue by count to check the shifts
  always_comb begin
    int unsigned count;
    queue_reference    = '0;
    overflow_reference = 1'b0;
    count              = 0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (queue_q[e].valid && !drop_select[e] && !(start && cand_select[e])) begin
        queue_reference[count] = queue_q[e];
        count++;
      end
    end
    if (push) begin
      if (count < NumEntries) begin
        queue_reference[count] = '{valid: 1'b1, slot: release_slot_i, empty: release_empty_i};
      end else begin
        overflow_reference = 1'b1;
      end
    end
  end

  always_comb begin
    free_entries_clear = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!queue_q[e].valid && queue_q[e] != '0) begin
        free_entries_clear = 1'b0;
      end
    end
  end

  always_comb begin
    open_in_range = 1'b1;
    for (int unsigned l = 0; l < NumLabels; l++) begin
      if (open_q[l] > OpenW'(MaxOpen)) begin
        open_in_range = 1'b0;
      end
    end
  end

  // Count the beats accepted in the record on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (accept) begin
      sent_q <= tlast_o ? '0 : sent_q + 1'b1;
    end
  end

  // Count the releases not yet started or dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(release_i) - OwedW'(start) - OwedW'(drop_now);
    end
  end

  // Number the releases, and keep the number of the newest release of each
  // label. A label holds at most one waiting record and at most NumEntries
  // releases are owed, so the numbers cannot alias as slot counts do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q  <= '0;
      retired_q   <= '0;
      label_seq_q <= '0;
    end else begin
      if (release_i) begin
        released_q                 <= released_q + 1'b1;
        label_seq_q[release_label] <= released_q;
      end
      retired_q <= retired_q + SeqW'(start) + SeqW'(drop_now);
    end
  end

  assign cand_seq = cand_from_queue ? label_seq_q[cand_label] : released_q;

  // Tag each label by its count of opens and of releases, modulo the width of
  // the open count. Releases come in slot order, so the storage of a record
  // is needed back exactly when the two tags of its label differ.
  for (genvar l = 0; l < NumLabels; l++) begin : g_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opened_tag_q[l]   <= '0;
        released_tag_q[l] <= '0;
      end else begin
        if (g_open[l].opened) begin
          opened_tag_q[l] <= opened_tag_q[l] + 1'b1;
        end
        if (g_open[l].closed) begin
          released_tag_q[l] <= released_tag_q[l] + 1'b1;
        end
      end
    end

    assign needed_by_owner[l] = opened_tag_q[l] != released_tag_q[l];
  end

  // Find the decisions that the open count makes for the record on the bus
  // and for the waiting records
  assign send_decided = out_valid_q && !cut_q && !tlast_o && overdue[send_label_q];

  always_comb begin
    queue_needed_as_owner = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (queue_q[e].valid && overdue[queue_q[e].slot[LabelW-1:0]] &&
          needed[queue_q[e].slot[LabelW-1:0]] != needed_by_owner[queue_q[e].slot[LabelW-1:0]]) begin
        queue_needed_as_owner = 1'b0;
      end
    end
  end

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable(
      {tlast_o, tdata_o}
  ));

  a_valid_within_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !(accept && tlast_o) |=> tvalid_o);

  a_one_record_per_emit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !queue_overflow && owed_q == waiting_count);

  a_queue_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_packed);

  a_no_interleave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> !out_valid_q || (accept && tlast_o));

  a_last_on_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && tlast_o |-> trailer_rest == trailer_beat(
      '0, cut_q, sent_q
  ) && (cut_q || sent_q == TrailerBeat));

  a_whole_until_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tlast_o |-> sent_q < TrailerBeat);

  a_no_start_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && cand_from_queue |-> (cand_select & eligible) == '0);

  a_release_into_free_label :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> !kept_label[release_label]);

  a_open_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_in_range);

  a_release_opened :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> needed[release_label]);

  a_due_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q == (overdue & needed));

  a_send_needed_as_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_decided |-> needed[send_label_q] == needed_by_owner[send_label_q]);

  a_queue_needed_as_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_needed_as_owner);

  a_drop_in_release_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_now |-> label_seq_q[drop_slot_o[LabelW-1:0]] == retired_q);

  a_start_in_release_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> cand_seq == retired_q + SeqW'(drop_now));

  a_queue_compaction :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_d == queue_reference && queue_overflow == overflow_reference);

  // The shifts take a free entry as all zeros and a started record from the
  // first two entries
  a_free_entries_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_entries_clear);

  a_start_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cand_select & ~NumEntries'(2'b11)) == '0);

  a_cut_not_on_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cut_now && start));
`endif

endmodule
