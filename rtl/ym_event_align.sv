// Event aligner

module ym_event_align
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type rx_t = ym_pkg::ym_rx_t,
    parameter type raw_lane_t = ym_pkg::ym_raw_lane_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type drop_t = ym_pkg::ym_drop_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  ym_sched_t                      sched_i,
    input  ym_static_t                     static_i,
    input  rx_t        [     NumLinks-1:0] rx_i,
    input  logic                           pipe_clear_i,
    input  ym_carry_t                      clear_carry_i,
    input  logic                           bank_active_i,
    input  logic                           switch_pending_i,
    input  logic       [       EventW-1:0] switch_event_i,
    output logic                           switch_take_o,
    output logic                           late_commit_o,
    output raw_lane_t  [     NumLinks-1:0] lane_o,
    output logic                           token_valid_o,
    output token_t                         token_o,
    output logic                           locked_o,
    output drop_t      [NumAlignDrops-1:0] drop_o
);

  localparam int unsigned RegionW = $clog2(NumRegions);
  localparam int unsigned IndexW = $clog2(MaxLinkCap);
  localparam int unsigned StatusW = 12;
  localparam int unsigned AgreeW = $clog2(NumLinks + 1);
  localparam int unsigned RelockW = 8;

  typedef struct packed {
    logic               running;
    logic               slot_start;
    logic               accept;
    logic [5:0]         phase;
    logic [RegionW-1:0] region;
  } port_slot_t;

  typedef enum logic [1:0] {
    ReportNone,
    ReportSilent,
    ReportIncomplete,
    ReportRejected
  } report_e;

  // Link cap of each link
  function automatic int unsigned link_cap(input int unsigned link);
    if (link == LinkMu) return Cfg.mu_link_cap;
    if (link == LinkVtx) return VtxLinkCap;
    if (link >= LinkClu0) return Cfg.clu_link_cap;
    return Cfg.trk_link_cap;
  endfunction

  port_slot_t                               port_slot;
  port_slot_t [RxLatency-1:0]               port_slot_q;
  logic                                     window;
  logic                                     region_clear;
  logic                                     region_clear_next;

  logic                                     abandon;
  logic                                     read_start;
  logic                                     read;
  logic       [   IndexW-1:0]               read_index;
  logic       [  RegionW-1:0]               read_region;
  logic                                     read_run_q;
  logic       [   IndexW-1:0]               read_count_q;
  logic       [  RegionW-1:0]               read_region_q;

  logic       [ NumLinks-1:0]               peek_accepted;
  logic       [ NumLinks-1:0][  EventW-1:0] peek_event;
  logic       [   EventW-1:0]               expected;
  logic       [    RelockW:0]               relock_next;

  logic                                     cut_q;
  logic       [  RegionW-1:0]               cut_region_q;
  logic       [    SlotW-1:0]               slot_q;
  logic       [   EventW-1:0]               expected_q;
  logic       [ NumLinks-1:0]               accepted_q;
  logic       [ NumLinks-1:0][  EventW-1:0] event_q;
  logic       [ NumLinks-1:0]               match_q;
  logic       [ NumLinks-1:0][NumLinks-1:0] same_q;
  logic       [ NumLinks-1:0]               after_q;
  logic       [ NumLinks-1:0]               named_q;
  logic                                     expected_after_q;
  logic                                     expected_named_q;
  logic                                     switch_pending_q;
  logic                                     relock_last_q;

  logic       [ NumLinks-1:0]               cut_done;
  ym_fault_t  [ NumLinks-1:0]               cut_fault;
  logic       [ NumLinks-1:0][  CountW-1:0] cut_objects;
  logic       [ NumLinks-1:0][ StatusW-1:0] cut_received;
  logic       [ NumLinks-1:0][ StatusW-1:0] cut_pending;

  logic       [ NumLinks-1:0]               good;
  logic       [ NumLinks-1:0][  AgreeW-1:0] agree;
  logic       [   AgreeW-1:0]               matched;
  logic       [ NumLinks-1:0]               candidate;
  logic       [ NumLinks-1:0]               outvotes;
  logic       [ NumLinks-1:0]               winner;
  logic                                     any_candidate;
  logic       [   EventW-1:0]               winner_event;
  logic                                     relock_hit;
  logic                                     take_winner;
  logic                                     locked_d;
  logic       [   EventW-1:0]               expected_new;
  logic       [ NumLinks-1:0]               used;
  logic                                     switch_take;
  logic                                     switch_late;
  token_t                                   token_d;
  report_e    [ NumLinks-1:0]               report_kind_d;

  logic                                     locked_q;
  logic       [  RelockW-1:0]               relock_count_q;
  logic       [   EventW-1:0]               offset_q;
  logic                                     offset_load_q;
  logic       [   EventW-1:0]               winner_event_q;
  logic       [   EventW-1:0]               expected_new_q;
  logic                                     taken_q;
  logic       [ NumLinks-1:0]               used_q;
  logic                                     token_valid_q;
  token_t                                   token_q;
  logic       [ NumLinks-1:0]               token_used_q;
  logic                                     switch_take_q;
  logic                                     late_commit_q;
  report_e    [ NumLinks-1:0]               report_kind_q;
  logic       [ NumLinks-1:0][  CountW-1:0] report_count_q;
  drop_t      [ NumLinks-1:0]               report;
  logic       [ NumLinks-1:0]               lane_used;

  // Fields that other units use
  logic                                     unused_inputs;
  assign unused_inputs = ^{
          sched_i.emit,
          sched_i.emit_slot,
          sched_i.topn_emit,
          sched_i.topn_emit_slot,
          sched_i.slot[SlotW-1:RegionW],
          static_i.latency,
          static_i.link_id,
          static_i.chain_pos,
          static_i.timeout,
          static_i.sat_drop,
          static_i.cascade_window,
          static_i.default_z0
      };

  // Slot of the words on rx_i
  assign port_slot = '{
          running: sched_i.running,
          slot_start: sched_i.slot_start,
          accept: sched_i.accept,
          phase: sched_i.phase,
          region: sched_i.slot[RegionW-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_slot_q <= '0;
    end else begin
      port_slot_q <= {port_slot_q[RxLatency-2:0], port_slot};
    end
  end

  assign window = port_slot_q[RxLatency-1].running && port_slot_q[RxLatency-1].accept &&
      port_slot_q[RxLatency-1].phase < 6'(WindowCycles);
  assign region_clear = port_slot_q[RxLatency-1].running && port_slot_q[RxLatency-1].slot_start;
  assign region_clear_next = port_slot_q[RxLatency-2].running &&
      port_slot_q[RxLatency-2].slot_start;

  // Step the buffer read through words 0 to 31. A clear abandons a read-out that started two or
  // more cycles before it. One that started in the cycle before is at its cut and runs on.
  assign abandon = pipe_clear_i && !read_start && !cut_q;
  assign read_start = sched_i.readout;
  assign read = read_start || (read_run_q && !abandon);
  assign read_index = read_start ? '0 : read_count_q;
  assign read_region = read_start ? sched_i.readout_slot[RegionW-1:0] : read_region_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_run_q    <= 1'b0;
      read_count_q  <= '0;
      read_region_q <= '0;
    end else begin
      read_run_q    <= read && read_index != '1;
      read_count_q  <= read_index + 1'b1;
      read_region_q <= read_region;
    end
  end

  // Compare the event numbers of the region before its cut. The cut itself comes one cycle after
  // the read-out start, because rx_i lags the port by RxLatency and the word seen then still
  // arrived before the read-out. The switch request is sampled at the start for the same reason.
  assign expected = sched_i.readout_slot + offset_q;
  assign relock_next = {1'b0, relock_count_q} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q            <= 1'b0;
      cut_region_q     <= '0;
      slot_q           <= '0;
      expected_q       <= '0;
      accepted_q       <= '0;
      event_q          <= '0;
      match_q          <= '0;
      same_q           <= '0;
      after_q          <= '0;
      named_q          <= '0;
      expected_after_q <= 1'b0;
      expected_named_q <= 1'b0;
      switch_pending_q <= 1'b0;
      relock_last_q    <= 1'b0;
    end else begin
      cut_q <= read_start;
      if (read_start) begin
        cut_region_q     <= read_region;
        slot_q           <= sched_i.readout_slot;
        expected_q       <= expected;
        accepted_q       <= peek_accepted & static_i.link_enable;
        event_q          <= peek_event;
        expected_after_q <= event_at_or_after(expected, switch_event_i);
        expected_named_q <= expected == switch_event_i;
        switch_pending_q <= switch_pending_i;
        relock_last_q    <= relock_next >= {1'b0, static_i.relock};
        for (int unsigned l = 0; l < NumLinks; l++) begin
          match_q[l] <= peek_event[l] == expected;
          after_q[l] <= event_at_or_after(peek_event[l], switch_event_i);
          named_q[l] <= peek_event[l] == switch_event_i;
          for (int unsigned k = 0; k < NumLinks; k++) begin
            same_q[l][k] <= peek_event[l] == peek_event[k];
          end
        end
      end
    end
  end

  // Links
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    ym_align_link #(
        .Link      (l),
        .Cap       (link_cap(l)),
        .rx_t      (rx_t),
        .raw_lane_t(raw_lane_t),
        .drop_t    (drop_t)
    ) u_link (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (static_i.link_enable[l]),
        .rx_i           (rx_i[l]),
        .window_i       (window),
        .clear_i        (region_clear),
        .region_i       (port_slot_q[RxLatency-1].region),
        .clear_next_i   (region_clear_next),
        .region_next_i  (port_slot_q[RxLatency-2].region),
        .read_i         (read),
        .read_index_i   (read_index),
        .read_region_i  (read_region),
        .peek_accepted_o(peek_accepted[l]),
        .peek_event_o   (peek_event[l]),
        .cut_i          (cut_q),
        .cut_region_i   (cut_region_q),
        .carry_i        (clear_carry_i[l]),
        .cut_done_o     (cut_done[l]),
        .cut_fault_o    (cut_fault[l]),
        .cut_objects_o  (cut_objects[l]),
        .cut_received_o (cut_received[l]),
        .cut_pending_o  (cut_pending[l]),
        .lane_used_i    (lane_used[l]),
        .lane_o         (lane_o[l]),
        .report_i       (report[l]),
        .drop_o         (drop_o[2*l+:2])
    );
  end

  // Count the links that agree with each good frame
  always_comb begin
    matched = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      good[l]  = accepted_q[l] && cut_done[l] && cut_fault[l] == '0;
      agree[l] = '0;
      matched  = matched + AgreeW'(good[l] && match_q[l]);
    end
    for (int unsigned l = 0; l < NumLinks; l++) begin
      for (int unsigned k = 0; k < NumLinks; k++) begin
        agree[l] = agree[l] + AgreeW'(good[k] && same_q[l][k]);
      end
      candidate[l] = good[l] && !(locked_q && match_q[l]);
    end
  end

  // Pick the largest group, ties to the lowest link
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      winner[l] = candidate[l];
      for (int unsigned k = 0; k < NumLinks; k++) begin
        if (k < l && candidate[k] && agree[k] >= agree[l]) begin
          winner[l] = 1'b0;
        end
        if (k > l && candidate[k] && agree[k] > agree[l]) begin
          winner[l] = 1'b0;
        end
      end
    end
    any_candidate = |candidate;
    winner_event  = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      winner_event = winner_event | (winner[l] ? event_q[l] : '0);
    end
  end

  // Lock, relock and the expected number. The number is kept as an offset from the slot count, so
  // slots without a read-out still advance it. A relock needs the winner's group to outvote the
  // expected number, which holds exactly if any candidate's group does, so the relock test does
  // not wait for the pick.
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      outvotes[l] = candidate[l] && agree[l] > matched;
    end
  end

  assign relock_hit = locked_q && outvotes != '0;
  assign take_winner = locked_q ? relock_hit && relock_last_q : any_candidate;
  assign locked_d = locked_q || any_candidate;
  assign expected_new = take_winner ? winner_event : expected_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      used[l] = good[l] && (take_winner ? |(winner & same_q[l]) : match_q[l]);
    end
  end

  // Settings bank of the event. The control unit makes the new bank active at the take and keeps
  // the switch pending until the record leaves, so a second take is held off until then.
  assign switch_take = locked_d && switch_pending_q && !taken_q &&
      (take_winner ? |(winner & after_q) : expected_after_q);
  assign switch_late = switch_take && !(take_winner ? |(winner & named_q) : expected_named_q);

  // Token and link status. The links add the objects of events lost to a clear at every cut, and
  // dropped holds the count of a used link until the token leaves.
  always_comb begin
    token_d             = '0;
    token_d.event_num   = locked_d ? expected_new : '0;
    token_d.slot        = slot_q;
    token_d.locked      = locked_d;
    token_d.bank        = switch_take ? !bank_active_i : bank_active_i;
    token_d.late_commit = switch_late;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      report_kind_d[l] = ReportNone;
      if (static_i.link_enable[l]) begin
        if (!accepted_q[l]) begin
          token_d.link[l].fault.silent = 1'b1;
          report_kind_d[l]             = ReportSilent;
        end else if (cut_fault[l] != '0) begin
          token_d.link[l].fault = cut_fault[l];
        end else if (!cut_done[l]) begin
          token_d.link[l].fault.incomplete = 1'b1;
          report_kind_d[l]                 = ReportIncomplete;
        end else if (!used[l]) begin
          token_d.link[l].fault.rejected = 1'b1;
          report_kind_d[l]               = ReportRejected;
        end
      end
      token_d.link[l].received = cut_received[l];
      token_d.link[l].dropped  = cut_pending[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q       <= 1'b0;
      relock_count_q <= '0;
      offset_q       <= '0;
      offset_load_q  <= 1'b0;
      winner_event_q <= '0;
      expected_new_q <= '0;
      taken_q        <= 1'b0;
      used_q         <= '0;
      token_valid_q  <= 1'b0;
      token_q        <= '0;
      token_used_q   <= '0;
      switch_take_q  <= 1'b0;
      late_commit_q  <= 1'b0;
      report_kind_q  <= {NumLinks{ReportNone}};
      report_count_q <= '0;
    end else begin
      token_valid_q <= cut_q;
      switch_take_q <= cut_q && switch_take;
      late_commit_q <= cut_q && switch_late;
      offset_load_q <= cut_q && take_winner;
      if (cut_q) begin
        used_q         <= used;
        token_q        <= token_d;
        token_used_q   <= used;
        winner_event_q <= winner_event;
        expected_new_q <= expected_new;
        report_kind_q  <= report_kind_d;
        report_count_q <= cut_objects;
        if (locked_q && relock_hit && !take_winner) begin
          relock_count_q <= (relock_count_q == '1) ? relock_count_q : relock_count_q + 1'b1;
        end else begin
          relock_count_q <= '0;
        end
        locked_q <= locked_d;
      end else begin
        report_kind_q <= {NumLinks{ReportNone}};
        if (abandon) begin
          used_q <= '0;
        end
      end
      if (offset_load_q) begin
        offset_q <= winner_event_q - slot_q;
      end
      if (cut_q && switch_take) begin
        taken_q <= 1'b1;
      end else if (!switch_pending_i) begin
        taken_q <= 1'b0;
      end
      if (!sched_i.running) begin
        locked_q       <= 1'b0;
        relock_count_q <= '0;
      end
    end
  end

  // Read-out drop reports, one cycle after the token
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      logic [EventW-1:0] distance;
      distance  = event_q[l] - expected_new_q;
      report[l] = '0;
      unique case (report_kind_q[l])
        ReportSilent: begin
          report[l].valid  = 1'b1;
          report[l].reason = ReasonSilent;
          report[l].count  = CountW'(1);
        end
        ReportIncomplete: begin
          report[l].valid  = report_count_q[l] != '0;
          report[l].reason = ReasonIncomplete;
          report[l].count  = report_count_q[l];
        end
        ReportRejected: begin
          report[l].valid  = report_count_q[l] != '0;
          report[l].reason = distance[EventW-1] ? ReasonStale : ReasonSkipped;
          report[l].count  = report_count_q[l];
        end
        default: ;
      endcase
    end
  end

  // Gate the lanes with the registered decision as they leave. The vote of the cut cycle would
  // otherwise sit in front of the lane registers, and it missed the clock there.
  assign lane_used = used_q;

  // Pick dropped with the registered decision as the token leaves, because the vote in front of
  // the 72 dropped bits missed the clock. The token still leaves at R + 2.
  always_comb begin
    token_o = token_q;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      token_o.link[l].dropped = token_used_q[l] ? token_q.link[l].dropped :
          token_q.link[l].received;
    end
  end

  assign token_valid_o = token_valid_q;
  assign switch_take_o = switch_take_q;
  assign late_commit_o = late_commit_q;
  assign locked_o = locked_q;

  // Checks
`ifndef SYNTHESIS
  logic [       5:0] since_read_q;
  logic              abandoned_q;
  logic [AgreeW-1:0] winner_agree;

  always_comb begin
    winner_agree = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      winner_agree = winner_agree | (winner[l] ? agree[l] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_read_q <= '1;
    end else if (read_start) begin
      since_read_q <= 6'd1;
    end else if (since_read_q != '1) begin
      since_read_q <= since_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_q <= 1'b0;
    end else if (read_start) begin
      abandoned_q <= 1'b0;
    end else if (abandon) begin
      abandoned_q <= 1'b1;
    end
  end

  a_token_at_read_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_o |-> $past(
      sched_i.readout, OffAlignOut
  ));

  for (genvar l = 0; l < NumLinks; l++) begin : g_lane_checks
    a_lane_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_o[l].valid |-> since_read_q >= 6'(OffAlignOut) &&
        since_read_q < 6'(OffAlignOut + MaxLinkCap));

    a_dropped_within_received :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        token_valid_o |-> token_o.link[l].dropped <= token_o.link[l].received);

    a_no_lane_after_abandon :
    assert property (@(posedge clk_i) disable iff (!rst_ni) abandoned_q |-> !lane_o[l].valid);

    a_lane_only_if_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        token_valid_o && token_o.link[l].fault != '0 |-> !lane_o[l].valid);
  end

  a_read_outs_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_start |-> !read_run_q);

  a_switch_with_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_take_o |-> token_valid_o && token_o.locked);

  a_late_with_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_commit_o |-> switch_take_o);

  a_unlocked_token_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o && !token_o.locked |-> token_o.event_num == '0);

  a_token_for_read_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_i.readout |-> ##2 token_valid_o);

  a_relock_outvotes_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_q |-> relock_hit == (locked_q && any_candidate && winner_agree > matched));

  a_expected_from_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q |-> expected_q == slot_q + offset_q);

`endif

endmodule
