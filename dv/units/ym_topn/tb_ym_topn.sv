// Top-N unit test

module tb_ym_topn;
  import ym_pkg::*;

  localparam int unsigned CrcW = 32;
  localparam logic [CrcW-1:0] CrcPoly = 32'hEDB8_8320;
  localparam int unsigned FormatEntries = 16;
  localparam int unsigned FormatBeats = 18;
  localparam int unsigned TrailerBeat = FormatBeats - 1;
  localparam logic [7:0] FormatVersion = 8'h17;
  localparam int unsigned TokenOffset = 160;
  localparam int unsigned CopyOffset = 208;
  localparam int unsigned ReleaseOffset = 210;
  localparam int unsigned ReuseCycles = 126;
  localparam int unsigned ReadoutDelay = 100;
  localparam int unsigned PtMax = 16383;
  localparam int unsigned MaxCycles = 2000000;
  localparam int unsigned SlotCounts = 65536;
  localparam int unsigned GapCycles = 24;
  localparam int unsigned ResetCycles = 3;

  typedef logic [TopnW-1:0] beat_t;

  // Candidate patterns of an event
  typedef enum int {
    PtRandom,
    PtTies,
    PtEqual,
    PtFew,
    PtNone,
    PtSaturated
  } pattern_e;

  // One event as the rotation delivers it, with its expected entries
  class Event;
    bit        active;
    bit        present;
    bit        beats_only;
    bit        lost;
    bit        copied;
    ym_token_t token;
    ym_cand_t  cand       [ NumCandSlots];
    beat_t     entry      [FormatEntries];
    int        used;
  endclass

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          pipe_clear;
  ym_sched_t     sched;
  ym_cand_beat_t beat;
  logic          token_valid;
  ym_token_t     token;
  beat_t         tdata;
  logic          tvalid;
  logic          tready;
  logic          tlast;
  logic          release_token;
  logic          cut;
  logic          drop;
  logic          busy;

  ym_topn u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pipe_clear_i      (pipe_clear),
      .sched_i           (sched),
      .cand_beat_i       (beat),
      .cand_token_valid_i(token_valid),
      .cand_token_i      (token),
      .tdata_o           (tdata),
      .tvalid_o          (tvalid),
      .tready_i          (tready),
      .tlast_o           (tlast),
      .release_token_o   (release_token),
      .cut_o             (cut),
      .drop_o            (drop),
      .busy_o            (busy)
  );

  // Check the stream accounting that the packer proof shows
  ym_stream_check #(
      .NumBeats  (topn_beats(YmCfgFull)),
      .MaxWaiting(NumTopnBuffers)
  ) u_stream_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .release_i(sched.topn_emit),
      .drop_i   (drop),
      .tvalid_i (tvalid),
      .tready_i (tready),
      .tlast_i  (tlast)
  );

  always #5 clk = !clk;

  // Phase settings
  string           phase_name;
  int              num_active;
  int              start_cycle;
  int              slot_base = 0;
  int              jump_from = -1;
  int              jump_slots = 0;
  pattern_e        pattern;
  int              inactive          [$];
  int              missing           [$];
  int              beats_only        [$];
  int              unlocked          [$];
  int              clears            [$];
  int              stall_permille;
  int              burst_permille;
  int              burst_start;
  int              burst_length;
  int              stall_per_slot;
  int              reset_at;
  int              burst_left;

  // Reference model state
  Event            evs               [int];
  int              waiting           [$];
  int              release_cycle     [int];
  int              cur;
  int              cur_beat;
  int              cur_sent;
  bit              cur_cut;
  bit              cur_empty;
  beat_t           cur_header;
  beat_t           cur_trailer;
  logic     [31:0] crc;
  int              dropped = 0;
  bit              prev_cut = 1'b0;

  // Results
  int              cycle = 0;
  int              errors = 0;
  int              whole;
  int              cut_records;
  int              drop_records;
  int              empties;
  int              starts_at_release;
  int              dropped_reported;
  int              prev_cut_reported;
  int              full_lists;
  int              short_lists;
  int              tied_entries;
  int              unlocked_sent;
  int              tokens_released;
  int              cuts_unwritten;
  int              drops_unwritten;
  int              cut_age;

  localparam string BenchName = "tb_ym_topn";

  `include "dv/units/ym_crc_reference.svh"
  `include "dv/units/ym_unit_seed.svh"

  function automatic bit listed(input int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] random32();
    return $urandom();
  endfunction

  // Entry beat of a candidate in the top-N format
  function automatic beat_t entry_beat(input ym_cand_t cand, input int slot);
    beat_t value = '0;
    value[13:0]  = cand.pt;
    value[25:14] = cand.eta;
    value[37:26] = cand.phi;
    value[47:38] = cand.z0;
    value[48]    = cand.charge;
    value[50:49] = cand.ctype;
    value[51]    = cand.vertex;
    value[52]    = cand.em;
    value[53]    = cand.sat;
    value[60:54] = 7'(slot);
    return value;
  endfunction

  function automatic logic [PtW-1:0] draw_pt(input bit chosen);
    case (pattern)
      PtTies: return PtW'(100 * $urandom_range(3));
      PtEqual: return PtW'(777);
      PtFew: return chosen ? PtW'($urandom_range(PtMax, 1)) : '0;
      PtNone: return '0;
      PtSaturated: return PtW'(PtMax);
      default: return ($urandom_range(3) == 0) ? '0 : PtW'($urandom_range(PtMax));
    endcase
  endfunction

  // Pick the hardest candidates one at a time, the lower slot first on a tie
  function automatic void rank(Event e);
    bit taken[NumCandSlots];
    e.used = 0;
    foreach (e.entry[n]) e.entry[n] = '0;
    foreach (taken[j]) taken[j] = 1'b0;
    if (!e.token.locked) return;
    for (int n = 0; n < FormatEntries; n++) begin
      int best = -1;
      for (int j = 0; j < NumCandSlots; j++) begin
        if (!taken[j] && e.cand[j].pt != 0 && (best < 0 || e.cand[j].pt > e.cand[best].pt)) begin
          best = j;
        end
      end
      if (best < 0) break;
      taken[best] = 1'b1;
      e.entry[n]  = entry_beat(e.cand[best], best);
      e.used++;
    end
  endfunction

  function automatic Event make_event(input int s);
    Event e = new();
    int few[5];
    e.active            = !listed(inactive, s);
    e.present           = e.active && !listed(missing, s) && !listed(beats_only, s);
    e.beats_only        = listed(beats_only, s);
    e.token             = '0;
    e.token.event_num   = 16'(random32());
    e.token.slot        = slot_count(s);
    e.token.locked      = !listed(unlocked, s);
    e.token.bank        = 1'($urandom_range(1));
    e.token.late_commit = 1'($urandom_range(1));
    e.token.vtx_missing = 1'($urandom_range(1));
    e.token.vtx_z0      = 10'(random32());
    foreach (few[i]) few[i] = $urandom_range(NumCandSlots - 1);
    for (int j = 0; j < NumCandSlots; j++) begin
      logic [127:0] bits;
      bit chosen = 1'b0;
      bits = {random32(), random32(), random32(), random32()};
      e.cand[j] = ym_cand_t'(bits);
      foreach (few[i]) if (few[i] == j) chosen = 1'b1;
      e.cand[j].pt = draw_pt(chosen);
    end
    rank(e);
    return e;
  endfunction

  // Cycles of an event at the unit
  function automatic int token_cycle(input int s);
    return start_cycle + SlotCycles * s + TokenOffset;
  endfunction

  function automatic int copy_cycle(input int s);
    return start_cycle + SlotCycles * s + CopyOffset;
  endfunction

  function automatic int emit_cycle(input int s);
    return start_cycle + SlotCycles * s + ReleaseOffset;
  endfunction

  function automatic int slot_start_cycle(input int s);
    return start_cycle + SlotCycles * s - ReadoutDelay;
  endfunction

  // Slot count of slot s, which jumps ahead from slot jump_from on
  function automatic logic [SlotW-1:0] slot_count(input int s);
    if (jump_from >= 0 && s >= jump_from) return SlotW'(slot_base + s + jump_slots);
    return SlotW'(slot_base + s);
  endfunction

  function automatic bit slot_active(input int s);
    return s < num_active && evs.exists(s) && evs[s].active;
  endfunction

  // First cycle of a phase's read-outs, after the slot starts that lead them
  function automatic int phase_start();
    return cycle + 2 + ReadoutDelay;
  endfunction

  // The buffer of slot s belongs to a later active slot
  function automatic bit buffer_needed(input int s, input int now);
    for (int k = s + 2; slot_start_cycle(k) < now; k += 2) begin
      if (slot_active(k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A record is due for its cut or drop 126 cycles after its release
  function automatic bit due(input int s, input int now);
    return now >= release_cycle[s] + ReuseCycles && buffer_needed(s, now);
  endfunction

  // The list that takes over the buffer of slot s was never written
  function automatic bit unwritten_after(input int s);
    return !evs.exists(s + 2) || !evs[s+2].copied;
  endfunction

  // A clear loses every event from its token to its release, and stops the
  // copy of an event whose list is still in the sorter
  task automatic apply_clears();
    foreach (evs[s]) begin
      evs[s].lost   = 1'b0;
      evs[s].copied = evs[s].present;
      foreach (clears[i]) begin
        if (token_cycle(s) <= clears[i] && clears[i] < emit_cycle(s)) evs[s].lost = 1'b1;
        if (token_cycle(s) <= clears[i] && clears[i] <= copy_cycle(s)) evs[s].copied = 1'b0;
      end
    end
  endtask

  function automatic bit empty_of(input int s);
    return !evs[s].present || evs[s].lost;
  endfunction

  // Drive the rotation, the schedule, the clear and the consumer for one cycle
  task automatic drive(input int now, input bit running);
    int offset;
    beat        = '0;
    token_valid = 1'b0;
    token       = '0;
    sched       = '0;
    pipe_clear  = 1'b0;
    if (running) begin
      offset        = now - slot_start_cycle(0);
      sched.running = 1'b1;
      if (offset >= 0 && offset % SlotCycles == 0) begin
        sched.slot_start = 1'b1;
        sched.slot       = slot_count(offset / SlotCycles);
        sched.accept     = slot_active(offset / SlotCycles);
      end
      offset = now - start_cycle - TokenOffset;
      if (offset >= 0) begin
        int s = offset / SlotCycles;
        int k = offset % SlotCycles;
        if (s < num_active && k < CandBeats && (evs[s].present || evs[s].beats_only)) begin
          beat.valid = 1'b1;
          beat.first = (k == 0);
          beat.beat  = 6'(k);
          beat.lower = evs[s].cand[2*k];
          beat.upper = evs[s].cand[2*k+1];
          if (k == 0 && evs[s].present) begin
            token_valid = 1'b1;
            token       = evs[s].token;
          end
        end
      end
      offset = now - start_cycle - ReleaseOffset;
      if (offset >= 0 && offset % SlotCycles == 0 && offset / SlotCycles < num_active) begin
        int s = offset / SlotCycles;
        if (evs[s].active) begin
          sched.topn_emit      = 1'b1;
          sched.topn_emit_slot = slot_count(s);
        end
      end
      pipe_clear = listed(clears, now);
    end

    // Consumer: per-slot stalls, one burst, random stalls in bursts
    tready = 1'b1;
    if (stall_per_slot > 0) begin
      offset = now - start_cycle - ReleaseOffset;
      tready = offset < 0 || (offset % SlotCycles) >= stall_per_slot;
    end
    if (now >= burst_start && now < burst_start + burst_length) tready = 1'b0;
    if (burst_left > 0) begin
      tready = 1'b0;
      burst_left--;
    end else if (burst_permille > 0 && $urandom_range(999) < burst_permille) begin
      tready     = 1'b0;
      burst_left = $urandom_range(40);
    end else if ($urandom_range(999) < stall_permille) begin
      tready = 1'b0;
    end
  endtask

  function automatic beat_t trailer(input logic [CrcW-1:0] state, input bit truncated,
                                    input int beats);
    beat_t value = '0;
    value[31:0]  = state ^ '1;
    value[32]    = truncated;
    value[37:33] = 5'(beats);
    return value;
  endfunction

  function automatic beat_t expected_beat();
    if (cur_beat == 0) return cur_header;
    if (cur_beat == TrailerBeat) return cur_trailer;
    return cur_empty ? '0 : evs[cur].entry[cur_beat-1];
  endfunction

  // Start the oldest waiting record, unless it is due for a drop
  function automatic bit try_start(input int now);
    int s;
    if (waiting.size() == 0 || due(waiting[0], now)) return 1'b0;
    s                 = waiting.pop_front();
    cur               = s;
    cur_beat          = 0;
    cur_sent          = 0;
    cur_cut           = 1'b0;
    cur_empty         = empty_of(s);
    crc               = '1;
    cur_header        = '0;
    cur_header[31:16] = slot_count(s);
    cur_header[35]    = prev_cut;
    cur_header[55:48] = 8'(dropped);
    cur_header[63:56] = FormatVersion;
    if (cur_empty) begin
      cur_header[33] = 1'b1;
      empties++;
    end else begin
      cur_header[15:0]  = evs[s].token.locked ? evs[s].token.event_num : '0;
      cur_header[32]    = evs[s].token.locked;
      cur_header[34]    = evs[s].token.bank;
      cur_header[40:36] = 5'(evs[s].used);
      if (!evs[s].token.locked) unlocked_sent++;
      else if (evs[s].used == FormatEntries) full_lists++;
      else short_lists++;
      for (int n = 1; n < evs[s].used; n++) begin
        if (evs[s].entry[n][13:0] == evs[s].entry[n-1][13:0]) tied_entries++;
      end
    end
    if (dropped != 0) dropped_reported++;
    if (prev_cut) prev_cut_reported++;
    if (now == release_cycle[s]) starts_at_release++;
    return 1'b1;
  endfunction

  // One cycle of the reference model, checked against the unit
  task automatic model_step(input int now);
    bit    cut_event = 1'b0;
    int    drops = 0;
    bit    started = 1'b0;
    bit    exp_token = 1'b0;
    int    emit_slot = -1;
    bit    exp_valid;
    bit    exp_last;
    beat_t exp_data;

    // Drop the oldest waiting record that is due
    foreach (waiting[i]) begin
      if (due(waiting[i], now)) begin
        drops_unwritten += unwritten_after(waiting[i]);
        waiting.delete(i);
        drops++;
        break;
      end
    end

    // Cut the record on the bus once it is due, unless its trailer is out
    if (cur >= 0 && !cur_cut && cur_beat != TrailerBeat && due(cur, now)) begin
      cur_cut   = 1'b1;
      cut_event = 1'b1;
      cut_age   = now - release_cycle[cur];
      cuts_unwritten += unwritten_after(cur);
    end

    // Release
    if (sched.topn_emit) begin
      emit_slot = (now - start_cycle - ReleaseOffset) / SlotCycles;
      waiting.push_back(emit_slot);
      release_cycle[emit_slot] = now;
      exp_token = !empty_of(emit_slot);
      tokens_released += exp_token;
    end
    if (release_token !== exp_token) begin
      errors++;
      $error("%s cycle %0d: release token %b, expected %b", phase_name, now, release_token,
             exp_token);
    end

    if (cur < 0) started = try_start(now);

    exp_valid = (cur >= 0);
    exp_last  = exp_valid && (cur_beat == TrailerBeat);
    exp_data  = exp_valid ? expected_beat() : '0;
    if (tvalid !== exp_valid || (exp_valid && (tdata !== exp_data || tlast !== exp_last))) begin
      errors++;
      $error("%s cycle %0d: valid %b last %b data %h, expected %b %b %h for slot %0d beat %0d",
             phase_name, now, tvalid, tlast, tdata, exp_valid, exp_last, exp_data, cur, cur_beat);
    end

    if (exp_valid && tready) begin
      if (cur_beat == TrailerBeat) begin
        if (cur_cut) cut_records++;
        else whole++;
        cur = -1;
        started = try_start(now);
      end else begin
        crc = crc_step(crc, exp_data);
        cur_sent++;
        if (cur_cut || cur_beat == FormatEntries) begin
          cur_beat    = TrailerBeat;
          cur_trailer = trailer(crc, cur_cut, cur_sent);
        end else begin
          cur_beat++;
        end
      end
    end

    if (cut !== cut_event || drop !== (drops != 0) || drops > 1) begin
      errors++;
      $error("%s cycle %0d: cut %b drop %b, expected %b and %0d drops", phase_name, now, cut, drop,
             cut_event, drops);
    end
    drop_records += drops;

    // Send-time header fields
    if (started) begin
      dropped  = drops;
      prev_cut = cut_event;
    end else begin
      dropped  = (dropped + drops > 255) ? 255 : dropped + drops;
      prev_cut = prev_cut || cut_event;
    end
  endtask

  // Reset the unit in the middle of the phase and check that the bus goes quiet
  task automatic reset_unit();
    rst_n = 1'b0;
    #1;
    for (int i = 0; i < ResetCycles; i++) begin
      if (tvalid !== 1'b0 || busy !== 1'b0) begin
        errors++;
        $error("%s: valid %b busy %b in reset", phase_name, tvalid, busy);
      end
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle, 1'b0);
      @(negedge clk);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    cycle++;
    drive(cycle, 1'b0);
    $display("tb_ym_topn: %s: reset with record %0d at beat %0d", phase_name, cur, cur_beat);
    evs.delete();
    waiting.delete();
    cur      = -1;
    dropped  = 0;
    prev_cut = 1'b0;
  endtask

  task automatic run_phase(input string name, input int slots);
    int last_emit;
    phase_name  = name;
    num_active  = slots;
    start_cycle = phase_start();
    burst_left  = 0;
    evs.delete();
    release_cycle.delete();
    waiting.delete();
    for (int s = 0; s < num_active; s++) evs[s] = make_event(s);
    apply_clears();
    cur               = -1;
    whole             = 0;
    cut_records       = 0;
    drop_records      = 0;
    empties           = 0;
    starts_at_release = 0;
    dropped_reported  = 0;
    prev_cut_reported = 0;
    full_lists        = 0;
    short_lists       = 0;
    tied_entries      = 0;
    unlocked_sent     = 0;
    tokens_released   = 0;
    cuts_unwritten    = 0;
    drops_unwritten   = 0;
    cut_age           = -1;
    last_emit         = emit_cycle(num_active - 1);

    while (cycle <= last_emit || cur >= 0 || waiting.size() != 0) begin
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle, 1'b1);
      @(negedge clk);
      if (cycle == reset_at) begin
        reset_unit();
        break;
      end
      model_step(cycle);
      if (cycle > MaxCycles) $fatal(1, "tb_ym_topn: %s hung at cycle %0d", name, cycle);
    end
    for (int i = 0; i < GapCycles; i++) begin
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle, 1'b0);
      @(negedge clk);
      model_step(cycle);
    end
    if (busy !== 1'b0) begin
      errors++;
      $error("%s: busy still set after the last record", name);
    end
    $display(
        "tb_ym_topn: %s: %0d slots, %0d whole, %0d cut, %0d dropped (%0d and %0d with no list after), %0d empty, %0d started at release, %0d full lists, %0d short, %0d unlocked, %0d tied entries",
        name, num_active, whole, cut_records, drop_records, cuts_unwritten, drops_unwritten,
        empties, starts_at_release, full_lists, short_lists, unlocked_sent, tied_entries);
  endtask

  // Clear the phase settings
  task automatic defaults();
    pattern = PtRandom;
    inactive.delete();
    jump_from  = -1;
    jump_slots = 0;
    missing.delete();
    beats_only.delete();
    unlocked.delete();
    clears.delete();
    stall_permille = 0;
    burst_permille = 0;
    burst_start    = -1;
    burst_length   = 0;
    stall_per_slot = 0;
    reset_at       = -1;
  endtask

  function automatic void expect_count(input string what, input int actual, input int low,
                                       input int high);
    if (actual < low || actual > high) begin
      errors++;
      $error("%s: %s is %0d, expected %0d to %0d", phase_name, what, actual, low, high);
    end
  endfunction

  initial begin
    string cases;
    int    first_cut;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_topn: +cases=DIR is missing");
    void'($urandom(mix_seed(15)));
    check_crc_vectors({cases, "/topn_crc.txt"});
    if (topn_beats(
            YmCfgFull
        ) != FormatBeats || YmCfgFull.topn != FormatEntries || RecordVersion != FormatVersion ||
            $bits(
            ym_topn_entry_t
        ) != TopnW || OffTopnRelease != ReleaseOffset || OffCandOut != TokenOffset ||
            OffCandOut + CandBeats != CopyOffset) begin
      errors++;
      $error("package top-N layout differs from the 18-beat format of release 1.7");
    end

    defaults();
    drive(0, 1'b0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random candidates on a free bus, with a missing and an inactive slot
    missing  = '{3};
    inactive = '{6};
    unlocked = '{8};
    run_phase("random on a free bus", 14);
    expect_count("whole records", whole, 13, 13);
    expect_count("empty records", empties, 1, 1);
    expect_count("starts at release", starts_at_release, 13, 13);
    expect_count("unlocked records", unlocked_sent, 1, 1);
    expect_count("full lists", full_lists, 8, 11);
    defaults();

    // Random stalls in bursts
    stall_permille = 550;
    burst_permille = 8;
    run_phase("random stalls", 40);
    expect_count("whole records", whole, 40, 40);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    expect_count("starts at release", starts_at_release, 1, 39);
    defaults();

    // Ties within a beat and across beats
    pattern        = PtTies;
    stall_permille = 200;
    run_phase("ties", 10);
    expect_count("whole records", whole, 10, 10);
    expect_count("tied entries", tied_entries, 10 * 12, 10 * 15);
    pattern = PtEqual;
    run_phase("equal pt everywhere", 6);
    expect_count("whole records", whole, 6, 6);
    expect_count("tied entries", tied_entries, 6 * 15, 6 * 15);
    pattern = PtSaturated;
    run_phase("saturated pt everywhere", 6);
    expect_count("whole records", whole, 6, 6);
    expect_count("tied entries", tied_entries, 6 * 15, 6 * 15);
    pattern = PtFew;
    run_phase("fewer than 16 candidates", 6);
    expect_count("short lists", short_lists, 6, 6);
    pattern = PtNone;
    run_phase("no candidates", 6);
    expect_count("short lists", short_lists, 6, 6);
    expect_count("empty records", empties, 0, 0);
    defaults();

    // Beats without a token, with the slot released
    beats_only = '{2, 5};
    run_phase("beats without a token", 8);
    expect_count("empty records", empties, 2, 2);
    expect_count("whole records", whole, 8, 8);
    defaults();

    // Slot counts that wrap from 65535 to 0 within the phase
    slot_base      = 65536 - 5;
    stall_permille = 300;
    missing        = '{4};
    run_phase("slot count wrap", 10);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 1, 1);
    slot_base = 0;
    defaults();

    // Record 1 waits behind a stalled record 0 while no odd slot is active
    // until slot 65537, which has the same slot count and must drop it. Let
    // the count jump by 65528 from slot 4 on, because 65536 idle slots take too
    // long to simulate. Nothing in the unit changes over idle slots, so the
    // jump looks the same to it.
    inactive     = '{2, 3, 4, 5, 6, 7, 8};
    jump_from    = 4;
    jump_slots   = SlotCounts - 8;
    burst_start  = phase_start() + ReleaseOffset + 5;
    burst_length = SlotCycles * 10;
    run_phase("slot count repeated after a long stall", 10);
    expect_count("whole records", whole, 2, 2);
    expect_count("dropped records", drop_records, 1, 1);
    expect_count("cut records", cut_records, 0, 0);
    expect_count("headers with dropped records", dropped_reported, 1, 1);
    defaults();

    // Bursts of stall cycles that start five beats into record 4. The first
    // that cuts must be 110: after 109 the trailer is on the bus at the copy
    // of slot 6, 126 cycles after the release.
    first_cut = 0;
    for (int length = 106; length <= 112; length++) begin
      burst_start  = phase_start() + SlotCycles * 4 + ReleaseOffset + 5;
      burst_length = length;
      run_phase($sformatf("%0d-cycle burst", length), 10);
      if (length <= 109) begin
        expect_count("whole records", whole, 10, 10);
      end else begin
        expect_count("cut records", cut_records, 1, 1);
        expect_count("whole records", whole, 9, 9);
      end
      expect_count("dropped records", drop_records, 0, 0);
      if (cut_records != 0 && first_cut == 0) first_cut = length;
    end
    $display("tb_ym_topn: the first burst that cuts is %0d cycles", first_cut);
    expect_count("first burst that cuts", first_cut, 110, 110);
    defaults();

    // A long stall cuts one record and drops the next, and the record after
    // reports both
    burst_start  = phase_start() + SlotCycles * 4 + ReleaseOffset + 5;
    burst_length = 200;
    run_phase("200-cycle burst", 10);
    expect_count("cut records", cut_records, 1, 1);
    expect_count("dropped records", drop_records, 1, 1);
    expect_count("headers with dropped records", dropped_reported, 1, 1);
    expect_count("headers with prev_truncated", prev_cut_reported, 1, 1);
    burst_length = 1000;
    burst_start  = phase_start() + SlotCycles * 2 + ReleaseOffset + 3;
    run_phase("1000-cycle burst", 24);
    expect_count("cut records", cut_records, 1, 1);
    expect_count("dropped records", drop_records, 10, 24);
    defaults();

    // A clear loses event 5, so no list is written after record 3. Record 3
    // is still cut 126 cycles after its release when stalled on the bus, and
    // dropped then when it waits.
    burst_start  = phase_start() + SlotCycles * 3 + ReleaseOffset + 5;
    burst_length = 200;
    clears       = '{phase_start() + SlotCycles * 5 + ReleaseOffset - 20};
    run_phase("clear after a record stalled on the bus", 10);
    expect_count("cut records", cut_records, 1, 1);
    expect_count("cuts with no list after", cuts_unwritten, 1, 1);
    expect_count("cycles from release to cut", cut_age, ReuseCycles, ReuseCycles);
    expect_count("dropped records", drop_records, 1, 1);
    expect_count("records", whole + cut_records + drop_records, 10, 10);
    burst_start  = phase_start() + SlotCycles * 2 + ReleaseOffset + 3;
    burst_length = 400;
    clears       = '{phase_start() + SlotCycles * 5 + ReleaseOffset - 20};
    run_phase("clear after a waiting record", 10);
    expect_count("cut records", cut_records, 1, 1);
    expect_count("drops with no list after", drops_unwritten, 1, 1);
    expect_count("dropped records", drop_records, 4, 4);
    expect_count("records", whole + cut_records + drop_records, 10, 10);
    defaults();

    // Slot 4 sends beats without a token while buffer 0 still holds the list
    // of slot 2, whose record is cut behind a stall. Record 4 must go empty.
    beats_only   = '{4};
    burst_start  = phase_start() + SlotCycles * 2 + ReleaseOffset + 5;
    burst_length = 150;
    run_phase("no list over a stale one", 8);
    expect_count("cut records", cut_records, 1, 1);
    expect_count("cuts with no list after", cuts_unwritten, 1, 1);
    expect_count("empty records", empties, 1, 1);
    expect_count("records", whole + cut_records + drop_records, 8, 8);
    defaults();

    // Disable the block after slot 5, so no later slot needs a buffer and a
    // stall of any length cuts nothing
    burst_start  = phase_start() + SlotCycles * 4 + ReleaseOffset + 5;
    burst_length = 1500;
    run_phase("stall with no later active slot", 6);
    expect_count("whole records", whole, 6, 6);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    defaults();

    // 46 stall cycles in every slot keep up, 47 fall behind
    stall_per_slot = 46;
    run_phase("46 stall cycles per slot", 80);
    expect_count("whole records", whole, 80, 80);
    stall_per_slot = 47;
    run_phase("47 stall cycles per slot", 80);
    expect_count("cuts and drops", cut_records + drop_records, 1, 80);
    defaults();

    // Clears at every offset from the token of event 5 to past its record,
    // on a free bus and behind a burst that keeps records waiting
    for (int offset = -56; offset <= 24; offset++) begin
      int lost;
      lost   = (offset >= -50 && offset < 0) + (offset >= 14);
      clears = '{phase_start() + SlotCycles * 5 + ReleaseOffset + offset};
      run_phase($sformatf("clear at release %0d", offset), 8);
      expect_count("whole records", whole, 8, 8);
      expect_count("empty records", empties, lost, lost);
      clears       = '{phase_start() + SlotCycles * 5 + ReleaseOffset + offset};
      burst_start  = phase_start() + SlotCycles * 4 + ReleaseOffset + 2;
      burst_length = 90;
      run_phase($sformatf("clear at release %0d behind a stall", offset), 8);
      expect_count("whole records", whole, 8, 8);
      expect_count("empty records", empties, lost, lost);
      burst_length = 0;
    end
    defaults();

    // Two clears in one phase, with random stalls
    for (int pass = 0; pass < 8; pass++) begin
      stall_permille = 400;
      burst_permille = 10;
      clears = '{
          phase_start() + SlotCycles * (2 + $urandom_range(4)) + $urandom_range(SlotCycles - 1),
          phase_start() + SlotCycles * (8 + $urandom_range(4)) + $urandom_range(SlotCycles - 1)
      };
      run_phase("random clears", 16);
      expect_count("records", whole + cut_records + drop_records, 16, 16);
    end
    defaults();

    // Reset while record 3 is on the bus, then a clean phase
    burst_start  = phase_start() + SlotCycles * 3 + ReleaseOffset + 4;
    burst_length = 10;
    reset_at     = phase_start() + SlotCycles * 3 + ReleaseOffset + 8;
    run_phase("reset in mid-record", 8);
    defaults();
    run_phase("after reset", 6);
    expect_count("whole records", whole, 6, 6);
    expect_count("headers with dropped records", dropped_reported, 0, 0);

    if (errors != 0) $fatal(1, "tb_ym_topn: %0d errors", errors);
    $display("PASS tb_ym_topn");
    $finish;
  end

  // Watchdog
  initial begin
    #(20 * MaxCycles);
    $fatal(1, "tb_ym_topn: watchdog expired");
  end

endmodule
