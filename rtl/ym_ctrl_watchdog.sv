// Pipeline watchdog and clear accounting

module ym_ctrl_watchdog
  import ym_pkg::*;
#(
    parameter type merge_t = ym_pkg::ym_merge_t,
    parameter type token_t = ym_pkg::ym_token_t,
    localparam int unsigned StaleW = CountW + 3
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // The shared structs carry fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ym_sched_t                                 sched_i,
    input  ym_static_t                                static_i,
    input  merge_t                                    merge_i,
    input  token_t                                    token_i,
    input  ym_drop_t   [NumDropPorts-1:0]             drop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      next_boundary_i,
    input  ym_watch_t                                 watch_i,
    output logic                                      clear_o,
    output logic                                      met_due_o,
    output logic                                      jet_due_o,
    output logic       [    NumLinks-1:0][StaleW-1:0] stale_o,
    output ym_carry_t                                 carry_o
);

  // Read-outs are followed until the last cycle a window can close in
  localparam int unsigned WindowOpen = OffLocalSums + MergeLatency;
  localparam int unsigned MaxChainPos = 7;
  localparam int unsigned PosStep = HopLatency + 1;
  localparam int unsigned MaxSpan = CascadeWindowMax + PosStep * MaxChainPos;
  localparam int unsigned LastAge = (WindowOpen + MaxSpan > PipeDepth) ? WindowOpen + MaxSpan :
      PipeDepth;
  localparam int unsigned AgeW = $clog2(LastAge + 1);
  localparam int unsigned NumReadouts = (LastAge + SlotCycles) / SlotCycles;
  localparam int unsigned ReadoutIndexW = $clog2(NumReadouts);

  // Tokens at a fixed offset after the read-out
  localparam int unsigned NumFixed = 9;
  localparam int unsigned FixedJets = 6;
  localparam int unsigned FixedOffset[NumFixed] = '{
      OffAlignOut,
      OffUnpackToken,
      OffTrackStream,
      OffTrackResult,
      OffCandIn,
      OffCandOut,
      OffJets,
      PipeDepth,
      OffTopnRelease
  };

  // Events in flight from the aligner's token to the release. P is not a whole
  // number of slots, so five can overlap, and the slot's low bits index eight.
  localparam int unsigned EventsInFlight = (PipeDepth - OffAlignOut) / SlotCycles + 1;
  localparam int unsigned EventIndexW = $clog2(EventsInFlight);
  localparam int unsigned NumEvents = 2 ** EventIndexW;
  localparam int unsigned FirstReportPort = NumAlignDrops;
  localparam int unsigned NumReportPorts = NumDropPorts - NumAlignDrops;
  localparam int unsigned ReportSumW = CountW + $clog2(NumReportPorts);
  localparam int unsigned CarrySumW = CountW + EventIndexW;
  localparam logic [CountW-1:0] CountMax = '1;

  // Cycles from a report to the remaining count it lowers
  localparam int unsigned ReportStages = 3;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [EventIndexW-1:0] event_index_t;
  typedef logic [NumLinks-1:0][CountW-1:0] link_counts_t;

  typedef struct packed {
    logic         valid;
    event_index_t index;
  } tag_t;

  // Read-out state
  logic         [   NumReadouts-1:0]                 readout_valid_q;
  age_t         [   NumReadouts-1:0]                 readout_age_q;
  logic         [   NumReadouts-1:0][     SlotW-1:0] readout_slot_q;
  logic         [   NumReadouts-1:0]                 readout_merged_q;
  logic         [   NumReadouts-1:0]                 readout_free;
  logic         [ ReadoutIndexW-1:0]                 readout_next;
  age_t                                              close_age_q;

  // Misses
  logic         [      NumFixed-1:0]                 fixed_expected;
  logic         [      NumFixed-1:0]                 fixed_seen;
  logic         [   NumReadouts-1:0]                 window_open;
  logic         [   NumReadouts-1:0]                 merge_hit;
  logic         [   NumReadouts-1:0]                 window_timeout;
  logic         [ MetMagLatency-1:0]                 met_line_q;
  logic                                              miss;
  logic                                              pending_q;
  logic                                              clear_d;
  logic                                              clear_q;

  // Accounting state
  logic         [     NumEvents-1:0]                 event_valid_q;
  link_counts_t [     NumEvents-1:0]                 event_received_q;
  link_counts_t [     NumEvents-1:0]                 event_remaining_q;
  tag_t                                              newest_q;
  logic                                              cut_q;
  link_counts_t                                      carry_q;

  logic                                              align_d;
  logic                                              align_q;
  logic                                              align;
  event_index_t                                      align_index;
  link_counts_t                                      align_received;
  link_counts_t                                      align_remaining;
  tag_t                                              report_tag;
  logic         [     NumEvents-1:0]                 released;
  logic         [     NumEvents-1:0]                 lost;
  link_counts_t                                      release_received;
  link_counts_t                                      overwritten_received;
  link_counts_t                                      align_added;
  logic         [      NumLinks-1:0][ CarrySumW-1:0] flight_sum_q;
  logic         [      NumLinks-1:0][ CarrySumW-1:0] lost_sum;
  link_counts_t                                      carry_kept;
  logic         [      NumLinks-1:0][   CarrySumW:0] carry_sum;
  link_counts_t                                      carry_lost;
  event_index_t                                      release_index;
  logic                                              release_hit;
  logic                                              replace_hit;
  link_counts_t                                      replaced_received;

  // Report pipeline
  logic         [NumReportPorts-1:0][  NumLinks-1:0] report_hit_q;
  logic         [NumReportPorts-1:0][    CountW-1:0] report_count_q;
  tag_t                                              report_tag_q;
  logic         [      NumLinks-1:0][ReportSumW-1:0] report_sum;
  logic         [      NumLinks-1:0][ReportSumW-1:0] report_sum_q;
  tag_t                                              report_sum_tag_q;

  // Stale accounting, waiting for the reports of the clear cycle
  logic         [  ReportStages-1:0][ NumEvents-1:0] stale_mask_q;
  logic         [      NumLinks-1:0][    StaleW-1:0] stale_sum;

  function automatic logic [CountW-1:0] floor_sub(input logic [CountW-1:0] value,
                                                  input logic [ReportSumW-1:0] amount);
    return (ReportSumW'(value) > amount) ? CountW'(ReportSumW'(value) - amount) : '0;
  endfunction

  // Window close after the local sums: C for the head, C + W + 3k further down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_age_q <= age_t'(WindowOpen);
    end else if (static_i.chain_pos == '0) begin
      close_age_q <= age_t'(WindowOpen);
    end else begin
      close_age_q <= age_t'(WindowOpen) + age_t'(static_i.cascade_window) +
          age_t'(PosStep) * age_t'(static_i.chain_pos);
    end
  end

  // Predict the fixed tokens. A top-N token can come before a clear that loses
  // the record of its event, and it is then still a correct token.
  assign fixed_seen = {
    watch_i.release_topn,
    watch_i.release_full,
    watch_i.jet,
    watch_i.cand,
    watch_i.weight,
    watch_i.link,
    watch_i.store,
    watch_i.unpack,
    watch_i.align
  };

  always_comb begin
    fixed_expected = '0;
    for (int unsigned k = 0; k < NumFixed; k++) begin
      for (int unsigned e = 0; e < NumReadouts; e++) begin
        if (readout_valid_q[e] && readout_age_q[e] == age_t'(FixedOffset[k])) begin
          fixed_expected[k] = 1'b1;
        end
      end
    end
  end

  // Match the sum tree's token to the open window of its slot
  always_comb begin
    for (int unsigned e = 0; e < NumReadouts; e++) begin
      window_open[e] = readout_valid_q[e] && !readout_merged_q[e] &&
          readout_age_q[e] >= age_t'(WindowOpen) && readout_age_q[e] <= close_age_q;
      merge_hit[e] = merge_i.valid && window_open[e] && readout_slot_q[e] == merge_i.slot;
      window_timeout[e] = window_open[e] && readout_age_q[e] == close_age_q && !merge_hit[e];
    end
  end

  // Any mismatch is a miss, except in the clear cycle
  assign miss = !clear_q && ((fixed_seen != fixed_expected) || (merge_i.valid && merge_hit == '0) ||
      (window_timeout != '0) || (watch_i.met != met_line_q[MetMagLatency-1]));

  // Clear at the next phase 0, or at once while the timer is stopped
  assign clear_d = (miss || pending_q) && next_boundary_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      pending_q <= (miss || pending_q) && !next_boundary_i;
      clear_q   <= clear_d;
    end
  end

  // Take the lowest free entry for a read-out
  always_comb begin
    readout_free = ~readout_valid_q;
    readout_next = '0;
    for (int e = NumReadouts - 1; e >= 0; e--) begin
      if (readout_free[e]) readout_next = ReadoutIndexW'(e);
    end
  end

  // Age the read-outs and drop those started at T - 2 or earlier in a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_valid_q  <= '0;
      readout_age_q    <= '0;
      readout_slot_q   <= '0;
      readout_merged_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumReadouts; e++) begin
        if (readout_valid_q[e]) begin
          readout_age_q[e] <= readout_age_q[e] + 1'b1;
          if (readout_age_q[e] == age_t'(LastAge) || (clear_q && readout_age_q[e] >= 2)) begin
            readout_valid_q[e] <= 1'b0;
          end
        end
        if (merge_hit[e] && !clear_q) begin
          readout_merged_q[e] <= 1'b1;
        end
      end
      if (sched_i.readout) begin
        readout_valid_q[readout_next]  <= 1'b1;
        readout_age_q[readout_next]    <= age_t'(1);
        readout_slot_q[readout_next]   <= sched_i.readout_slot;
        readout_merged_q[readout_next] <= 1'b0;
      end
    end
  end

  // Predict the MET from each sum tree token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      met_line_q <= '0;
    end else if (clear_q) begin
      met_line_q <= '0;
    end else begin
      met_line_q <= {met_line_q[MetMagLatency-2:0], merge_i.valid};
    end
  end

  assign met_due_o = met_line_q[MetMagLatency-1];

  // Tell the packer when to take jets. Nothing is predicted in the clear cycle,
  // because the read-outs that could be due then are forgotten in it.
  assign jet_due_o = fixed_expected[FixedJets] && !clear_q;

  // Predict the aligner's token a cycle ahead from the read-out of age 1 that
  // stays. This is the first fixed token, and its fan-out into the accounting
  // sums missed the clock behind the age compare.
  always_comb begin
    align_d = 1'b0;
    for (int unsigned e = 0; e < NumReadouts; e++) begin
      if (readout_valid_q[e] && readout_age_q[e] == age_t'(OffAlignOut - 1) &&
          !(sched_i.readout && readout_next == ReadoutIndexW'(e))) begin
        align_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_q <= 1'b0;
    end else begin
      align_q <= align_d;
    end
  end

  // Take the aligner's counts of a new event in its predicted cycle. The
  // token's fields are read even when its valid bit was lost, so the objects of
  // that read-out are still counted, and a spurious token cannot overwrite the
  // counts of an event in flight.
  assign align       = align_q;
  assign align_index = token_i.slot[EventIndexW-1:0];

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      align_received[l] = token_i.link[l].received;
      align_remaining[l] =
          floor_sub(token_i.link[l].received, ReportSumW'(token_i.link[l].dropped));
    end
  end

  // Events of the clear cycle: released by then or lost
  always_comb begin
    for (int unsigned e = 0; e < NumEvents; e++) begin
      released[e] = sched_i.emit && release_index == event_index_t'(e);
      lost[e] = event_valid_q[e] && !released[e] || align && align_index == event_index_t'(e);
    end
  end

  // Keep the received counts of the events in flight as a running sum, so the
  // objects lost in a clear are that sum less the release and plus the align
  // of the clear cycle. An adder tree over all eight entries in the clear
  // cycle missed the clock. An align onto an entry still in flight, which only
  // a corrupted token slot can cause, replaces that entry's count. Pick both
  // counts by the slot bits and gate them after the pick. A decoded select
  // drove all 72 bits in front of the sums and missed the clock there.
  assign release_index = sched_i.emit_slot[EventIndexW-1:0];
  assign release_hit = sched_i.emit && event_valid_q[release_index];
  assign replace_hit = event_valid_q[align_index] &&
      !(sched_i.emit && release_index == align_index);

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      release_received[l] = release_hit ? event_received_q[release_index][l] : '0;
      replaced_received[l] = replace_hit ? event_received_q[align_index][l] : '0;
      overwritten_received[l] = align ? replaced_received[l] : '0;
      align_added[l] = align ? align_received[l] : '0;
      lost_sum[l] = flight_sum_q[l] + CarrySumW'(align_added[l]) -
          (CarrySumW'(release_received[l]) + CarrySumW'(overwritten_received[l]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_sum_q <= '0;
    end else if (clear_q) begin
      flight_sum_q <= '0;
    end else begin
      flight_sum_q <= lost_sum;
    end
  end

  // Decode and cap drops count for the newest event
  assign report_tag = align ? '{valid: 1'b1, index: align_index} : newest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_hit_q   <= '0;
      report_count_q <= '0;
      report_tag_q   <= '0;
    end else begin
      report_tag_q <= report_tag;
      for (int unsigned p = 0; p < NumReportPorts; p++) begin
        report_count_q[p] <= drop_i[FirstReportPort+p].count;
        for (int unsigned l = 0; l < NumLinks; l++) begin
          report_hit_q[p][l] <= drop_i[FirstReportPort+p].valid &&
              drop_i[FirstReportPort+p].link == 3'(l);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      report_sum[l] = '0;
      for (int unsigned p = 0; p < NumReportPorts; p++) begin
        if (report_hit_q[p][l]) report_sum[l] = report_sum[l] + ReportSumW'(report_count_q[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_sum_q     <= '0;
      report_sum_tag_q <= '0;
    end else begin
      report_sum_q     <= report_sum;
      report_sum_tag_q <= report_tag_q;
    end
  end

  // Events in flight, from the aligner's token to the release of the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q     <= '0;
      event_received_q  <= '0;
      event_remaining_q <= '0;
      newest_q          <= '0;
    end else begin
      if (report_sum_tag_q.valid) begin
        for (int unsigned l = 0; l < NumLinks; l++) begin
          event_remaining_q[report_sum_tag_q.index][l] <=
              floor_sub(event_remaining_q[report_sum_tag_q.index][l], report_sum_q[l]);
        end
      end
      event_valid_q <= event_valid_q & ~released;
      if (align) begin
        event_valid_q[align_index]     <= !clear_q;
        event_received_q[align_index]  <= align_received;
        event_remaining_q[align_index] <= align_remaining;
        newest_q                       <= '{valid: !clear_q, index: align_index};
      end else if (newest_q.valid && released[newest_q.index]) begin
        newest_q.valid <= 1'b0;
      end
      if (clear_q) begin
        event_valid_q  <= '0;
        newest_q.valid <= 1'b0;
      end
    end
  end

  // Add the lost count to the carry in the clear cycle. The aligner takes the
  // carry at its cut, which can be the next cycle. The carry and the lost
  // count are added as one sum of all their terms, because the lost sum and a
  // second add in series missed the clock. This equals the carry plus the
  // next running sum while the running sum never falls below the release and
  // the replaced entry, which a_flight_sum checks.
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      carry_kept[l] = cut_q ? '0 : carry_q[l];
      carry_sum[l] = (CarrySumW + 1)'(carry_kept[l]) + (CarrySumW + 1)'(flight_sum_q[l]) +
          (CarrySumW + 1)'(align_added[l]) - (CarrySumW + 1)'(release_received[l]) -
          (CarrySumW + 1)'(overwritten_received[l]);
      carry_lost[l] = (carry_sum[l] > (CarrySumW + 1)'(CountMax)) ? CountMax :
          CountW'(carry_sum[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q   <= 1'b0;
      carry_q <= '0;
    end else begin
      cut_q   <= sched_i.readout;
      carry_q <= clear_q ? carry_lost : carry_kept;
    end
  end

  // Count the stale objects three cycles after T, once the reports of the
  // clear cycle are in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_mask_q <= '0;
    end else begin
      stale_mask_q <= {stale_mask_q[ReportStages-2:0], clear_q ? lost : '0};
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      stale_sum[l] = '0;
      for (int unsigned e = 0; e < NumEvents; e++) begin
        if (stale_mask_q[ReportStages-1][e]) begin
          stale_sum[l] = stale_sum[l] + StaleW'(event_remaining_q[e][l]);
        end
      end
    end
  end

  // Outputs
  assign clear_o = clear_q;
  assign carry_o = carry_q;
  assign stale_o = stale_sum;

  // Checks
  if (MaxSpan >= SlotCycles) begin : g_bad_windows
    $error("ym_ctrl_watchdog: windows of %0d cycles overlap the next event's", MaxSpan + 1);
  end

  if (StaleW < CountW + EventIndexW) begin : g_bad_stale
    $error("ym_ctrl_watchdog: %0d events of stale objects do not fit %0d bits", NumEvents, StaleW);
  end

`ifndef SYNTHESIS
  a_readout_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_i.readout |-> readout_free != '0);

  a_clear_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_q |-> !sched_i.running || sched_i.slot_start);

  a_clear_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |=> !clear_q);

  a_clear_after_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> $past(miss || pending_q));

  a_pending_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> sched_i.running);

  a_nothing_in_flight_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_q |=> event_valid_q == '0 && !newest_q.valid);

  a_single_window_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(window_open));

  a_align_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_q == fixed_expected[0]);

  function automatic link_counts_t carry_plus_lost(
      input link_counts_t kept, input logic [NumLinks-1:0][CarrySumW-1:0] lost_count);
    link_counts_t sum;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      sum[l] = (CarrySumW + 1)'(kept[l]) + (CarrySumW + 1)'(lost_count[l]) >
          (CarrySumW + 1)'(CountMax) ? CountMax : CountW'(kept[l] + lost_count[l]);
    end
    return sum;
  endfunction

  a_carry_adds_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |=> carry_q == carry_plus_lost(
      $past(carry_kept), $past(lost_sum)
  ));

  a_carry_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q && !clear_q |=> carry_q == '0);

  function automatic logic [CarrySumW-1:0] received_in_flight(
      input logic [NumEvents-1:0] valid, input link_counts_t [NumEvents-1:0] received,
      input int unsigned link);
    logic [CarrySumW-1:0] sum;
    sum = '0;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      if (valid[e]) sum = sum + CarrySumW'(received[e][link]);
    end
    return sum;
  endfunction

  a_flight_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_sum_q[0] == received_in_flight(
      event_valid_q, event_received_q, 0
  ) && flight_sum_q[NumLinks-1] == received_in_flight(
      event_valid_q, event_received_q, NumLinks - 1
  ));

  a_stale_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_o != '0 |-> $past(
      clear_q, ReportStages
  ));
`endif

endmodule
