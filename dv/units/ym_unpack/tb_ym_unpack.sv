// Object decode unit test

module tb_ym_unpack;
  import ym_pkg::*;

  localparam int unsigned NumEvents = 400;
  localparam int unsigned FirstReadout = 8;
  localparam int unsigned MaxGap = 24;
  localparam int unsigned NumCycles = FirstReadout + NumEvents * (SlotCycles + MaxGap) + 128;
  localparam int unsigned NumObjLanes = LinkMu + 1;
  localparam logic [31:0] Seed = 32'h5eed_0d3c;

  // Clears, counted from the token: with the token, early, in the middle, at the last object, at
  // the token out, between events, and anywhere up to the next event
  localparam int unsigned ClearEvery = 8;
  localparam int unsigned NumClearPhases = 8;
  localparam int unsigned ClearPhase[NumClearPhases-1] = '{0, 1, 2, 16, 33, 34, 50};

  // Per-event settings and inputs
  typedef struct packed {
    ym_static_t     static_cfg;
    ym_bank_t [1:0] bank;
  } settings_t;

  logic                              clk;
  logic                              rst_n;
  logic                              pipe_clear;
  ym_static_t                        static_cfg;
  ym_bank_t     [               1:0] bank;
  ym_raw_lane_t [      NumLinks-1:0] lane;
  logic                              token_valid_in;
  ym_token_t                         token_in;
  ym_obj_lane_t [   NumObjLanes-1:0] obj;
  logic                              token_valid_out;
  ym_token_t                         token_out;
  ym_drop_t     [NumUnpackDrops-1:0] drop;

  // Stimulus and expectations by cycle
  ym_raw_lane_t [      NumLinks-1:0] stim_lane              [];
  logic                              stim_token_valid       [];
  ym_token_t                         stim_token             [];
  int                                stim_event             [];
  settings_t                         event_settings         [];
  ym_obj_lane_t [   NumObjLanes-1:0] exp_obj                [];
  ym_drop_t     [NumUnpackDrops-1:0] exp_drop               [];
  logic                              stim_clear             [];
  logic                              exp_token_valid        [];
  ym_token_t                         exp_token              [];

  logic         [              31:0] rng_state;
  int unsigned                       errors;
  int unsigned                       kept_count;
  int unsigned                       drop_count             [NumReasons    ];
  int unsigned                       vertex_missing_count;
  int unsigned                       saturated_kept_count;
  int unsigned                       status_saturated_count;
  int unsigned                       clear_count            [NumClearPhases];
  int unsigned                       tight_count;
  int unsigned                       orphan_words;
  int unsigned                       em_set_count;
  int unsigned                       em_clear_count;
  int unsigned                       em_ignored_count;

  ym_unpack u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (pipe_clear),
      .static_i     (static_cfg),
      .bank_i       (bank),
      .lane_i       (lane),
      .token_valid_i(token_valid_in),
      .token_i      (token_in),
      .obj_o        (obj),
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

  // Values near the edges of a cut, or anywhere
  function automatic int near(input int edge_value, input int low, input int high);
    int value;
    case (below(
        4
    ))
      0: value = edge_value - 1;
      1: value = edge_value;
      2: value = edge_value + 1;
      default: value = low + int'(below(high - low + 1));
    endcase
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  function automatic ym_cut_t random_cut();
    ym_cut_t cut;
    cut.pt_min   = below(3) == 0 ? '0 : PtW'(below(600));
    cut.qual_min = below(2) == 0 ? '0 : QualW'(below(5));
    cut.eta_max  = below(3) == 0 ? '1 : (AngleW - 1)'(below(2048));
    return cut;
  endfunction

  function automatic settings_t random_settings();
    settings_t settings;
    settings.static_cfg = ym_static_t'({next_random(), next_random(), next_random()});
    for (int b = 0; b < 2; b++) begin
      int z0_low;
      int z0_high;
      settings.bank[b] = ym_bank_t'({
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random(),
        next_random()
      });
      settings.bank[b].trk = random_cut();
      settings.bank[b].clu = random_cut();
      settings.bank[b].mu = random_cut();
      z0_low = -512 + int'(below(600));
      z0_high = z0_low + int'(below(700));
      if (z0_high > 511) z0_high = 511;
      if (below(4) == 0) begin
        z0_low  = -512;
        z0_high = 511;
      end
      settings.bank[b].z0_min = Z0W'(z0_low);
      settings.bank[b].z0_max = Z0W'(z0_high);
    end
    return settings;
  endfunction

  // One object word with fields near the cuts of its link, and junk in the unused bits
  function automatic logic [WordW-1:0] random_word(input int unsigned l, input ym_cut_t cut,
                                                   input ym_bank_t bank_sel);
    logic [WordW-1:0] data;
    int pt;
    int eta;
    int z0;
    data = {next_random(), next_random()};
    case (below(
        5
    ))
      0: pt = 16383;
      1: pt = near(int'(cut.pt_min), 0, 16383);
      default: pt = int'(below(16384));
    endcase
    if (below(2) == 0) begin
      eta = near(int'(cut.eta_max), 0, 2047);
      if (below(2) == 0) eta = -eta;
    end else begin
      eta = -2048 + int'(below(4096));
    end
    case (below(
        3
    ))
      0: z0 = near(int'(bank_sel.z0_min), -512, 511);
      1: z0 = near(int'(bank_sel.z0_max), -512, 511);
      default: z0 = -512 + int'(below(1024));
    endcase
    data[13:0]  = PtW'(pt);
    data[25:14] = AngleW'(eta);
    data[47:38] = Z0W'(z0);
    if (below(4) == 0) data[51:49] = cut.qual_min;
    if (l == LinkVtx) data[13:0] = PtW'(next_random());
    return data;
  endfunction

  // Model of the decode rules
  task automatic model_word(input int unsigned l, input logic [WordW-1:0] data,
                            input int unsigned index, input settings_t settings,
                            input logic bank_sel, output logic keep, output ym_reason_e reason,
                            output ym_obj_t decoded);
    ym_cut_t cut;
    int pt;
    int quality;
    int eta;
    int z0;
    logic track;
    track = l == LinkTrk0 || l == LinkTrk1;
    cut = track ? settings.bank[bank_sel].trk :
        (l == LinkMu) ? settings.bank[bank_sel].mu : settings.bank[bank_sel].clu;
    pt = int'(data[13:0]);
    quality = int'(data[51:49]);
    eta = int'($signed(data[25:14]));
    z0 = int'($signed(data[47:38]));

    keep = 1'b0;
    reason = ReasonRange;
    if (pt == 16383 && settings.static_cfg.sat_drop[l]) begin
      reason = ReasonSaturated;
    end else if (pt < int'(cut.pt_min) || quality < int'(cut.qual_min)) begin
      reason = ReasonCut;
    end else if ((eta < 0 ? -eta : eta) > int'(cut.eta_max)) begin
      reason = ReasonRange;
    end else if (track && (z0 < int'(settings.bank[bank_sel].z0_min) ||
                           z0 > int'(settings.bank[bank_sel].z0_max))) begin
      reason = ReasonRange;
    end else begin
      keep = 1'b1;
    end

    decoded.pt      = data[13:0];
    decoded.eta     = data[25:14];
    decoded.phi     = data[37:26];
    decoded.z0      = track ? data[47:38] : '0;
    decoded.charge  = track ? data[48] : 1'b0;
    decoded.quality = data[51:49];
    decoded.sat     = pt == 16383;
    decoded.em      = (l == LinkClu0 || l == LinkClu1) ? data[52] : 1'b0;
    decoded.link    = 3'(l);
    decoded.index   = 5'(index);
  endtask

  // Lay out every event and what the block must answer
  task automatic build_events();
    int unsigned readout;
    readout = FirstReadout;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      settings_t settings;
      ym_token_t token;
      logic vertex;
      int unsigned token_cycle;
      int unsigned link_drops[NumLinks];

      settings = random_settings();
      event_settings[e] = settings;
      for (int unsigned c = readout; c < readout + SlotCycles; c++) stim_event[c] = e;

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
        if (below(6) == 0) token.link[l].dropped = 12'd4095 - 12'(below(20));
        link_drops[l] = 0;
      end
      token_cycle = readout + OffAlignOut;
      stim_token_valid[token_cycle] = 1'b1;
      stim_token[token_cycle] = token;

      // Object words of the five object links
      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        int unsigned link_cap;
        int unsigned count;
        ym_cut_t cut;
        link_cap = (l == LinkMu) ? 16 : 32;
        case (below(
            4
        ))
          0: count = 0;
          1: count = link_cap;
          default: count = below(link_cap + 1);
        endcase
        cut = (l <= LinkTrk1) ? settings.bank[token.bank].trk :
            (l == LinkMu) ? settings.bank[token.bank].mu : settings.bank[token.bank].clu;
        for (int unsigned i = 0; i < count; i++) begin
          logic [WordW-1:0] data;
          logic keep;
          ym_reason_e reason;
          ym_obj_t decoded;
          int unsigned cycle;
          cycle = readout + OffAlignOut + i;
          data = random_word(l, cut, settings.bank[token.bank]);
          stim_lane[cycle][l] = '{valid: 1'b1, index: 5'(i), data: data};
          model_word(l, data, i, settings, token.bank, keep, reason, decoded);
          cycle = readout + OffUnpackOut + i;
          if (keep) begin
            exp_obj[cycle][l] = '{valid: 1'b1, obj: decoded};
            kept_count++;
            if (decoded.sat) saturated_kept_count++;
            if (decoded.em) em_set_count++;
            else if (l == LinkClu0 || l == LinkClu1) em_clear_count++;
            else if (data[52]) em_ignored_count++;
          end else begin
            exp_drop[cycle][l] = '{valid: 1'b1, link: 3'(l), reason: reason, count: 12'd1};
            drop_count[reason]++;
            link_drops[l]++;
          end
        end
      end

      // Vertex word 0, when the vertex link has one
      vertex = below(10) < 7;
      if (vertex) begin
        stim_lane[token_cycle][LinkVtx] = '{
            valid: 1'b1,
            index: 5'd0,
            data: random_word(LinkVtx, settings.bank[0].trk, settings.bank[0])
        };
        token.vtx_z0 = stim_lane[token_cycle][LinkVtx].data[47:38];
        token.vtx_missing = 1'b0;
      end else begin
        token.vtx_z0 = settings.static_cfg.default_z0;
        token.vtx_missing = 1'b1;
        vertex_missing_count++;
      end

      for (int unsigned l = 0; l < NumLinks; l++) begin
        int unsigned dropped;
        dropped = int'(token.link[l].dropped) + link_drops[l];
        if (dropped > 4095) status_saturated_count++;
        token.link[l].dropped = dropped > 4095 ? 12'd4095 : 12'(dropped);
      end
      exp_token_valid[readout+OffUnpackToken] = 1'b1;
      exp_token[readout+OffUnpackToken] = token;

      if (e % ClearEvery == ClearEvery - 1) begin
        plan_clear(e, readout);
      end else begin
        readout += SlotCycles + ((below(3) == 0) ? below(MaxGap + 1) : 0);
      end
    end
  endtask

  // Clear the block in some phase of the event just laid out. Nothing of the event may come out
  // after the clear. The next event follows either at the earliest, a read-out in the cycle before
  // the clear, or a slot later, with the cleared event's words still arriving without their token.
  task automatic plan_clear(input int unsigned e, inout int unsigned readout);
    int unsigned pick;
    int unsigned offset;
    int unsigned clear_cycle;
    bit tight;
    pick = (e / ClearEvery) % NumClearPhases;
    offset = (pick < NumClearPhases - 1) ? ClearPhase[pick] : below(SlotCycles - OffAlignOut);
    clear_cycle = readout + OffAlignOut + offset;
    tight = (e / ClearEvery / NumClearPhases) % 2 == 0;
    clear_count[pick]++;
    stim_clear[clear_cycle] = 1'b1;
    for (int unsigned c = clear_cycle + 1; c < readout + SlotCycles; c++) begin
      exp_obj[c] = '0;
      exp_drop[c] = '0;
      exp_token_valid[c] = 1'b0;
      exp_token[c] = '0;
      for (int unsigned l = 0; l < NumLinks; l++) begin
        if (stim_lane[c][l].valid) begin
          if (tight) stim_lane[c][l] = '0;
          else orphan_words++;
        end
      end
    end
    if (tight) begin
      tight_count++;
      readout = clear_cycle - 1;
    end else begin
      readout += SlotCycles;
    end
  endtask

  task automatic check_cycle(input int unsigned cycle);
    for (int unsigned l = 0; l < NumObjLanes; l++) begin
      if (obj[l].valid !== exp_obj[cycle][l].valid ||
          (obj[l].valid && obj[l].obj !== exp_obj[cycle][l].obj)) begin
        errors++;
        $error("cycle %0d lane %0d: object %b %p, expected %b %p", cycle, l, obj[l].valid,
               obj[l].obj, exp_obj[cycle][l].valid, exp_obj[cycle][l].obj);
      end
      if (drop[l].valid !== exp_drop[cycle][l].valid ||
          (drop[l].valid && drop[l] !== exp_drop[cycle][l])) begin
        errors++;
        $error("cycle %0d lane %0d: drop %p, expected %p", cycle, l, drop[l], exp_drop[cycle][l]);
      end
    end
    if (token_valid_out !== exp_token_valid[cycle] ||
        (token_valid_out && token_out !== exp_token[cycle])) begin
      errors++;
      $error("cycle %0d: token %b %p, expected %b %p", cycle, token_valid_out, token_out,
             exp_token_valid[cycle], exp_token[cycle]);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Watchdog
  initial begin
    repeat (NumCycles + 100) @(posedge clk);
    $fatal(1, "tb_ym_unpack: timed out");
  end

  initial begin
    rng_state = mix_seed(Seed);
    errors = 0;
    kept_count = 0;
    vertex_missing_count = 0;
    saturated_kept_count = 0;
    status_saturated_count = 0;
    foreach (drop_count[r]) drop_count[r] = 0;
    foreach (clear_count[p]) clear_count[p] = 0;
    tight_count = 0;
    orphan_words = 0;
    em_set_count = 0;
    em_clear_count = 0;
    em_ignored_count = 0;

    stim_lane = new[NumCycles];
    stim_token_valid = new[NumCycles];
    stim_token = new[NumCycles];
    stim_event = new[NumCycles];
    exp_obj = new[NumCycles];
    exp_drop = new[NumCycles];
    exp_token_valid = new[NumCycles];
    exp_token = new[NumCycles];
    stim_clear = new[NumCycles];
    event_settings = new[NumEvents];
    for (int unsigned c = 0; c < NumCycles; c++) begin
      stim_lane[c] = '0;
      stim_token_valid[c] = 1'b0;
      stim_token[c] = '0;
      stim_event[c] = -1;
      exp_obj[c] = '0;
      exp_drop[c] = '0;
      exp_token_valid[c] = 1'b0;
      exp_token[c] = '0;
      stim_clear[c] = 1'b0;
    end
    build_events();
    $display("tb_ym_unpack: %0d events laid out over %0d cycles", NumEvents, NumCycles);

    rst_n = 1'b0;
    pipe_clear = 1'b0;
    static_cfg = '0;
    bank = '0;
    lane = '0;
    token_valid_in = 1'b0;
    token_in = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      int e;
      e = stim_event[cycle];
      if (e >= 0) begin
        static_cfg <= event_settings[e].static_cfg;
        bank <= event_settings[e].bank;
      end
      lane <= stim_lane[cycle];
      token_valid_in <= stim_token_valid[cycle];
      token_in <= stim_token[cycle];
      pipe_clear <= stim_clear[cycle];
      @(posedge clk);
      check_cycle(cycle);
      if (exp_token_valid[cycle] && (e + 1) % 100 == 0) begin
        $display("tb_ym_unpack: %0d events checked, %0d errors", e + 1, errors);
      end
    end

    $display("tb_ym_unpack: %0d objects kept, %0d of them saturated", kept_count,
             saturated_kept_count);
    $display("tb_ym_unpack: dropped %0d saturated, %0d cut, %0d range; %0d events without vertex",
             drop_count[ReasonSaturated], drop_count[ReasonCut], drop_count[ReasonRange],
             vertex_missing_count);
    $display("tb_ym_unpack: %0d dropped counts saturated at 4095", status_saturated_count);
    $display("tb_ym_unpack: %0d clusters kept with em, %0d without, %0d other objects with bit 52",
             em_set_count, em_clear_count, em_ignored_count);
    if (em_set_count == 0 || em_clear_count == 0 || em_ignored_count == 0) begin
      $fatal(1, "tb_ym_unpack: an em case was never exercised");
    end
    for (int unsigned p = 0; p < NumClearPhases; p++) begin
      if (p < NumClearPhases - 1) begin
        $display("tb_ym_unpack: %0d clears %0d cycles after the token", clear_count[p],
                 ClearPhase[p]);
      end else begin
        $display("tb_ym_unpack: %0d clears at a random cycle", clear_count[p]);
      end
      if (clear_count[p] == 0) $fatal(1, "tb_ym_unpack: a clear phase was never exercised");
    end
    $display(
        "tb_ym_unpack: %0d clears followed at once by the next event, %0d words without a token",
        tight_count, orphan_words);
    if (tight_count == 0 || orphan_words == 0) begin
      $fatal(1, "tb_ym_unpack: a case after a clear was never exercised");
    end
    if (status_saturated_count == 0 || drop_count[ReasonSaturated] == 0 ||
        saturated_kept_count == 0 || drop_count[ReasonCut] == 0 ||
        drop_count[ReasonRange] == 0 || vertex_missing_count == 0) begin
      $fatal(1, "tb_ym_unpack: a decode case was never exercised");
    end
    if (errors != 0) $fatal(1, "tb_ym_unpack: %0d mismatches", errors);
    $display("PASS tb_ym_unpack");
    $finish;
  end

endmodule
