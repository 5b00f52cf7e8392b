// Local sums and cascade merge

module ym_sum_tree
  import ym_pkg::*;
#(
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    parameter type token_t     = ym_pkg::ym_token_t,
    parameter type cascade_t   = ym_pkg::ym_cascade_t,
    parameter type merge_t     = ym_pkg::ym_merge_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       pipe_clear_i,
    // The shared structs carry fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ym_static_t static_i,
    input  cand_beat_t beat_i,
    input  logic       token_valid_i,
    input  token_t     token_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cascade_t   cascade_i,
    output cascade_t   cascade_o,
    output merge_t     merge_o,
    output logic       discard_o
);

  // The context is loaded in the cycle before C, counted from the first beat
  localparam int unsigned LoadCount = OffLocalSums - OffCandOut - 1;
  localparam int unsigned LoadCountW = $clog2(LoadCount + 1);

  // Windows reach W + 3k = 68 cycles, past the next event's C
  localparam int unsigned NumContexts = 2;
  localparam int unsigned MaxChainPos = 7;
  localparam int unsigned PosStep = HopLatency + 1;
  localparam int unsigned MaxClose = CascadeWindowMax + PosStep * MaxChainPos;
  localparam int unsigned AgeW = $clog2(MaxClose + 2);

  typedef logic [AgeW-1:0] age_t;
  typedef logic signed [SumXyW-1:0] sum_xy_t;
  typedef logic [SumPtW-1:0] sum_pt_t;

  typedef struct packed {
    ym_sums_t sums;
    logic     overflow;
  } sat_sums_t;

  typedef struct packed {
    logic signed [PxW:0] px;
    logic signed [PxW:0] py;
    logic [PtW:0]        pt;
  } pair_t;

  typedef struct packed {
    logic [EventW-1:0] event_num;
    ym_sums_t          sums;
    logic              incomplete;
    logic              saturated;
  } partial_t;

  typedef struct packed {
    logic              locked;
    logic [EventW-1:0] event_num;
    logic [SlotW-1:0]  slot;
  } event_t;

  // Add two sums, saturating each at the largest value of its sign
  function automatic sat_sums_t add_saturating(input ym_sums_t a, input ym_sums_t b);
    sat_sums_t              result;
    logic signed [SumXyW:0] px;
    logic signed [SumXyW:0] py;
    logic        [SumPtW:0] pt;
    px = {a.px[SumXyW-1], a.px} + {b.px[SumXyW-1], b.px};
    py = {a.py[SumXyW-1], a.py} + {b.py[SumXyW-1], b.py};
    pt = {1'b0, a.sum} + {1'b0, b.sum};
    result.overflow = 1'b0;
    result.sums.px = px[SumXyW-1:0];
    result.sums.py = py[SumXyW-1:0];
    result.sums.sum = pt[SumPtW-1:0];
    if (px[SumXyW] != px[SumXyW-1]) begin
      result.sums.px  = px[SumXyW] ? {1'b1, {(SumXyW - 1) {1'b0}}} : {1'b0, {(SumXyW - 1) {1'b1}}};
      result.overflow = 1'b1;
    end
    if (py[SumXyW] != py[SumXyW-1]) begin
      result.sums.py  = py[SumXyW] ? {1'b1, {(SumXyW - 1) {1'b0}}} : {1'b0, {(SumXyW - 1) {1'b1}}};
      result.overflow = 1'b1;
    end
    if (pt[SumPtW]) begin
      result.sums.sum = '1;
      result.overflow = 1'b1;
    end
    return result;
  endfunction

  // Settings
  logic                        head_q;
  age_t                        close_q;

  // Accumulation
  logic                        token_take;
  logic                        beat_take;
  logic                        pair_valid_q;
  logic                        pair_start_q;
  pair_t                       pair_q;
  ym_sums_t                    acc_next;
  ym_sums_t                    pair_sums;
  ym_sums_t                    acc_q;
  logic                        pending_q;
  logic      [ LoadCountW-1:0] count_q;
  event_t                      pending_event_q;
  logic                        load;
  logic                        load_sel_q;

  // Contexts
  logic      [NumContexts-1:0] ctx_valid_q;
  age_t      [NumContexts-1:0] ctx_age_q;
  event_t    [NumContexts-1:0] ctx_event_q;
  ym_sums_t  [NumContexts-1:0] ctx_local_q;
  logic      [NumContexts-1:0] ctx_merged_q;

  // Partial input
  logic                        arrive;
  logic                        in_valid_q;
  partial_t                    in_q;
  logic      [NumContexts-1:0] in_window_q;

  // Hold register
  logic                        held_valid_q;
  partial_t                    held_q;
  logic      [NumContexts-1:0] opening;
  logic                        resolve;
  logic      [NumContexts-1:0] held_hit;
  logic                        held_valid_next;
  logic      [     EventW-1:0] held_event_next;
  logic      [NumContexts-1:0] opening_next;
  logic      [NumContexts-1:0] held_hit_next;
  logic      [NumContexts-1:0] held_hit_q;
  logic                        held_discard;
  logic                        hold_free;
  logic                        stray;
  logic                        hold_load;
  logic                        stray_discard;

  // Merge
  logic                        older;
  logic      [NumContexts-1:0] can_take;
  logic      [NumContexts-1:0] take_in;
  logic      [NumContexts-1:0] take;
  partial_t  [NumContexts-1:0] source;
  sat_sums_t [NumContexts-1:0] merged;
  age_t      [NumContexts-1:0] close_age;
  logic      [NumContexts-1:0] closing;
  logic      [NumContexts-1:0] close_forward;

  // Outputs
  cascade_t  [NumContexts-1:0] forward;
  logic                        first_ctx;
  logic                        skid_valid_q;
  cascade_t                    skid_q;
  merge_t    [NumContexts-1:0] report;
  logic                        first_report;
  logic                        report_skid_valid_q;
  merge_t                      report_skid_q;

  // Register the chain position and window close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= 1'b1;
      close_q <= '0;
    end else begin
      head_q <= static_i.chain_pos == '0;
      close_q <= (static_i.chain_pos == '0) ? '0 :
          age_t'(static_i.cascade_window) + age_t'(PosStep) * age_t'(static_i.chain_pos);
    end
  end

  // Take beats only from a token to the load, and nothing in the clear cycle
  assign token_take = token_valid_i && !pipe_clear_i;
  assign beat_take  = beat_i.valid && !pipe_clear_i && (token_valid_i || pending_q);

  // Add the two candidates of a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_start_q <= 1'b0;
    end else begin
      pair_valid_q <= beat_take;
      pair_start_q <= token_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      pair_q.px <= (PxW + 1)'(beat_i.upper.px) + (PxW + 1)'(beat_i.lower.px);
      pair_q.py <= (PxW + 1)'(beat_i.upper.py) + (PxW + 1)'(beat_i.lower.py);
      pair_q.pt <= (PtW + 1)'(beat_i.upper.pt) + (PtW + 1)'(beat_i.lower.pt);
    end
  end

  // Accumulate the event, restarting at its first beat
  always_comb begin
    pair_sums.px  = sum_xy_t'(pair_q.px);
    pair_sums.py  = sum_xy_t'(pair_q.py);
    pair_sums.sum = sum_pt_t'(pair_q.pt);
  end

  always_comb begin
    acc_next = acc_q;
    if (pair_start_q) begin
      acc_next = pair_sums;
    end else begin
      acc_next.px  = acc_q.px + pair_sums.px;
      acc_next.py  = acc_q.py + pair_sums.py;
      acc_next.sum = acc_q.sum + pair_sums.sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (pair_valid_q) begin
      acc_q <= acc_next;
    end
  end

  // Time the load from the token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (pipe_clear_i) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (token_valid_i) begin
      pending_q <= 1'b1;
      count_q   <= LoadCountW'(1);
    end else if (load) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (pending_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      pending_event_q <= '{
          locked: token_i.locked,
          event_num: token_i.event_num,
          slot: token_i.slot
      };
    end
  end

  assign load   = pending_q && count_q == LoadCountW'(LoadCount) && !pipe_clear_i;

  // Register the partial and the windows it can meet
  assign arrive = cascade_i.valid && !head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_window_q <= '0;
    end else begin
      in_valid_q <= arrive;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        in_window_q[c] <= ctx_valid_q[c] && ctx_age_q[c] <= close_q && !pipe_clear_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      in_q <= '{
          event_num: cascade_i.event_num,
          sums: cascade_i.sums,
          incomplete: cascade_i.incomplete,
          saturated: cascade_i.saturated
      };
    end
  end

  // Settle the held partial when a locked event reaches C, in the same stage
  // as a partial arriving at C. The held one counts as the earlier arrival: it
  // merges first, and the register it frees can take the other.
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      opening[c] = ctx_valid_q[c] && ctx_age_q[c] == age_t'(1) && ctx_event_q[c].locked;
    end
    held_hit     = held_hit_q;
    resolve      = held_valid_q && |opening;
    held_discard = resolve && !(|held_hit);
  end

  // Match the arrival to an open window by event number, the older event first
  assign older = load_sel_q;

  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      can_take[c] = in_valid_q && in_window_q[c] && in_q.event_num == ctx_event_q[c].event_num &&
          ctx_event_q[c].locked && !ctx_merged_q[c] && !held_hit[c];
    end
    take_in = '0;
    if (can_take[older]) begin
      take_in[older] = 1'b1;
    end else begin
      take_in[!older] = can_take[!older];
    end
    take = take_in | held_hit;
  end

  // Hold an unmatched arrival if the register is free, else discard it
  assign hold_free = !held_valid_q || resolve;
  assign stray = in_valid_q && !(|take_in);
  assign hold_load = stray && hold_free;
  assign stray_discard = stray && !hold_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (hold_load) begin
      held_valid_q <= 1'b1;
    end else if (resolve) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      held_q <= in_q;
    end
  end

  // Match the held partial a cycle ahead, from the next state of the hold
  // register and of the windows. The match steers every adder of the merge, so
  // it must come straight from a register.
  always_comb begin
    held_valid_next = hold_load || (held_valid_q && !resolve);
    held_event_next = hold_load ? in_q.event_num : held_q.event_num;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      opening_next[c] = !pipe_clear_i && !(load && load_sel_q == c[0]) && ctx_valid_q[c] &&
          ctx_age_q[c] == '0 && ctx_event_q[c].locked;
      held_hit_next[c] = held_valid_next && opening_next[c] &&
          held_event_next == ctx_event_q[c].event_num;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_hit_q <= '0;
    end else begin
      held_hit_q <= held_hit_next;
    end
  end

  // Add the partial to the local sums of each context
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      source[c] = held_hit[c] ? held_q : in_q;
      merged[c] = add_saturating(ctx_local_q[c], source[c].sums);
    end
  end

  // Find the contexts whose window closed in the cycle before. An unlocked
  // event has no window and closes at once.
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      close_age[c] = ctx_event_q[c].locked ? close_q : '0;
      closing[c] = ctx_valid_q[c] && ctx_age_q[c] == close_age[c] + 1'b1;
      close_forward[c] = closing[c] && ctx_event_q[c].locked && !ctx_merged_q[c] && !take[c];
    end
  end

  // Load, merge and retire contexts. A clear returns them to idle. The
  // partial registered in the clear cycle arrived before it, so it still
  // meets the windows as they were, and only what it would send after the
  // clear is suppressed at the outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_sel_q   <= 1'b0;
      ctx_valid_q  <= '0;
      ctx_age_q    <= '0;
      ctx_merged_q <= '0;
    end else if (pipe_clear_i) begin
      load_sel_q   <= 1'b0;
      ctx_valid_q  <= '0;
      ctx_age_q    <= '0;
      ctx_merged_q <= '0;
    end else begin
      if (load) begin
        load_sel_q <= !load_sel_q;
      end
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (load && load_sel_q == c[0]) begin
          ctx_valid_q[c]  <= 1'b1;
          ctx_age_q[c]    <= '0;
          ctx_merged_q[c] <= 1'b0;
        end else begin
          if (ctx_valid_q[c]) begin
            ctx_age_q[c] <= ctx_age_q[c] + 1'b1;
          end
          if (closing[c]) begin
            ctx_valid_q[c] <= 1'b0;
          end
          if (take[c]) begin
            ctx_merged_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (load && load_sel_q == c[0]) begin
        ctx_event_q[c] <= pending_event_q;
        ctx_local_q[c] <= acc_q;
      end
    end
  end

  // Forward merged sums h cycles after the partial, local sums after the close
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      forward[c] = '0;
      forward[c].event_num = ctx_event_q[c].event_num;
      if (take[c]) begin
        forward[c].valid      = 1'b1;
        forward[c].sums       = merged[c].sums;
        forward[c].incomplete = source[c].incomplete;
        forward[c].saturated  = source[c].saturated || merged[c].overflow;
      end else if (close_forward[c]) begin
        forward[c].valid      = 1'b1;
        forward[c].sums       = ctx_local_q[c];
        forward[c].incomplete = !head_q;
      end
    end
    first_ctx = forward[older].valid ? older : !older;
  end

  // Windows overlap when W + 3k exceeds 63, so both events can forward in one
  // cycle. The older event goes first and the newer one follows a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cascade_o    <= '0;
      skid_valid_q <= 1'b0;
      skid_q       <= '0;
    end else begin
      skid_valid_q <= forward[0].valid && forward[1].valid && !pipe_clear_i;
      skid_q       <= forward[!first_ctx];
      if (pipe_clear_i) begin
        cascade_o <= '0;
      end else if (skid_valid_q) begin
        cascade_o <= skid_q;
      end else begin
        cascade_o <= forward[first_ctx];
      end
    end
  end

  // Report each event once, h cycles after its merge or else after its close
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      report[c]            = '0;
      report[c].valid      = take[c] || (closing[c] && !ctx_merged_q[c]);
      report[c].slot       = ctx_event_q[c].slot;
      report[c].local_sums = ctx_local_q[c];
      report[c].merged     = ctx_local_q[c];
      report[c].incomplete = ctx_event_q[c].locked && !head_q;
      report[c].head       = head_q;
      if (take[c]) begin
        report[c].merged         = merged[c].sums;
        report[c].merged_partial = 1'b1;
        report[c].incomplete     = source[c].incomplete;
        report[c].saturated      = source[c].saturated || merged[c].overflow;
      end
    end
    first_report = report[older].valid ? older : !older;
  end

  // The reports of two events in one cycle leave in the same order as their
  // forwards. The fields hold between reports to keep the MET unit's inputs
  // free of unknowns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_o             <= '0;
      report_skid_valid_q <= 1'b0;
      report_skid_q       <= '0;
      discard_o           <= 1'b0;
    end else begin
      report_skid_valid_q <= report[0].valid && report[1].valid && !pipe_clear_i;
      report_skid_q       <= report[!first_report];
      if (pipe_clear_i) begin
        merge_o.valid <= 1'b0;
      end else if (report_skid_valid_q) begin
        merge_o <= report_skid_q;
      end else begin
        merge_o.valid <= report[first_report].valid;
        if (report[first_report].valid) begin
          merge_o <= report[first_report];
        end
      end
      discard_o <= held_discard || stray_discard;
    end
  end

  // Checks

