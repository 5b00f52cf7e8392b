// Top-N unit proof harness

module topn_fv
  import ym_pkg::*;
#(
    // Width of the harness's slot count, carried in the 16-bit slot fields
    parameter int unsigned CountW = SlotW
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pipe_clear_i,
    input logic          tready_i,
    input logic          active_i,
    input logic          sync_i,
    input logic          present_i,
    input ym_cand_beat_t beat_data_i,
    input ym_token_t     token_data_i
);

  localparam int unsigned PhaseW = $clog2(SlotCycles);
  localparam int unsigned BeatW = $clog2(CandBeats);
  localparam int unsigned Lead = LatencyDefault - PipeDepth;
  localparam int unsigned TokenOffset = Lead + OffCandOut;
  localparam int unsigned ReleaseOffset = Lead + OffTopnRelease;
  localparam int unsigned TokenSlots = TokenOffset / SlotCycles;
  localparam int unsigned ReleaseSlots = ReleaseOffset / SlotCycles;
  localparam int unsigned Deadline = NumTopnBuffers * SlotCycles + OffCandOut + CandBeats -
      OffTopnRelease;
  // Keep the history back to the record's release, which ends the slot's
  // wait in the control unit
  localparam int unsigned HistDepth = LatencyDefault / SlotCycles + 1;
  localparam int unsigned HistAgeW = PhaseW + $clog2(HistDepth + 1);
  localparam int unsigned OwedW = 3;
  localparam int unsigned OpenW = 3;
  localparam int unsigned SentW = TopnEntriesW;
  localparam logic [PhaseW-1:0] TokenPhase = PhaseW'(TokenOffset % SlotCycles);
  localparam logic [PhaseW-1:0] ReleasePhase = PhaseW'(ReleaseOffset % SlotCycles);
  localparam logic [SentW-1:0] LastSent = SentW'(topn_beats(YmCfgFull) - 1);
  localparam logic [OwedW-1:0] MaxOwed = OwedW'(NumTopnBuffers);
  localparam int unsigned TurnW = PhaseW + 1;
  localparam logic [TurnW-1:0] DueAge = TurnW'(Deadline);

  logic                          init_q = 1'b1;
  logic          [   PhaseW-1:0] phase_q;
  logic                          run_q;
  logic                          busy_q;
  logic          [   CountW-1:0] count_q;
  logic          [HistDepth-1:0] hist_q;
  logic                          streaming_q;
  logic          [    BeatW-1:0] beat_q;
  logic          [    SlotW-1:0] event_slot_q;
  logic                          in_record_q;
  logic          [    OwedW-1:0] owed_q;
  logic          [    SentW-1:0] sent_q;
  logic                          last_q;

  logic                          start;
  logic                          stop;
  logic                          run;
  logic          [   CountW-1:0] count;
  logic                          slot_start;
  logic                          pending;
  ym_sched_t                     sched;
  ym_cand_beat_t                 beat;
  logic                          token_valid;
  ym_token_t                     token;
  logic                          token_now;
  logic                          emit_now;
  logic          [    TopnW-1:0] tdata;
  logic                          tvalid;
  logic                          tlast;
  logic                          release_token;
  logic                          cut;
  logic                          drop;
  logic                          busy;
  logic                          offer;
  logic                          last_accepted;

  ym_topn u_topn (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pipe_clear_i      (pipe_clear_i),
      .sched_i           (sched),
      .cand_beat_i       (beat),
      .cand_token_valid_i(token_valid),
      .cand_token_i      (token),
      .tdata_o           (tdata),
      .tvalid_o          (tvalid),
      .tready_i          (tready_i),
      .tlast_o           (tlast),
      .release_token_o   (release_token),
      .cut_o             (cut),
      .drop_o            (drop),
      .busy_o            (busy)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Start the timer at a sync while it is stopped and the block is idle, and
  // stop it while the block is disabled and idle, as the control unit does.
  // The phase counts on while the timer is stopped, so the history stays in
  // step with the cycles, and a start falls on phase 0 of that count. A start
  // also waits until no active slot is left in the history, 448 cycles after
  // the last one started, by when the age of each buffer has reached its
  // deadline.
  assign start = !run_q && sync_i && active_i && (phase_q == '0) && !busy_q && (hist_q == '0);
  assign stop = run_q && !active_i && !busy_q;
  assign run = run_q || start;
  assign count = run_q ? count_q : '0;
  assign slot_start = run && (phase_q == '0);

  // Slot timer with a free choice of active slots
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= '0;
      run_q   <= 1'b0;
      busy_q  <= 1'b0;
      count_q <= '0;
      hist_q  <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      run_q   <= run && !stop;
      busy_q  <= pending || (slot_start && active_i) || emit_now || busy;
      count_q <= (run && !stop) ? count + CountW'(phase_q == '1) : '0;
      if (phase_q == '0) begin
        hist_q <= {hist_q[HistDepth-2:0], slot_start && active_i};
      end
    end
  end

  // Place R 100 cycles after the slot start, as at the default latency. An
  // active slot's event may arrive at R + 160 and is released at R + 210.
  assign token_now = rst_ni && (phase_q == TokenPhase) && hist_q[TokenSlots] && present_i;
  assign emit_now  = rst_ni && (phase_q == ReleasePhase) && hist_q[ReleaseSlots];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      streaming_q  <= 1'b0;
      beat_q       <= '0;
      event_slot_q <= '0;
    end else if (token_now) begin
      streaming_q  <= 1'b1;
      beat_q       <= BeatW'(1);
      event_slot_q <= SlotW'(count - CountW'(TokenSlots));
    end else if (streaming_q) begin
      streaming_q <= beat_q != BeatW'(CandBeats - 1);
      beat_q      <= beat_q + 1'b1;
    end
  end

  // Rotation beats with free candidates
  always_comb begin
    beat       = beat_data_i;
    beat.valid = token_now || streaming_q;
    beat.first = token_now;
    beat.beat  = token_now ? '0 : beat_q;
    token      = token_data_i;
    token.slot = SlotW'(count - CountW'(TokenSlots));
  end

  assign token_valid = token_now;

  // Start each slot with the activity that its token and release see
  always_comb begin
    sched                = '0;
    sched.running        = run;
    sched.slot_start     = slot_start;
    sched.slot           = SlotW'(count);
    sched.accept         = active_i;
    sched.topn_emit      = emit_now;
    sched.topn_emit_slot = SlotW'(count - CountW'(ReleaseSlots));
  end

  // Follow the records on the bus
  assign offer = tvalid && !in_record_q;
  assign last_accepted = tvalid && tready_i && tlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      owed_q      <= '0;
      sent_q      <= '0;
      last_q      <= 1'b0;
    end else begin
      if (last_accepted) begin
        in_record_q <= 1'b0;
      end else if (tvalid) begin
        in_record_q <= 1'b1;
      end
      owed_q <= owed_q + OwedW'(emit_now) - OwedW'(offer) - OwedW'(drop);
      if (tvalid && tready_i) begin
        sent_q <= tlast ? '0 : sent_q + 1'b1;
      end
      last_q <= last_accepted;
    end
  end

  // Note whether the record on the bus lists entries and whether it was cut
  ym_topn_hdr_t header;
  logic         listed_q;
  logic         cut_seen_q;
  logic         whole_sent;
  logic         cut_sent;

  assign header = ym_topn_hdr_t'(tdata);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      listed_q   <= 1'b0;
      cut_seen_q <= 1'b0;
    end else begin
      if (tvalid && tready_i && sent_q == '0) begin
        listed_q <= !header.empty && header.entries != '0;
      end
      if (last_accepted) begin
        cut_seen_q <= 1'b0;
      end else if (cut) begin
        cut_seen_q <= 1'b1;
      end
    end
  end

  assign whole_sent = last_accepted && listed_q && !cut_seen_q;
  assign cut_sent   = last_accepted && cut_seen_q;

  // Relate the packer's registers to the harness
  logic [NumTopnBuffers-1:0][TurnW-1:0] since;
  logic [NumTopnBuffers-1:0]            age_ok;
  logic [NumTopnBuffers-1:0]            due_ok;
  logic [     HistDepth-1:0]            hist_parity;
  logic [     HistDepth-1:0]            hist_open;
  logic [     HistDepth-1:0]            hist_waiting;
  logic [NumTopnBuffers-1:0][OpenW-1:0] open_count;
  logic [NumTopnBuffers-1:0]            open_ok;
  logic                                 out_valid;
  logic [               1:0]            waiting_count;
  logic                                 queue_ok;
  logic                                 sent_ok;

  logic [NumTopnBuffers-1:0]            eligible;

  assign out_valid = u_topn.u_pack.u_egress.out_valid_q;
  assign waiting_count = 2'(u_topn.u_pack.u_egress.queue_q[0].valid) +
      2'(u_topn.u_pack.u_egress.queue_q[1].valid);

  // Waiting records due for a drop, by buffer
  always_comb begin
    eligible = '0;
    for (int e = 0; e < NumTopnBuffers; e++) begin
      if (u_topn.u_pack.u_egress.eligible[e]) begin
        eligible[u_topn.u_pack.u_egress.queue_q[e].slot[0]] = 1'b1;
      end
    end
  end

  // Count from each buffer's release turn, which comes once in two slots.
  // A buffer becomes due at a different phase from the other and from the
  // count change at a slot start, so two records are never due together. The
  // turns stop with the timer.
  for (genvar b = 0; b < NumTopnBuffers; b++) begin : g_turn
    assign since[b] = {count[0] ^ 1'(ReleaseSlots), phase_q} - {1'(b), ReleasePhase};
    assign age_ok[b] = !run_q || u_topn.u_pack.u_egress.age_q[b] == DueAge ||
        (since[b] != '0 && u_topn.u_pack.u_egress.age_q[b] == since[b]);
    assign due_ok[b] = !eligible[b] || since[b] == DueAge ||
        (phase_q == PhaseW'(1) && count[0] == 1'(b));
  end

  // Find the active slots in the history that are not yet released. A
  // history bit shifts in one cycle after phase 0. A slot waits in the
  // control unit until its record's release at slot start + L, and the timer
  // stops only when no slot waits, so every waiting slot started in this run
  // and has the parity that the slot count gives it.
  for (genvar k = 0; k < HistDepth; k++) begin : g_hist
    logic [HistAgeW-1:0] age;

    assign age = {($clog2(HistDepth + 1))'(k + 32'(phase_q == '0)), phase_q};
    assign hist_parity[k] = count[0] ^ 1'(k) ^ (phase_q == '0);
    assign hist_open[k] = hist_q[k] && age <= HistAgeW'(ReleaseOffset);
    assign hist_waiting[k] = hist_q[k] && age <= HistAgeW'(LatencyDefault);
  end

  assign pending = hist_waiting != '0;

  // Count them for each parity
  always_comb begin
    for (int b = 0; b < NumTopnBuffers; b++) begin
      open_count[b] = '0;
      for (int k = 0; k < HistDepth; k++) begin
        if (hist_open[k] && hist_parity[k] == 1'(b)) begin
          open_count[b] = open_count[b] + 1'b1;
        end
      end
      open_ok[b] = u_topn.u_pack.u_egress.open_q[b] == open_count[b];
    end
  end

  // Owed records wait in the queue or sit in a header behind a trailer
  assign queue_ok = owed_q == OwedW'(waiting_count) + OwedW'(last_q && out_valid) &&
      in_record_q == (out_valid && !last_q) && (waiting_count == '0 || out_valid) &&
      (!(last_q && out_valid) || u_topn.u_pack.u_egress.beat_q == '0);

  always_comb begin
    if (!out_valid) begin
      sent_ok = sent_q == '0;
    end else if (u_topn.u_pack.u_egress.beat_q != LastSent) begin
      sent_ok = sent_q == u_topn.u_pack.u_egress.beat_q;
    end else begin
      sent_ok = sent_q != '0 && sent_q <= LastSent;
    end
  end

  logic unused_signals;
  assign unused_signals = ^{header, event_slot_q};

  // Checks

  // Keep the buffers in step across the wrap of the harness's slot count
  if (CountW < $clog2(NumTopnBuffers) || CountW > SlotW) begin : g_bad_count
    $error("topn_fv: a %0d-bit slot count does not hold the buffers", CountW);
  end

  // The history is read as it stands after its shift at phase 0
  if (TokenPhase == '0 || ReleasePhase == '0) begin : g_bad_phase
    $error("topn_fv: the token or the release falls at phase 0");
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

  // Each release leaves as exactly one record or one drop, in order. Two
  // records can wait while a third is loaded behind an accepted trailer.
  always_comb begin
    if (rst_ni) begin
      assert (owed_q <= MaxOwed + OwedW'(last_q));
      assert (owed_q == '0 || tvalid);
      assert (!offer || emit_now || last_q);
      assert (!release_token || emit_now);
      assert (!(tvalid && !tlast) || sent_q < LastSent);
      assert (!(tvalid && tlast) || sent_q != '0);
    end
  end

  // Helper invariants
  always_comb begin
    if (rst_ni) begin
      assert (!pending || (busy_q && run_q));
      assert (run_q || (!tvalid && waiting_count == '0 && !busy_q));
      assert (age_ok == '1);
      assert (u_topn.u_pack.u_egress.due_q ==
              (u_topn.u_pack.u_egress.overdue & u_topn.u_pack.u_egress.needed));
      assert (due_ok == '1);
      assert (open_ok == '1);
      assert (!u_topn.u_pack.u_egress.blocked);
      assert (queue_ok);
      assert (sent_ok);
    end
  end

  // Narrow the cover search to runs without a clear, with the timer started
  // at once. This only shortens the search, because a state reached under
  // more constraints is reachable without them. The record task gives
  // candidates a pT only on the token's beat, so the sorter inserts two of
  // them at most, and the other tasks leave every event out, because the cut
  // and drop rules do not read the list.
`ifdef COVER
  always_comb begin
    assume (!pipe_clear_i);
    assume (sync_i);
`ifdef COVER_RECORD
    assume (token_now || (beat_data_i.lower.pt == '0 && beat_data_i.upper.pt == '0));
`else
    assume (!present_i);
`endif
  end
`endif

`ifdef COVER_RECORD
  // Reach the trailer of a whole record with entries
  always_comb begin
    if (rst_ni) begin
      cover (whole_sent);
    end
  end
`endif

`ifdef COVER_STALL
  // Reach a cut record's trailer and a drop, both under stall
  always_comb begin
    if (rst_ni) begin
      cover (cut_sent);
      cover (drop);
    end
  end
`endif

`ifdef COVER_WRAP
  // Stall the consumer from reset on, and reach a slot start whose count
  // equals that of the record held on the bus, and a cut of that record by
  // the slot
  logic [SlotW-1:0] send_slot;
  logic             held;

  assign send_slot = u_topn.u_pack.u_egress.send_slot_q;
  assign held = u_topn.u_pack.u_egress.out_valid_q && !u_topn.u_pack.u_egress.cut_q;

  always_comb begin
    assume (!tready_i);
    if (rst_ni) begin
      cover (held && slot_start && sched.slot == send_slot);
      cover (cut && sched.slot == send_slot);
    end
  end
`endif

`ifdef COVER_RESTART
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

  // Keep a beat on the bus until it is taken
  logic held_q;
  always_ff @(posedge clk_i) begin
    held_q <= rst_ni && tvalid && !tready_i;
  end

  always_comb begin
    if (rst_ni && held_q) begin
      assert (tvalid);
    end
  end
`else
  // Same checks in concurrent form for simulation
  a_owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= MaxOwed + OwedW'(last_q));

  a_owed_on_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q == '0 || tvalid);

  a_offer_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer |-> emit_now || last_q);

  a_token_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_token |-> emit_now);

  a_trailer_in_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tlast |-> sent_q < LastSent);

  a_trailer_after_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && tlast |-> sent_q != '0);

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready_i |=> tvalid);

  a_age_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_ok == '1);

  a_due_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_ok == '1);

  a_open_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_ok == '1);

  a_never_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_topn.u_pack.u_egress.blocked);

  a_queue_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);

  a_sent_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_ok);

  c_whole_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) whole_sent);

  c_cut_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_sent);

  c_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);
`endif

endmodule
