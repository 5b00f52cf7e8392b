// Event aligner proof harness

module event_align_fv
  import ym_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input ym_sched_t                 sched_i,
    input ym_static_t                static_i,
    input ym_rx_t     [NumLinks-1:0] rx_i,
    input logic                      pipe_clear_i,
    input ym_carry_t                 clear_carry_i,
    input logic                      bank_active_i,
    input logic                      switch_pending_i,
    input logic       [  EventW-1:0] switch_event_i
);

  localparam int unsigned SinceW = 7;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam int unsigned RegionW = $clog2(NumRegions);

  logic                                             switch_take;
  logic                                             late_commit;
  ym_raw_lane_t [     NumLinks-1:0]                 lane;
  logic                                             token_valid;
  ym_token_t                                        token;
  logic                                             locked;
  ym_drop_t     [NumAlignDrops-1:0]                 drop;

  logic                                             init_q = 1'b1;
  logic         [       SinceW-1:0]                 since_readout_q;
  logic         [              1:0]                 readout_q;
  logic         [              1:0][     SlotW-1:0] readout_slot_q;
  logic                                             abandoned_q;
  logic                                             taken_q;
  logic                                             previous_valid_q;
  logic         [       EventW-1:0]                 previous_event_q;
  logic         [        SlotW-1:0]                 previous_slot_q;
  logic         [     NumLinks-1:0][NumRegions-1:0] header_seen_q;
  logic         [     NumLinks-1:0]                 header_accepted;
  logic         [      RegionW-1:0]                 region;
  logic         [              7:0]                 hit_run_q;
  logic         [              8:0]                 hit_run_next;

  ym_event_align u_event_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sched_i         (sched_i),
      .static_i        (static_i),
      .rx_i            (rx_i),
      .pipe_clear_i    (pipe_clear_i),
      .clear_carry_i   (clear_carry_i),
      .bank_active_i   (bank_active_i),
      .switch_pending_i(switch_pending_i),
      .switch_event_i  (switch_event_i),
      .switch_take_o   (switch_take),
      .late_commit_o   (late_commit),
      .lane_o          (lane),
      .token_valid_o   (token_valid),
      .token_o         (token),
      .locked_o        (locked),
      .drop_o          (drop)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Delay the read-out to the token
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_readout_q <= SinceMax;
      readout_q       <= '0;
      readout_slot_q  <= '0;
    end else begin
      if (sched_i.readout) begin
        since_readout_q <= SinceW'(1);
      end else if (since_readout_q != SinceMax) begin
        since_readout_q <= since_readout_q + 1'b1;
      end
      readout_q      <= {readout_q[0], sched_i.readout};
      readout_slot_q <= {readout_slot_q[0], sched_i.readout_slot};
    end
  end

  // Note a clear that came two or more cycles after the last read-out start, until the next one
  always_ff @(posedge clk_i) begin
    if (!rst_ni || sched_i.readout) begin
      abandoned_q <= 1'b0;
    end else if (pipe_clear_i && !readout_q[0]) begin
      abandoned_q <= 1'b1;
    end
  end

  // Remember the last token and whether the aligner took its number from the links
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q          <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_event_q <= '0;
      previous_slot_q  <= '0;
    end else begin
      taken_q <= u_event_align.cut_q && u_event_align.take_winner;
      if (token_valid) begin
        previous_valid_q <= token.locked;
        previous_event_q <= token.event_num;
        previous_slot_q  <= token.slot;
      end
    end
  end

  // Count consecutive read-outs of the locked aligner at which another number had more links
  // than the expected one
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !sched_i.running) begin
      hit_run_q <= '0;
    end else if (u_event_align.cut_q) begin
      if (u_event_align.locked_q && u_event_align.relock_hit && !u_event_align.take_winner) begin
        hit_run_q <= (hit_run_q == '1) ? hit_run_q : hit_run_q + 1'b1;
      end else begin
        hit_run_q <= '0;
      end
    end
  end

  assign hit_run_next = {1'b0, hit_run_q} + 1'b1;

  // Note the headers each link accepted into each region since its clear
  assign region = u_event_align.port_slot_q[RxLatency-1].region;

  // The link's frame kind FrameAccepted is 0
  for (genvar l = 0; l < NumLinks; l++) begin : g_header
    assign header_accepted[l] = rx_i[l].hdr && static_i.link_enable[l] &&
        u_event_align.g_link[l].u_link.frame_d.kind == 2'd0;

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          header_seen_q[l][r] <= 1'b0;
        end else if (region == RegionW'(r)) begin
          if (header_accepted[l]) begin
            header_seen_q[l][r] <= 1'b1;
          end else if (u_event_align.region_clear) begin
            header_seen_q[l][r] <= 1'b0;
          end
        end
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

  // Settings are static, and read-outs come at most once per slot while the timer runs
  always_comb begin
    assume (static_i.relock != '0);
    if (sched_i.readout) begin
      assume (sched_i.running);
      assume (since_readout_q >= SinceW'(SlotCycles));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (static_i == $past(static_i));
    end
  end

  // Narrow the cover search to headers on link 0. This only shortens the search, because a
  // state reached under more constraints is reachable without them.
`ifdef COVER
  always_comb begin
    for (int unsigned l = 1; l < NumLinks; l++) begin
      assume (rx_i[l] == '0);
    end
    assume (!rx_i[0].obj && !pipe_clear_i && !switch_pending_i);
  end
`endif

  // One token per read-out, two cycles after it
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (token_valid == readout_q[1]);
      if (token_valid) begin
        assert (token.slot == readout_slot_q[1]);
      end
    end
  end

  // No lane after a clear abandons a read-out, until the next read-out
  always_comb begin
    if (rst_ni && abandoned_q) begin
      assert (!u_event_align.read_run_q);
    end
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_abandon
    always_comb begin
      if (rst_ni && abandoned_q) begin
        assert (!lane[l].valid);
        assert (!u_event_align.g_link[l].u_link.lane_read_q);
      end
    end
  end

  // A locked token continues the numbering of the token before it
  always_comb begin
    if (rst_ni && token_valid && token.locked && !taken_q) begin
      assert (previous_valid_q);
      assert (token.event_num - previous_event_q == token.slot - previous_slot_q);
    end
  end

  // A relock takes the other number at the RELOCK-th such read-out, and never earlier
  always_comb begin
    if (rst_ni && u_event_align.cut_q && u_event_align.locked_q) begin
      assert (u_event_align.take_winner ==
          (u_event_align.relock_hit && hit_run_next >= {1'b0, static_i.relock}));
    end
  end

  // At most one accepted header per link and window
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      if (rst_ni && header_accepted[l]) begin
        assert (!header_seen_q[l][region] || u_event_align.region_clear);
      end
    end
  end

  // Aligner state against the tracked tokens, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_event_align.cut_q == readout_q[0]);
      if (readout_q[0]) begin
        assert (since_readout_q == SinceW'(1));
        assert (u_event_align.slot_q == readout_slot_q[0]);
        assert (u_event_align.expected_q == u_event_align.slot_q + u_event_align.offset_q);
      end
      if (readout_q[1]) begin
        assert (since_readout_q == SinceW'(2));
      end
      assert (u_event_align.relock_count_q == hit_run_q);
      if (u_event_align.cut_q) begin
        assert (u_event_align.relock_last_q == (hit_run_next >= {1'b0, static_i.relock}));
      end
      if (u_event_align.offset_load_q) begin
        assert (token_valid && token.locked && taken_q);
        assert (token.event_num == u_event_align.winner_event_q);
        assert (token.slot == u_event_align.slot_q);
      end else if (u_event_align.locked_q) begin
        assert (previous_valid_q);
        assert (u_event_align.offset_q == previous_event_q - previous_slot_q);
      end
      if (token_valid && !taken_q) begin
        assert (!token.locked || token.event_num - token.slot == u_event_align.offset_q);
      end
    end
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_seen_check
    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      always_comb begin
        if (rst_ni && header_seen_q[l][r]) begin
          assert (u_event_align.g_link[l].u_link.region_q[r].accepted);
        end
      end
    end
  end

  // Reach a locked token that continues the numbering, a relock and a duplicate header
  always_comb begin
    if (rst_ni && token_valid && token.locked && !taken_q) begin
      cover (previous_valid_q);
    end
    if (rst_ni && u_event_align.cut_q && u_event_align.locked_q) begin
      cover (u_event_align.take_winner);
    end
    if (rst_ni && rx_i[0].hdr && u_event_align.window && header_seen_q[0][region]) begin
      cover (!u_event_align.region_clear);
    end
  end
`else
  // Same checks in concurrent form for simulation
  a_token_per_read_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid == readout_q[1]);

  a_token_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid |-> token.slot == readout_slot_q[1]);

  a_numbering_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid && token.locked && !taken_q |->
      previous_valid_q && token.event_num - previous_event_q == token.slot - previous_slot_q);

  a_relock_after_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_event_align.cut_q && u_event_align.locked_q |->
      u_event_align.take_winner ==
      (u_event_align.relock_hit && hit_run_next >= {1'b0, static_i.relock}));

  for (genvar l = 0; l < NumLinks; l++) begin : g_abandon_check
    a_no_lane_after_abandon :
    assert property (@(posedge clk_i) disable iff (!rst_ni) abandoned_q |-> !lane[l].valid);
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_header_check
    a_one_header_per_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        header_accepted[l] |-> !header_seen_q[l][region] || u_event_align.region_clear);
  end
`endif

endmodule
