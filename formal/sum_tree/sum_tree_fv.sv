// Sum tree proof harness

module sum_tree_fv
  import ym_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pipe_clear_i,
    input ym_static_t    static_i,
    input ym_cand_beat_t beat_i,
    input logic          token_valid_i,
    input ym_token_t     token_i,
    input logic          jets_valid_i,
    input ym_ht_sums_t   jets_ht_i,
    input ym_cascade_t   cascade_i,
    input logic          watch_i
);

  localparam int unsigned AgeW = 8;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [AgeW-1:0] LastBeatAge = AgeW'(CandBeats - 1);
  localparam logic [AgeW-1:0] KeepAge = AgeW'(OffCandSums - OffCandOut - 1);
  localparam logic [AgeW-1:0] JetsAge = AgeW'(OffJets - OffCandOut);
  localparam logic [AgeW-1:0] LoadAge = JetsAge + 1'b1;
  localparam logic [AgeW-1:0] ContextAge = AgeW'(OffLocalSums - OffCandOut);
  localparam int unsigned MaxChainPos = 7;
  localparam int unsigned SetCand = 0;
  localparam int unsigned SetTrack = 1;
  localparam int unsigned CloseMax = CascadeWindowMax + (HopLatency + 1) * MaxChainPos;
  localparam logic [AgeW-1:0] ReportAgeMax = ContextAge + AgeW'(CloseMax + 3);

  typedef logic signed [SumXyW-1:0] sum_xy_t;

  // Only the jet fields that the sum tree reads, to keep the proof small
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    ym_ht_sums_t      ht;
  } fv_jets_t;
  typedef logic [SumPtW-1:0] sum_pt_t;

  fv_jets_t                jets;
  ym_cascade_t             cascade;
  ym_merge_t               merge;
  logic                    discard;

  logic                    init_q = 1'b1;
  logic                    settled_q = 1'b0;
  logic                    token_take;
  logic                    quiet_q;
  logic        [ AgeW-1:0] since_token_q;
  logic        [ AgeW-1:0] since_previous_q;
  logic                    jets_due;
  logic        [SlotW-1:0] token_slot_q;
  logic        [SlotW-1:0] previous_slot_q;
  logic                    watched_q;
  logic                    watching_q;
  logic        [ AgeW-1:0] age_q;
  logic        [SlotW-1:0] slot_q;
  logic                    vtx_missing_q;
  logic                    loaded_q;
  logic                    report_q;
  logic                    report_now;
  logic                    reported_q;
  ym_sums_t                beat_sums;
  ym_sums_t                beat_trk_sums;
  ym_sums_t                expect_q;
  ym_ht_sums_t             expect_ht_q;
  ym_sums_t                expect_trk_q;
  logic        [ AgeW-1:0] close_age;
  logic                    watch_start;

  ym_sum_tree #(
      .jets_t(fv_jets_t)
  ) u_sum_tree (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pipe_clear_i (pipe_clear_i),
      .static_i     (static_i),
      .beat_i       (beat_i),
      .token_valid_i(token_valid_i),
      .token_i      (token_i),
      .jets_i       (jets),
      .cascade_i    (cascade_i),
      .cascade_o    (cascade),
      .merge_o      (merge),
      .discard_o    (discard)
  );

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    settled_q <= rst_ni;
  end

  // Send the jets with the slot of the event whose jets are due
  always_comb begin
    jets.valid = jets_valid_i;
    jets.slot  = (since_token_q == JetsAge) ? token_slot_q : previous_slot_q;
    jets.ht    = jets_ht_i;
  end

  // Add the two candidates of a beat exactly
  always_comb begin
    beat_sums.px  = sum_xy_t'(beat_i.upper.px) + sum_xy_t'(beat_i.lower.px);
    beat_sums.py  = sum_xy_t'(beat_i.upper.py) + sum_xy_t'(beat_i.lower.py);
    beat_sums.sum = sum_pt_t'(beat_i.upper.pt) + sum_pt_t'(beat_i.lower.pt);
  end

  // Add the vertex candidates of a beat exactly
  always_comb begin
    beat_trk_sums = '0;
    if (beat_i.upper.vertex) begin
      beat_trk_sums.px  = sum_xy_t'(beat_i.upper.px);
      beat_trk_sums.py  = sum_xy_t'(beat_i.upper.py);
      beat_trk_sums.sum = sum_pt_t'(beat_i.upper.pt);
    end
    if (beat_i.lower.vertex) begin
      beat_trk_sums.px  = beat_trk_sums.px + sum_xy_t'(beat_i.lower.px);
      beat_trk_sums.py  = beat_trk_sums.py + sum_xy_t'(beat_i.lower.py);
      beat_trk_sums.sum = beat_trk_sums.sum + sum_pt_t'(beat_i.lower.pt);
    end
  end

  // Window close of the chain position, in cycles after the context load
  assign close_age = (static_i.chain_pos == '0) ? '0 :
      AgeW'(static_i.cascade_window) + AgeW'(HopLatency + 1) * AgeW'(static_i.chain_pos);

  // Count cycles since the last token taken and since the one before, whose
  // jets come after the next token. A clear loses both events, and a token in
  // the clear cycle is discarded.
  assign token_take = token_valid_i && !pipe_clear_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_token_q    <= AgeMax;
      since_previous_q <= AgeMax;
    end else if (pipe_clear_i) begin
      since_token_q    <= AgeMax;
      since_previous_q <= AgeMax;
    end else if (token_valid_i) begin
      since_token_q    <= AgeW'(1);
      since_previous_q <= (since_token_q == AgeMax) ? AgeMax : since_token_q + 1'b1;
    end else begin
      if (since_token_q != AgeMax) begin
        since_token_q <= since_token_q + 1'b1;
      end
      if (since_previous_q != AgeMax) begin
        since_previous_q <= since_previous_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      token_slot_q    <= token_i.slot;
      previous_slot_q <= token_slot_q;
    end
  end

  assign jets_due = since_token_q == JetsAge || since_previous_q == JetsAge;

  // Note the cycles from a clear to the next token taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= pipe_clear_i || (quiet_q && !token_take);
    end
  end

  // Follow one event from its token to its report, or to a clear that loses it.
  // The event before it is loaded while it accumulates, so the load is taken
  // by its age.
  assign watch_start = token_take && watch_i && !watched_q;
  assign report_now = loaded_q && !report_q && !reported_q && u_sum_tree.report.valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q     <= 1'b0;
      watching_q    <= 1'b0;
      age_q         <= '0;
      slot_q        <= '0;
      vtx_missing_q <= 1'b0;
      loaded_q      <= 1'b0;
      report_q      <= 1'b0;
      reported_q    <= 1'b0;
      expect_q      <= '0;
      expect_ht_q   <= '0;
      expect_trk_q  <= '0;
    end else if (watch_start) begin
      watched_q     <= 1'b1;
      watching_q    <= 1'b1;
      age_q         <= AgeW'(1);
      slot_q        <= token_i.slot;
      vtx_missing_q <= token_i.vtx_missing;
      loaded_q      <= 1'b0;
      report_q      <= 1'b0;
      reported_q    <= 1'b0;
      expect_q      <= beat_sums;
      expect_trk_q  <= beat_trk_sums;
    end else if (watching_q && pipe_clear_i) begin
      watching_q <= 1'b0;
      loaded_q   <= 1'b0;
      report_q   <= 1'b0;
      reported_q <= 1'b0;
    end else if (watching_q) begin
      age_q <= (age_q == AgeMax) ? age_q : age_q + 1'b1;
      if (age_q <= LastBeatAge) begin
        expect_q.px      <= expect_q.px + beat_sums.px;
        expect_q.py      <= expect_q.py + beat_sums.py;
        expect_q.sum     <= expect_q.sum + beat_sums.sum;
        expect_trk_q.px  <= expect_trk_q.px + beat_trk_sums.px;
        expect_trk_q.py  <= expect_trk_q.py + beat_trk_sums.py;
        expect_trk_q.sum <= expect_trk_q.sum + beat_trk_sums.sum;
      end
      if (age_q == JetsAge) begin
        expect_ht_q <= jets_ht_i;
      end
      if (u_sum_tree.load && age_q == LoadAge) begin
        loaded_q <= 1'b1;
      end
      report_q <= report_now;
      if (report_q) begin
        reported_q <= 1'b1;
      end
    end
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

  // Settings are static, and each event is 48 beats from its token, one token
  // per slot, with its jets 88 cycles after the token. After a clear, beats
  // and jets of the lost event may still come.
  always_comb begin
    assume (static_i.cascade_window <= 6'(CascadeWindowMax));
    if (!quiet_q) begin
      assume (beat_i.valid == (token_valid_i || (since_token_q <= LastBeatAge)));
      assume (jets_valid_i == jets_due);
    end
    if (token_valid_i) begin
      assume (beat_i.valid);
      assume (beat_i.first && beat_i.beat == '0);
      assume (since_token_q >= AgeW'(SlotCycles));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (static_i == $past(static_i));
    end
  end

  // Send nothing from a clear until a new event is taken
  always_comb begin
    if (rst_ni && quiet_q) begin
      assert (!merge.valid);
      assert (!cascade.valid);
      assert (!u_sum_tree.ctx_valid_q);
      assert (!u_sum_tree.pending_q);
      assert (!u_sum_tree.cand_valid_q);
      assert (!u_sum_tree.load_q);
    end
  end

  // Check the sums of the watched event when it is reported, and that its
  // vertex flag changes only with a merged partial
  always_comb begin
    if (rst_ni && report_q) begin
      assert (merge.valid);
      assert (merge.slot == slot_q);
      assert (merge.local_sums == expect_q);
      assert (merge.local_ht == expect_ht_q);
      assert (merge.local_trk == expect_trk_q);
      assert (merge.vtx_missing || !vtx_missing_q);
      assert (merge.vtx_missing == vtx_missing_q || merge.merged_partial);
    end
    if (rst_ni && watching_q && age_q > ReportAgeMax) begin
      assert (reported_q);
    end
  end

  // Reach a report of non-zero sums, and a clear that loses a loaded event
  always_comb begin
    if (rst_ni && report_q) begin
      cover (merge.local_sums.px != '0 && merge.local_sums.py != '0 && merge.local_sums.sum != '0 &&
             merge.local_ht.px != '0 && merge.local_ht.py != '0 && merge.local_ht.sum != '0 &&
             merge.local_trk.sum != '0 && merge.local_trk.sum != merge.local_sums.sum);
    end
    if (rst_ni) begin
      cover (watching_q && loaded_q && !reported_q && pipe_clear_i);
    end
  end

  // Steps of the accumulation, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_sum_tree.pending_q == (since_token_q >= 1 && since_token_q <= KeepAge));
      assert (!u_sum_tree.pending_q || u_sum_tree.count_q == 6'(since_token_q));
      assert (u_sum_tree.pair_valid_q == (since_token_q >= 1 && since_token_q <= LastBeatAge + 1));
      assert (u_sum_tree.pair_start_q == (since_token_q == 1));
      assert (since_previous_q == AgeMax ||
              int'(since_previous_q) >= int'(since_token_q) + int'(SlotCycles));
      assert (u_sum_tree.cand_valid_q == (since_token_q > KeepAge && since_token_q <= JetsAge ||
                                          since_previous_q > KeepAge && since_previous_q <= JetsAge));
      assert (u_sum_tree.load_q == (since_token_q == LoadAge || since_previous_q == LoadAge));
      assert (!u_sum_tree.ht_missing_q && !u_sum_tree.ctx_ht_missing_q);
      if (u_sum_tree.pending_q) begin
        assert (u_sum_tree.pending_event_q.slot == token_slot_q);
      end
      if (u_sum_tree.cand_valid_q) begin
        assert (u_sum_tree.cand_event_q.slot ==
                ((since_token_q > KeepAge && since_token_q <= JetsAge) ? token_slot_q :
                                                                         previous_slot_q));
        assert (u_sum_tree.cand_wait_q == ((since_token_q > KeepAge && since_token_q <= JetsAge) ?
                                           6'(since_token_q - KeepAge - 1'b1) :
                                           6'(since_previous_q - KeepAge - 1'b1)));
      end
    end
    if (rst_ni && settled_q) begin
      assert (u_sum_tree.close_q == 6'(close_age));
      assert (!u_sum_tree.held_valid_q || static_i.chain_pos != '0);
      if (u_sum_tree.ctx_valid_q) begin
        assert (u_sum_tree.ctx_age_q <= u_sum_tree.close_age + 1'b1);
      end
    end
    if (rst_ni && !watching_q) begin
      assert (!loaded_q && !report_q && !reported_q);
    end
    if (rst_ni && report_q) begin
      assert (loaded_q && !reported_q);
    end
    if (rst_ni && watching_q && !reported_q) begin
      assert (watched_q);
      assert (age_q == since_token_q || age_q == since_previous_q ||
              int'(age_q) >= int'(since_previous_q) + int'(SlotCycles) || age_q == AgeMax);
      if (age_q <= KeepAge) begin
        assert (u_sum_tree.pending_event_q.slot == slot_q);
        assert (u_sum_tree.pending_event_q.vtx_missing == vtx_missing_q);
      end
      if (age_q <= LastBeatAge + 1) begin
        assert (u_sum_tree.acc_next[SetCand] == expect_q);
        assert (u_sum_tree.acc_next[SetTrack] == expect_trk_q);
      end else if (age_q <= KeepAge) begin
        assert (u_sum_tree.acc_q[SetCand] == expect_q);
        assert (u_sum_tree.acc_q[SetTrack] == expect_trk_q);
      end else if (age_q <= LoadAge) begin
        assert (u_sum_tree.cand_sums_q == expect_q);
        assert (u_sum_tree.cand_trk_q == expect_trk_q);
        assert (u_sum_tree.cand_event_q.slot == slot_q);
        assert (u_sum_tree.cand_event_q.vtx_missing == vtx_missing_q);
      end
      if (age_q == LoadAge) begin
        assert (u_sum_tree.ht_q == expect_ht_q);
      end
      assert (loaded_q == (age_q > LoadAge));
      if (loaded_q && !report_q) begin
        assert (u_sum_tree.ctx_valid_q);
        assert (!u_sum_tree.ctx_merged_q);
        assert (u_sum_tree.ctx_local_q == expect_q);
        assert (u_sum_tree.ctx_ht_q == expect_ht_q);
        assert (u_sum_tree.ctx_trk_q == expect_trk_q);
        assert (u_sum_tree.ctx_event_q.slot == slot_q);
        assert (u_sum_tree.ctx_event_q.vtx_missing == vtx_missing_q);
        assert (u_sum_tree.ctx_age_q == 6'(age_q - ContextAge));
        assert (age_q <= ContextAge + close_age + AgeW'(1));
      end
      if (report_q) begin
        assert (age_q <= ContextAge + close_age + AgeW'(2));
      end
    end
  end
`else
  // Same checks in concurrent form for simulation
  a_local_sums_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_q |-> merge.valid && merge.slot == slot_q && merge.local_sums == expect_q &&
      merge.local_ht == expect_ht_q && merge.local_trk == expect_trk_q &&
      (merge.vtx_missing || !vtx_missing_q) &&
      (merge.vtx_missing == vtx_missing_q || merge.merged_partial));

  a_quiet_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_q |-> !merge.valid && !cascade.valid);

  a_local_sums_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watching_q && age_q > ReportAgeMax |-> reported_q);
`endif

endmodule
