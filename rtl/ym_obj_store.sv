// Collection banks, sort and read-out

module ym_obj_store
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type obj_lane_t = ym_obj_lane_t,
    parameter type token_t = ym_token_t,
    parameter type drop_t = ym_drop_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          pipe_clear_i,
    input  obj_lane_t [         LinkMu:0] obj_i,
    input  logic                          token_valid_i,
    input  token_t                        token_i,
    output logic                          load_start_o,
    output obj_lane_t [              1:0] clu_load_o,
    output obj_lane_t                     mu_load_o,
    output obj_lane_t                     trk_o,
    output logic                          trk_first_o,
    output logic                          token_valid_o,
    output token_t                        token_o,
    output drop_t     [NumStoreDrops-1:0] drop_o
);

  localparam int unsigned NumObjLanes = LinkMu + 1;
  localparam int unsigned NumCollections = 3;
  localparam int unsigned CollTrk = 0;
  localparam int unsigned CollClu = 1;
  localparam int unsigned CollMu = 2;
  localparam int unsigned MaxReads = 2;
  localparam int unsigned SortLayersPerStage = 2;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);

  // Steps after the token, which arrives at R + OffUnpackToken
  localparam int unsigned StepW = 6;
  localparam int unsigned LoadStep = OffClusterLoad - OffUnpackToken;
  localparam int unsigned TrackStep = OffTrackStream - OffUnpackToken;
  localparam int unsigned LastStep = TrackStep - 1;

  // Objects come at most this many cycles ahead of their token
  localparam int unsigned TokenWindow = OffUnpackToken - OffUnpackOut;
  localparam int unsigned AgeW = $clog2(TokenWindow + 1);

  // Bank word; link and index follow from the slot
  typedef struct packed {
    logic [PtW-1:0]           pt;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic [QualW-1:0]         quality;
    logic                     sat;
    logic                     em;
  } stored_t;

  // Collection shapes
  function automatic int unsigned coll_first_link(input int unsigned coll);
    case (coll)
      CollTrk: return LinkTrk0;
      CollClu: return LinkClu0;
      default: return LinkMu;
    endcase
  endfunction

  function automatic int unsigned coll_lanes(input int unsigned coll);
    return (coll == CollMu) ? 1 : 2;
  endfunction

  function automatic int unsigned coll_link_cap(input int unsigned coll);
    case (coll)
      CollTrk: return Cfg.trk_link_cap;
      CollClu: return Cfg.clu_link_cap;
      default: return Cfg.mu_link_cap;
    endcase
  endfunction

  function automatic int unsigned coll_size(input int unsigned coll);
    case (coll)
      CollTrk: return Cfg.trk_sort;
      CollClu: return Cfg.clu_sort;
      default: return Cfg.mu_sort;
    endcase
  endfunction

  function automatic int unsigned coll_cap(input int unsigned coll);
    case (coll)
      CollTrk: return Cfg.trk_cap;
      CollClu: return Cfg.clu_cap;
      default: return Cfg.mu_cap;
    endcase
  endfunction

  function automatic int unsigned coll_reads(input int unsigned coll);
    return (coll == CollClu) ? 2 : 1;
  endfunction

  function automatic int unsigned coll_out_step(input int unsigned coll);
    return (coll == CollTrk) ? TrackStep : LoadStep;
  endfunction

  function automatic int unsigned sort_latency(input int unsigned size);
    int unsigned phases;
    phases = $clog2(size);
    return (phases * (phases + 1) / 2 + SortLayersPerStage - 1) / SortLayersPerStage;
  endfunction

  logic                                         token_take;
  logic      [   NumObjLanes-1:0]               obj_write;
  logic                                         fill_open_q;
  logic      [          AgeW-1:0]               fill_age_q;
  logic                                         fill_stale;
  logic                                         busy_q;
  logic      [         StepW-1:0]               step_q;
  logic                                         fill_q;
  logic                                         event_bank_q;
  token_t                                       token_q;
  drop_t     [ NumStoreDrops-1:0]               cap_drop;
  obj_lane_t [NumCollections-1:0][MaxReads-1:0] coll_out;

  // Discard the token and objects of the clear cycle
  assign token_take = token_valid_i && !pipe_clear_i;

  for (genvar l = 0; l < NumObjLanes; l++) begin : g_write
    assign obj_write[l] = obj_i[l].valid && !pipe_clear_i && !fill_stale;
  end

  // Time the filling bank from its first object. Objects whose token has not
  // come within the read window belong to an abandoned read-out, so they are
  // dropped before the next event fills the bank.
  assign fill_stale = fill_open_q && fill_age_q == AgeW'(TokenWindow) && !token_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_open_q <= 1'b0;
      fill_age_q  <= '0;
    end else if (pipe_clear_i || token_take || fill_stale) begin
      fill_open_q <= 1'b0;
      fill_age_q  <= '0;
    end else if (fill_open_q) begin
      fill_age_q <= fill_age_q + 1'b1;
    end else if (obj_write != '0) begin
      fill_open_q <= 1'b1;
      fill_age_q  <= AgeW'(1);
    end
  end

  // Step through the first part of the event from its token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (pipe_clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (token_take) begin
      busy_q <= 1'b1;
      step_q <= StepW'(1);
    end else if (busy_q) begin
      busy_q <= step_q != StepW'(LastStep);
      step_q <= step_q + 1'b1;
    end
  end

  // Fill one bank while the other is read out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q       <= 1'b0;
      event_bank_q <= 1'b0;
    end else if (pipe_clear_i) begin
      fill_q       <= 1'b0;
      event_bank_q <= 1'b0;
    end else if (token_take) begin
      fill_q       <= !fill_q;
      event_bank_q <= fill_q;
    end
  end

  for (genvar coll = 0; coll < NumCollections; coll++) begin : g_coll
    localparam int unsigned FirstLink = coll_first_link(coll);
    localparam int unsigned Lanes = coll_lanes(coll);
    localparam int unsigned LinkCap = coll_link_cap(coll);
    localparam int unsigned Size = coll_size(coll);
    localparam int unsigned Cap = coll_cap(coll);
    localparam int unsigned Reads = coll_reads(coll);
    localparam int unsigned OutStep = coll_out_step(coll);
    localparam int unsigned SortLatency = sort_latency(Size);
    localparam int unsigned IndexW = $clog2(LinkCap);
    localparam int unsigned BankAddrW = $clog2(Size);
    localparam int unsigned StreamCycles = Cap / Reads;
    localparam int unsigned StreamW = $clog2(StreamCycles + 1);
    localparam int unsigned Beyond = Size - Cap;
    localparam int unsigned Groups = (Beyond + GroupSize - 1) / GroupSize;
    localparam int unsigned DropW = $clog2(Beyond + 1);
    // A stream that runs into the next event's sort needs its own copy of the ranks
    localparam bit StreamCopy = OutStep + StreamCycles > SlotCycles;
    // Only clusters keep em, which leaves the bit of the track and muon banks without a load
    localparam bit KeepEm = coll == CollClu;

    // Sort key {valid, pt, inverted slot}: hardest first, then the lower slot
    typedef struct packed {
      logic                 valid;
      logic [PtW-1:0]       pt;
      logic [BankAddrW-1:0] slot_n;
    } entry_t;

    typedef struct packed {
      logic                 valid;
      logic [BankAddrW-1:0] slot;
    } rank_t;

    logic [Lanes-1:0][BankAddrW-1:0] write_addr;
    stored_t [Lanes-1:0] write_data;
    stored_t [1:0][Size-1:0] data_q;
    logic [1:0][Size-1:0] valid_q;
    entry_t [Size-1:0] sort_in;
    logic sort_valid;
    entry_t [Size-1:0] sort_out;
    rank_t [Cap-1:0] sorted;
    logic sorted_q;
    logic stream_load;
    logic stream_first;
    rank_t [Reads-1:0] read_rank;
    rank_t [Cap-1:0] stream_q;
    logic [StreamW-1:0] stream_left_q;
    logic stream_bank_q;
    logic [Lanes-1:0][CountW-1:0] drop_count;
    logic drop_valid;

    // Place objects at 32 x lane + index, with the link cap in place of 32
    always_comb begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        write_addr[k] = BankAddrW'(k * LinkCap) +
            BankAddrW'(obj_i[FirstLink+k].obj.index[IndexW-1:0]);
        write_data[k].pt = obj_i[FirstLink+k].obj.pt;
        write_data[k].eta = obj_i[FirstLink+k].obj.eta;
        write_data[k].phi = obj_i[FirstLink+k].obj.phi;
        write_data[k].z0 = obj_i[FirstLink+k].obj.z0;
        write_data[k].charge = obj_i[FirstLink+k].obj.charge;
        write_data[k].quality = obj_i[FirstLink+k].obj.quality;
        write_data[k].sat = obj_i[FirstLink+k].obj.sat;
        write_data[k].em = obj_i[FirstLink+k].obj.em;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (obj_write[FirstLink+k]) begin
          data_q[fill_q][write_addr[k]] <= write_data[k];
        end
      end
    end

    // Clear the filled bank as it goes into the sorter, and both banks at a clear
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else if (pipe_clear_i) begin
        valid_q <= '0;
      end else begin
        if (token_take || fill_stale) begin
          valid_q[fill_q] <= '0;
        end
        for (int unsigned k = 0; k < Lanes; k++) begin
          if (obj_write[FirstLink+k]) begin
            valid_q[fill_q][write_addr[k]] <= 1'b1;
          end
        end
      end
    end

    // Sort the filled bank when the token arrives
    always_comb begin
      for (int unsigned slot = 0; slot < Size; slot++) begin
        sort_in[slot].valid  = valid_q[fill_q][slot];
        sort_in[slot].pt     = valid_q[fill_q][slot] ? data_q[fill_q][slot].pt : '0;
        sort_in[slot].slot_n = ~BankAddrW'(slot);
      end
    end

    ym_bitonic_sorter #(
        .entry_t       (entry_t),
        .N             (Size),
        .LayersPerStage(SortLayersPerStage)
    ) u_sorter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (pipe_clear_i),
        .in_valid_i (token_take),
        .in_i       (sort_in),
        .out_valid_o(sort_valid),
        .out_o      (sort_out)
    );

    always_comb begin
      for (int unsigned rank = 0; rank < Cap; rank++) begin
        sorted[rank].valid = sort_out[rank].valid;
        sorted[rank].slot  = ~sort_out[rank].slot_n;
      end
    end

    // Start the stream one cycle before its first read
    assign stream_load  = busy_q && step_q == StepW'(OutStep - 2);
    assign stream_first = stream_left_q == StreamW'(StreamCycles);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sorted_q <= 1'b0;
      end else if (pipe_clear_i) begin
        sorted_q <= 1'b0;
      end else if (sort_valid) begin
        sorted_q <= 1'b1;
      end else if (stream_first) begin
        sorted_q <= 1'b0;
      end
    end

    if (StreamCopy) begin : g_copy
      rank_t [Cap-1:0] rank_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rank_q <= '0;
        end else if (sort_valid) begin
          rank_q <= sorted;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stream_q <= '0;
        end else if (stream_load) begin
          stream_q <= rank_q;
        end else if (stream_left_q != '0) begin
          stream_q <= stream_q >> (Reads * $bits(rank_t));
        end
      end

      assign read_rank = stream_q[Reads-1:0];
    end else begin : g_in_place
      rank_t [Cap-1:0] ranks;

      // The sort can end in the cycle of the first read, so that read takes
      // the ranks straight from the sorter
      assign ranks     = sort_valid ? sorted : stream_q;
      assign read_rank = ranks[Reads-1:0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stream_q <= '0;
        end else if (stream_left_q != '0) begin
          stream_q <= ranks >> (Reads * $bits(rank_t));
        end else if (sort_valid) begin
          stream_q <= sorted;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_left_q <= '0;
        stream_bank_q <= 1'b0;
      end else if (pipe_clear_i) begin
        stream_left_q <= '0;
      end else if (stream_load) begin
        stream_left_q <= StreamW'(StreamCycles);
        stream_bank_q <= event_bank_q;
      end else if (stream_left_q != '0) begin
        stream_left_q <= stream_left_q - 1'b1;
      end
    end

    // Read the objects of the next ranks from the bank
    for (genvar read = 0; read < MaxReads; read++) begin : g_read
      if (read < Reads) begin : g_used
        obj_lane_t                 out_q;
        stored_t                   stored;
        logic      [BankAddrW-1:0] slot;

        assign slot   = read_rank[read].slot;
        assign stored = data_q[stream_bank_q][slot];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            out_q <= '0;
          end else if (pipe_clear_i) begin
            out_q <= '0;
          end else if (stream_left_q != '0 && read_rank[read].valid) begin
            out_q.valid       <= 1'b1;
            out_q.obj.pt      <= stored.pt;
            out_q.obj.eta     <= stored.eta;
            out_q.obj.phi     <= stored.phi;
            out_q.obj.z0      <= stored.z0;
            out_q.obj.charge  <= stored.charge;
            out_q.obj.quality <= stored.quality;
            out_q.obj.sat     <= stored.sat;
            out_q.obj.em      <= KeepEm && stored.em;
            out_q.obj.link    <= 3'(FirstLink + (32'(slot) >> IndexW));
            out_q.obj.index   <= 5'(slot[IndexW-1:0]);
          end else begin
            out_q <= '0;
          end
        end

        assign coll_out[coll][read] = out_q;
      end else begin : g_unused
        assign coll_out[coll][read] = '0;
      end
    end

    // Count the objects at or beyond the cap, per link, in two steps
    if (Beyond > 0) begin : g_cap
      logic [Lanes-1:0][Groups-1:0][GroupCountW-1:0] group_count_q;
      logic                                          group_valid_q;
      logic [Lanes-1:0][ DropW-1:0]                  drop_count_q;
      logic                                          drop_valid_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_valid_q <= 1'b0;
          drop_valid_q  <= 1'b0;
        end else if (pipe_clear_i) begin
          group_valid_q <= 1'b0;
          drop_valid_q  <= 1'b0;
        end else begin
          group_valid_q <= sort_valid;
          drop_valid_q  <= group_valid_q;
        end
      end

      always_ff @(posedge clk_i) begin
        if (sort_valid) begin
          for (int unsigned k = 0; k < Lanes; k++) begin
            for (int unsigned group = 0; group < Groups; group++) begin
              logic [GroupCountW-1:0] count;
              count = '0;
              for (int unsigned i = 0; i < GroupSize; i++) begin
                int unsigned rank;
                logic [BankAddrW-1:0] slot;
                rank = Cap + group * GroupSize + i;
                if (rank < Size) begin
                  slot = ~sort_out[rank].slot_n;
                  if (sort_out[rank].valid && (32'(slot) >> IndexW) == k) begin
                    count = count + 1'b1;
                  end
                end
              end
              group_count_q[k][group] <= count;
            end
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (group_valid_q) begin
          for (int unsigned k = 0; k < Lanes; k++) begin
            logic [DropW-1:0] count;
            count = '0;
            for (int unsigned group = 0; group < Groups; group++) begin
              count = count + DropW'(group_count_q[k][group]);
            end
            drop_count_q[k] <= count;
          end
        end
      end

      for (genvar k = 0; k < Lanes; k++) begin : g_lane
        assign drop_count[k] = CountW'(drop_count_q[k]);
      end
      assign drop_valid = drop_valid_q;
    end else begin : g_no_cap
      assign drop_count = '0;
      assign drop_valid = 1'b0;
    end

    for (genvar k = 0; k < Lanes; k++) begin : g_drop
      assign cap_drop[FirstLink+k].valid  = drop_valid && drop_count[k] != '0;
      assign cap_drop[FirstLink+k].link   = 3'(FirstLink + k);
      assign cap_drop[FirstLink+k].reason = ReasonCap;
      assign cap_drop[FirstLink+k].count  = drop_count[k];
    end

    // Checks
`ifndef SYNTHESIS
    for (genvar k = 0; k < Lanes; k++) begin : g_lane_check
      a_index_in_link_cap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          obj_i[FirstLink+k].valid |-> 32'(obj_i[FirstLink+k].obj.index) < LinkCap);

      a_link_of_lane :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          obj_i[FirstLink+k].valid |-> obj_i[FirstLink+k].obj.link == 3'(FirstLink + k));

      a_bank_not_in_stream :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          obj_write[FirstLink+k] && stream_left_q != '0 |-> stream_bank_q != fill_q);

      if (!KeepEm) begin : g_no_em
        a_em_clusters_only :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            obj_i[FirstLink+k].valid |-> !obj_i[FirstLink+k].obj.em);
      end
    end

    if (StreamCopy) begin : g_copy_check
      a_sorted_before_copy :
      assert property (@(posedge clk_i) disable iff (!rst_ni) stream_load |-> sorted_q);
    end else begin : g_in_place_check
      a_sorted_before_stream :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stream_first |-> sorted_q || sort_valid);
    end

    // Cap drops must reach the token before it leaves
    logic drops_pending_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drops_pending_q <= 1'b0;
      end else if (pipe_clear_i) begin
        drops_pending_q <= 1'b0;
      end else if (sort_valid && Beyond > 0) begin
        drops_pending_q <= 1'b1;
      end else if (drop_valid) begin
        drops_pending_q <= 1'b0;
      end
    end

    a_drops_before_token :
    assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_o |-> !drops_pending_q);
`endif

    // The sort must end by the first read, and its cap drops reach the token
    if ((StreamCopy ? SortLatency + 2 : SortLatency) > OutStep - 1 ||
        SortLatency + 3 > TrackStep) begin : g_late_sort
      $error(
          "ym_obj_store: the sort of %0d entries takes %0d cycles, too late for its stream",
          Size,
          SortLatency
      );
    end
  end

  assign trk_o      = coll_out[CollTrk][0];
  assign clu_load_o = coll_out[CollClu];
  assign mu_load_o  = coll_out[CollMu][0];

  // Report the cap drops and add them to the event
  assign drop_o     = cap_drop;

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      token_q <= token_i;
    end else begin
      for (int unsigned l = 0; l < NumStoreDrops; l++) begin
        if (cap_drop[l].valid) begin
          token_q.link[l].dropped <= add_status_count(token_q.link[l].dropped, cap_drop[l].count);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_start_o  <= 1'b0;
      trk_first_o   <= 1'b0;
      token_valid_o <= 1'b0;
    end else begin
      load_start_o  <= !pipe_clear_i && busy_q && step_q == StepW'(LoadStep - 1);
      trk_first_o   <= !pipe_clear_i && busy_q && step_q == StepW'(TrackStep - 1);
      token_valid_o <= !pipe_clear_i && busy_q && step_q == StepW'(TrackStep - 1);
    end
  end

  assign token_o = token_q;

  // Checks
  if (Cfg.trk_sort != 2 * Cfg.trk_link_cap || Cfg.clu_sort != 2 * Cfg.clu_link_cap ||
      Cfg.mu_sort != Cfg.mu_link_cap) begin : g_bad_sort_size
    $error("ym_obj_store: each sort must hold exactly the links of its collection");
  end

  if (Cfg.trk_cap > Cfg.trk_sort || Cfg.clu_cap > Cfg.clu_sort || Cfg.mu_cap > Cfg.mu_sort ||
      Cfg.clu_cap % 2 != 0 || Cfg.trk_cap == 0 || Cfg.clu_cap == 0 ||
      Cfg.mu_cap == 0) begin : g_bad_cap
    $error("ym_obj_store: caps must be nonzero, fit their sorts, and the cluster cap be even");
  end

`ifndef SYNTHESIS
  logic [StepW:0] since_token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_token_q <= '1;
    end else if (token_valid_i) begin
      since_token_q <= '0;
    end else if (since_token_q != '1) begin
      since_token_q <= since_token_q + 1'b1;
    end
  end

  a_token_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> since_token_q >= (StepW + 1)'(SlotCycles - 1));

  for (genvar l = 0; l < NumObjLanes; l++) begin : g_fill_check
    a_object_outside_sort :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        obj_i[l].valid |-> !token_valid_i && !busy_q);
  end

  a_token_with_first_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_o |-> trk_first_o);
`endif

endmodule
