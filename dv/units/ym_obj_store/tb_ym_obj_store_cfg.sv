// Collection store against a model, one configuration

module tb_ym_obj_store_cfg
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter string Name = "full",
    parameter int unsigned NumEvents = 200,
    parameter logic [31:0] Seed = 32'h1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned NumObjLanes = LinkMu + 1;
  localparam int unsigned FirstReadout = 4;
  localparam int unsigned MaxGap = 40;
  localparam int unsigned NumCycles = FirstReadout + NumEvents * (SlotCycles + MaxGap) + 160;
  localparam int unsigned NumCollections = 3;
  localparam int unsigned StatusMax = 4095;
  localparam int unsigned LastTrackOut = OffTrackStream + Cfg.trk_cap - 1;

  // Clear cycles: among the objects, with the token, or after the token
  typedef enum int {
    ClearFill,
    ClearToken,
    ClearStream
  } clear_kind_e;
  localparam int unsigned NumClearKinds = 3;

  typedef struct {
    ym_obj_t obj;
    int      key;
  } entry_t;

  logic                             clear_in;
  ym_obj_lane_t [  NumObjLanes-1:0] obj_in;
  logic                             token_valid_in;
  ym_token_t                        token_in;
  logic                             load_start;
  ym_obj_lane_t [              1:0] clu_load;
  ym_obj_lane_t                     mu_load;
  ym_obj_lane_t                     trk;
  logic                             trk_first;
  logic                             token_valid_out;
  ym_token_t                        token_out;
  ym_drop_t     [NumStoreDrops-1:0] drop;

  // Stimulus and expectations by cycle
  logic                             stim_clear             [];
  ym_obj_lane_t [  NumObjLanes-1:0] stim_obj               [];
  logic                             stim_token_valid       [];
  ym_token_t                        stim_token             [];
  logic                             exp_load_start         [];
  ym_obj_lane_t [              1:0] exp_clu_load           [];
  ym_obj_lane_t                     exp_mu_load            [];
  ym_obj_lane_t                     exp_trk                [];
  logic                             exp_trk_first          [];
  logic                             exp_token_valid        [];
  ym_token_t                        exp_token              [];
  int                               exp_token_event        [];
  int                               drop_window            [];
  int unsigned                      exp_cap_drops          []              [NumStoreDrops];
  int unsigned                      got_cap_drops          []              [NumStoreDrops];

  logic         [             31:0] rng_state;
  int unsigned                      cap_drop_total;
  int unsigned                      full_events;
  int unsigned                      status_saturated_count;
  int unsigned                      readouts               [];
  logic                             lost                   [];
  int unsigned                      clear_count            [NumClearKinds];
  int unsigned                      orphan_objects;
  int unsigned                      lost_events;
  int unsigned                      em_out_count;
  int unsigned                      plain_out_count;
  int unsigned                      em_beyond_count;

  ym_obj_store #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (clear_in),
      .obj_i        (obj_in),
      .token_valid_i(token_valid_in),
      .token_i      (token_in),
      .load_start_o (load_start),
      .clu_load_o   (clu_load),
      .mu_load_o    (mu_load),
      .trk_o        (trk),
      .trk_first_o  (trk_first),
      .token_valid_o(token_valid_out),
      .token_o      (token_out),
      .drop_o       (drop)
  );

  `include "dv/units/ym_unit_seed.svh"
  `include "dv/units/ym_unit_random.svh"

  function automatic logic [31:0] next_random();
    rng_state = xorshift(rng_state);
    return rng_state;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic int unsigned link_cap_of(input int unsigned link);
    if (link <= LinkTrk1) return Cfg.trk_link_cap;
    if (link <= LinkClu1) return Cfg.clu_link_cap;
    return Cfg.mu_link_cap;
  endfunction

  // Harder first, then the lower key
  function automatic logic ranks_before(input entry_t a, input entry_t b);
    if (a.obj.pt != b.obj.pt) return a.obj.pt > b.obj.pt;
    return a.key < b.key;
  endfunction

  task automatic sort_collection(inout entry_t entries[$]);
    for (int i = 1; i < entries.size(); i++) begin
      entry_t moving;
      int j;
      moving = entries[i];
      j = i - 1;
      while (j >= 0 && ranks_before(
          moving, entries[j]
      )) begin
        entries[j+1] = entries[j];
        j--;
      end
      entries[j+1] = moving;
    end
  endtask

  function automatic ym_obj_lane_t lane_of(input entry_t entries[$], input int unsigned rank);
    if (rank < entries.size()) return '{valid: 1'b1, obj: entries[rank].obj};
    return '0;
  endfunction

  // Lay out every event and what the block must answer
  task automatic build_events();
    int unsigned readout;
    int unsigned clear_cycles[$];
    logic clear_orphans[$];
    int unsigned forced_kinds[$];
    int unsigned stream_edges[$];
    logic cleared_last;
    readout = FirstReadout;
    cleared_last = 1'b0;
    stream_edges = '{
        OffUnpackToken + 1,
        OffClusterLoad - 2,
        OffClusterLoad - 1,
        OffClusterLoad,
        OffClusterLoad + 1,
        OffTrackStream - 1,
        OffTrackStream,
        LastTrackOut - 1
    };
    for (int unsigned e = 0; e < NumEvents; e++) begin
      entry_t collection[NumCollections][$];
      int unsigned kind;
      logic forced;
      int unsigned pt_base;
      int unsigned pt_spread;
      int unsigned token_cycle;
      int unsigned out_cycle;
      ym_token_t token;

      // Full occupancy, empty, or random with gaps
      kind   = below(10);
      forced = forced_kinds.size() != 0;
      if (forced) kind = forced_kinds.pop_front();

      // Now and then a clear against this event, never against two events in a
      // row or a forced one. The kinds take turns, and every other clear of a
      // kind sends orphans.
      if (!cleared_last && !forced && e > 0 && e + 2 < NumEvents && below(6) == 0) begin
        clear_kind_e clear_kind;
        int unsigned clear_cycle;
        clear_kind = clear_kind_e'(clear_cycles.size() % NumClearKinds);
        case (clear_kind)
          ClearFill:  clear_cycle = readout + OffUnpackOut + below(Cfg.trk_link_cap);
          ClearToken: clear_cycle = readout + OffUnpackToken;
          default: begin
            // Every other one just before an output or a report of this event,
            // which then has objects beyond every cap
            if (clear_count[ClearStream] % 2 == 0) begin
              clear_cycle = readout + stream_edges[(clear_count[ClearStream]/2)%stream_edges.size()];
              kind = below(3);
            end else begin
              clear_cycle = readout + OffUnpackToken + 1 + below(LastTrackOut - OffUnpackToken);
            end
          end
        endcase
        clear_count[clear_kind]++;
        clear_orphans.push_back((clear_cycles.size() / NumClearKinds) % 2 == 0);
        clear_cycles.push_back(clear_cycle);

        // Follow orphans with an empty event, in which a leaked one would show
        if (clear_orphans[$]) begin
          if (clear_kind == ClearStream) forced_kinds.push_back(4 + below(6));
          forced_kinds.push_back(3);
        end
        cleared_last = 1'b1;
      end else begin
        cleared_last = 1'b0;
      end

      if (kind < 3) full_events++;
      pt_base   = below(4) == 0 ? 16383 - below(4) : below(16000);
      pt_spread = below(2) == 0 ? 4 : 64;

      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        int unsigned count;
        int unsigned coll;
        coll  = (l <= LinkTrk1) ? 0 : (l <= LinkClu1) ? 1 : 2;
        count = (kind < 3) ? link_cap_of(l) : (kind == 3) ? 0 : below(link_cap_of(l) + 1);
        for (int unsigned i = 0; i < count; i++) begin
          ym_obj_t obj;
          entry_t  entry;
          if (kind >= 4 && below(5) == 0) continue;
          obj = ym_obj_t'({next_random(), next_random()});
          obj.pt = PtW'(pt_base + below(pt_spread));
          if (obj.pt > 16383 - pt_spread) obj.pt = 16383;
          obj.sat = obj.pt == PtSaturated;
          obj.em = coll == 1 && obj.em;
          obj.link = 3'(l);
          obj.index = 5'(i);
          stim_obj[readout+OffUnpackOut+i][l] = '{valid: 1'b1, obj: obj};
          entry.obj = obj;
          entry.key = (l == LinkTrk1 || l == LinkClu1) ? 32 + int'(i) : int'(i);
          collection[coll].push_back(entry);
        end
      end
      for (int unsigned coll = 0; coll < NumCollections; coll++) begin
        sort_collection(collection[coll]);
      end

      token = ym_token_t'({
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random()
      });
      for (int unsigned l = 0; l < NumLinks; l++) begin
        if (below(5) == 0) token.link[l].dropped = 12'(StatusMax - below(30));
      end
      token_cycle = readout + OffUnpackToken;
      stim_token_valid[token_cycle] = 1'b1;
      stim_token[token_cycle] = token;

      // Cluster and muon load
      exp_load_start[readout+OffClusterLoad] = 1'b1;
      for (int unsigned i = 0; i < Cfg.clu_cap / 2; i++) begin
        out_cycle = readout + OffClusterLoad + i;
        exp_clu_load[out_cycle][0] = lane_of(collection[1], 2 * i);
        exp_clu_load[out_cycle][1] = lane_of(collection[1], 2 * i + 1);
      end
      for (int unsigned m = 0; m < Cfg.mu_cap; m++) begin
        exp_mu_load[readout+OffClusterLoad+m] = lane_of(collection[2], m);
      end

      // Track stream
      exp_trk_first[readout+OffTrackStream] = 1'b1;
      for (int unsigned j = 0; j < Cfg.trk_cap; j++) begin
        exp_trk[readout+OffTrackStream+j] = lane_of(collection[0], j);
      end

      // Clusters with and without em, in the stream and beyond the cap
      for (int unsigned rank = 0; rank < collection[1].size(); rank++) begin
        if (!collection[1][rank].obj.em) begin
          if (rank < Cfg.clu_cap) plain_out_count++;
        end else if (rank < Cfg.clu_cap) begin
          em_out_count++;
        end else begin
          em_beyond_count++;
        end
      end

      // Cap drops, reported between the token in and the token out
      for (int unsigned coll = 0; coll < NumCollections; coll++) begin
        int unsigned cap;
        cap = (coll == 0) ? Cfg.trk_cap : (coll == 1) ? Cfg.clu_cap : Cfg.mu_cap;
        for (int unsigned rank = cap; rank < collection[coll].size(); rank++) begin
          exp_cap_drops[e][collection[coll][rank].obj.link]++;
          cap_drop_total++;
        end
      end
      for (int unsigned c = token_cycle + 1; c <= readout + OffTrackStream; c++) begin
        drop_window[c] = e;
      end
      for (int unsigned l = 0; l < NumStoreDrops; l++) begin
        int unsigned dropped;
        dropped = int'(token.link[l].dropped) + exp_cap_drops[e][l];
        if (dropped > StatusMax) status_saturated_count++;
        token.link[l].dropped = dropped > StatusMax ? 12'(StatusMax) : 12'(dropped);
      end
      exp_token_valid[readout+OffTrackStream] = 1'b1;
      exp_token[readout+OffTrackStream] = token;
      exp_token_event[readout+OffTrackStream] = e;
      readouts[e] = readout;

      readout += SlotCycles + ((below(4) == 0) ? below(MaxGap + 1) : 0);
    end

    foreach (clear_cycles[i]) apply_clear(clear_cycles[i], clear_orphans[i]);
  endtask

  // A clear in cycle T loses every event read out at T - 2 or earlier that has
  // output still to come. Nothing of such an event may appear after T. With
  // orphans, the rest of a lost event's objects still arrives, without a token.
  task automatic apply_clear(input int unsigned clear_cycle, input logic orphans);
    stim_clear[clear_cycle] = 1'b1;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      int unsigned readout;
      readout = readouts[e];
      if (readout + 2 > clear_cycle || readout + LastTrackOut <= clear_cycle) continue;
      if (!lost[e]) lost_events++;
      lost[e] = 1'b1;
      for (int unsigned c = clear_cycle + 1; c <= readout + LastTrackOut; c++) begin
        int unsigned step;
        step = c - readout;
        if (step == OffClusterLoad) exp_load_start[c] = 1'b0;
        if (step >= OffClusterLoad && step < OffClusterLoad + Cfg.clu_cap / 2) exp_clu_load[c] = '0;
        if (step >= OffClusterLoad && step < OffClusterLoad + Cfg.mu_cap) exp_mu_load[c] = '0;
        if (step >= OffTrackStream) exp_trk[c] = '0;
        if (step == OffTrackStream) begin
          exp_trk_first[c]   = 1'b0;
          exp_token_valid[c] = 1'b0;
        end
        if (drop_window[c] == int'(e)) drop_window[c] = -1;
      end
      for (int unsigned c = clear_cycle + 1; c < readout + OffUnpackToken; c++) begin
        for (int unsigned l = 0; l < NumObjLanes; l++) begin
          if (!stim_obj[c][l].valid) continue;
          if (orphans) orphan_objects++;
          else stim_obj[c][l] = '0;
        end
      end
      if (readout + OffUnpackToken > clear_cycle) begin
        stim_token_valid[readout+OffUnpackToken] = 1'b0;
      end
    end
  endtask

  task automatic check_lane(input string what, input int unsigned cycle, input ym_obj_lane_t actual,
                            input ym_obj_lane_t expected);
    if (actual.valid !== expected.valid || (actual.valid && actual.obj !== expected.obj)) begin
      errors++;
      $error("%s cycle %0d: %s %b %p, expected %b %p", Name, cycle, what, actual.valid, actual.obj,
             expected.valid, expected.obj);
    end
  endtask

  task automatic check_cycle(input int unsigned cycle);
    if (stim_clear[cycle]) begin
      $display("tb_ym_obj_store: %s: clear at cycle %0d", Name, cycle);
    end
    if (load_start !== exp_load_start[cycle]) begin
      errors++;
      $error("%s cycle %0d: load_start %b, expected %b", Name, cycle, load_start,
             exp_load_start[cycle]);
    end
    check_lane("cluster 0", cycle, clu_load[0], exp_clu_load[cycle][0]);
    check_lane("cluster 1", cycle, clu_load[1], exp_clu_load[cycle][1]);
    check_lane("muon", cycle, mu_load, exp_mu_load[cycle]);
    check_lane("track", cycle, trk, exp_trk[cycle]);
    if (trk_first !== exp_trk_first[cycle]) begin
      errors++;
      $error("%s cycle %0d: trk_first %b, expected %b", Name, cycle, trk_first,
             exp_trk_first[cycle]);
    end
    if (token_valid_out !== exp_token_valid[cycle] ||
        (token_valid_out && token_out !== exp_token[cycle])) begin
      errors++;
      $error("%s cycle %0d: token %b %p, expected %b %p", Name, cycle, token_valid_out, token_out,
             exp_token_valid[cycle], exp_token[cycle]);
    end
    for (int unsigned l = 0; l < NumStoreDrops; l++) begin
      if (drop[l].valid === 1'b1) begin
        if (drop[l].link != 3'(l) || drop[l].reason != ReasonCap || drop_window[cycle] < 0) begin
          errors++;
          $error("%s cycle %0d: unexpected drop report %p on port %0d", Name, cycle, drop[l], l);
        end else begin
          got_cap_drops[drop_window[cycle]][l] += drop[l].count;
        end
      end else if (drop[l].valid !== 1'b0) begin
        errors++;
        $error("%s cycle %0d: drop port %0d valid is %b", Name, cycle, l, drop[l].valid);
      end
    end
  endtask

  task automatic check_drops(input int unsigned e);
    for (int unsigned l = 0; l < NumStoreDrops; l++) begin
      if (got_cap_drops[e][l] != exp_cap_drops[e][l]) begin
        errors++;
        $error("%s event %0d link %0d: %0d cap drops reported, expected %0d", Name, e, l,
               got_cap_drops[e][l], exp_cap_drops[e][l]);
      end
    end
  endtask

  initial begin
    int unsigned events_checked;
    int unsigned events_expected;
    rng_state = mix_seed(Seed);
    errors = 0;
    done = 1'b0;
    cap_drop_total = 0;
    full_events = 0;
    status_saturated_count = 0;
    events_checked = 0;

    lost_events = 0;
    orphan_objects = 0;
    em_out_count = 0;
    plain_out_count = 0;
    em_beyond_count = 0;
    for (int unsigned k = 0; k < NumClearKinds; k++) clear_count[k] = 0;
    stim_clear = new[NumCycles];
    stim_obj = new[NumCycles];
    stim_token_valid = new[NumCycles];
    stim_token = new[NumCycles];
    exp_load_start = new[NumCycles];
    exp_clu_load = new[NumCycles];
    exp_mu_load = new[NumCycles];
    exp_trk = new[NumCycles];
    exp_trk_first = new[NumCycles];
    exp_token_valid = new[NumCycles];
    exp_token = new[NumCycles];
    exp_token_event = new[NumCycles];
    drop_window = new[NumCycles];
    readouts = new[NumEvents];
    lost = new[NumEvents];
    exp_cap_drops = new[NumEvents];
    got_cap_drops = new[NumEvents];
    for (int unsigned c = 0; c < NumCycles; c++) begin
      stim_clear[c] = 1'b0;
      stim_obj[c] = '0;
      stim_token_valid[c] = 1'b0;
      stim_token[c] = '0;
      exp_load_start[c] = 1'b0;
      exp_clu_load[c] = '0;
      exp_mu_load[c] = '0;
      exp_trk[c] = '0;
      exp_trk_first[c] = 1'b0;
      exp_token_valid[c] = 1'b0;
      exp_token[c] = '0;
      exp_token_event[c] = -1;
      drop_window[c] = -1;
    end
    for (int unsigned e = 0; e < NumEvents; e++) begin
      lost[e] = 1'b0;
      for (int unsigned l = 0; l < NumStoreDrops; l++) begin
        exp_cap_drops[e][l] = 0;
        got_cap_drops[e][l] = 0;
      end
    end
    build_events();
    events_expected = 0;
    foreach (exp_token_valid[c]) if (exp_token_valid[c]) events_expected++;
    $display(
        "tb_ym_obj_store: %s: %0d events (%0d at full occupancy), %0d cap drops, over %0d cycles",
        Name, NumEvents, full_events, cap_drop_total, NumCycles);
    $display(
        "tb_ym_obj_store: %s: clears %0d among objects, %0d with the token, %0d after it; %0d events lost, %0d objects sent without their token",
        Name, clear_count[ClearFill], clear_count[ClearToken], clear_count[ClearStream],
        lost_events, orphan_objects);
    $display(
        "tb_ym_obj_store: %s: %0d clusters out with em, %0d without, %0d with em beyond the cap",
        Name, em_out_count, plain_out_count, em_beyond_count);

    clear_in = 1'b0;
    obj_in = '0;
    token_valid_in = 1'b0;
    token_in = '0;
    @(posedge clk iff rst_n);

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      clear_in <= stim_clear[cycle];
      obj_in <= stim_obj[cycle];
      token_valid_in <= stim_token_valid[cycle];
      token_in <= stim_token[cycle];
      @(posedge clk);
      check_cycle(cycle);
      if (exp_token_valid[cycle]) begin
        check_drops(exp_token_event[cycle]);
        events_checked++;
        if (events_checked % 50 == 0) begin
          $display("tb_ym_obj_store: %s: %0d events checked, %0d errors", Name, events_checked,
                   errors);
        end
      end
    end
    if (events_checked != events_expected) begin
      errors++;
      $error("%s: %0d events checked, expected %0d", Name, events_checked, events_expected);
    end
    if (cap_drop_total == 0 || full_events == 0 || status_saturated_count == 0) begin
      errors++;
      $error("%s: cap drops, full events or saturated counts were not exercised", Name);
    end
    if (em_out_count == 0 || plain_out_count == 0 || em_beyond_count == 0) begin
      errors++;
      $error("%s: clusters with and without em were not all exercised", Name);
    end
    if (clear_count[ClearFill] == 0 || clear_count[ClearToken] == 0 ||
        clear_count[ClearStream] == 0 || orphan_objects == 0) begin
      errors++;
      $error("%s: a kind of clear, or objects without their token, were not exercised", Name);
    end
    done = 1'b1;
  end

endmodule
