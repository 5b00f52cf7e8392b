// Record packer proof harness

module out_pack_fv
  import ym_pkg::*;
#(
    // Width of the harness's slot count, carried in the 16-bit slot fields
    parameter int unsigned CountW = SlotW
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         pipe_clear_i,
    input ym_sched_t                    sched_i,
    input logic                         active_i,
    input logic                         sync_i,
    input logic          [LatencyW-1:0] latency_i,
    input ym_static_t                   static_i,
    input ym_cand_beat_t                beat_i,
    input logic                         token_valid_i,
    input ym_token_t                    token_i,
    input ym_met_t                      met_i,
    input logic                         met_due_i,
    input ym_jets_t                     jets_i,
    input logic                         jet_due_i,
    input logic                         sync_error_i,
    input logic                         tready_i
);

  localparam int unsigned LabelW = $clog2(NumRecordSlots);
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
  ym_sched_t                  sched;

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
      .sched_i       (sched),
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

`ifdef SLOT_TIMER
  // Keep the history back to the deadline of a release at the largest latency
  localparam int unsigned DeadlineCycles = 124;
  localparam int unsigned PhaseW = $clog2(SlotCycles);
  localparam int unsigned HistDepth = (LatencyMax + DeadlineCycles) / SlotCycles + 1;
  localparam int unsigned EmitSlotsW = LatencyW - PhaseW;

  logic [  LatencyW-1:0]             latency_q;
  logic [    PhaseW-1:0]             phase_q;
  logic                              run_q;
  logic                              busy_q;
  logic [    CountW-1:0]             count_q;
  logic [ HistDepth-1:0]             hist_q;
  logic [ HistDepth-1:0][LabelW-1:0] hist_label_q;
  logic                              start;
  logic                              stop;
  logic                              run;
  logic [    CountW-1:0]             count;
  logic                              slot_start;
  logic [ HistDepth-1:0]             hist;
  logic [ HistDepth-1:0][LabelW-1:0] hist_label;
  logic [    PhaseW-1:0]             emit_phase;
  logic [EmitSlotsW-1:0]             emit_slots;
  logic                              pending;

  always_ff @(posedge clk_i) begin
    latency_q <= latency_i;
  end

  // Start the timer at a sync while it is stopped and the block is idle, and
  // stop it while the block is disabled and idle, as the control unit does.
  // The phase counts on while the timer is stopped, so the history stays in
  // step with the cycles, and a start falls on phase 0 of that count.
  assign start = !run_q && sync_i && active_i && (phase_q == '0) && !busy_q;
  assign stop = run_q && !active_i && !busy_q;
  assign run = run_q || start;
  assign count = run_q ? count_q : '0;
  assign slot_start = run && (phase_q == '0);

  // Shift the activity and the label of each slot into the history at phase
  // 0, and nothing active while the timer is stopped. Bit k holds the slot k
  // slots back, the current one included.
  always_comb begin
    hist       = hist_q;
    hist_label = hist_label_q;
    if (phase_q == '0) begin
      hist       = {hist_q[HistDepth-2:0], slot_start && active_i};
      hist_label = {hist_label_q[HistDepth-2:0], count[LabelW-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      run_q        <= 1'b0;
      busy_q       <= 1'b0;
      count_q      <= '0;
      hist_q       <= '0;
      hist_label_q <= '0;
    end else begin
      phase_q      <= phase_q + 1'b1;
      run_q        <= run && !stop;
      busy_q       <= pending || (slot_start && active_i) || sched.emit || busy;
      count_q      <= (run && !stop) ? count + CountW'(phase_q == '1) : '0;
      hist_q       <= hist;
      hist_label_q <= hist_label;
    end
  end

  // Release each active slot at slot start + L
  assign emit_phase = latency_i[PhaseW-1:0];
  assign emit_slots = latency_i[LatencyW-1:PhaseW];

  always_comb begin
    sched            = '0;
    sched.running    = run;
    sched.slot_start = slot_start;
    sched.phase      = phase_q;
    sched.slot       = SlotW'(count);
    sched.accept     = hist[0];
    sched.emit       = (phase_q == emit_phase) && hist[emit_slots];
    sched.emit_slot  = SlotW'(count - CountW'(emit_slots));
  end
`else
  assign sched = sched_i;
