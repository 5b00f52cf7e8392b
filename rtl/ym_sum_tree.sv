// Local sums and cascade merge

module ym_sum_tree
  import ym_pkg::*;
#(
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    parameter type token_t     = ym_pkg::ym_token_t,
    parameter type cascade_t   = ym_pkg::ym_cascade_t,
    parameter type merge_t     = ym_pkg::ym_merge_t,
    parameter type jets_t      = ym_pkg::ym_jets_t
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
    input  jets_t      jets_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cascade_t   cascade_i,
    output cascade_t   cascade_o,
    output merge_t     merge_o,
    output logic       discard_o
);

  // The candidate sums are kept in the cycle before they are due, counted
  // from the first beat
  localparam int unsigned KeepCount = OffCandSums - OffCandOut - 1;
  localparam int unsigned KeepCountW = $clog2(KeepCount + 1);
  localparam int unsigned JetsWait = OffJets - OffCandSums;
  localparam int unsigned WaitW = $clog2(JetsWait + 1);

  localparam int unsigned MaxChainPos = 7;
  localparam int unsigned PosStep = HopLatency + 1;
  localparam int unsigned MaxClose = CascadeWindowMax + PosStep * MaxChainPos;
  localparam int unsigned AgeW = $clog2(MaxClose + 2);

  // One instance's calibrated HT and MHT stay below 2^23: 96 candidates of
  // pT 16383 at the largest factor 4095/1024, and half an LSB of rounding for
  // each of the eight jets
  localparam int unsigned LocalHtW = 23;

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
    logic signed [PxW-1:0] px;
    logic signed [PxW-1:0] py;
    logic [PtW-1:0]        pt;
  } lane_t;

  // Sets summed side by side, every candidate and those with the vertex bit
  localparam int unsigned SetCand = 0;
  localparam int unsigned SetTrack = 1;
  localparam int unsigned NumSets = 2;

  typedef struct packed {
    ym_sums_t    sums;
    ym_ht_sums_t ht;
    ym_sums_t    trk;
    logic        incomplete;
    logic        saturated;
    logic        trk_saturated;
    logic        vtx_missing;
  } payload_t;

  typedef struct packed {
    logic [EventW-1:0] event_num;
    payload_t          payload;
  } partial_t;

  typedef struct packed {
    logic              locked;
    logic [EventW-1:0] event_num;
    logic [SlotW-1:0]  slot;
    logic              vtx_missing;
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

  // Add the two members of a beat
  function automatic pair_t add_pair(input lane_t upper, input lane_t lower);
    pair_t pair;
    pair.px = (PxW + 1)'(upper.px) + (PxW + 1)'(lower.px);
    pair.py = (PxW + 1)'(upper.py) + (PxW + 1)'(lower.py);
    pair.pt = (PtW + 1)'(upper.pt) + (PtW + 1)'(lower.pt);
    return pair;
  endfunction

  // Add two sums at their own widths
  function automatic ym_sums_t add_sums(input ym_sums_t a, input ym_sums_t b);
    ym_sums_t result;
    result.px  = a.px + b.px;
    result.py  = a.py + b.py;
    result.sum = a.sum + b.sum;
    return result;
  endfunction

  // Add two HT sums, which never leave their width
  function automatic ym_ht_sums_t add_ht(input ym_ht_sums_t a, input ym_ht_sums_t b);
    ym_ht_sums_t result;
    result.px  = a.px + b.px;
    result.py  = a.py + b.py;
    result.sum = a.sum + b.sum;
    return result;
  endfunction

  // Add a pair to the running sums, or restart with it
  function automatic ym_sums_t accumulate(input ym_sums_t acc, input ym_sums_t pair,
                                          input logic start);
    return start ? pair : add_sums(acc, pair);
  endfunction

  // Settings
  logic                         head;
  age_t                         close_q;

  // Accumulation
  logic                         token_take;
  logic                         beat_take;
  lane_t       [   NumSets-1:0] upper_lane;
  lane_t       [   NumSets-1:0] lower_lane;
  logic                         pair_valid_q;
  logic                         pair_start_q;
  pair_t       [   NumSets-1:0] pair_q;
  ym_sums_t    [   NumSets-1:0] pair_sums;
  ym_sums_t    [   NumSets-1:0] acc_next;
  ym_sums_t    [   NumSets-1:0] acc_q;
  logic                         pending_q;
  logic        [KeepCountW-1:0] count_q;
  event_t                       pending_event_q;
  logic                         keep;

  // Candidate sums waiting for the jets
  logic                         cand_valid_q;
  logic        [     WaitW-1:0] cand_wait_q;
  event_t                       cand_event_q;
  ym_sums_t                     cand_sums_q;
  ym_sums_t                     cand_trk_q;
  logic                         jets_due;
  logic                         jets_take;
  logic                         load_q;
  ym_ht_sums_t                  ht_q;
  logic                         ht_missing_q;
  logic                         ctx_ht_missing_q;
  logic                         load;

  // Context
  logic                         ctx_valid_q;
  age_t                         ctx_age_q;
  event_t                       ctx_event_q;
  ym_sums_t                     ctx_local_q;
  ym_ht_sums_t                  ctx_ht_q;
  ym_sums_t                     ctx_trk_q;
  logic                         ctx_merged_q;

  // Partial input
  logic                         in_valid_q;
  logic                         arrived;
  partial_t                     in_q;
  logic                         in_window_q;

  // Hold register
  logic                         held_valid_q;
  partial_t                     held_q;
  logic                         opening;
  logic                         resolve;
  logic                         held_valid_next;
  logic        [    EventW-1:0] held_event_next;
  logic                         opening_next;
  logic                         held_hit_q;
  logic                         held_discard;
  logic                         hold_free;
  logic                         stray;
  logic                         hold_load;
  logic                         stray_discard;

  // Merge
  logic                         take_in;
  logic                         take;
  payload_t                     source;
  sat_sums_t                    merged;
  ym_ht_sums_t                  merged_ht;
  sat_sums_t                    merged_trk;
  age_t                         close_age;
  logic                         closing;
  logic                         close_forward;

  // Outputs
  cascade_t                     forward;
  merge_t                       report;

  // Decode the chain position straight from its register. A static write
  // applies to the partials of its own access cycle, which are judged here a
  // cycle later, when the register already holds the new value.
  assign head = static_i.chain_pos == '0;

  // Register the window close. It is used only by an open context, and a
  // static write never meets one, so it can trail the register by a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
    end else begin
      close_q <= (static_i.chain_pos == '0) ? '0 :
          age_t'(static_i.cascade_window) + age_t'(PosStep) * age_t'(static_i.chain_pos);
    end
  end

  // Take beats only from a token to the keep, and nothing in the clear cycle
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

  // Select the members of each set
  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      upper_lane[set] = '{px: beat_i.upper.px, py: beat_i.upper.py, pt: beat_i.upper.pt};
      lower_lane[set] = '{px: beat_i.lower.px, py: beat_i.lower.py, pt: beat_i.lower.pt};
    end
    if (!beat_i.upper.vertex) begin
      upper_lane[SetTrack] = '0;
    end
    if (!beat_i.lower.vertex) begin
      lower_lane[SetTrack] = '0;
    end
  end

  // Register the pair of each set
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        pair_q[set] <= add_pair(upper_lane[set], lower_lane[set]);
      end
    end
  end

  // Accumulate the event, restarting at its first beat
  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      pair_sums[set] = '{
          px: sum_xy_t'(pair_q[set].px),
          py: sum_xy_t'(pair_q[set].py),
          sum: sum_pt_t'(pair_q[set].pt)
      };
      acc_next[set] = accumulate(acc_q[set], pair_sums[set], pair_start_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (pair_valid_q) begin
      acc_q <= acc_next;
    end
  end

  // Time the keep from the token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (pipe_clear_i) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (token_valid_i) begin
      pending_q <= 1'b1;
      count_q   <= KeepCountW'(1);
    end else if (keep) begin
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
          slot: token_i.slot,
          vtx_missing: token_i.vtx_missing
      };
    end
  end

  assign keep = pending_q && count_q == KeepCountW'(KeepCount) && !pipe_clear_i;

  // Keep the candidate and track sums until the jets of the event come. The
  // next token restarts the accumulators before then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_wait_q  <= '0;
    end else if (pipe_clear_i) begin
      cand_valid_q <= 1'b0;
      cand_wait_q  <= '0;
    end else if (keep) begin
      cand_valid_q <= 1'b1;
      cand_wait_q  <= '0;
    end else if (jets_due) begin
      cand_valid_q <= 1'b0;
      cand_wait_q  <= '0;
    end else if (cand_valid_q) begin
      cand_wait_q <= cand_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep) begin
      cand_event_q <= pending_event_q;
      cand_sums_q  <= acc_q[SetCand];
      cand_trk_q   <= acc_q[SetTrack];
    end
  end

  // Load the context in the cycle before C whether or not the jets came. HT
  // sums are taken only from the jets of the waiting event in their own cycle,
  // so jets that an upset removed or moved leave the HT at zero and mark the
  // event incomplete instead of lending it another event's HT.
  assign jets_due  = cand_valid_q && cand_wait_q == WaitW'(JetsWait) && !pipe_clear_i;
  assign jets_take = jets_due && jets_i.valid && jets_i.slot == cand_event_q.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q       <= 1'b0;
      ht_missing_q <= 1'b0;
    end else begin
      load_q       <= jets_due;
      ht_missing_q <= jets_due && !jets_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jets_due) begin
      ht_q <= jets_take ? jets_i.ht : '0;
    end
  end

  assign load = load_q && !pipe_clear_i;

  // Register every partial and whether the window is open
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_window_q <= 1'b0;
    end else begin
      in_valid_q  <= cascade_i.valid;
      in_window_q <= ctx_valid_q && ctx_age_q <= close_q && !pipe_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cascade_i.valid) begin
      in_q <= '{
          event_num: cascade_i.event_num,
          payload: '{
              sums: cascade_i.sums,
              ht: cascade_i.ht,
              trk: cascade_i.trk,
              incomplete: cascade_i.incomplete,
              saturated: cascade_i.saturated,
              trk_saturated: cascade_i.trk_saturated,
              vtx_missing: cascade_i.vtx_missing
          }
      };
    end
  end

  // Drop the partial when the instance is the head
  assign arrived = in_valid_q && !head;

  // Settle the held partial when a locked event reaches C, in the same stage
  // as a partial arriving at C. The held one counts as the earlier arrival: it
  // merges first, and the register it frees can take the other. A head never
  // matches, so a partial held from before it became the head is discarded.
  assign opening = ctx_valid_q && ctx_age_q == age_t'(1) && ctx_event_q.locked;
  assign resolve = held_valid_q && opening;
  assign held_discard = resolve && !held_hit_q;

  // Match the arrival to the open window by event number
  assign take_in = arrived && in_window_q && in_q.event_num == ctx_event_q.event_num &&
      ctx_event_q.locked && !ctx_merged_q && !held_hit_q;
  assign take = take_in || held_hit_q;

  // Hold an unmatched arrival if the register is free, else discard it
  assign hold_free = !held_valid_q || resolve;
  assign stray = arrived && !take_in;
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
  // register and of the window. The match steers every adder of the merge, so
  // it must come straight from a register.
  assign held_valid_next = hold_load || (held_valid_q && !resolve);
  assign held_event_next = hold_load ? in_q.event_num : held_q.event_num;
  assign opening_next = !pipe_clear_i && ctx_valid_q && ctx_age_q == '0 && ctx_event_q.locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_hit_q <= 1'b0;
    end else begin
      held_hit_q <= held_valid_next && opening_next && !head &&
          held_event_next == ctx_event_q.event_num;
    end
  end

  // Add the partial to the three local sets. The HT sums are wide enough for
  // the whole chain and are added without saturation.
  assign source = held_hit_q ? held_q.payload : in_q.payload;
  assign merged = add_saturating(ctx_local_q, source.sums);
  assign merged_ht = add_ht(ctx_ht_q, source.ht);
  assign merged_trk = add_saturating(ctx_trk_q, source.trk);

  // Close the window in the cycle after it. An unlocked event has no window
  // and closes at once.
  assign close_age = ctx_event_q.locked ? close_q : '0;
  assign closing = ctx_valid_q && ctx_age_q == close_age + 1'b1;
  assign close_forward = closing && ctx_event_q.locked && !ctx_merged_q && !take;

  // Load, merge and retire the context. A clear returns it to idle. The
  // partial registered in the clear cycle arrived before it, so it still
  // meets the window as it was, and only what it would send after the clear
  // is suppressed at the outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q      <= 1'b0;
      ctx_age_q        <= '0;
      ctx_merged_q     <= 1'b0;
      ctx_ht_missing_q <= 1'b0;
    end else if (pipe_clear_i) begin
      ctx_valid_q      <= 1'b0;
      ctx_age_q        <= '0;
      ctx_merged_q     <= 1'b0;
      ctx_ht_missing_q <= 1'b0;
    end else if (load) begin
      ctx_valid_q      <= 1'b1;
      ctx_age_q        <= '0;
      ctx_merged_q     <= 1'b0;
      ctx_ht_missing_q <= ht_missing_q;
    end else if (ctx_valid_q) begin
      ctx_age_q <= ctx_age_q + 1'b1;
      if (closing) begin
        ctx_valid_q <= 1'b0;
      end
      if (take) begin
        ctx_merged_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_event_q <= cand_event_q;
      ctx_local_q <= cand_sums_q;
      ctx_ht_q    <= ht_q;
      ctx_trk_q   <= cand_trk_q;
    end
  end

  // Forward merged sums h cycles after the partial, local sums after the close
  always_comb begin
    forward = '0;
    forward.event_num = ctx_event_q.event_num;
    if (take) begin
      forward.valid         = 1'b1;
      forward.sums          = merged.sums;
      forward.ht            = merged_ht;
      forward.trk           = merged_trk.sums;
      forward.incomplete    = source.incomplete || ctx_ht_missing_q;
      forward.saturated     = source.saturated || merged.overflow;
      forward.trk_saturated = source.trk_saturated || merged_trk.overflow;
      forward.vtx_missing   = source.vtx_missing || ctx_event_q.vtx_missing;
    end else if (close_forward) begin
      forward.valid       = 1'b1;
      forward.sums        = ctx_local_q;
      forward.ht          = ctx_ht_q;
      forward.trk         = ctx_trk_q;
      forward.incomplete  = !head || ctx_ht_missing_q;
      forward.vtx_missing = ctx_event_q.vtx_missing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cascade_o <= '0;
    end else if (pipe_clear_i) begin
      cascade_o <= '0;
    end else begin
      cascade_o <= forward;
    end
  end

  // Report each event once, h cycles after its merge or else after its close
  always_comb begin
    report             = '0;
    report.valid       = take || (closing && !ctx_merged_q);
    report.slot        = ctx_event_q.slot;
    report.local_sums  = ctx_local_q;
    report.merged      = ctx_local_q;
    report.local_ht    = ctx_ht_q;
    report.merged_ht   = ctx_ht_q;
    report.local_trk   = ctx_trk_q;
    report.merged_trk  = ctx_trk_q;
    report.incomplete  = ctx_event_q.locked && (!head || ctx_ht_missing_q);
    report.vtx_missing = ctx_event_q.vtx_missing;
    report.head        = head;
    if (take) begin
      report.merged         = merged.sums;
      report.merged_ht      = merged_ht;
      report.merged_trk     = merged_trk.sums;
      report.merged_partial = 1'b1;
      report.incomplete     = source.incomplete || ctx_ht_missing_q;
      report.saturated      = source.saturated || merged.overflow;
      report.trk_saturated  = source.trk_saturated || merged_trk.overflow;
      report.vtx_missing    = source.vtx_missing || ctx_event_q.vtx_missing;
    end
  end

  // Keep the fields between reports so that the MET unit never sees unknowns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_o   <= '0;
      discard_o <= 1'b0;
    end else begin
      if (pipe_clear_i) begin
        merge_o.valid <= 1'b0;
      end else begin
        merge_o.valid <= report.valid;
        if (report.valid) begin
          merge_o <= report;
        end
      end
      discard_o <= held_discard || stray_discard;
    end
  end

  // Checks

