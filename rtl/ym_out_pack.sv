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

  localparam int unsigned LabelW = $clog2(NumRecordSlots);
  localparam int unsigned BeatW = $clog2(RecordBeats);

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

  entry_t              [NumRecordSlots-1:0] entry;
  logic                                     emit_empty;
  logic                                     live;
  logic                [        LabelW-1:0] send_label;
  logic                [         SlotW-1:0] send_slot;
  logic                                     send_empty;
  ym_sums_beat_t                            send_sums;
  logic                                     send_sums_present;
  ym_event_sums_beat_t                      send_event_sums;
  logic                                     send_jets;
  logic                                     read;
  logic                [        LabelW-1:0] read_label;
  logic                [         BeatW-1:0] read_beat;
  logic                [       RecordW-1:0] read_data;
  logic                                     free;
  logic                [        LabelW-1:0] drop_label;
  logic                                     drop_empty;

  ym_out_store #(
      .cand_beat_t(cand_beat_t),
      .token_t    (token_t),
      .met_t      (met_t),
      .jets_t     (jets_t),
      .entry_t    (entry_t)
  ) u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pipe_clear_i       (pipe_clear_i),
      .sched_i            (sched_i),
      .beat_i             (beat_i),
      .token_valid_i      (token_valid_i),
      .token_i            (token_i),
      .met_i              (met_i),
      .met_due_i          (met_due_i),
      .jets_i             (jets_i),
      .jet_due_i          (jet_due_i),
      .entry_o            (entry),
      .emit_empty_o       (emit_empty),
      .live_o             (live),
      .send_label_i       (send_label),
      .send_slot_i        (send_slot),
      .send_empty_i       (send_empty),
      .send_sums_o        (send_sums),
      .send_sums_present_o(send_sums_present),
      .send_event_sums_o  (send_event_sums),
      .send_jets_o        (send_jets),
      .read_i             (read),
      .read_label_i       (read_label),
      .read_beat_i        (read_beat),
      .read_data_o        (read_data),
      .free_i             (free),
      .drop_i             (record_drop_o),
      .drop_label_i       (drop_label),
      .drop_empty_i       (drop_empty)
  );

  ym_out_egress #(
      .entry_t(entry_t)
  ) u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sched_i            (sched_i),
      .static_i           (static_i),
      .sync_error_i       (sync_error_i),
      .entry_i            (entry),
      .emit_empty_i       (emit_empty),
      .live_i             (live),
      .send_label_o       (send_label),
      .send_slot_o        (send_slot),
      .send_empty_o       (send_empty),
      .send_sums_i        (send_sums),
      .send_sums_present_i(send_sums_present),
      .send_event_sums_i  (send_event_sums),
      .send_jets_i        (send_jets),
      .read_o             (read),
      .read_label_o       (read_label),
      .read_beat_o        (read_beat),
      .read_data_i        (read_data),
      .free_o             (free),
      .drop_label_o       (drop_label),
      .drop_empty_o       (drop_empty),
      .tdata_o            (tdata_o),
      .tvalid_o           (tvalid_o),
      .tready_i           (tready_i),
      .tlast_o            (tlast_o),
      .busy_o             (busy_o),
      .record_cut_o       (record_cut_o),
      .record_drop_o      (record_drop_o),
      .release_full_o     (release_full_o)
  );

endmodule