`endif

  // Count cycles since the last release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_emit_q <= SinceMax;
    end else if (sched.emit) begin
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
  assign in_record = sched.emit || (since_emit_q <= TrailerAge);
  assign header = ym_hdr_beat_t'(tdata);

`ifdef SLOT_TIMER
  // Follow the records on the bus, and count the releases that have not yet
  // left as a record or a drop
  localparam int unsigned OwedW = 4;
  localparam int unsigned SentW = $clog2(RecordBeats);
  localparam int unsigned OwnerTagW = 2;
  localparam logic [SentW-1:0] LastSent = SentW'(RecordBeats - 1);
  localparam logic [OwedW-1:0] MaxOwed = OwedW'(NumRecordSlots);

  logic                                     in_record_q;
  logic [         OwedW-1:0]                owed_q;
  logic [         SentW-1:0]                sent_q;
  logic                                     last_q;
  logic                                     drop_q;
  logic [NumRecordSlots-1:0][OwnerTagW-1:0] release_tag_q;
  logic [NumRecordSlots-1:0][OwnerTagW-1:0] owner_tag_q;
  logic                                     offer;

  assign offer = tvalid && !in_record_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      owed_q      <= '0;
      sent_q      <= '0;
      last_q      <= 1'b0;
      drop_q      <= 1'b0;
    end else begin
      if (last_accepted) begin
        in_record_q <= 1'b0;
      end else if (tvalid) begin
        in_record_q <= 1'b1;
      end
      owed_q <= owed_q + OwedW'(sched.emit) - OwedW'(offer) - OwedW'(record_drop);
      if (tvalid && tready_i) begin
        sent_q <= tlast ? '0 : sent_q + 1'b1;
      end
      last_q <= last_accepted;
      drop_q <= record_drop;
    end
  end

  // Count the active slots and the releases of each label, as the egress
  // assertions do
  for (genvar l = 0; l < NumRecordSlots; l++) begin : g_tag
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        owner_tag_q[l]   <= '0;
        release_tag_q[l] <= '0;
      end else begin
        if (sched.slot_start && sched.accept && sched.slot[LabelW-1:0] == LabelW'(l)) begin
          owner_tag_q[l] <= owner_tag_q[l] + 1'b1;
        end
        if (sched.emit && sched.emit_slot[LabelW-1:0] == LabelW'(l)) begin
          release_tag_q[l] <= release_tag_q[l] + 1'b1;
        end
      end
    end
  end

  // Check the open count against the owner tags as the egress does
  logic [NumRecordSlots-1:0] needed;
  logic [NumRecordSlots-1:0] needed_by_owner;
  logic [NumRecordSlots-1:0] overdue;
  logic                      out_valid;
  logic                      send_cut;
  logic [        LabelW-1:0] send_label;
  logic [         SlotW-1:0] send_slot;
  logic                      send_decided;
  logic                      queue_needed_as_owner;
  logic [               2:0] waiting_count;

  assign needed = u_out_pack.u_egress.u_egress.needed;
  assign overdue = u_out_pack.u_egress.u_egress.overdue;
  assign out_valid = u_out_pack.u_egress.u_egress.out_valid_q;
  assign send_cut = u_out_pack.u_egress.u_egress.cut_q;
  assign send_label = u_out_pack.u_egress.u_egress.send_label_q;
  assign send_slot = u_out_pack.u_egress.u_egress.send_slot_q;

  for (genvar l = 0; l < NumRecordSlots; l++) begin : g_owner
    assign needed_by_owner[l] = owner_tag_q[l] != release_tag_q[l];
  end

  assign send_decided = out_valid && !send_cut && !tlast && overdue[send_label];

  always_comb begin
    queue_needed_as_owner = 1'b1;
    waiting_count = '0;
    for (int unsigned e = 0; e < NumRecordSlots; e++) begin
      automatic logic              valid = u_out_pack.u_egress.u_egress.queue_q[e].valid;
      automatic logic [ SlotW-1:0] slot = u_out_pack.u_egress.u_egress.queue_q[e].slot;
      automatic logic [LabelW-1:0] label = slot[LabelW-1:0];
      if (valid && overdue[label] && needed[label] != needed_by_owner[label]) begin
        queue_needed_as_owner = 1'b0;
      end
      waiting_count = waiting_count + 3'(valid);
    end
  end

  // Relate the egress registers to the history of active slots. Slot k of
  // the history started hist_age[k] cycles ago and was released at age L.
  localparam int unsigned AgeW = 10;
  localparam int unsigned OpenW = 2;

  logic [     HistDepth-1:0][ AgeW-1:0] hist_age;
  logic [     HistDepth-1:0]            hist_open;
  logic [     HistDepth-1:0]            hist_released;
  logic [     HistDepth-1:0]            label_ok;
  logic [          AgeW-1:0]            latency;
  logic [NumRecordSlots-1:0][OpenW-1:0] open_count;
  logic [NumRecordSlots-1:0][ AgeW-1:0] due_since;
  logic [NumRecordSlots-1:0]            released_seen;
  logic [NumRecordSlots-1:0]            open_ok;
  logic [NumRecordSlots-1:0]            age_ok;
  logic [NumRecordSlots-1:0]            tag_ok;
  logic                                 due_ok;
  logic [NumRecordSlots-1:0]            eligible;
  logic [NumRecordSlots-1:0]            queue_ok;
  logic                                 send_ok;
  logic                                 owed_ok;
  logic                                 sent_ok;

  assign latency = AgeW'(latency_i);

  // Count the cycles since the timer last started
  logic [AgeW-1:0] since_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_start_q <= '1;
    end else if (start) begin
      since_start_q <= AgeW'(1);
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  // A slot of the history that started in this run carries the label that
  // the slot count gives it, and a slot from before the last start was
  // released before it
  for (genvar k = 0; k < HistDepth; k++) begin : g_hist
    logic [CountW-1:0] slot;

    assign slot = count - CountW'(k) - CountW'(phase_q == '0);
    assign hist_age[k] = {4'(k + 32'(phase_q == '0)), phase_q};
    assign hist_open[k] = hist_q[k] && hist_age[k] <= latency;
    assign hist_released[k] = hist_q[k] && hist_age[k] > latency;
    assign label_ok[k] = !hist_q[k] ||
        (hist_age[k] <= since_start_q ? !run_q || hist_label_q[k] == slot[LabelW-1:0] :
                                        {1'b0, hist_age[k]} > {1'b0, since_start_q} + latency);
  end

  assign pending = hist_open != '0;

  // Find the open count, the age and the first open slot of each label, and
  // from the newest release of the label the cycles since its record became
  // both overdue and needed
  always_comb begin
    for (int unsigned l = 0; l < NumRecordSlots; l++) begin
      automatic logic [OpenW-1:0] open = '0;
      automatic logic [AgeW-1:0] age = AgeW'(DeadlineCycles);
      automatic logic seen = 1'b0;
      automatic logic [AgeW-1:0] since_release = '0;
      automatic logic [AgeW-1:0] first_age = '0;
      for (int k = HistDepth - 1; k >= 0; k--) begin
        if (hist_label_q[k] == LabelW'(l)) begin
          if (hist_open[k]) begin
            open = open + 1'b1;
            if (first_age == '0) begin
              first_age = hist_age[k];
            end
          end
          if (hist_released[k]) begin
            seen          = 1'b1;
            since_release = hist_age[k] - latency;
            if (since_release <= AgeW'(DeadlineCycles)) begin
              age = since_release;
            end
          end
        end
      end
      open_count[l]    = open;
      released_seen[l] = seen;
      due_since[l]     = first_age - 1'b1;
      if (seen && since_release >= AgeW'(DeadlineCycles) &&
          since_release - AgeW'(DeadlineCycles) < due_since[l]) begin
        due_since[l] = since_release - AgeW'(DeadlineCycles);
      end
      open_ok[l] = u_out_pack.u_egress.u_egress.open_q[l] == open;
      age_ok[l] = 7'(u_out_pack.u_egress.u_egress.age_q[l]) == 7'(age);
      tag_ok[l]  = OwnerTagW'(owner_tag_q[l] - release_tag_q[l]) ==
          OwnerTagW'(u_out_pack.u_egress.u_egress.open_q[l]);
    end
  end

  assign due_ok = u_out_pack.u_egress.u_egress.due_q == (overdue & needed);

  // Check the waiting records. Each is the newest release of its label, whose
  // release is still in the history unless the record is overdue. One due
  // record is dropped per cycle, the oldest first, so a due record waits at
  // most one cycle for each record ahead of it.
  always_comb begin
    for (int unsigned e = 0; e < NumRecordSlots; e++) begin
      automatic logic valid = u_out_pack.u_egress.u_egress.queue_q[e].valid;
      automatic logic [SlotW-1:0] slot = u_out_pack.u_egress.u_egress.queue_q[e].slot;
      automatic logic [LabelW-1:0] label = slot[LabelW-1:0];
      eligible[e] = valid && overdue[label] && needed[label];
      queue_ok[e] = !valid || ((released_seen[label] || overdue[label]) &&
                               (!eligible[e] || due_since[label] <= AgeW'(NumRecordSlots - 1 - e)));
      if (e > 0 && valid && !u_out_pack.u_egress.u_egress.queue_q[e-1].valid) begin
        queue_ok[e] = 1'b0;
      end
      for (int unsigned f = 0; f < e; f++) begin
        if (valid && u_out_pack.u_egress.u_egress.queue_q[f].valid &&
            u_out_pack.u_egress.u_egress.queue_q[f].slot[LabelW-1:0] == label) begin
          queue_ok[e] = 1'b0;
        end
      end
    end
  end

  // Check the record on the bus, which is cut in the cycle it becomes due
  assign send_ok = send_label == send_slot[LabelW-1:0] &&
      (!out_valid || send_cut || tlast ||
       ((released_seen[send_label] || overdue[send_label]) &&
        !(overdue[send_label] && needed[send_label] && due_since[send_label] != '0)));

  // Owed records wait in the queue or sit in a header behind a trailer.
  // Records wait on an idle bus only while due records ahead of them are
  // dropped, one per cycle.
  assign owed_ok = owed_q == OwedW'(waiting_count) + OwedW'(last_q && out_valid) &&
      in_record_q == (out_valid && !last_q) && (waiting_count == '0 || out_valid || drop_q) &&
      (!(last_q && out_valid) || u_out_pack.u_egress.u_egress.beat_q == '0);

  always_comb begin
    if (!out_valid) begin
      sent_ok = sent_q == '0;
    end else if (u_out_pack.u_egress.u_egress.beat_q < LastSent) begin
      sent_ok = sent_q == u_out_pack.u_egress.u_egress.beat_q;
    end else begin
      sent_ok = u_out_pack.u_egress.u_egress.beat_q == LastSent && sent_q != '0 &&
          sent_q <= LastSent;
    end
  end
`endif

  // Checks

  // Keep the labels in step across the wrap of the harness's slot count
  if (CountW < LabelW || CountW > SlotW) begin : g_bad_count
    $error("out_pack_fv: a %0d-bit slot count does not hold the labels", CountW);
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

`ifdef SLOT_TIMER
  // Hold one legal latency
  always_comb begin
    assume (latency_i >= LatencyW'(LatencyMin) && latency_i <= LatencyW'(LatencyMax));
    if (!init_q) begin
      assume (latency_i == latency_q);
    end
  end

  // Helper invariants
  always_comb begin
    if (rst_ni) begin
      assert (label_ok == '1);
      assert (!pending || (busy_q && run_q));
      assert (open_ok == '1);
      assert (age_ok == '1);
      assert (tag_ok == '1);
      assert (due_ok);
      assert (queue_ok == '1);
      assert (send_ok);
      assert (owed_ok);
      assert (sent_ok);
    end
  end
`else
  // Releases come at most once per slot
  always_comb begin
    if (sched_i.emit) begin
      assume (since_emit_q >= SinceW'(SlotCycles));
    end
  end

  // Check one record from each release while the consumer is ready
  always_comb begin
    if (rst_ni && always_ready) begin
      assert (tvalid == in_record);
      assert (last_accepted == (since_emit_q == TrailerAge));
      assert (!record_cut);
      assert (!record_drop);
    end
    if (rst_ni && always_ready && sched.emit) begin
      assert (header.slot == sched.emit_slot);
      assert (release_full == !header.empty);
    end
    if (rst_ni && !sched.emit) begin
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
`endif

`ifdef REACH
  // Run at the least latency, and start the timer at once
  always_comb begin
    assume (latency_i == LatencyW'(LatencyMin));
    assume (!token_valid_i);
    assume (!pipe_clear_i);
    assume (sync_i);
  end
`endif

`ifdef REACH_CUT
  // Stall the consumer from reset on with every slot active, so the first
  // record is cut and the second is dropped
  always_comb begin
    assume (active_i);
    assume (!tready_i);
  end

  always_comb begin
    if (rst_ni) begin
      cover (record_cut);
      cover (record_drop);
    end
  end
`endif

`ifdef REACH_WRAP
  // Stall the consumer from reset on, and reach a slot start whose count
  // equals that of the record held on the bus, and a cut of that record by
  // the slot
  always_comb begin
    assume (!tready_i);
    if (rst_ni) begin
      cover (out_valid && !send_cut && slot_start && sched.slot == send_slot);
      cover (record_cut && sched.slot == send_slot);
    end
  end
`endif

`ifdef REACH_RESTART
  // Let the consumer take every beat, so that the block goes idle after the
  // first record, and reach a start of the timer after it has stopped
  logic stopped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  always_comb begin
    assume (tready_i);
    if (rst_ni) begin
      cover (start && stopped_q);
    end
  end
`endif
`endif

`ifdef SLOT_TIMER
  // Match the open count with the owner tag wherever a cut or a drop is
  // decided
  a_send_needed_as_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !send_decided || needed[send_label] == needed_by_owner[send_label]);

  a_queue_needed_as_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_needed_as_owner);

  // Tie the open count of each label to the active slots that have started
  // and are not yet released
  a_open_as_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_ok == '1);

  // Let each release leave as exactly one record or one drop. Four records
  // can wait while a fifth is loaded behind an accepted trailer. The bus
  // idles with records owed only in a cycle that drops one, and a record
  // that is not offered at its release follows an accepted trailer or a
  // drop.
  a_owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= MaxOwed + OwedW'(last_q));

  a_owed_on_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q == '0 || tvalid || record_drop);

  a_offer_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !offer || sched.emit || last_q || drop_q);

  a_trailer_in_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tvalid && !tlast) || sent_q < LastSent);

  a_trailer_after_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tvalid && tlast) || sent_q != '0);
`endif

`ifndef FORMAL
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
      always_ready && sched.emit |-> header.slot == sched.emit_slot);

  a_release_full_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      always_ready && sched.emit |-> release_full == !header.empty);

  a_release_full_only_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sched.emit |-> !release_full);
`endif

endmodule
