// Drop and event counters

module ym_ctrl_counters
  import ym_pkg::*;
#(
    localparam int unsigned CounterW = 16,
    localparam int unsigned StaleW   = CountW + 3
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      clear_i,
    input  ym_drop_t [NumDropPorts-1:0]                               drop_i,
    input  logic                                                      sync_error_i,
    input  logic                                                      record_drop_i,
    input  logic                                                      record_cut_i,
    input  logic                                                      cascade_discard_i,
    input  logic                                                      watchdog_i,
    input  logic                                                      topn_cut_i,
    input  logic                                                      topn_drop_i,
    input  logic     [    NumLinks-1:0][    StaleW-1:0]               stale_i,
    output logic     [    NumLinks-1:0][NumReasons-1:0][CounterW-1:0] drops_o,
    output logic     [    CounterW-1:0]                               sync_errors_o,
    output logic     [    CounterW-1:0]                               record_drops_o,
    output logic     [    CounterW-1:0]                               record_cuts_o,
    output logic     [    CounterW-1:0]                               cascade_discards_o,
    output logic     [    CounterW-1:0]                               watchdog_count_o,
    output logic     [    CounterW-1:0]                               topn_cuts_o,
    output logic     [    CounterW-1:0]                               topn_drops_o
);

  localparam int unsigned PartTerms = 4;
  localparam int unsigned NumParts = (NumAlignDrops + PartTerms - 1) / PartTerms;
  localparam int unsigned PartW = CountW + $clog2(PartTerms);
  localparam int unsigned SumW = CounterW + 1;
  localparam logic [CounterW-1:0] CounterMax = '1;
  localparam int unsigned FirstUnpackPort = NumAlignDrops;
  localparam int unsigned FirstStorePort = NumAlignDrops + NumUnpackDrops;

  // Only the unit that decides a reason reports it, so each counter adds the
  // ports of that unit alone
  function automatic int unsigned first_port(input ym_reason_e reason);
    int unsigned port;
    case (reason)
      ReasonRange, ReasonCut, ReasonSaturated: port = FirstUnpackPort;
      ReasonCap: port = FirstStorePort;
      default: port = 0;
    endcase
    return port;
  endfunction

  function automatic int unsigned port_count(input ym_reason_e reason);
    int unsigned port;
    case (reason)
      ReasonRange, ReasonCut, ReasonSaturated: port = NumUnpackDrops;
      ReasonCap: port = NumStoreDrops;
      default: port = NumAlignDrops;
    endcase
    return port;
  endfunction

  function automatic logic reported_by(input ym_reason_e reason, input int unsigned port);
    return (port >= first_port(reason)) && (port < first_port(reason) + port_count(reason));
  endfunction

  function automatic logic [CounterW-1:0] saturating_add(input logic [CounterW-1:0] count,
                                                         input logic [SumW-1:0] increment);
    logic [SumW-1:0] sum;
    sum = SumW'(count) + increment;
    return sum[CounterW] ? CounterMax : sum[CounterW-1:0];
  endfunction

  logic [NumDropPorts-1:0][  NumLinks-1:0] link_hit_q;
  logic [NumDropPorts-1:0][NumReasons-1:0] reason_hit_q;
  logic [NumDropPorts-1:0][    CountW-1:0] count_q;
  logic [    NumLinks-1:0][    StaleW-1:0] stale_q;

  // Register the reports with their link and reason decoded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_hit_q   <= '0;
      reason_hit_q <= '0;
      count_q      <= '0;
      stale_q      <= '0;
    end else begin
      stale_q <= stale_i;
      for (int unsigned p = 0; p < NumDropPorts; p++) begin
        for (int unsigned l = 0; l < NumLinks; l++) begin
          link_hit_q[p][l] <= drop_i[p].valid && (drop_i[p].link == 3'(l));
        end
        for (int unsigned r = 0; r < NumReasons; r++) begin
          reason_hit_q[p][r] <= drop_i[p].reason == ym_reason_e'(r);
        end
        count_q[p] <= drop_i[p].count;
      end
    end
  end

  // Add every report of one link and reason, in two stages
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    for (genvar r = 0; r < NumReasons; r++) begin : g_reason
      localparam int unsigned FirstPort = first_port(ym_reason_e'(r));
      localparam int unsigned NumPorts = port_count(ym_reason_e'(r));

      logic [NumParts-1:0][PartW-1:0] part_d;
      logic [NumParts-1:0][PartW-1:0] part_q;
      logic [  StaleW-1:0]            lost_d;
      logic [  StaleW-1:0]            lost_q;
      logic                           hit;
      logic                           part_valid_q;
      logic [    SumW-1:0]            increment;
      logic [CounterW-1:0]            counter_q;

      // Sum groups of four matching reports
      always_comb begin
        part_d = '0;
        hit    = 1'b0;
        for (int unsigned i = 0; i < NumPorts; i++) begin
          if (link_hit_q[FirstPort+i][l] && reason_hit_q[FirstPort+i][r]) begin
            part_d[i/PartTerms] = part_d[i/PartTerms] + PartW'(count_q[FirstPort+i]);
            hit                 = 1'b1;
          end
        end
      end

      // Objects of events lost in a watchdog clear count as stale
      if (r == ReasonStale) begin : g_lost
        assign lost_d = stale_q[l];
      end else begin : g_no_lost
        assign lost_d = '0;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          part_q       <= '0;
          lost_q       <= '0;
          part_valid_q <= 1'b0;
        end else begin
          part_q       <= part_d;
          lost_q       <= lost_d;
          part_valid_q <= hit || lost_d != '0;
        end
      end

      // Add the groups into the counter
      always_comb begin
        increment = SumW'(lost_q);
        for (int unsigned g = 0; g < NumParts; g++) begin
          increment = increment + SumW'(part_q[g]);
        end
      end

      // Start a cleared counter from the increment of the clear cycle, so that
      // every report still in the pipeline at the clear is counted after it
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          counter_q <= '0;
        end else if (clear_i) begin
          counter_q <= part_valid_q ? saturating_add('0, increment) : '0;
        end else if (part_valid_q) begin
          counter_q <= saturating_add(counter_q, increment);
        end
      end

      assign drops_o[l][r] = counter_q;
    end
  end

  // Single-event counters, which start again from the event of a clear cycle
  localparam int unsigned NumEvents = 7;
  localparam int unsigned EventSyncError = 0;
  localparam int unsigned EventRecordDrop = 1;
  localparam int unsigned EventRecordCut = 2;
  localparam int unsigned EventCascadeDiscard = 3;
  localparam int unsigned EventWatchdog = 4;
  localparam int unsigned EventTopnCut = 5;
  localparam int unsigned EventTopnDrop = 6;

  logic [NumEvents-1:0]               event_hit;
  logic [NumEvents-1:0][CounterW-1:0] event_count_q;

  always_comb begin
    event_hit                      = '0;
    event_hit[EventSyncError]      = sync_error_i;
    event_hit[EventRecordDrop]     = record_drop_i;
    event_hit[EventRecordCut]      = record_cut_i;
    event_hit[EventCascadeDiscard] = cascade_discard_i;
    event_hit[EventWatchdog]       = watchdog_i;
    event_hit[EventTopnCut]        = topn_cut_i;
    event_hit[EventTopnDrop]       = topn_drop_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEvents; e++) begin
        event_count_q[e] <= saturating_add(clear_i ? '0 : event_count_q[e], SumW'(event_hit[e]));
      end
    end
  end

  assign sync_errors_o      = event_count_q[EventSyncError];
  assign record_drops_o     = event_count_q[EventRecordDrop];
  assign record_cuts_o      = event_count_q[EventRecordCut];
  assign cascade_discards_o = event_count_q[EventCascadeDiscard];
  assign watchdog_count_o   = event_count_q[EventWatchdog];
  assign topn_cuts_o        = event_count_q[EventTopnCut];
  assign topn_drops_o       = event_count_q[EventTopnDrop];

  // Checks
`ifndef SYNTHESIS
  for (genvar p = 0; p < NumDropPorts; p++) begin : g_port_check
    a_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(drop_i[p].valid));

    a_link_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drop_i[p].valid |-> drop_i[p].link < 3'(NumLinks));

    logic from_its_unit;
    assign from_its_unit = reported_by(drop_i[p].reason, p);

    a_reason_from_its_unit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i[p].valid |-> from_its_unit);
  end

  for (genvar e = 0; e < NumEvents; e++) begin : g_event_check
    a_event_kept_through_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i |=> event_count_q[e] == CounterW'($past(
        event_hit[e]
    )));
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_drop_check
    for (genvar r = 0; r < NumReasons; r++) begin : g_reason
      a_drop_kept_through_clear :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          clear_i |=> drops_o[l][r] == saturating_add(
          '0, $past(g_link[l].g_reason[r].increment)
      ));
    end

    a_stale_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stale_i[l] != '0 |-> ##3 drops_o[l][ReasonStale] != '0);
  end
`endif

endmodule
