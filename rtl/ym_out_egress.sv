// Record egress of the packer

module ym_out_egress
  import ym_pkg::*;
#(
    parameter type entry_t = logic,
    localparam int unsigned LabelW = $clog2(NumRecordSlots),
    localparam int unsigned BeatW = $clog2(RecordBeats)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  ym_sched_t                                sched_i,
    input  ym_static_t                               static_i,
    input  logic                                     sync_error_i,
    input  entry_t              [NumRecordSlots-1:0] entry_i,
    input  logic                                     emit_empty_i,
    input  logic                                     live_i,
    output logic                [        LabelW-1:0] send_label_o,
    output logic                [         SlotW-1:0] send_slot_o,
    output logic                                     send_empty_o,
    input  ym_sums_beat_t                            send_sums_i,
    input  logic                                     send_sums_present_i,
    input  ym_event_sums_beat_t                      send_event_sums_i,
    input  logic                                     send_jets_i,
    output logic                                     read_o,
    output logic                [        LabelW-1:0] read_label_o,
    output logic                [         BeatW-1:0] read_beat_o,
    input  logic                [       RecordW-1:0] read_data_i,
    output logic                                     free_o,
    output logic                [        LabelW-1:0] drop_label_o,
    output logic                                     drop_empty_o,
    output logic                [       RecordW-1:0] tdata_o,
    output logic                                     tvalid_o,
    input  logic                                     tready_i,
    output logic                                     tlast_o,
    output logic                                     busy_o,
    output logic                                     record_cut_o,
    output logic                                     record_drop_o,
    output logic                                     release_full_o
);

  localparam int unsigned DeadlineCycles = 124;
  // Active slots of one label from a slot start to its release
  localparam int unsigned MaxOpen = LatencyMax / (NumRecordSlots * SlotCycles) + 1;
  localparam int unsigned DroppedW = 8;
  localparam logic [BeatW-1:0] LastCandBeat = BeatW'(CandBeats);
  localparam logic [BeatW-1:0] LastJetBeat = BeatW'(BeatJets + JetBeats - 1);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(BeatTrailer - 1);

  typedef logic [RecordW-1:0] beat_t;
  typedef logic [LabelW-1:0] label_t;

  // Accepting beat b reads stored beat b + 2 when it is a candidate, jet,
  // isolation or tau beat
  function automatic logic reads_ahead(input logic [BeatW-1:0] index, input logic jets);
    logic [BeatW-1:0] ahead;
    ahead = index + BeatW'(2);
    if (index < BeatW'(CandBeats - 1)) return 1'b1;
    return jets && (ahead == BeatW'(BeatJets) || ahead == BeatW'(BeatJets + 1) ||
                    ahead == BeatW'(BeatIso) || ahead == BeatW'(BeatTau));
  endfunction

  logic                  send_prev_cut_q;
  logic                  send_sums_q;
  logic                  sync_flag_q;

  logic                  cand_valid;
  label_t                cand_label;
  logic   [   SlotW-1:0] cand_slot;
  logic                  cand_empty;
  logic   [   BeatW-1:0] index;
  logic                  empty;
  logic                  out_valid;
  logic   [   BeatW-1:0] send_beat;
  logic                  start;
  logic                  accept;
  logic                  cut;
  logic                  cut_now;
  logic                  send_cut;
  logic                  drop;
  logic   [   SlotW-1:0] drop_slot;
  logic   [DroppedW-1:0] dropped;
  logic                  prev_cut;
  logic                  egress_busy;
  beat_t                 header;
  beat_t                 beat;

  // Release queue, deadlines, drop, cut, output register, CRC and trailer. A
  // record is needed back once a later active slot of its label has started,
  // which the open count of the label tells after the record's release.
  ym_stream_egress #(
      .DataW         (RecordW),
      .NumLabels     (NumRecordSlots),
      .NumBeats      (RecordBeats),
      .DeadlineCycles(DeadlineCycles),
      .MaxOpen       (MaxOpen),
      .trailer_t     (ym_trailer_beat_t),
      .IndexW        (BeatW)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (sched_i.slot_start && sched_i.accept),
      .open_label_i   (sched_i.slot[LabelW-1:0]),
      .release_i      (sched_i.emit),
      .release_slot_i (sched_i.emit_slot),
      .release_empty_i(emit_empty_i),
      .cand_valid_o   (cand_valid),
      .cand_label_o   (cand_label),
      .cand_slot_o    (cand_slot),
      .cand_empty_o   (cand_empty),
      .header_i       (header),
      .index_o        (index),
      .label_o        (read_label_o),
      .empty_o        (empty),
      .beat_i         (beat),
      .out_valid_o    (out_valid),
      .beat_o         (send_beat),
      .send_label_o   (send_label_o),
      .send_slot_o    (send_slot_o),
      .send_empty_o   (send_empty_o),
      .start_o        (start),
      .accept_o       (accept),
      .cut_o          (cut),
      .cut_now_o      (cut_now),
      .cut_held_o     (send_cut),
      .drop_o         (drop),
      .drop_slot_o    (drop_slot),
      .drop_empty_o   (drop_empty_o),
      .dropped_o      (dropped),
      .prev_cut_o     (prev_cut),
      .tdata_o        (tdata_o),
      .tvalid_o       (tvalid_o),
      .tready_i       (tready_i),
      .tlast_o        (tlast_o),
      .busy_o         (egress_busy)
  );

  assign drop_label_o = drop_slot[LabelW-1:0];

  // Header of the record about to start
  always_comb begin
    ym_hdr_beat_t fields;
    fields                 = '0;
    fields.slot            = cand_slot;
    fields.empty           = cand_empty;
    fields.dropped_records = dropped;
    fields.chain_pos       = static_i.chain_pos;
    fields.version         = RecordVersion;
    if (!cand_empty) begin
      fields.event_num   = entry_i[cand_label].event_num;
      fields.locked      = entry_i[cand_label].locked;
      fields.bank        = entry_i[cand_label].bank;
      fields.late_commit = entry_i[cand_label].late_commit;
      fields.vtx_missing = entry_i[cand_label].vtx_missing;
      fields.sync_error  = sync_flag_q || sync_error_i;
      fields.vtx_z0      = entry_i[cand_label].vtx_z0;
    end
    header = beat_t'(fields);
  end

  // Content of the beat after the one accepted now, when it is not a
  // trailer. A record released onto an idle bus is offered in its release
  // cycle, so its header is driven straight from the entry registers, and it
  // goes on with candidate beat 1, so only the RAM side looks at the record
  // about to start. The sums, status and event-sums beats take the record on
  // the bus, which keeps the queue and drop logic out of their paths.
  always_comb begin
    ym_status_beat_t status;

    read_beat_o = index;

    status      = '0;
    if (!send_empty_o) begin
      status.link        = entry_i[send_label_o].link;
      status.vtx_missing = entry_i[send_label_o].vtx_missing;
    end
    status.prev_truncated = send_prev_cut_q;

    // Read the stored beat after next. A record without jets reads no jet,
    // isolation or tau words.
    read_o = accept && !cut && !empty && reads_ahead(index, send_jets_i);

    beat = '0;
    if (index == BeatW'(BeatSums)) begin
      beat = beat_t'(status);
    end else if (index == LastCandBeat) begin
      beat = beat_t'(send_sums_i);
    end else if (index == LastJetBeat) begin
      beat = send_sums_q ? beat_t'(send_event_sums_i) : '0;
    end else if (!empty && (index < LastCandBeat || send_jets_i)) begin
      beat = read_data_i;
    end
  end

  // Send the event sums only behind a sums beat that carried sums. A MET that
  // lands after a sums_lost beat must not fill in the event-sums beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_sums_q <= 1'b0;
    end else if (accept && out_valid && send_beat == LastCandBeat) begin
      send_sums_q <= send_sums_present_i;
    end
  end

  // Send-time header and status fields. The timer reports a sync one cycle
  // after its pulse, so a report in the start cycle belongs to the record
  // that starts and only later ones are carried to the next record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_flag_q     <= 1'b0;
      send_prev_cut_q <= 1'b0;
    end else begin
      if (start && !cand_empty) begin
        sync_flag_q <= 1'b0;
      end else if (sync_error_i) begin
        sync_flag_q <= 1'b1;
      end
      if (start) begin
        send_prev_cut_q <= prev_cut;
      end
    end
  end

  // Free the storage once the last beat before the trailer is accepted, or
  // at the cut. A cut record must not free it again when its last beats are
  // accepted, because the next event of the label can own the storage by then.
  assign free_o = out_valid && !send_empty_o &&
      (cut_now || (accept && !send_cut && send_beat == LastBeat));

  assign busy_o = live_i || egress_busy;
  assign record_cut_o = cut_now;
  assign record_drop_o = drop;

  // Watchdog token
  assign release_full_o = sched_i.emit && !emit_empty_i;

  logic unused_signals;
  assign unused_signals = ^{
    cand_valid,
    sched_i.running,
    sched_i.slot,
    sched_i.phase,
    sched_i.readout,
    sched_i.readout_slot,
    sched_i.topn_emit,
    sched_i.topn_emit_slot,
    static_i
  };

  // Checks

  // Keep the fixed beats apart from the RAM words. The event-sums beat sits
  // between the jet and isolation words, and the tau beat is the last word
  // before the trailer.
  if (BeatSums != CandBeats + 1 || BeatStatus != BeatSums + 1 || BeatJets != BeatStatus + 1 ||
      BeatEventSums != BeatJets + JetBeats || BeatIso != BeatEventSums + 1 ||
      BeatTau != BeatIso + 1 || BeatTrailer != BeatTau + 1 || RecordBeats != BeatTrailer + 1)
  begin : g_beat_order_check
    $error("ym_out_egress: the record beats are not in the order of the record format");
  end

`ifndef SYNTHESIS
  a_free_own_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_o |-> entry_i[send_label_o].slot == send_slot_o);

  a_drop_own_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop && !drop_empty_o |-> entry_i[drop_label_o].slot == drop_slot);

`endif

endmodule
