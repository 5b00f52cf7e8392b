// Record packer proof harness

module out_pack_fv
  import ym_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pipe_clear_i,
    input ym_sched_t     sched_i,
    input ym_static_t    static_i,
    input ym_cand_beat_t beat_i,
    input logic          token_valid_i,
    input ym_token_t     token_i,
    input ym_met_t       met_i,
    input logic          met_due_i,
    input ym_jets_t      jets_i,
    input logic          jet_due_i,
    input logic          sync_error_i,
    input logic          tready_i
);

  localparam int unsigned SinceW = 7;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam logic [SinceW-1:0] TrailerAge = SinceW'(RecordBeats - 1);

  logic         [RecordW-1:0] tdata;
  logic                       tvalid;
  logic                       tlast;
  logic                       busy;
  logic                       record_cut;
  logic                       record_drop;
  logic                       release_full;

  logic                       init_q = 1'b1;
  logic         [ SinceW-1:0] since_emit_q;
  logic                       ready_q;
  logic                       always_ready;
  logic                       last_accepted;
  logic                       in_record;
  logic                       cleared_q;
  ym_hdr_beat_t               header;

  ym_out_pack u_out_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pipe_clear_i  (pipe_clear_i),
      .sched_i       (sched_i),
      .static_i      (static_i),
      .beat_i        (beat_i),
      .token_valid_i (token_valid_i),
      .token_i       (token_i),
      .met_i         (met_i),
      .met_due_i     (met_due_i),
      .jets_i        (jets_i),
      .jet_due_i     (jet_due_i),
      .sync_error_i  (sync_error_i),
      .tdata_o       (tdata),
      .tvalid_o      (tvalid),
      .tready_i      (tready_i),
      .tlast_o       (tlast),
      .busy_o        (busy),
      .record_cut_o  (record_cut),
      .record_drop_o (record_drop),
      .release_full_o(release_full)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Count cycles since the last release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_emit_q <= SinceMax;
    end else if (sched_i.emit) begin
      since_emit_q <= SinceW'(1);
    end else if (since_emit_q != SinceMax) begin
      since_emit_q <= since_emit_q + 1'b1;
    end
  end

  // Note whether the consumer has been ready since reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= ready_q && tready_i;
    end
  end

  // Note a clear since reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (pipe_clear_i) begin
      cleared_q <= 1'b1;
    end
  end

  assign always_ready = ready_q && tready_i;
  assign last_accepted = tvalid && tready_i && tlast;
  assign in_record = sched_i.emit || (since_emit_q <= TrailerAge);
  assign header = ym_hdr_beat_t'(tdata);

`ifdef FORMAL
  // Hold reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Releases come at most once per slot, and the consumer is always ready
  always_comb begin
    assume (tready_i);
    if (sched_i.emit) begin
      assume (since_emit_q >= SinceW'(SlotCycles));
    end
  end

  // Check one record from each release
  always_comb begin
    if (rst_ni && always_ready) begin
      assert (tvalid == in_record);
      assert (last_accepted == (since_emit_q == TrailerAge));
      assert (!record_cut);
      assert (!record_drop);
    end
    if (rst_ni && always_ready && sched_i.emit) begin
      assert (header.slot == sched_i.emit_slot);
      assert (release_full == !header.empty);
    end
    if (rst_ni && !sched_i.emit) begin
      assert (!release_full);
    end
  end

  // Reach the end of a record, also after a clear
  always_comb begin
    if (rst_ni) begin
      cover (last_accepted);
      cover (last_accepted && cleared_q);
    end
  end
`else
  // Same checks in concurrent form for simulation
  a_valid_through_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) always_ready |-> tvalid == in_record);

  a_last_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      always_ready |-> last_accepted == (since_emit_q == TrailerAge));

  a_nothing_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      always_ready |-> !record_cut && !record_drop);

  a_header_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      always_ready && sched_i.emit |-> header.slot == sched_i.emit_slot);

  a_release_full_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      always_ready && sched_i.emit |-> release_full == !header.empty);

  a_release_full_only_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sched_i.emit |-> !release_full);
`endif

endmodule