`ifndef SYNTHESIS
  typedef struct packed {
    logic signed [HtSumXyW:0] px;
    logic signed [HtSumXyW:0] py;
    logic [HtSumPtW:0]        sum;
  } wide_ht_t;

  // Widen HT sums by one bit, so that a sum past the width shows
  function automatic wide_ht_t widen_ht(input ym_ht_sums_t value);
    wide_ht_t result;
    result.px  = {value.px[HtSumXyW-1], value.px};
    result.py  = {value.py[HtSumXyW-1], value.py};
    result.sum = {1'b0, value.sum};
    return result;
  endfunction

  function automatic logic local_ht_fits(input ym_ht_sums_t value);
    wide_ht_t wide;
    wide = widen_ht(value);
    return wide.sum < 2 ** LocalHtW && wide.px < 2 ** LocalHtW && wide.px > -(2 ** LocalHtW) &&
        wide.py < 2 ** LocalHtW && wide.py > -(2 ** LocalHtW);
  endfunction

  logic     forwarded_q;
  logic     reported_q;
  logic     forward_now;
  ym_sums_t expect_sums;
  wide_ht_t expect_ht;
  wide_ht_t reported_ht;
  ym_sums_t expect_trk;

  // Note the expected merges and whether the context has sent its partial and report
  always_comb begin
    wide_ht_t local_ht;
    wide_ht_t partial_ht;
    forward_now   = close_forward || take;
    expect_sums   = add_sums(ctx_local_q, source.sums);
    local_ht      = widen_ht(ctx_ht_q);
    partial_ht    = widen_ht(source.ht);
    expect_ht.px  = local_ht.px + partial_ht.px;
    expect_ht.py  = local_ht.py + partial_ht.py;
    expect_ht.sum = local_ht.sum + partial_ht.sum;
    reported_ht   = widen_ht(report.merged_ht);
    expect_trk    = add_sums(ctx_trk_q, source.trk);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= 1'b0;
      reported_q  <= 1'b0;
    end else begin
      if (load) begin
        forwarded_q <= 1'b0;
        reported_q  <= 1'b0;
      end else begin
        if (forward_now) begin
          forwarded_q <= 1'b1;
        end
        if (report.valid) begin
          reported_q <= 1'b1;
        end
      end
    end
  end

  a_token_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pipe_clear_i, token_valid_i, beat_i.valid, jets_i.valid, cascade_i.valid}
  ));

  a_window_setting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      static_i.cascade_window <= 6'(CascadeWindowMax));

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

  a_track_within_candidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep |-> acc_q[SetTrack].sum <= acc_q[SetCand].sum);

  a_one_event_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep |-> !cand_valid_q);

  a_jets_in_their_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_due |-> jets_i.valid && jets_i.slot == cand_event_q.slot);

  a_jets_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_i.valid && cand_valid_q && !pipe_clear_i |-> jets_due);

  a_unlocked_ht_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_take && !cand_event_q.locked |-> jets_i.ht == '0);

  a_local_ht_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_take |-> local_ht_fits(jets_i.ht));

  a_windows_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !ctx_valid_q);

  a_merged_cleared_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |=> ctx_valid_q && !ctx_merged_q && ctx_age_q == '0);

  a_one_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_discard && stray_discard));

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_in && held_hit_q));

  a_held_hit_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_hit_q == (held_valid_q && opening && !head && held_q.event_num == ctx_event_q.event_num));

  a_held_settled_at_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve && !hold_load |=> !held_valid_q);

  a_held_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q && !resolve |=> held_valid_q && $stable(
      held_q
  ));

  a_head_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head |-> !take && !hold_load);

  a_clear_drops_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> !ctx_valid_q && !pending_q && !cand_valid_q && !load_q && !pair_valid_q);

  a_nothing_sent_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> !cascade_o.valid && !merge_o.valid);

  a_one_forward_per_locked_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      closing && ctx_event_q.locked |-> forwarded_q || forward_now);

  a_one_report_per_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report.valid |-> !reported_q);

  a_reported_by_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closing |-> reported_q || report.valid);

  a_no_second_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward_now |-> !forwarded_q && ctx_event_q.locked);

  a_merged_is_local_plus_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && !merged.overflow |-> report.merged == expect_sums);

  a_merged_ht_is_local_plus_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> reported_ht == expect_ht && forward.ht == report.merged_ht);

  a_overflow_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && merged.overflow |-> report.saturated);

  a_merged_trk_is_local_plus_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && !merged_trk.overflow |-> report.merged_trk == expect_trk);

  a_trk_overflow_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && merged_trk.overflow |-> report.trk_saturated);

  a_flag_forwarded_as_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward.valid |-> report.valid && forward.vtx_missing == report.vtx_missing);

  a_own_flag_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report.valid && ctx_event_q.vtx_missing |-> report.vtx_missing);
`endif

endmodule
