// Slot timer proof harness

module slot_timer_fv
  import ym_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                slot_sync_i,
    input logic                enable_i,
    input logic [LatencyW-1:0] latency_i,
    input logic                out_busy_i,
    input logic                watch_i
);

  localparam int unsigned AgeW = 10;
  localparam int unsigned PhaseW = $clog2(SlotCycles);
  localparam int unsigned HistDepth = 8;
  localparam logic [AgeW-1:0] AgeMax = '1;

  ym_sched_t                 sched;
  logic      [    SlotW-1:0] slot_count;
  logic                      busy;
  logic                      sync_error;
  logic                      next_boundary;
  logic                      next_boundary_q;
  logic                      out_of_reset_q;

  logic                      init_q = 1'b1;
  logic      [ LatencyW-1:0] latency_q;
  logic                      latency_changed;
  logic      [     AgeW-1:0] since_change_q;
  logic      [     AgeW-1:0] run_age_q;
  logic      [     AgeW-1:0] since_readout_q;
  logic      [     AgeW-1:0] since_emit_q;
  ym_sched_t                 sched_q;
  logic                      active_start;

  logic                      watching_q;
  logic      [     AgeW-1:0] age_q;
  logic                      active_q;
  logic      [    SlotW-1:0] slot_q;
  logic      [ LatencyW-1:0] watch_latency_q;
  logic                      moved_q;
  logic                      moved;
  logic      [     AgeW-1:0] readout_delay;
  logic      [     AgeW-1:0] emit_delay;

  logic      [     AgeW-1:0] last_start;
  logic      [HistDepth-1:0] hist_view;
  logic      [     AgeW-1:0] watch_index;
  logic                      watch_aligned;
  logic      [          3:0] pending_expect;

  ym_ctrl_timer u_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_sync_i (slot_sync_i),
      .enable_i    (enable_i),
      .latency_i   (latency_i),
      .out_busy_i  (out_busy_i),
      .sched_o     (sched),
      .slot_count_o(slot_count),
      .busy_o         (busy),
      .sync_error_o   (sync_error),
      .next_boundary_o(next_boundary)
  );

  // A slot is active when enable is set at its phase 0
  assign active_start = sched.slot_start && enable_i;

  always_ff @(posedge clk_i) begin
    init_q          <= 1'b0;
    latency_q       <= latency_i;
    sched_q         <= sched;
    next_boundary_q <= next_boundary;
    out_of_reset_q  <= rst_ni;
  end

  // Track latency writes and the age of the timer run
  assign latency_changed = !init_q && latency_i != latency_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_change_q  <= '0;
      run_age_q       <= '0;
      since_readout_q <= AgeMax;
      since_emit_q    <= AgeMax;
    end else begin
      if (latency_changed) begin
        since_change_q <= AgeW'(1);
      end else if (since_change_q != AgeMax) begin
        since_change_q <= since_change_q + 1'b1;
      end
      if (sched.readout) begin
        since_readout_q <= AgeW'(1);
      end else if (since_readout_q != AgeMax) begin
        since_readout_q <= since_readout_q + 1'b1;
      end
      if (sched.emit) begin
        since_emit_q <= AgeW'(1);
      end else if (since_emit_q != AgeMax) begin
        since_emit_q <= since_emit_q + 1'b1;
      end
      if (!sched.running || u_timer.stop) begin
        run_age_q <= '0;
      end else if (run_age_q != AgeMax) begin
        run_age_q <= run_age_q + 1'b1;
      end
    end
  end

  // Watch one cycle, slot start or not, and follow it for a full latency
  assign moved = moved_q || latency_changed;
  assign readout_delay = AgeW'(watch_latency_q) - AgeW'(PipeDepth);
  assign emit_delay = AgeW'(watch_latency_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching_q      <= 1'b0;
      age_q           <= '0;
      active_q        <= 1'b0;
      slot_q          <= '0;
      watch_latency_q <= '0;
      moved_q         <= 1'b0;
    end else if (watch_i && !watching_q) begin
      watching_q      <= 1'b1;
      age_q           <= AgeW'(1);
      active_q        <= active_start;
      slot_q          <= sched.slot;
      watch_latency_q <= latency_i;
      moved_q         <= 1'b0;
    end else if (watching_q) begin
      age_q   <= (age_q == AgeMax) ? age_q : age_q + 1'b1;
      moved_q <= moved;
    end
  end

  // Cycles back to the latest slot start, and the history as the timer reads it
  assign last_start = (u_timer.phase_q == '0) ? AgeW'(SlotCycles) : AgeW'(u_timer.phase_q);
  assign hist_view = (u_timer.phase_q == '0) ? {u_timer.hist_q[HistDepth-2:0], 1'b0} :
      u_timer.hist_q;
  assign watch_aligned = age_q[PhaseW-1:0] == u_timer.phase_q && age_q >= last_start;
  assign watch_index = (age_q - last_start) >> PhaseW;

  // Active slots started within the latency
  always_comb begin
    pending_expect = '0;
    for (int unsigned i = 0; i < HistDepth; i++) begin
      if (u_timer.hist_q[i] && int'(last_start) + 64 * i <= int'(latency_i)) begin
        pending_expect = pending_expect + 1'b1;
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

  // Latency is a static setting: in range, and written only while disabled and idle
  always_comb begin
    assume (latency_i >= LatencyW'(LatencyMin) && latency_i <= LatencyW'(LatencyMax));
  end

  always_ff @(posedge clk_i) begin
    if (latency_changed) begin
      assume ($past(!enable_i && !busy));
    end
  end

  // Check read-out and release of the watched cycle
  always_comb begin
    if (rst_ni && watching_q) begin
      if (age_q == readout_delay && !moved) begin
        assert (sched.readout == active_q);
        assert (!sched.readout || sched.readout_slot == slot_q);
      end
      if (age_q == emit_delay && !moved) begin
        assert (sched.emit == active_q);
        assert (!sched.emit || sched.emit_slot == slot_q);
      end
      if (active_q && age_q <= emit_delay) begin
        assert (busy);
        assert (!moved);
      end
    end
  end

  // Every pulse has seen the same latency for its whole delay
  always_comb begin
    if (rst_ni && !init_q) begin
      if (sched.readout) begin
        assert (since_change_q >= AgeW'(latency_i) - AgeW'(PipeDepth));
      end
      if (sched.emit) begin
        assert (since_change_q >= AgeW'(latency_i));
      end
    end
  end

  // Schedule as the other units rely on it
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (sched.slot_start == (sched.running && sched.phase == '0));
      if (!sched.running) begin
        assert (sched.phase == '0 && !sched.accept);
      end
      if (sched.running && sched_q.running && sched.phase != '0) begin
        assert (sched.phase == sched_q.phase + 1'b1);
        assert (sched.slot == sched_q.slot);
        assert (sched.accept == sched_q.accept);
      end
      if (sched.running && sched_q.running && sched.phase == '0 && sched.slot != '0) begin
        assert (sched_q.phase == '1);
        assert (sched.slot == sched_q.slot + 1'b1);
      end
      if (sched.readout) begin
        assert (sched.running);
        assert (since_readout_q >= AgeW'(SlotCycles));
      end
      if (sched.emit) begin
        assert (sched.running);
        assert (since_emit_q >= AgeW'(SlotCycles));
      end
    end
  end

  // The cycle after a boundary is phase 0 or stopped, and no other is
  always_comb begin
    if (rst_ni && out_of_reset_q && !init_q) begin
      assert (next_boundary_q == (!sched.running || sched.slot_start));
    end
  end

  // Reach the read-out of a watched active slot, and one after a latency change
  always_comb begin
    if (rst_ni && watching_q && active_q && age_q == readout_delay) begin
      cover (sched.readout);
    end
    if (rst_ni && sched.readout && since_change_q < AgeMax) begin
      cover (since_change_q > 1);
    end
  end

  // Timer state against the history, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      if (!u_timer.running_q) begin
        assert (u_timer.hist_q == '0);
        assert (u_timer.phase_q == '0);
        assert (u_timer.pending_q == '0);
        assert (!u_timer.readout_q && !u_timer.emit_q);
        assert (run_age_q == '0);
      end else begin
        assert (!latency_changed);
        assert (since_change_q >= run_age_q);
        assert (run_age_q == AgeMax || run_age_q[PhaseW-1:0] == u_timer.phase_q);
        assert (run_age_q != '0);
      end
      for (int unsigned i = 0; i < HistDepth; i++) begin
        if (u_timer.hist_q[i]) begin
          assert (int'(last_start) + 64 * i <= int'(run_age_q));
        end
      end
      assert (u_timer.pending_q == pending_expect);
      assert (u_timer.readout_q == (u_timer.running_q &&
          u_timer.phase_q == u_timer.readout_phase && hist_view[u_timer.readout_slots]));
      assert (u_timer.emit_q == (u_timer.running_q &&
          u_timer.phase_q == u_timer.emit_phase && hist_view[u_timer.emit_slots]));
      if (u_timer.running_q && since_readout_q < run_age_q) begin
        assert (u_timer.phase_q == u_timer.readout_phase + PhaseW'(since_readout_q));
      end
      if (u_timer.running_q && since_emit_q < run_age_q) begin
        assert (u_timer.phase_q == u_timer.emit_phase + PhaseW'(since_emit_q));
      end
      if (u_timer.readout_q) begin
        assert (u_timer.readout_slot_q == u_timer.slot_q - SlotW'(u_timer.readout_slots));
      end
      if (u_timer.emit_q) begin
        assert (u_timer.emit_slot_q == u_timer.slot_q - SlotW'(u_timer.emit_slots));
      end
    end
  end

  // Watched cycle against the history
  always_comb begin
    if (rst_ni && watching_q) begin
      assert (age_q != '0);
      assert (watch_latency_q >= LatencyW'(LatencyMin) && watch_latency_q <= LatencyW'(LatencyMax));
      if (!moved) begin
        assert (latency_i == watch_latency_q);
      end
      if (active_q && age_q <= emit_delay) begin
        assert (u_timer.running_q);
        assert (latency_i == watch_latency_q);
        assert (watch_aligned);
        assert (age_q <= run_age_q);
        assert (u_timer.slot_q == slot_q + SlotW'(age_q >> PhaseW));
      end
      if (age_q <= emit_delay && !moved && u_timer.running_q && watch_aligned &&
          age_q <= run_age_q) begin
        assert (u_timer.hist_q[watch_index[2:0]] == active_q);
      end
    end
  end
`else
  // Same checks in concurrent form for simulation
  a_readout_after_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watching_q && age_q == readout_delay && !moved |->
      sched.readout == active_q && (!sched.readout || sched.readout_slot == slot_q));

  a_emit_after_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watching_q && age_q == emit_delay && !moved |->
      sched.emit == active_q && (!sched.emit || sched.emit_slot == slot_q));

  a_busy_until_emit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watching_q && active_q && age_q <= emit_delay |-> busy && !moved);

  a_readout_latency_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.readout |-> since_change_q >= AgeW'(latency_i) - AgeW'(PipeDepth));

  a_emit_latency_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.emit |-> since_change_q >= AgeW'(latency_i));

  a_slot_start_at_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.slot_start == (sched.running && sched.phase == '0));

  a_idle_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sched.running |-> sched.phase == '0 && !sched.accept);

  a_phase_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.running && sched_q.running && sched.phase != '0 |->
      sched.phase == sched_q.phase + 1'b1 && sched.slot == sched_q.slot &&
      sched.accept == sched_q.accept);

  a_slot_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.running && sched_q.running && sched.phase == '0 && sched.slot != '0 |->
      sched_q.phase == '1 && sched.slot == sched_q.slot + 1'b1);

  a_readout_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.readout |-> sched.running && since_readout_q >= AgeW'(SlotCycles));

  a_emit_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.emit |-> sched.running && since_emit_q >= AgeW'(SlotCycles));

  a_next_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset_q |-> next_boundary_q == (!sched.running || sched.slot_start));
`endif

endmodule