`ifndef SYNTHESIS
  logic [NumContexts-1:0] forwarded_q;
  logic [NumContexts-1:0] forward_now;
  ym_sums_t [NumContexts-1:0] expect_sums;
  logic [NumContexts-1:0] reported_q;

  // Note which contexts have sent their partial on
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      forward_now[c] = close_forward[c] || take[c];
      expect_sums[c].px = ctx_local_q[c].px + source[c].sums.px;
      expect_sums[c].py = ctx_local_q[c].py + source[c].sums.py;
      expect_sums[c].sum = ctx_local_q[c].sum + source[c].sums.sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      reported_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (load && load_sel_q == c[0]) begin
          forwarded_q[c] <= 1'b0;
          reported_q[c]  <= 1'b0;
        end else begin
          if (forward_now[c]) begin
            forwarded_q[c] <= 1'b1;
          end
          if (report[c].valid) begin
            reported_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  a_token_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pipe_clear_i, token_valid_i, beat_i.valid, cascade_i.valid}
  ));

  a_token_with_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> beat_i.valid && beat_i.first);

  a_one_event_accumulating :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_i |-> !pending_q);

  a_accumulator_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_valid_q && pair_start_q |=> acc_q == $past(
      pair_sums
  ));

  a_context_free_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !ctx_valid_q[load_sel_q]);

  a_merged_cleared_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |=> !ctx_merged_q[!load_sel_q] && ctx_age_q[!load_sel_q] == '0);

  a_one_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_discard && stray_discard));

  a_one_source_per_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_in & held_hit) == '0);

  a_one_window_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(opening));

  a_held_settled_at_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve && !hold_load |=> !held_valid_q);

  a_held_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q && !resolve |=> held_valid_q && $stable(
      held_q
  ));

  a_head_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_q |-> !in_valid_q);

  a_skid_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q |-> !forward[0].valid && !forward[1].valid);

  a_clear_drops_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> ctx_valid_q == '0 && !load_sel_q && !pending_q && !pair_valid_q &&
      !skid_valid_q && !report_skid_valid_q);

  a_nothing_sent_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> !cascade_o.valid && !merge_o.valid);

  a_report_skid_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_skid_valid_q |-> !report[0].valid && !report[1].valid);

  for (genvar c = 0; c < NumContexts; c++) begin : g_context_checks
    a_held_hit_early :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_hit_q[c] == (held_valid_q && opening[c] && held_q.event_num == ctx_event_q[c].event_num));

    a_one_forward_per_locked_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        closing[c] && ctx_event_q[c].locked |-> forwarded_q[c] || forward_now[c]);

    a_one_report_per_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) report[c].valid |-> !reported_q[c]);

    a_reported_by_close :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        closing[c] |-> reported_q[c] || report[c].valid);

    a_no_second_forward :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        forward_now[c] |-> !forwarded_q[c] && ctx_event_q[c].locked);

    a_merged_is_local_plus_partial :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take[c] && !merged[c].overflow |-> report[c].merged == expect_sums[c]);

    a_overflow_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take[c] && merged[c].overflow |-> report[c].saturated);
  end
`endif

endmodule
