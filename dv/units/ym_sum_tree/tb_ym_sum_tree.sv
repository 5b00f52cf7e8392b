// Sum tree and cascade unit test, a chain of eight instances

module tb_ym_sum_tree;
  import ym_pkg::*;

  localparam int unsigned NumInst = 8;
  localparam int unsigned MaxEvents = 12;
  localparam int unsigned NumCands = 2 * CandBeats;
  localparam int unsigned BeatToClose = OffLocalSums - OffCandOut;
  localparam int unsigned BeatToJets = OffJets - OffCandOut;
  localparam int unsigned PosStep = HopLatency + 1;
  localparam int unsigned Lead = 8;
  localparam int unsigned Tail = CascadeWindowMax + PosStep * (NumInst - 1) + 16;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned HeadNoiseOneIn = 8;
  localparam int unsigned EventBase = 16'hFFFA;
  localparam logic [EventW-1:0] CorruptMask = 16'h8000;
  localparam longint SumXyMax = (longint'(1) << (SumXyW - 1)) - 1;
  localparam longint SumXyMin = -(longint'(1) << (SumXyW - 1));
  localparam longint SumPtMax = (longint'(1) << SumPtW) - 1;
  localparam longint HtXyMax = (longint'(1) << (HtSumXyW - 1)) - 1;
  localparam longint HtXyMin = -(longint'(1) << (HtSumXyW - 1));
  localparam longint HtPtMax = (longint'(1) << HtSumPtW) - 1;
  // Largest HT of one instance: 96 candidates of pT 16383 at the factor
  // 4095/1024, with one LSB of rounding for each of the eight jets
  localparam longint HtLocalMax = 6289544;
  localparam int unsigned FactorW = 12;
  localparam longint FactorOne = 1024;
  localparam int unsigned PxMax = 16383;
  localparam logic [PxW-1:0] PxLargest = {1'b0, {(PxW - 1) {1'b1}}};
  localparam logic [PxW-1:0] PxSmallest = {1'b1, {(PxW - 1) {1'b0}}};
  localparam int unsigned RandomW = 288;
  localparam int unsigned VtxMissingOneIn = 4;
  localparam int unsigned FlagPhaseEvents = 8;

  typedef enum int unsigned {
    FillRandom,
    FillFullScale,
    FillExtreme
  } fill_e;

  typedef enum int unsigned {
    FlagIncomplete,
    FlagSaturated,
    FlagTrkSaturated,
    FlagVtxMissing
  } flag_e;

  typedef enum int unsigned {
    JetsOnTime,
    JetsDropped,
    JetsWrongSlot,
    JetsEarly,
    JetsLate
  } jets_fault_e;

  typedef logic [FactorW-1:0] factor_t;

  typedef struct {
    int unsigned t;
    ym_cascade_t partial;
    int unsigned order;
  } timed_partial_t;

  typedef struct {
    int unsigned t;
    ym_merge_t   merge;
    int unsigned order;
  } timed_merge_t;

  typedef struct {
    int unsigned k;
    int unsigned t;
    ym_cascade_t partial;
  } injection_t;

  logic                        clk = 1'b0;
  logic                        rst_ni = 1'b0;
  logic                        pipe_clear                 [  NumInst];
  ym_static_t                  static_cfg;
  ym_static_t                  static_in                  [  NumInst];
  ym_cand_beat_t               beat                       [  NumInst];
  logic                        token_valid                [  NumInst];
  ym_token_t                   token                      [  NumInst];
  ym_jets_t                    jets                       [  NumInst];
  ym_cascade_t                 cascade_in                 [  NumInst];
  ym_cascade_t                 cascade_out                [  NumInst];
  ym_merge_t                   merge                      [  NumInst];
  logic                        discard                    [  NumInst];

  // Phase setup
  string                       phase_name;
  int unsigned                 window;
  int unsigned                 num_events;
  fill_e                       phase_fill;
  int unsigned                 first_beat                 [MaxEvents];
  logic           [EventW-1:0] event_num                  [MaxEvents];
  logic           [ SlotW-1:0] slot                       [MaxEvents];
  bit                          locked                     [  NumInst] [MaxEvents];
  bit                          suppress                   [  NumInst] [MaxEvents];
  bit                          corrupt                    [  NumInst] [MaxEvents];
  logic signed    [   PxW-1:0] cand_px                    [  NumInst] [MaxEvents] [NumCands];
  logic signed    [   PxW-1:0] cand_py                    [  NumInst] [MaxEvents] [NumCands];
  logic           [   PtW-1:0] cand_pt                    [  NumInst] [MaxEvents] [NumCands];
  bit                          in_ht                      [  NumInst] [MaxEvents] [NumCands];
  bit                          vertex                     [  NumInst] [MaxEvents] [NumCands];
  bit                          vtx_missing                [  NumInst] [MaxEvents];
  ym_sums_t                    local_sums                 [  NumInst] [MaxEvents];
  factor_t                     ht_factor                  [  NumInst] [MaxEvents];
  ym_ht_sums_t                 local_ht                   [  NumInst] [MaxEvents];
  ym_ht_sums_t                 sent_ht                    [  NumInst] [MaxEvents];
  ym_sums_t                    local_trk                  [  NumInst] [MaxEvents];
  jets_fault_e                 jets_fault                 [  NumInst] [MaxEvents];
  bit                          jets_checks_off = 1'b0;
  injection_t                  injections                 [        $];
  int                          clear_at                   [  NumInst];
  int                          position_write             [  NumInst];
  int unsigned                 position_before            [  NumInst];
  int unsigned                 position_after             [  NumInst];
  bit                          flush;
  int unsigned                 phase_first;
  int unsigned                 phase_last;

  // Expected and seen outputs
  timed_partial_t              want_forward               [  NumInst] [        $];
  timed_partial_t              seen_forward               [  NumInst] [        $];
  timed_merge_t                want_merge                 [  NumInst] [        $];
  timed_merge_t                seen_merge                 [  NumInst] [        $];
  int unsigned                 want_discard               [  NumInst] [        $];
  int unsigned                 seen_discard               [  NumInst] [        $];

  int unsigned                 cycle = 0;
  int unsigned                 errors = 0;
  int unsigned                 merges_checked = 0;
  int unsigned                 forwards_checked = 0;
  int unsigned                 discards_checked = 0;
  bit                          held                       [  NumInst];
  ym_cascade_t                 held_partial               [  NumInst];
  logic           [      31:0] rand_state = 32'h5eed_0042;
  logic           [      31:0] flag_state = 32'h0f1a_9017;
  logic           [      31:0] ht_state = 32'h3a7c_51e9;

  for (genvar k = 0; k < NumInst; k++) begin : g_inst
    ym_sum_tree u_tree (
        .clk_i        (clk),
        .rst_ni       (rst_ni),
        .pipe_clear_i (pipe_clear[k]),
        .static_i     (static_in[k]),
        .beat_i       (beat[k]),
        .token_valid_i(token_valid[k]),
        .token_i      (token[k]),
        .jets_i       (jets[k]),
        .cascade_i    (cascade_in[k]),
        .cascade_o    (cascade_out[k]),
        .merge_o      (merge[k]),
        .discard_o    (discard[k])
    );

    // Rest the two jet timing checks while a phase moves jets on purpose.
    // The call rests every assertion under Verilator, whatever it names, so
    // the other unit checks cover these phases only in the four-state
    // simulator.
    always @(jets_checks_off) begin
      if (jets_checks_off) begin
        $assertoff(0, u_tree.a_jets_in_their_cycle, u_tree.a_jets_not_early);
      end else begin
        $asserton(0, u_tree.a_jets_in_their_cycle, u_tree.a_jets_not_early);
      end
    end
  end

  always #1 clk = ~clk;

  `include "dv/units/ym_unit_seed.svh"
  `include "dv/units/ym_unit_random.svh"

  // Draw a pseudo-random word
  function automatic logic [31:0] next_random();
    rand_state = xorshift(rand_state);
    return rand_state;
  endfunction

  function automatic logic [RandomW-1:0] random_bits();
    logic [RandomW-1:0] bits;
    for (int unsigned i = 0; i < RandomW; i += 32) begin
      bits = {bits[RandomW-33:0], next_random()};
    end
    return bits;
  endfunction

  // Draw the vertex flags from their own sequence, so that the rest of the
  // stimulus stays as it was before the flag existed
  function automatic bit random_vtx_missing();
    flag_state = xorshift(flag_state);
    return flag_state % VtxMissingOneIn == 0;
  endfunction

  // Draw the HT factors and the HT partials from their own sequence too
  function automatic logic [31:0] next_ht_random();
    ht_state = xorshift(ht_state);
    return ht_state;
  endfunction

  function automatic longint random_ht_value(input longint limit);
    logic [63:0] bits;
    bits = {next_ht_random(), next_ht_random()};
    return longint'(bits % 64'(2 * limit + 1)) - limit;
  endfunction

  // HT sums of a partial that may reach instance k, which at most k instances
  // up the chain have added
  function automatic ym_ht_sums_t random_ht(input int unsigned k);
    ym_ht_sums_t ht;
    longint limit;
    limit  = HtLocalMax * longint'((k == 0) ? 1 : k);
    ht.px  = HtSumXyW'(random_ht_value(limit));
    ht.py  = HtSumXyW'(random_ht_value(limit));
    ht.sum = HtSumPtW'((random_ht_value(limit) + limit) / 2);
    return ht;
  endfunction

  function automatic int signed random_signed(input int unsigned limit);
    return int'(next_random() % (2 * limit + 1)) - int'(limit);
  endfunction

  // Reference arithmetic
  function automatic longint clamp(input longint value, input longint low, input longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic ym_sums_t add_sums(input ym_sums_t a, input ym_sums_t b, output bit overflow);
    longint   px;
    longint   py;
    longint   sum;
    ym_sums_t result;
    px = longint'(a.px) + longint'(b.px);
    py = longint'(a.py) + longint'(b.py);
    sum = longint'(a.sum) + longint'(b.sum);
    overflow = px != clamp(px, SumXyMin, SumXyMax) || py != clamp(py, SumXyMin, SumXyMax) ||
        sum > SumPtMax;
    result.px = SumXyW'(clamp(px, SumXyMin, SumXyMax));
    result.py = SumXyW'(clamp(py, SumXyMin, SumXyMax));
    result.sum = SumPtW'(clamp(sum, 0, SumPtMax));
    return result;
  endfunction

  // Add HT sums exactly. A sum past the width can only come from stimulus
  // outside the specification's bounds, so it fails the test.
  function automatic ym_ht_sums_t add_ht(input ym_ht_sums_t a, input ym_ht_sums_t b);
    longint      px;
    longint      py;
    longint      sum;
    ym_ht_sums_t result;
    px  = longint'(a.px) + longint'(b.px);
    py  = longint'(a.py) + longint'(b.py);
    sum = longint'(a.sum) + longint'(b.sum);
    if (px != clamp(
            px, HtXyMin, HtXyMax
        ) || py != clamp(
            py, HtXyMin, HtXyMax
        ) || sum > HtPtMax) begin
      errors++;
      $error("HT stimulus past the width: px %0d py %0d sum %0d", px, py, sum);
    end
    result.px  = HtSumXyW'(px);
    result.py  = HtSumXyW'(py);
    result.sum = HtSumPtW'(sum);
    return result;
  endfunction

  // Calibrate one sum with the rounding of the jet unit, half up for both signs
  function automatic longint calibrate(input longint value, input longint factor);
    return (value * factor + FactorOne / 2) >>> 10;
  endfunction

  // Chain position that judges a partial arriving in cycle t. A write of
  // CHAIN_POS applies from its access cycle on.
  function automatic int unsigned chain_position(input int unsigned k, input int unsigned t);
    if (position_write[k] < 0) return k;
    return (int'(t) >= position_write[k]) ? position_after[k] : position_before[k];
  endfunction

  // Chain position that the registers drive in cycle t, from the cycle after
  // the access phase
  function automatic int unsigned driven_position(input int unsigned k, input int unsigned t);
    if (position_write[k] < 0) return k;
    return (int'(t) > position_write[k]) ? position_after[k] : position_before[k];
  endfunction

  function automatic int unsigned event_position(input int unsigned k, input int unsigned s);
    return chain_position(k, complete_of(s));
  endfunction

  function automatic int unsigned close_of(input int unsigned k, input int unsigned s);
    int unsigned position;
    position = event_position(k, s);
    return first_beat[s] + BeatToClose + ((position == 0) ? 0 : window + PosStep * position);
  endfunction

  function automatic int unsigned complete_of(input int unsigned s);
    return first_beat[s] + BeatToClose;
  endfunction

  function automatic bit window_open(input int unsigned k, input int unsigned s,
                                     input int unsigned t);
    return t >= complete_of(s) && t <= close_of(k, s);
  endfunction

  // An event whose token came at or before its instance's clear is lost there.
  // Its window is gone from the clear on, and nothing of it leaves after it.
  function automatic bit lost(input int unsigned k, input int unsigned s);
    return clear_at[k] >= 0 && int'(first_beat[s]) <= clear_at[k];
  endfunction

  function automatic bit gone(input int unsigned k, input int unsigned s, input int unsigned t);
    return lost(k, s) && int'(t) >= clear_at[k];
  endfunction

  function automatic bit suppressed(input int unsigned k, input int unsigned s,
                                    input int unsigned t);
    return lost(k, s) && int'(t) > clear_at[k];
  endfunction

  // Place of an event number in the phase, modulo 2^16
  function automatic int unsigned event_index(input logic [EventW-1:0] number);
    logic [EventW-1:0] offset;
    offset = number - event_num[0];
    return int'(offset);
  endfunction

  // Start a phase of events one slot apart
  task automatic new_phase(input string name, input int unsigned events, input int unsigned w,
                           input fill_e fill);
    phase_name = name;
    num_events = events;
    phase_fill = fill;
    window = w;
    phase_first = cycle + Lead;
    phase_last = phase_first + events * SlotCycles + BeatToClose + Tail;
    injections.delete();
    flush = 1'b1;
    for (int unsigned k = 0; k < NumInst; k++) begin
      clear_at[k] = -1;
      position_write[k] = -1;
    end
    for (int unsigned s = 0; s < events; s++) begin
      first_beat[s] = phase_first + s * SlotCycles;
      event_num[s] = EventW'(EventBase + s + 7 * cycle);
      slot[s] = SlotW'(next_random());
      for (int unsigned k = 0; k < NumInst; k++) begin
        locked[k][s] = 1'b1;
        suppress[k][s] = 1'b0;
        corrupt[k][s] = 1'b0;
        jets_fault[k][s] = JetsOnTime;
        vtx_missing[k][s] = random_vtx_missing();
        ht_factor[k][s] = FactorW'(next_ht_random() % ((1 << FactorW) - 1) + 1);
        for (int unsigned i = 0; i < NumCands; i++) begin
          in_ht[k][s][i]  = (fill == FillRandom) ? next_random() % 3 != 0 : 1'b1;
          vertex[k][s][i] = (fill == FillRandom) ? next_random() % 2 != 0 : 1'b1;
          unique case (fill)
            FillFullScale: begin
              cand_px[k][s][i] = (s % 2 == 0) ? PxW'(PxMax) : -PxW'(PxMax);
              cand_py[k][s][i] = (s % 2 == 0) ? -PxW'(PxMax) : PxW'(PxMax);
              cand_pt[k][s][i] = PtW'(PxMax);
            end
            FillExtreme: begin
              cand_px[k][s][i] = (s % 2 == 0) ? PxLargest : PxSmallest;
              cand_py[k][s][i] = (s % 2 == 0) ? PxSmallest : PxLargest;
              cand_pt[k][s][i] = '1;
            end
            default: begin
              cand_px[k][s][i] = PxW'(random_signed(PxMax));
              cand_py[k][s][i] = PxW'(random_signed(PxMax));
              cand_pt[k][s][i] = PtW'(next_random());
            end
          endcase
        end
      end
    end
  endtask

  // Write CHAIN_POS of instance k with its access phase in cycle at
  task automatic write_position(input int unsigned k, input int unsigned at,
                                input int unsigned old_position, input int unsigned new_position);
    position_write[k]  = int'(at);
    position_before[k] = old_position;
    position_after[k]  = new_position;
  endtask

  // An unlocked event carries only empty candidates; its token keeps the number
  task automatic unlock(input int unsigned k, input int unsigned s);
    locked[k][s] = 1'b0;
    for (int unsigned i = 0; i < NumCands; i++) begin
      cand_px[k][s][i] = '0;
      cand_py[k][s][i] = '0;
      cand_pt[k][s][i] = '0;
      vertex[k][s][i]  = 1'b0;
    end
  endtask

  task automatic clear_vtx_missing();
    for (int unsigned k = 0; k < NumInst; k++) begin
      for (int unsigned s = 0; s < MaxEvents; s++) vtx_missing[k][s] = 1'b0;
    end
  endtask

  task automatic inject_sets(
      input int unsigned k, input int unsigned t, input logic [EventW-1:0] number,
      input ym_sums_t sums, input ym_ht_sums_t ht, input ym_sums_t trk, input bit incomplete,
      input bit saturated, input bit trk_saturated, input bit flagged = 1'b0);
    injection_t entry;
    entry.k = k;
    entry.t = t;
    entry.partial = '{
        valid: 1'b1,
        event_num: number,
        sums: sums,
        ht: ht,
        trk: trk,
        incomplete: incomplete,
        saturated: saturated,
        trk_saturated: trk_saturated,
        vtx_missing: flagged
    };
    injections.push_back(entry);
  endtask

  task automatic inject_ht(input int unsigned k, input int unsigned t,
                           input logic [EventW-1:0] number, input ym_sums_t sums,
                           input ym_ht_sums_t ht, input bit incomplete, input bit saturated);
    inject_sets(k, t, number, sums, ht, random_sums(), incomplete, saturated, 1'b0);
  endtask

  task automatic inject(input int unsigned k, input int unsigned t, input logic [EventW-1:0] number,
                        input ym_sums_t sums, input bit incomplete, input bit saturated);
    inject_ht(k, t, number, sums, random_ht(k), incomplete, saturated);
  endtask

  function automatic ym_sums_t random_sums();
    ym_sums_t sums;
    sums.px  = SumXyW'(random_signed(1 << 20));
    sums.py  = SumXyW'(random_signed(1 << 20));
    sums.sum = SumPtW'(next_random() % (1 << 20));
    return sums;
  endfunction

  // Jets that came with another slot or at another time count as lost
  function automatic bit jets_lost(input int unsigned k, input int unsigned s);
    return jets_fault[k][s] != JetsOnTime;
  endfunction

  // Exact local sums, HT sums over the candidates of the event's HT jets and
  // track sums over its vertex candidates. The HT sums are calibrated with the
  // event's factor, as if one jet held every HT candidate, or are the largest
  // of one instance in the full-scale phases, of alternating sign. The
  // instance keeps zero HT sums for an event whose jets it lost.
  task automatic compute_local_sums();
    for (int unsigned k = 0; k < NumInst; k++) begin
      for (int unsigned s = 0; s < num_events; s++) begin
        longint px = 0;
        longint py = 0;
        longint sum = 0;
        longint ht_px = 0;
        longint ht_py = 0;
        longint ht_sum = 0;
        longint trk_px = 0;
        longint trk_py = 0;
        longint trk_sum = 0;
        for (int unsigned i = 0; i < NumCands; i++) begin
          px += longint'(cand_px[k][s][i]);
          py += longint'(cand_py[k][s][i]);
          sum += longint'(cand_pt[k][s][i]);
          if (in_ht[k][s][i]) begin
            ht_px += longint'(cand_px[k][s][i]);
            ht_py += longint'(cand_py[k][s][i]);
            ht_sum += longint'(cand_pt[k][s][i]);
          end
          if (vertex[k][s][i]) begin
            trk_px += longint'(cand_px[k][s][i]);
            trk_py += longint'(cand_py[k][s][i]);
            trk_sum += longint'(cand_pt[k][s][i]);
          end
        end
        local_sums[k][s].px  = SumXyW'(px);
        local_sums[k][s].py  = SumXyW'(py);
        local_sums[k][s].sum = SumPtW'(sum);
        if (phase_fill == FillRandom || !locked[k][s]) begin
          sent_ht[k][s].px  = HtSumXyW'(calibrate(ht_px, longint'(ht_factor[k][s])));
          sent_ht[k][s].py  = HtSumXyW'(calibrate(ht_py, longint'(ht_factor[k][s])));
          sent_ht[k][s].sum = HtSumPtW'(calibrate(ht_sum, longint'(ht_factor[k][s])));
        end else begin
          sent_ht[k][s].px  = HtSumXyW'((s % 2 == 0) ? HtLocalMax : -HtLocalMax);
          sent_ht[k][s].py  = HtSumXyW'((s % 2 == 0) ? -HtLocalMax : HtLocalMax);
          sent_ht[k][s].sum = HtSumPtW'(HtLocalMax);
        end
        local_ht[k][s]      = jets_lost(k, s) ? '0 : sent_ht[k][s];
        local_trk[k][s].px  = SumXyW'(trk_px);
        local_trk[k][s].py  = SumXyW'(trk_py);
        local_trk[k][s].sum = SumPtW'(trk_sum);
      end
    end
  endtask

  // Partials that reach instance k: the upstream forwards as wired, then injections
  task automatic arrivals_of(input int unsigned k, output timed_partial_t arrivals[$]);
    arrivals.delete();
    for (int i = 0; i < want_forward[k-1].size(); i++) begin
      timed_partial_t entry;
      int unsigned s;
      entry = want_forward[k-1][i];
      s = event_index(entry.partial.event_num);
      if (s < num_events && suppress[k][s]) continue;
      if (s < num_events && corrupt[k][s]) entry.partial.event_num ^= CorruptMask;
      arrivals.push_back(entry);
    end
    foreach (injections[i]) begin
      if (injections[i].k == k) begin
        timed_partial_t entry;
        entry.t = injections[i].t;
        entry.partial = injections[i].partial;
        for (int j = arrivals.size() - 1; j >= 0; j--) begin
          if (arrivals[j].t == entry.t) arrivals.delete(j);
        end
        arrivals.push_back(entry);
      end
    end
    arrivals.sort() with (item.t);
  endtask

  // Expected merge report of one event, with the partial that it merged if any
  function automatic ym_merge_t merge_report(input int unsigned k, input int unsigned s,
                                             input bit merged, input ym_cascade_t partial);
    ym_merge_t report;
    report = '0;
    report.valid = 1'b1;
    report.slot = slot[s];
    report.local_sums = local_sums[k][s];
    report.local_ht = local_ht[k][s];
    report.local_trk = local_trk[k][s];
    report.head = event_position(k, s) == 0;
    report.merged_partial = merged;
    if (merged) begin
      report.merged = partial.sums;
      report.merged_ht = partial.ht;
      report.merged_trk = partial.trk;
      report.incomplete = partial.incomplete;
      report.saturated = partial.saturated;
      report.trk_saturated = partial.trk_saturated;
      report.vtx_missing = partial.vtx_missing;
    end else begin
      report.merged = local_sums[k][s];
      report.merged_ht = local_ht[k][s];
      report.merged_trk = local_trk[k][s];
      report.incomplete = locked[k][s] && (event_position(k, s) != 0 || jets_lost(k, s));
      report.vtx_missing = vtx_missing[k][s];
    end
    return report;
  endfunction

  // Partial that an event sends with its own sums only
  function automatic ym_cascade_t local_partial(input int unsigned k, input int unsigned s);
    ym_cascade_t partial;
    partial = '0;
    partial.valid = 1'b1;
    partial.event_num = event_num[s];
    partial.sums = local_sums[k][s];
    partial.ht = local_ht[k][s];
    partial.trk = local_trk[k][s];
    partial.incomplete = event_position(k, s) != 0 || jets_lost(k, s);
    partial.vtx_missing = vtx_missing[k][s];
    return partial;
  endfunction

  // Model one instance from the cascade rules, cycle by cycle. The hold
  // register carries over from one phase to the next.
  task automatic model_instance(input int unsigned k);
    timed_partial_t arrivals[$];
    timed_partial_t forwards[$];
    timed_merge_t reports[$];
    bit merged[MaxEvents];
    int unsigned next = 0;

    if (k == 0) begin
      for (int unsigned s = 0; s < num_events; s++) begin
        int unsigned close = close_of(0, s);
        if (locked[0][s]) begin
          forwards.push_back('{close + HopLatency, local_partial(0, s), s});
        end
        reports.push_back('{close + MergeLatency, merge_report(0, s, 0, '0), s});
      end
    end else begin
      arrivals_of(k, arrivals);
      foreach (merged[s]) merged[s] = 0;
      for (int unsigned t = phase_first; t <= phase_last; t++) begin
        ym_cascade_t partial;
        bit have_partial = 0;
        int opening = -1;

        // Ignore every partial while the instance is the head
        if (next < arrivals.size() && arrivals[next].t == t) begin
          partial = arrivals[next].partial;
          have_partial = chain_position(k, t) != 0;
          next++;
        end

        // The held partial goes first at the C of a locked event, and a head
        // discards it. An unlocked event has no window and reports at its C.
        for (int unsigned s = 0; s < num_events; s++) begin
          if (t == complete_of(s) && locked[k][s] && !gone(k, s, t)) opening = s;
          if (t == complete_of(s) && !locked[k][s] && !gone(k, s, t)) begin
            reports.push_back('{t + MergeLatency, merge_report(k, s, 0, '0), s});
          end
        end
        if (opening >= 0 && held[k]) begin
          held[k] = 0;
          if (chain_position(k, t) != 0 && held_partial[k].event_num == event_num[opening]) begin
            merge_partial(k, opening, t, held_partial[k], merged, forwards, reports);
          end else begin
            want_discard[k].push_back(t + HopLatency);
          end
        end

        // Merge into the oldest open window of the same number, else hold or discard
        if (have_partial) begin
          bit taken = 0;
          for (int unsigned s = 0; s < num_events; s++) begin
            bit can_merge;
            can_merge = window_open(k, s, t) && !gone(k, s, t) && locked[k][s] && !merged[s];
            if (!taken && can_merge && partial.event_num == event_num[s]) begin
              taken = 1;
              merge_partial(k, s, t, partial, merged, forwards, reports);
            end
          end
          if (!taken && !held[k]) begin
            held[k] = 1;
            held_partial[k] = partial;
          end else if (!taken) begin
            want_discard[k].push_back(t + HopLatency);
          end
        end

        // Close windows that merged nothing
        for (int unsigned s = 0; s < num_events; s++) begin
          if (t == close_of(k, s) && !gone(k, s, t) && locked[k][s] && !merged[s]) begin
            forwards.push_back('{t + HopLatency, local_partial(k, s), s});
            reports.push_back('{t + MergeLatency, merge_report(k, s, 0, '0), s});
          end
        end
      end
    end

    // Windows never overlap, so an instance owes at most one forward and one
    // report in a cycle
    forwards.sort() with (item.t);
    for (int i = forwards.size() - 1; i >= 0; i--) begin
      if (suppressed(k, forwards[i].order, forwards[i].t)) forwards.delete(i);
    end
    want_forward[k] = forwards;

    reports.sort() with (item.t);
    for (int i = reports.size() - 1; i >= 0; i--) begin
      if (suppressed(k, reports[i].order, reports[i].t)) reports.delete(i);
    end
    want_merge[k] = reports;
  endtask

  // Merge each set on its own, saturating per candidate and track sum, and
  // the HT sums exactly
  task automatic merge_partial(input int unsigned k, input int unsigned s, input int unsigned t,
                               input ym_cascade_t partial, ref bit merged[MaxEvents],
                               ref timed_partial_t forwards[$], ref timed_merge_t reports[$]);
    bit overflow;
    bit trk_overflow;
    ym_cascade_t sent;
    merged[s] = 1;
    sent = '0;
    sent.valid = 1'b1;
    sent.event_num = event_num[s];
    sent.sums = add_sums(local_sums[k][s], partial.sums, overflow);
    sent.ht = add_ht(local_ht[k][s], partial.ht);
    sent.trk = add_sums(local_trk[k][s], partial.trk, trk_overflow);
    sent.incomplete = partial.incomplete || jets_lost(k, s);
    sent.saturated = partial.saturated || overflow;
    sent.trk_saturated = partial.trk_saturated || trk_overflow;
    sent.vtx_missing = partial.vtx_missing || vtx_missing[k][s];
    forwards.push_back('{t + HopLatency, sent, s});
    reports.push_back('{t + MergeLatency, merge_report(k, s, 1, sent), s});
  endtask

  // Drive one cycle of the chain's inputs
  task automatic drive(input int unsigned c);
    for (int unsigned k = 0; k < NumInst; k++) begin
      ym_cand_beat_t b;
      ym_token_t t;
      ym_cascade_t up;
      logic [RandomW-1:0] bits;
      bits = random_bits();
      b = bits[$bits(ym_cand_beat_t)-1:0];
      bits = random_bits();
      t = bits[$bits(ym_token_t)-1:0];
      b.valid = 1'b0;
      token_valid[k] = 1'b0;
      pipe_clear[k] = int'(c) == clear_at[k];
      if (c >= phase_first && c < phase_first + num_events * SlotCycles) begin
        int unsigned s = (c - phase_first) / SlotCycles;
        int unsigned j = (c - phase_first) % SlotCycles;
        // The units upstream stop the beats of a lost event at the clear,
        // unless the phase keeps them going to check that they are ignored
        if (j < CandBeats && !(flush && suppressed(k, s, c))) begin
          b.valid = 1'b1;
          b.first = j == 0;
          b.beat = 6'(j);
          b.lower.px = cand_px[k][s][2*j];
          b.lower.py = cand_py[k][s][2*j];
          b.lower.pt = cand_pt[k][s][2*j];
          b.lower.vertex = vertex[k][s][2*j];
          b.upper.px = cand_px[k][s][2*j+1];
          b.upper.py = cand_py[k][s][2*j+1];
          b.upper.pt = cand_pt[k][s][2*j+1];
          b.upper.vertex = vertex[k][s][2*j+1];
        end
        if (j == 0) begin
          token_valid[k] = 1'b1;
          t.event_num = event_num[s];
          t.slot = slot[s];
          t.locked = locked[k][s];
          t.vtx_missing = vtx_missing[k][s];
        end
      end
      beat[k]  = b;
      token[k] = t;
      jets[k]  = '0;

      // Send the jets of each event in their cycle, or as the phase moves
      // them. The jet unit stops at the clear too.
      for (int unsigned s = 0; s < num_events; s++) begin
        int unsigned at = first_beat[s] + BeatToJets;
        if (jets_fault[k][s] == JetsEarly) at--;
        if (jets_fault[k][s] == JetsLate) at++;
        if (c == at && jets_fault[k][s] != JetsDropped && !(flush && suppressed(k, s, c))) begin
          jets[k].valid = 1'b1;
          jets[k].slot  = (jets_fault[k][s] == JetsWrongSlot) ? slot[s] ^ SlotW'(1) : slot[s];
          jets[k].ht    = sent_ht[k][s];
        end
      end

      // Wire the chain, with the faults of the phase
      if (k == 0) begin
        bits = random_bits();
        up = bits[$bits(ym_cascade_t)-1:0];
        up.valid = next_random() % HeadNoiseOneIn == 0;
      end else begin
        up = cascade_out[k-1];
        if (up.valid) begin
          int unsigned s = event_index(up.event_num);
          if (s < num_events && suppress[k][s]) up = '0;
          else if (s < num_events && corrupt[k][s]) up.event_num ^= CorruptMask;
        end
      end
      foreach (injections[i]) begin
        if (injections[i].k == k && injections[i].t == c) up = injections[i].partial;
      end
      cascade_in[k] = up;
      static_in[k] = static_cfg;
      static_in[k].chain_pos = 3'(driven_position(k, c));
      static_in[k].cascade_window = 6'(window);
    end
  endtask

  // Record what the chain sends
  task automatic monitor(input int unsigned c);
    for (int unsigned k = 0; k < NumInst; k++) begin
      if ($isunknown({cascade_out[k].valid, merge[k].valid, discard[k]})) begin
        errors++;
        $error("cycle %0d instance %0d: unknown output valid", c, k);
      end
      if (cascade_out[k].valid) seen_forward[k].push_back('{c, cascade_out[k], 0});
      if (merge[k].valid) seen_merge[k].push_back('{c, merge[k], 0});
      if (discard[k]) seen_discard[k].push_back(c);
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    monitor(cycle);
  endtask

  function automatic string describe_partial(input ym_cascade_t partial);
    return $sformatf(
        {
          "event %h px %0d py %0d sum %0d ht px %0d py %0d sum %0d trk px %0d py %0d sum %0d ",
          "incomplete %b saturated %b %b vtx missing %b"
        },
        partial.event_num,
        int'(partial.sums.px),
        int'(partial.sums.py),
        int'(partial.sums.sum),
        int'(partial.ht.px),
        int'(partial.ht.py),
        int'(partial.ht.sum),
        int'(partial.trk.px),
        int'(partial.trk.py),
        int'(partial.trk.sum),
        partial.incomplete,
        partial.saturated,
        partial.trk_saturated,
        partial.vtx_missing
    );
  endfunction

  function automatic string describe_merge(input ym_merge_t merge);
    return $sformatf(
        {
          "slot %h local px %0d merged px %0d py %0d sum %0d local ht %0d merged ht px %0d ",
          "py %0d sum %0d local trk %0d merged trk px %0d py %0d sum %0d partial %b ",
          "incomplete %b saturated %b %b vtx missing %b"
        },
        merge.slot,
        int'(merge.local_sums.px),
        int'(merge.merged.px),
        int'(merge.merged.py),
        int'(merge.merged.sum),
        int'(merge.local_ht.sum),
        int'(merge.merged_ht.px),
        int'(merge.merged_ht.py),
        int'(merge.merged_ht.sum),
        int'(merge.local_trk.sum),
        int'(merge.merged_trk.px),
        int'(merge.merged_trk.py),
        int'(merge.merged_trk.sum),
        merge.merged_partial,
        merge.incomplete,
        merge.saturated,
        merge.trk_saturated,
        merge.vtx_missing
    );
  endfunction

  // Compare how many outputs of one kind an instance gave
  task automatic expect_size(input int unsigned k, input string what, input int unsigned seen,
                             input int unsigned want);
    if (seen != want) begin
      errors++;
      $error("%s instance %0d: %0d %s, expected %0d", phase_name, k, seen, what, want);
    end
  endtask

  // Compare the phase's outputs with the model
  task automatic compare();
    for (int unsigned k = 0; k < NumInst; k++) begin
      expect_size(k, "forwards", seen_forward[k].size(), want_forward[k].size());
      for (int i = 0; i < want_forward[k].size(); i++) begin
        if (i >= seen_forward[k].size()) break;
        forwards_checked++;
        if (seen_forward[k][i].t != want_forward[k][i].t
            || seen_forward[k][i].partial !== want_forward[k][i].partial) begin
          errors++;
          $error("%s instance %0d forward %0d: cycle %0d %s, expected cycle %0d %s", phase_name, k,
                 i, seen_forward[k][i].t, describe_partial(seen_forward[k][i].partial),
                 want_forward[k][i].t, describe_partial(want_forward[k][i].partial));
        end
      end
      expect_size(k, "merge reports", seen_merge[k].size(), want_merge[k].size());
      for (int i = 0; i < want_merge[k].size(); i++) begin
        if (i >= seen_merge[k].size()) break;
        merges_checked++;
        if (seen_merge[k][i].t != want_merge[k][i].t
            || seen_merge[k][i].merge !== want_merge[k][i].merge) begin
          errors++;
          $error("%s instance %0d merge %0d: cycle %0d %s, expected cycle %0d %s", phase_name, k,
                 i, seen_merge[k][i].t, describe_merge(seen_merge[k][i].merge), want_merge[k][i].t,
                 describe_merge(want_merge[k][i].merge));
        end
      end
      discards_checked += want_discard[k].size();
      expect_size(k, "discards", seen_discard[k].size(), want_discard[k].size());
      for (int i = 0; i < want_discard[k].size(); i++) begin
        if (i >= seen_discard[k].size()) break;
        if (seen_discard[k][i] != want_discard[k][i]) begin
          errors++;
          $error("%s instance %0d discard %0d: cycle %0d, expected %0d", phase_name, k, i,
                 seen_discard[k][i], want_discard[k][i]);
        end
      end
    end
  endtask

  // Model, run and check one phase
  task automatic run_phase();
    int unsigned merged_reports = 0;
    int unsigned incomplete_reports = 0;
    int unsigned saturated_reports = 0;
    int unsigned wide_ht_reports = 0;
    int unsigned trk_saturated_reports = 0;
    int unsigned vtx_missing_reports = 0;
    int unsigned discards = 0;

    compute_local_sums();
    for (int unsigned k = 0; k < NumInst; k++) begin
      want_forward[k].delete();
      want_merge[k].delete();
      want_discard[k].delete();
      seen_forward[k].delete();
      seen_merge[k].delete();
      seen_discard[k].delete();
    end
    for (int unsigned k = 0; k < NumInst; k++) model_instance(k);

    drive(cycle);
    while (cycle < phase_last) begin
      tick();
      drive(cycle);
    end
    compare();

    for (int unsigned k = 0; k < NumInst; k++) begin
      discards += seen_discard[k].size();
      for (int i = 0; i < seen_merge[k].size(); i++) begin
        merged_reports += seen_merge[k][i].merge.merged_partial;
        incomplete_reports += seen_merge[k][i].merge.incomplete;
        saturated_reports += seen_merge[k][i].merge.saturated;
        wide_ht_reports += !ht_fits_fields(seen_merge[k][i].merge.merged_ht);
        trk_saturated_reports += seen_merge[k][i].merge.trk_saturated;
        vtx_missing_reports += seen_merge[k][i].merge.vtx_missing;
      end
    end
    $display("tb_ym_sum_tree: %s: W %0d, %0d events, %0d merged, %0d incomplete", phase_name,
             window, num_events, merged_reports, incomplete_reports);
    $display(
        "tb_ym_sum_tree: %s: %0d saturated, %0d track saturated, %0d merged HT past the record fields",
        phase_name, saturated_reports, trk_saturated_reports, wide_ht_reports);
    $display("tb_ym_sum_tree: %s: %0d with the vertex flag", phase_name, vtx_missing_reports);
    $display("tb_ym_sum_tree: %s: %0d discards, %0d errors so far", phase_name, discards, errors);
  endtask

  // Require a property of the phase so that a scenario cannot pass vacuously
  task automatic expect_count(input string what, input int unsigned seen, input int unsigned want);
    if (seen != want) begin
      errors++;
      $error("%s: %0d %s, expected %0d", phase_name, seen, what, want);
    end
  endtask

  function automatic int unsigned count_merged(input int unsigned k);
    int unsigned n = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) n += seen_merge[k][i].merge.merged_partial;
    return n;
  endfunction

  function automatic int unsigned count_flag(input int unsigned k, input flag_e flag);
    int unsigned n = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      unique case (flag)
        FlagIncomplete: n += seen_merge[k][i].merge.incomplete;
        FlagSaturated: n += seen_merge[k][i].merge.saturated;
        FlagTrkSaturated: n += seen_merge[k][i].merge.trk_saturated;
        default: n += seen_merge[k][i].merge.vtx_missing;
      endcase
    end
    return n;
  endfunction

  // A merged HT that the record's 24-bit HT and 25-bit MHT fields hold
  function automatic bit ht_fits_fields(input ym_ht_sums_t ht);
    return longint'(ht.sum) <= SumPtMax && longint'(ht.px) <= SumXyMax &&
        longint'(ht.px) >= SumXyMin && longint'(ht.py) <= SumXyMax && longint'(ht.py) >= SumXyMin;
  endfunction

  // Count the merged HT sums that the record's fields cannot hold
  function automatic int unsigned count_wide_ht(input int unsigned k);
    int unsigned n = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      n += !ht_fits_fields(seen_merge[k][i].merge.merged_ht);
    end
    return n;
  endfunction

  // Whether the report of one event carries a merged HT past the record fields
  function automatic int unsigned wide_ht_of(input int unsigned k, input int unsigned s);
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      if (seen_merge[k][i].merge.slot == slot[s]) begin
        return !ht_fits_fields(seen_merge[k][i].merge.merged_ht);
      end
    end
    return 0;
  endfunction

  function automatic int unsigned count_forwards(input int unsigned k,
                                                 input logic [EventW-1:0] number);
    int unsigned n = 0;
    for (int i = 0; i < seen_forward[k].size(); i++) begin
      n += seen_forward[k][i].partial.event_num == number;
    end
    return n;
  endfunction

  // Require one forward or discard at a given cycle, to pin a scenario down
  task automatic expect_forward(input int unsigned k, input int unsigned t,
                                input logic [EventW-1:0] number, input ym_sums_t sums,
                                input ym_ht_sums_t ht, input ym_sums_t trk);
    bit found = 0;
    for (int i = 0; i < seen_forward[k].size(); i++) begin
      if (seen_forward[k][i].t == t && seen_forward[k][i].partial.event_num == number &&
          seen_forward[k][i].partial.sums == sums && seen_forward[k][i].partial.ht == ht &&
          seen_forward[k][i].partial.trk == trk) begin
        found = 1;
      end
    end
    if (!found) begin
      errors++;
      $error("%s instance %0d: no forward of event %h at cycle %0d", phase_name, k, number, t);
    end
  endtask

  task automatic expect_report(input int unsigned k, input int unsigned t,
                               input logic [SlotW-1:0] report_slot);
    bit found = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      found |= seen_merge[k][i].t == t && seen_merge[k][i].merge.slot == report_slot;
    end
    if (!found) begin
      errors++;
      $error("%s instance %0d: no report of slot %h at cycle %0d", phase_name, k, report_slot, t);
    end
  endtask

  task automatic expect_discard(input int unsigned k, input int unsigned t);
    bit found = 0;
    for (int i = 0; i < seen_discard[k].size(); i++) found |= seen_discard[k][i] == t;
    if (!found) begin
      errors++;
      $error("%s instance %0d: no discard at cycle %0d", phase_name, k, t);
    end
  endtask

  function automatic int unsigned count_incomplete_forwards(input int unsigned k);
    int unsigned n = 0;
    for (int i = 0; i < seen_forward[k].size(); i++) n += seen_forward[k][i].partial.incomplete;
    return n;
  endfunction

  // Require the report of an event whose jets were lost, with its candidate
  // and track sums, no local HT and incomplete set, and a forward of its
  // merged sums
  task automatic expect_jets_lost(input int unsigned k, input int unsigned s);
    bit reported = 0;
    bit forwarded = !locked[k][s];
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      ym_merge_t report;
      report = seen_merge[k][i].merge;
      if (report.local_sums == local_sums[k][s] && report.local_ht == '0 &&
          report.local_trk == local_trk[k][s] && report.incomplete == locked[k][s]) begin
        reported = 1;
        for (int j = 0; j < seen_forward[k].size(); j++) begin
          ym_cascade_t partial;
          partial = seen_forward[k][j].partial;
          forwarded |= partial.event_num == event_num[s] && partial.sums == report.merged &&
              partial.ht == report.merged_ht && partial.trk == report.merged_trk &&
              partial.incomplete;
        end
      end
    end
    if (!reported || !forwarded) begin
      errors++;
      $error("%s instance %0d: event %h not sent as missing its jets (report %b forward %b)",
             phase_name, k, event_num[s], reported, forwarded);
    end
  endtask

  // Require the report of an event that took its jets
  task automatic expect_jets_taken(input int unsigned k, input int unsigned s);
    bit found = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      found |= seen_merge[k][i].merge.local_sums == local_sums[k][s] &&
          seen_merge[k][i].merge.local_ht == sent_ht[k][s] &&
          seen_merge[k][i].merge.local_trk == local_trk[k][s];
    end
    if (!found || sent_ht[k][s] == '0) begin
      errors++;
      $error("%s instance %0d: event %h did not take its jets", phase_name, k, event_num[s]);
    end
  endtask

  // Require the vertex flag of one event's report, found by its slot
  task automatic expect_vtx_missing(input int unsigned k, input int unsigned s, input bit want);
    int unsigned found = 0;
    for (int i = 0; i < seen_merge[k].size(); i++) begin
      if (seen_merge[k][i].merge.slot == slot[s]) begin
        found++;
        if (seen_merge[k][i].merge.vtx_missing !== want) begin
          errors++;
          $error("%s instance %0d: event %h reported with vtx_missing %b, expected %b", phase_name,
                 k, event_num[s], seen_merge[k][i].merge.vtx_missing, want);
        end
      end
    end
    if (found != 1) begin
      errors++;
      $error("%s instance %0d: %0d reports of event %h, expected 1", phase_name, k, found,
             event_num[s]);
    end
  endtask

  function automatic ym_sums_t plus(input ym_sums_t a, input ym_sums_t b);
    bit overflow;
    return add_sums(a, b, overflow);
  endfunction

  // Require the merged HT of every report of an event at each position to be
  // the exact sum of the local HT up to that position
  task automatic expect_chain_ht(input int unsigned s);
    ym_ht_sums_t chain;
    chain = '0;
    for (int unsigned k = 0; k < NumInst; k++) begin
      bit found = 0;
      chain = add_ht(chain, local_ht[k][s]);
      for (int i = 0; i < seen_merge[k].size(); i++) begin
        found |= seen_merge[k][i].merge.slot == slot[s] && seen_merge[k][i].merge.merged_ht == chain;
      end
      if (!found) begin
        errors++;
        $error("%s instance %0d: no report of event %h with the merged HT px %0d py %0d sum %0d",
               phase_name, k, event_num[s], longint'(chain.px), longint'(chain.py),
               longint'(chain.sum));
      end
    end
  endtask

  initial begin
    ym_sums_t sums;
    ym_sums_t early_sums;
    ym_sums_t late_sums;
    ym_ht_sums_t early_ht;
    ym_ht_sums_t late_ht;
    ym_ht_sums_t wide_ht;
    ym_sums_t early_trk;
    int unsigned c;
    int unsigned want_incomplete[NumInst];
    logic [NumInst-1:0] want_vtx_missing[FlagPhaseEvents];

    // Seed both streams
    rand_state = mix_seed(rand_state);
    flag_state = mix_seed(flag_state);
    ht_state   = mix_seed(ht_state);

    static_cfg = '0;
    foreach (position_write[k]) position_write[k] = -1;
    window = CascadeWindowDefault;
    num_events = 0;
    phase_first = 0;
    drive(0);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Every instance merges random and full-scale events
    new_phase("random", 8, CascadeWindowDefault, FillRandom);
    run_phase();
    for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 8);
    new_phase("full scale", 4, CascadeWindowDefault, FillFullScale);
    run_phase();
    for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 4);
    for (int unsigned s = 0; s < num_events; s++) expect_chain_ht(s);

    // A partial with a wrong event number at position 1
    new_phase("faulty partial", 5, CascadeWindowDefault, FillRandom);
    for (int unsigned s = 0; s < num_events; s++) event_num[s] = EventW'(16'hFFFE + s);
    corrupt[1][2] = 1'b1;
    run_phase();
    expect_forward(1, close_of(1, 2) + HopLatency, event_num[2], local_sums[1][2], local_ht[1][2],
                   local_trk[1][2]);
    expect_count("merged events at position 1", count_merged(1), 4);
    expect_count("incomplete events at position 7", count_flag(7, FlagIncomplete), 1);
    for (int unsigned k = 2; k < NumInst; k++) expect_count("merged events", count_merged(k), 5);

    // Early, second early, late, wrong-number and repeated partials
    new_phase("held and late", 8, CascadeWindowDefault, FillRandom);
    c = first_beat[1] + BeatToClose;
    suppress[3][1] = 1'b1;
    inject(3, c - 6, event_num[1], random_sums(), 1'b0, 1'b0);
    inject(3, c - 3, event_num[1], random_sums(), 1'b0, 1'b0);
    c = first_beat[2] + BeatToClose;
    inject(2, c + 5, event_num[2] ^ 16'h0100, random_sums(), 1'b0, 1'b0);
    suppress[7][2] = 1'b1;
    inject(7, c - 4, event_num[2], random_sums(), 1'b1, 1'b0);
    inject(7, c, event_num[5], random_sums(), 1'b0, 1'b0);
    suppress[5][3] = 1'b1;
    inject(5, close_of(5, 3) + 1, event_num[3], random_sums(), 1'b0, 1'b0);
    c = first_beat[4] + BeatToClose;
    inject(6, c + 20, event_num[4], random_sums(), 1'b0, 1'b0);
    suppress[4][5] = 1'b1;
    inject(4, complete_of(4) + 7, event_num[5], random_sums(), 1'b0, 1'b0);
    inject(6, first_beat[5] + BeatToClose - 1, event_num[5] ^ 16'h0001, random_sums(), 1'b0, 1'b0);
    suppress[2][5] = 1'b1;
    inject(2, close_of(2, 5), event_num[5], random_sums(), 1'b0, 1'b0);
    suppress[4][6] = 1'b1;
    sums = '{
        px: SumXyW'(SumXyMax - 100),
        py: SumXyW'(SumXyMin + 100),
        sum: SumPtW'(SumPtMax - 10)
    };
    inject(4, first_beat[6] + BeatToClose - 1, event_num[6], sums, 1'b0, 1'b0);
    run_phase();
    expect_count("merged events at position 2", count_merged(2), 8);
    expect_count("merged events at position 3", count_merged(3), 8);
    expect_count("merged events at position 5", count_merged(5), 7);
    expect_count("saturated events at position 4", count_flag(4, FlagSaturated), 1);
    expect_count("saturated events at position 7", count_flag(7, FlagSaturated), 1);

    // A partial 52 cycles before its C, inside the window of the event before,
    // is held with its HT and track sums and merged at C. The second partial
    // of that event is discarded.
    new_phase("held across a window", 4, CascadeWindowMax, FillRandom);
    c = complete_of(2);
    suppress[3][2] = 1'b1;
    early_sums = random_sums();
    late_sums = random_sums();
    early_ht = random_ht(3);
    late_ht = random_ht(3);
    early_trk = random_sums();
    inject_sets(3, c - 52, event_num[2], early_sums, early_ht, early_trk, 1'b0, 1'b0, 1'b0);
    inject_ht(3, c - 14, event_num[2], late_sums, late_ht, 1'b0, 1'b0);
    run_phase();
    expect_count("merged events at position 3", count_merged(3), 4);
    expect_forward(3, c + HopLatency, event_num[2], plus(local_sums[3][2], early_sums), add_ht(
                   local_ht[3][2], early_ht), plus(local_trk[3][2], early_trk));
    expect_discard(3, c - 14 + HopLatency);
    expect_count("discards at position 3", seen_discard[3].size(), 1);

    // Late and repeated partials are held and discarded at the next locked C,
    // across an unlocked event and across the end of the phase
    new_phase("late held", 5, CascadeWindowDefault, FillRandom);
    inject(2, close_of(2, 0) + 3, event_num[0], random_sums(), 1'b0, 1'b0);
    inject(2, close_of(2, 0) + 6, event_num[0], random_sums(), 1'b0, 1'b0);
    inject(5, close_of(5, 1) + 2, event_num[1], random_sums(), 1'b0, 1'b0);
    unlock(5, 2);
    c = complete_of(3);
    suppress[6][3] = 1'b1;
    inject(6, c - 5, event_num[3], random_sums(), 1'b0, 1'b0);
    inject(6, c, event_num[3], random_sums(), 1'b0, 1'b0);
    inject(6, c + 1, event_num[3], random_sums(), 1'b0, 1'b0);
    inject(1, c - 2, event_num[3] ^ 16'h0040, random_sums(), 1'b0, 1'b0);
    inject(1, c, event_num[3], random_sums(), 1'b0, 1'b0);
    inject(7, close_of(7, 4) + 1, event_num[4], random_sums(), 1'b0, 1'b0);
    run_phase();
    expect_discard(2, close_of(2, 0) + 6 + HopLatency);
    expect_discard(2, complete_of(1) + HopLatency);
    expect_discard(5, complete_of(3) + HopLatency);
    expect_discard(6, c + 1 + HopLatency);
    expect_discard(6, complete_of(4) + HopLatency);
    expect_discard(1, c + HopLatency);
    expect_count("discards at position 1", seen_discard[1].size(), 2);
    expect_count("discards at position 2", seen_discard[2].size(), 2);
    // The chain merges hop by hop, so instance 5 sees event 2 at C + 10
    expect_discard(5, complete_of(2) + 5 * HopLatency + HopLatency);
    expect_count("discards at position 5", seen_discard[5].size(), 2);
    expect_count("discards at position 6", seen_discard[6].size(), 2);
    expect_count("discards at position 7", seen_discard[7].size(), 0);
    expect_count("merged events at position 5", count_merged(5), 4);
    expect_count("partials held at the end", held[7], 1);
    new_phase("held from the phase before", 2, CascadeWindowDefault, FillRandom);
    run_phase();
    expect_discard(7, complete_of(0) + HopLatency);
    expect_count("discards at position 7", seen_discard[7].size(), 1);
    for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 2);

    // Narrowest and widest windows
    new_phase("window 0", 5, 0, FillRandom);
    run_phase();
    for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 5);
    new_phase("widest window", 5, CascadeWindowMax, FillRandom);
    corrupt[6][2] = 1'b1;
    run_phase();
    expect_count("merged events at position 6", count_merged(6), 4);
    expect_count("merged events at position 7", count_merged(7), 5);
    expect_count("incomplete events at position 7", count_flag(7, FlagIncomplete), 1);

    // A held partial taken at C right after the widest window of the event
    // before has closed at position 7
    new_phase("close before held", 4, CascadeWindowMax, FillRandom);
    suppress[7][1] = 1'b1;
    suppress[7][2] = 1'b1;
    inject(7, close_of(7, 1) + 1, event_num[2], random_sums(), 1'b0, 1'b0);
    run_phase();
    expect_count("merged events at position 7", count_merged(7), 3);

    // Candidate and track sums beyond their width, with the largest HT sums
    // of eight instances, which merge exactly
    new_phase("saturation", 3, CascadeWindowDefault, FillExtreme);
    run_phase();
    expect_count("saturated events at position 4", count_flag(4, FlagSaturated), 0);
    expect_count("saturated events at position 5", count_flag(5, FlagSaturated), 3);
    expect_count("saturated events at position 7", count_flag(7, FlagSaturated), 3);
    expect_count("track saturated events at position 4", count_flag(4, FlagTrkSaturated), 0);
    expect_count("track saturated events at position 5", count_flag(5, FlagTrkSaturated), 3);
    expect_count("track saturated events at position 7", count_flag(7, FlagTrkSaturated), 3);
    expect_count("merged HT past the record fields at position 1", count_wide_ht(1), 0);
    expect_count("merged HT past the record fields at position 2", count_wide_ht(2), 3);
    expect_count("merged HT past the record fields at position 7", count_wide_ht(7), 3);
    for (int unsigned s = 0; s < num_events; s++) expect_chain_ht(s);

    // HT partials past the record fields: the largest that reaches position
    // 4, of both signs, and one from position 2 on. Only HT sums differ from a
    // random phase, so no saturation flag may come.
    new_phase("HT past the record fields", 4, CascadeWindowDefault, FillRandom);
    suppress[4][1] = 1'b1;
    wide_ht = '{
        px: HtSumXyW'(4 * HtLocalMax),
        py: HtSumXyW'(-4 * HtLocalMax),
        sum: HtSumPtW'(4 * HtLocalMax)
    };
    inject_ht(4, complete_of(1) + 5, event_num[1], random_sums(), wide_ht, 1'b0, 1'b0);
    suppress[2][2] = 1'b1;
    wide_ht = '{
        px: HtSumXyW'(-2 * HtLocalMax),
        py: HtSumXyW'(2 * HtLocalMax),
        sum: HtSumPtW'(2 * HtLocalMax)
    };
    inject_ht(2, complete_of(2) + 3, event_num[2], random_sums(), wide_ht, 1'b0, 1'b0);
    run_phase();
    for (int unsigned k = 4; k < NumInst; k++) begin
      expect_count("merged HT past the record fields of event 1", wide_ht_of(k, 1), 1);
    end
    expect_count("merged events at position 4", count_merged(4), 4);
    expect_count("saturated events at position 7", count_flag(7, FlagSaturated), 0);
    expect_count("track saturated events at position 7", count_flag(7, FlagTrkSaturated), 0);

    // Track sums that saturate alone at position 4, and a track saturation
    // flag from upstream at position 2
    new_phase("track saturation", 4, CascadeWindowDefault, FillRandom);
    suppress[4][1] = 1'b1;
    sums = '{
        px: SumXyW'(SumXyMin + 100),
        py: SumXyW'(SumXyMax - 100),
        sum: SumPtW'(SumPtMax - 10)
    };
    inject_sets(4, complete_of(1) + 5, event_num[1], random_sums(), random_ht(4), sums, 1'b0, 1'b0,
                1'b0);
    suppress[2][2] = 1'b1;
    inject_sets(2, complete_of(2) + 3, event_num[2], random_sums(), random_ht(2), random_sums(),
                1'b0, 1'b0, 1'b1);
    run_phase();
    expect_count("track saturated events at position 2", count_flag(2, FlagTrkSaturated), 1);
    expect_count("track saturated events at position 4", count_flag(4, FlagTrkSaturated), 2);
    expect_count("track saturated events at position 7", count_flag(7, FlagTrkSaturated), 2);
    expect_count("saturated events at position 7", count_flag(7, FlagSaturated), 0);

    // Unlocked events neither merge nor forward
    new_phase("unlocked", 5, CascadeWindowDefault, FillRandom);
    unlock(3, 1);
    for (int unsigned k = 0; k < NumInst; k++) unlock(k, 3);
    run_phase();
    expect_report(3, complete_of(1) + MergeLatency, slot[1]);
    expect_count("merged events at position 3", count_merged(3), 3);
    expect_count("merged events at position 4", count_merged(4), 3);
    expect_count("merged events at position 5", count_merged(5), 4);

    // Vertex flags of the chain, one event per case: the head, own flags in
    // the middle, a mismatched and a late partial left out, an early partial
    // held and merged, and two unlocked events
    new_phase("chain vertex flag", FlagPhaseEvents, CascadeWindowDefault, FillRandom);
    clear_vtx_missing();
    vtx_missing[0][0] = 1'b1;
    vtx_missing[3][1] = 1'b1;
    vtx_missing[2][2] = 1'b1;
    vtx_missing[4][2] = 1'b1;
    vtx_missing[1][3] = 1'b1;
    corrupt[2][3] = 1'b1;
    vtx_missing[4][4] = 1'b1;
    suppress[5][4] = 1'b1;
    inject_sets(5, close_of(5, 4) + 1, event_num[4], random_sums(), random_ht(5), random_sums(),
                1'b0, 1'b0, 1'b0, 1'b1);
    suppress[6][5] = 1'b1;
    inject_sets(6, complete_of(4) + 20, event_num[5], random_sums(), random_ht(6), random_sums(),
                1'b0, 1'b0, 1'b0, 1'b1);
    vtx_missing[1][6] = 1'b1;
    unlock(2, 6);
    unlock(4, 7);
    vtx_missing[4][7] = 1'b1;
    run_phase();

    // Check the flag of each event, bit k for position k
    want_vtx_missing = '{
        8'b1111_1111,
        8'b1111_1000,
        8'b1111_1100,
        8'b0000_0010,
        8'b0001_0000,
        8'b1100_0000,
        8'b0000_0010,
        8'b0001_0000
    };
    for (int unsigned s = 0; s < num_events; s++) begin
      for (int unsigned k = 0; k < NumInst; k++) begin
        expect_vtx_missing(k, s, want_vtx_missing[s][k]);
      end
    end
    expect_count("flagged events at position 7", count_flag(7, FlagVtxMissing), 4);
    expect_count("merged events at position 5", count_merged(5), 6);
    expect_count("merged events at position 6", count_merged(6), 8);
    expect_count("discards at position 5", seen_discard[5].size(), 1);

    // Drop the jets of some events at the head, in the middle, at the tail,
    // with no partial to merge and for an unlocked event
    new_phase("jets dropped", 8, CascadeWindowDefault, FillRandom);
    jets_fault[0][1] = JetsDropped;
    unlock(5, 2);
    jets_fault[5][2] = JetsDropped;
    jets_fault[4][3] = JetsDropped;
    suppress[3][5]   = 1'b1;
    jets_fault[3][5] = JetsDropped;
    jets_fault[7][6] = JetsDropped;
    jets_checks_off  = 1'b1;
    run_phase();
    jets_checks_off = 1'b0;
    expect_jets_lost(0, 1);
    expect_jets_lost(5, 2);
    expect_jets_lost(4, 3);
    expect_jets_lost(3, 5);
    expect_jets_lost(7, 6);
    expect_jets_taken(0, 2);
    expect_jets_taken(5, 3);
    expect_jets_taken(4, 4);
    expect_jets_taken(3, 6);
    expect_jets_taken(7, 7);
    want_incomplete = '{1, 1, 1, 2, 3, 3, 4, 5};
    for (int unsigned k = 0; k < NumInst; k++) begin
      expect_count("incomplete events", count_flag(k, FlagIncomplete), want_incomplete[k]);
    end
    expect_count("incomplete forwards at position 0", count_incomplete_forwards(0), 1);
    expect_count("merged events at position 4", count_merged(4), 8);

    // Send jets with a wrong slot, a cycle early and a cycle late. None of
    // them is taken, and the next event takes its own.
    new_phase("jets moved", 8, CascadeWindowDefault, FillRandom);
    jets_fault[6][1] = JetsEarly;
    jets_fault[0][2] = JetsWrongSlot;
    jets_fault[2][4] = JetsLate;
    jets_fault[0][5] = JetsLate;
    jets_fault[5][6] = JetsWrongSlot;
    jets_fault[7][7] = JetsLate;
    jets_checks_off  = 1'b1;
    run_phase();
    jets_checks_off = 1'b0;
    expect_jets_lost(6, 1);
    expect_jets_lost(0, 2);
    expect_jets_lost(2, 4);
    expect_jets_lost(0, 5);
    expect_jets_lost(5, 6);
    expect_jets_lost(7, 7);
    expect_jets_taken(6, 2);
    expect_jets_taken(0, 3);
    expect_jets_taken(2, 5);
    expect_jets_taken(0, 6);
    expect_jets_taken(5, 7);
    want_incomplete = '{2, 2, 3, 3, 3, 4, 5, 6};
    for (int unsigned k = 0; k < NumInst; k++) begin
      expect_count("incomplete events", count_flag(k, FlagIncomplete), want_incomplete[k]);
    end
    expect_count("incomplete forwards at position 0", count_incomplete_forwards(0), 2);
    for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 8);

    // Clear each instance while event 1 accumulates, at instances 1 and 3 in
    // the cycle of its token. Event 0 is still waiting for its jets, so both
    // are lost.
    for (int pass = 0; pass < 2; pass++) begin
      new_phase(pass == 0 ? "clear during accumulation" : "beats after a clear", 4, 0, FillRandom);
      flush = pass == 0;
      for (int unsigned k = 0; k < NumInst; k++) begin
        unique case (k)
          1, 3: clear_at[k] = int'(first_beat[1]);
          5, 7: clear_at[k] = int'(first_beat[1]) + 12;
          default: clear_at[k] = int'(first_beat[1]) + 20;
        endcase
      end
      run_phase();
      for (int unsigned k = 0; k < NumInst; k++) begin
        expect_count("merge reports", seen_merge[k].size(), 2);
        expect_count("forwards of event 0", count_forwards(k, event_num[0]), 0);
        expect_count("forwards of event 1", count_forwards(k, event_num[1]), 0);
      end
      for (int unsigned k = 1; k < NumInst; k++) expect_count("merged events", count_merged(k), 2);
    end

    // Clear position 7 inside the open window of event 1, before its partial
    // arrives; the partial is then held and discarded at the next locked C,
    // and the partial of event 2, which has had its token and is lost too, is
    // discarded on arrival after position 4 has closed it. Clear position 3 inside the window after its merge
    // has been forwarded and reported, which leaves only event 2 to lose.
    new_phase("clear inside a window", 4, CascadeWindowDefault, FillRandom);
    clear_at[7] = int'(complete_of(1)) + 10;
    clear_at[3] = int'(complete_of(1)) + 10;
    run_phase();
    expect_count("merge reports at position 7", seen_merge[7].size(), 2);
    expect_count("merged events at position 7", count_merged(7), 2);
    expect_count("forwards of event 1 at position 7", count_forwards(7, event_num[1]), 0);
    expect_discard(7, close_of(4, 2) + 4 * HopLatency);
    expect_discard(7, complete_of(3) + HopLatency);
    expect_count("discards at position 7", seen_discard[7].size(), 2);
    expect_count("merge reports at position 3", seen_merge[3].size(), 3);
    expect_count("forwards of event 1 at position 3", count_forwards(3, event_num[1]), 1);
    expect_count("merged events at position 4", count_merged(4), 3);

    // A partial held across a clear merges at the C of its event, which came
    // after the clear. A partial held for a lost event is discarded at the
    // next C.
    new_phase("clear with a partial held", 4, CascadeWindowDefault, FillRandom);
    suppress[5][3] = 1'b1;
    early_sums = random_sums();
    early_ht = random_ht(5);
    early_trk = random_sums();
    inject_sets(5, complete_of(1) + 20, event_num[3], early_sums, early_ht, early_trk, 1'b0, 1'b0,
                1'b0);
    clear_at[5] = int'(first_beat[3]) - 5;
    suppress[6][2] = 1'b1;
    inject(6, complete_of(1) + 22, event_num[2], random_sums(), 1'b0, 1'b0);
    clear_at[6] = int'(first_beat[3]) - 5;
    run_phase();
    expect_forward(5, complete_of(3) + HopLatency, event_num[3], plus(local_sums[5][3], early_sums),
                   add_ht(local_ht[5][3], early_ht), plus(local_trk[5][3], early_trk));
    expect_count("merge reports at position 5", seen_merge[5].size(), 3);
    expect_count("merged events at position 5", count_merged(5), 3);
    expect_discard(5, complete_of(2) + 6 * HopLatency);
    expect_discard(6, complete_of(3) + HopLatency);
    expect_count("discards at position 6", seen_discard[6].size(), 1);
    expect_count("merge reports at position 6", seen_merge[6].size(), 3);

    // Clear position 2 in the cycle it takes the partial of event 1, so the
    // forward and report due a cycle later never leave. Event 2 has had its
    // token by then and is lost too.
    new_phase("clear with a forward pending", 6, CascadeWindowMax, FillRandom);
    clear_at[2] = int'(complete_of(1)) + 2 * HopLatency + 1;
    run_phase();
    expect_count("forwards of event 1 at position 2", count_forwards(2, event_num[1]), 0);
    expect_count("merge reports at position 2", seen_merge[2].size(), 4);
    expect_count("incomplete events at position 3", count_flag(3, FlagIncomplete), 2);

    // Clear at the close of event 1 at position 1, one cycle after it at
    // position 2 and two cycles after it at position 3, where the forward
    // and the report leave in the clear cycle itself. Event 2 has had its
    // token at all three and is lost there, so position 4 closes it.
    new_phase("clear at the close", 3, 0, FillRandom);
    suppress[1][1] = 1'b1;
    clear_at[1] = int'(close_of(1, 1));
    clear_at[2] = int'(close_of(2, 1)) + 1;
    clear_at[3] = int'(close_of(3, 1)) + 2;
    run_phase();
    expect_count("merge reports at position 1", seen_merge[1].size(), 1);
    expect_count("merge reports at position 2", seen_merge[2].size(), 1);
    expect_count("merge reports at position 3", seen_merge[3].size(), 2);
    expect_count("incomplete events at position 3", count_flag(3, FlagIncomplete), 1);
    expect_forward(3, close_of(3, 1) + HopLatency, event_num[1], local_sums[3][1], local_ht[3][1],
                   local_trk[3][1]);
    expect_count("merged events at position 4", count_merged(4), 2);
    for (int unsigned k = 4; k < NumInst; k++) begin
      if (k > 4) expect_count("merged events", count_merged(k), 3);
      expect_count("incomplete events", count_flag(k, FlagIncomplete), 2);
    end

    // Write CHAIN_POS with a partial in the access cycle, then in the cycle
    // after. Position 2, written from 0 to 1, leaves the head and holds that
    // partial, so a second one is discarded. Position 3 becomes the head and
    // ignores it. Position 5 becomes the head with a partial held, which its
    // first C discards whether or not the number matches.
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned write_at;
      new_phase(pass == 0 ? "position written at an arrival" : "position written before an arrival",
                2, CascadeWindowDefault, FillRandom);
      write_at = phase_first + 4;
      write_position(2, write_at, 0, 1);
      write_position(3, write_at, 3, 0);
      write_position(5, write_at, 5, 0);
      expect_count("partials held at the start", held[2] + held[3] + held[5], 0);
      inject(2, write_at + pass, event_num[0] ^ 16'h0100, random_sums(), 1'b0, 1'b0);
      inject(2, write_at + 20, event_num[1] ^ 16'h0100, random_sums(), 1'b0, 1'b0);
      inject(3, write_at + pass, event_num[0] ^ 16'h0100, random_sums(), 1'b0, 1'b0);
      inject(5, write_at - 2, (pass == 0) ? event_num[0] : event_num[0] ^ 16'h0100, random_sums(),
             1'b0, 1'b0);
      run_phase();
      expect_discard(2, write_at + 20 + HopLatency);
      expect_discard(2, complete_of(0) + HopLatency);
      expect_count("discards at position 2", seen_discard[2].size(), 2);
      expect_count("discards at position 3", seen_discard[3].size(), 0);
      expect_discard(5, complete_of(0) + HopLatency);
      expect_count("discards at position 5", seen_discard[5].size(), 1);
      expect_forward(5, complete_of(0) + HopLatency, event_num[0], local_sums[5][0], local_ht[5][0],
                     local_trk[5][0]);
      expect_count("merged events at position 2", count_merged(2), 2);
      expect_count("merged events at position 3", count_merged(3), 0);
      expect_count("merged events at position 5", count_merged(5), 0);
      expect_count("merged events at position 6", count_merged(6), 2);
    end

    // Random clears at every instance, with and without the lost beats
    for (int pass = 0; pass < 4; pass++) begin
      new_phase("random clears", 8, (pass % 2 == 0) ? CascadeWindowDefault : CascadeWindowMax,
                FillRandom);
      flush = pass < 2;
      for (int unsigned k = 0; k < NumInst; k++) begin
        clear_at[k] = int'(phase_first + next_random() % (phase_last - phase_first));
      end
      run_phase();
    end

    if (merges_checked == 0 || forwards_checked == 0 || discards_checked == 0) begin
      $fatal(1, "tb_ym_sum_tree: nothing checked");
    end
    $display("tb_ym_sum_tree: %0d merge reports, %0d forwards and %0d discards checked",
             merges_checked, forwards_checked, discards_checked);
    if (errors != 0) $fatal(1, "tb_ym_sum_tree: %0d mismatches", errors);
    $display("PASS tb_ym_sum_tree");
    $finish;
  end

  // Fail a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ym_sum_tree: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
