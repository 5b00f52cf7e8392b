// Candidate momentum unit test

module tb_ym_cordic_xy;
  import ym_pkg::*;

  localparam int unsigned Latency = OffCandOut - OffCandIn;
  localparam int unsigned MaxCands = 1 << 16;
  localparam int unsigned MaxCycles = 1 << 16;
  localparam int unsigned WatchdogCycles = 1 << 18;
  localparam int unsigned ProgressBeats = 2000;
  localparam int unsigned TokenW = $bits(ym_token_t);
  // A clear every this many slots, at these offsets from the slot's token in turn
  localparam int unsigned ClearSlots = 7;
  localparam int ClearOffsets[8] = '{0, 1, 12, 23, 24, 47, 63, -3};

  logic                    clk = 1'b0;
  logic                    rst_ni = 1'b0;
  logic                    clear_in;
  ym_cand_beat_t           beat_in;
  logic                    token_valid_in;
  ym_token_t               token_in;
  ym_cand_beat_t           beat_out;
  logic                    token_valid_out;
  ym_token_t               token_out;

  ym_cand_t                cand                       [ MaxCands];
  logic signed   [PxW-1:0] cand_px                    [ MaxCands];
  logic signed   [PxW-1:0] cand_py                    [ MaxCands];
  int unsigned             num_cands = 0;

  // Stimulus and expected output per cycle
  ym_cand_beat_t           stim_beat                  [MaxCycles];
  logic                    stim_token_valid           [MaxCycles];
  ym_token_t               stim_token                 [MaxCycles];
  ym_cand_beat_t           want_beat                  [MaxCycles];
  logic                    want_token                 [MaxCycles];
  logic                    stim_clear                 [MaxCycles];
  int unsigned             num_cycles = 0;
  int unsigned             num_slots = 0;
  int unsigned             num_clears = 0;
  int unsigned             beats_lost = 0;

  int unsigned             cycle = 0;
  int unsigned             errors = 0;
  int unsigned             beats_checked = 0;
  int unsigned             tokens_checked = 0;
  int unsigned             vertex_set = 0;
  int unsigned             vertex_clear = 0;
  logic          [   31:0] rand_state = 32'h1234_5678;

  ym_cordic_xy dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .pipe_clear_i (clear_in),
      .beat_i       (beat_in),
      .token_valid_i(token_valid_in),
      .token_i      (token_in),
      .beat_o       (beat_out),
      .token_valid_o(token_valid_out),
      .token_o      (token_out)
  );

  always #1 clk = ~clk;

  `include "dv/units/ym_unit_random.svh"

  // Draw a pseudo-random word
  function automatic logic [31:0] next_random();
    rand_state = xorshift(rand_state);
    return rand_state;
  endfunction

  function automatic ym_token_t random_token();
    logic [TokenW-1:0] bits;
    for (int unsigned i = 0; i < TokenW; i += 32) begin
      bits = {bits[TokenW-33:0], next_random()};
    end
    return ym_token_t'(bits);
  endfunction

  function automatic ym_cand_beat_t random_beat();
    logic [$bits(ym_cand_beat_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(ym_cand_beat_t); i += 32) begin
      bits = {bits[$bits(ym_cand_beat_t)-33:0], next_random()};
    end
    return ym_cand_beat_t'(bits);
  endfunction

  // Read the candidates and their reference px and py
  task automatic read_cases(input string path);
    int fd;
    logic [CandW-1:0] bits;
    logic [PxW-1:0] px;
    logic [PxW-1:0] py;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ym_cordic_xy: cannot open %s", path);
    while ($fscanf(
        fd, "%h %h %h", bits, px, py
    ) == 3) begin
      if (num_cands == MaxCands) $fatal(1, "tb_ym_cordic_xy: more than %0d candidates", MaxCands);
      cand[num_cands] = ym_cand_t'(bits);
      cand_px[num_cands] = px;
      cand_py[num_cands] = py;
      num_cands++;
    end
    $fclose(fd);
    if (num_cands == 0) $fatal(1, "tb_ym_cordic_xy: no candidates in %s", path);
    $display("tb_ym_cordic_xy: %0d candidates read", num_cands);
  endtask

  // Lay the candidates out as events, 48 beats per slot or back to back
  task automatic build_stimulus(input int unsigned first_cand, input int unsigned last_cand,
                                input int unsigned beats_per_slot);
    int unsigned next = first_cand;
    while (next < last_cand) begin
      for (int unsigned k = 0; k < SlotCycles; k++) begin
        ym_cand_beat_t beat;
        ym_cand_beat_t want;
        int unsigned   c = num_cycles;
        if (c + Latency >= MaxCycles) $fatal(1, "tb_ym_cordic_xy: stimulus too long");
        beat = random_beat();
        beat.valid = k < beats_per_slot;
        beat.first = k == 0;
        beat.beat = 6'(k);
        want = 'x;
        if (beat.valid) begin
          beat.upper = cand[next];
          beat.lower = cand[(next+1)%num_cands];
          want = beat;
          want.upper.px = cand_px[next];
          want.upper.py = cand_py[next];
          want.lower.px = cand_px[(next+1)%num_cands];
          want.lower.py = cand_py[(next+1)%num_cands];
          next += 2;
        end
        want.valid = beat.valid;
        stim_beat[c] = beat;
        stim_token_valid[c] = k == 0;
        stim_token[c] = random_token();
        stim_clear[c] = 1'b0;
        want_beat[c+Latency] = want;
        want_token[c+Latency] = k == 0;
        num_cycles++;
      end
      num_slots++;
    end
  endtask

  // A clear in cycle T loses what is inside the lanes and what arrives in T.
  // The rest of the event still arrives without its token, and is dropped too.
  task automatic add_clear(input int unsigned clear_cycle);
    int unsigned next_token;
    stim_clear[clear_cycle] = 1'b1;
    next_token = clear_cycle + 1;
    while (next_token < num_cycles && !stim_token_valid[next_token]) next_token++;
    for (int unsigned c = clear_cycle + 1; c < next_token + Latency; c++) begin
      if (want_beat[c].valid) beats_lost++;
      want_beat[c].valid = 1'b0;
      want_token[c] = 1'b0;
    end
    num_clears++;
  endtask

  task automatic add_clears();
    for (int unsigned slot = 2; slot + 1 < num_slots; slot += ClearSlots) begin
      add_clear(slot * SlotCycles + ClearOffsets[num_clears%$size(ClearOffsets)]);
    end
  endtask

  // Drive one cycle of stimulus
  task automatic drive(input int unsigned c);
    if (c < num_cycles) begin
      clear_in = stim_clear[c];
      beat_in = stim_beat[c];
      token_valid_in = stim_token_valid[c];
      token_in = stim_token[c];
    end else begin
      clear_in = 1'b0;
      beat_in = '0;
      token_valid_in = 1'b0;
      token_in = '0;
    end
  endtask

  // Compare the outputs with the stimulus of Latency cycles before
  task automatic check(input int unsigned c);
    logic token_expected;
    if (c < Latency || c >= num_cycles + Latency) begin
      if (beat_out.valid !== 1'b0 || token_valid_out !== 1'b0) begin
        errors++;
        $error("cycle %0d: output valid outside the stimulus", c);
      end
      return;
    end
    if (beat_out.valid !== want_beat[c].valid) begin
      errors++;
      $error("cycle %0d: beat valid %b, expected %b", c, beat_out.valid, want_beat[c].valid);
    end else if (want_beat[c].valid) begin
      beats_checked++;
      if (beat_out !== want_beat[c]) begin
        errors++;
        $error(
            "cycle %0d beat %0d: px, py %0d %0d and %0d %0d, expected %0d %0d and %0d %0d, vertex %b %b, expected %b %b",
            c, beat_out.beat, int'(beat_out.upper.px), int'(beat_out.upper.py),
            int'(beat_out.lower.px), int'(beat_out.lower.py), int'(want_beat[c].upper.px),
            int'(want_beat[c].upper.py), int'(want_beat[c].lower.px), int'(want_beat[c].lower.py),
            beat_out.upper.vertex, beat_out.lower.vertex, want_beat[c].upper.vertex,
            want_beat[c].lower.vertex);
      end

      // Count the vertex bits carried through
      vertex_set += int'(want_beat[c].upper.vertex) + int'(want_beat[c].lower.vertex);
      vertex_clear += int'(!want_beat[c].upper.vertex) + int'(!want_beat[c].lower.vertex);
      if (beats_checked % ProgressBeats == 0) begin
        $display("tb_ym_cordic_xy: %0d beats checked at cycle %0d", beats_checked, c);
      end
    end
    token_expected = want_token[c];
    if (token_valid_out !== token_expected) begin
      errors++;
      $error("cycle %0d: token valid %b, expected %b", c, token_valid_out, token_expected);
    end else if (token_expected) begin
      tokens_checked++;
      if (token_out !== stim_token[c-Latency]) begin
        errors++;
        $error("cycle %0d: token differs from the one sent %0d cycles before", c, Latency);
      end
    end
  endtask

  initial begin
    string cases;
    int unsigned half;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_cordic_xy: +cases=DIR is missing");
    read_cases({cases, "/cands.txt"});

    // Slots of 48 beats, then beats back to back
    half = (num_cands / 2) & ~1;
    build_stimulus(0, half, CandBeats);
    $display("tb_ym_cordic_xy: %0d cycles of 48-beat slots", num_cycles);
    build_stimulus(half, num_cands, SlotCycles);
    $display("tb_ym_cordic_xy: %0d cycles in all, with back-to-back beats", num_cycles);
    add_clears();
    $display("tb_ym_cordic_xy: %0d clears, which lose %0d beats", num_clears, beats_lost);

    drive(MaxCycles);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    for (cycle = 0; cycle < num_cycles + Latency + 4; cycle++) begin
      @(negedge clk);
      check(cycle);
      drive(cycle);
    end

    if (beats_checked == 0 || tokens_checked == 0 || num_clears == 0 || beats_lost == 0) begin
      $fatal(1, "tb_ym_cordic_xy: nothing checked, or no clear");
    end
    $display("tb_ym_cordic_xy: %0d beats and %0d tokens checked", beats_checked, tokens_checked);
    $display("tb_ym_cordic_xy: %0d candidates with the vertex bit set and %0d with it clear",
             vertex_set, vertex_clear);
    if (vertex_set == 0 || vertex_clear == 0) begin
      $fatal(1, "tb_ym_cordic_xy: the vertex bit never took both values");
    end
    if (errors != 0) $fatal(1, "tb_ym_cordic_xy: %0d mismatches", errors);
    $display("PASS tb_ym_cordic_xy");
    $finish;
  end

  // Fail a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ym_cordic_xy: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
