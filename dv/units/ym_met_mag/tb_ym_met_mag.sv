// Missing transverse energy unit test

module tb_ym_met_mag;
  import ym_pkg::*;

  localparam int unsigned Latency = MetMagLatency;
  localparam int unsigned MaxGap = 40;
  localparam int unsigned ProgressVectors = 1000;
  localparam int unsigned WatchdogCycles = 1 << 20;
  localparam int unsigned MergeW = $bits(ym_merge_t);
  localparam int unsigned MinGap = MetVectors;

  typedef struct {
    logic [SumXyW-1:0] px;
    logic [SumXyW-1:0] py;
    ym_polar_t         polar;
  } vector_t;

  typedef struct {
    vector_t met;
    vector_t mht;
  } pair_t;

  logic               clk = 1'b0;
  logic               rst_ni = 1'b0;
  logic               pipe_clear = 1'b0;
  ym_merge_t          merge;
  ym_met_t            met;
  pair_t              pairs                      [$];

  ym_met_t            expected                   [$];
  int unsigned        due                        [$];
  int unsigned        cycle = 0;
  int unsigned        errors = 0;
  int unsigned        checked = 0;
  int unsigned        saturated = 0;
  logic        [31:0] rand_state = 32'h0bad_cafe;

  ym_met_mag dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .pipe_clear_i(pipe_clear),
      .merge_i     (merge),
      .met_o       (met)
  );

  always #1 clk = ~clk;

  // Draw a pseudo-random word
  function automatic logic [31:0] next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic ym_merge_t random_merge();
    logic [MergeW-1:0] bits;
    for (int unsigned i = 0; i < MergeW; i += 32) begin
      bits = {bits[MergeW-33:0], next_random()};
    end
    return ym_merge_t'(bits);
  endfunction

  // Check every output against the queue
  task automatic check();
    begin
      if (met.valid !== 1'b0 && met.valid !== 1'b1) begin
        errors++;
        $error("cycle %0d: met valid unknown", cycle);
      end else if (due.size() != 0 && due[0] == cycle) begin
        ym_met_t want;
        void'(due.pop_front());
        want = expected.pop_front();
        checked++;
        if (met !== want) begin
          errors++;
          $error("cycle %0d: MET px %0d py %0d gives %p, expected %p", cycle, int'(want.merged.px),
                 int'(want.merged.py), met.met, want.met);
          $error("cycle %0d: MHT px %0d py %0d gives %p, expected %p", cycle,
                 int'(want.merged_ht.px), int'(want.merged_ht.py), met.mht, want.mht);
          if (met.slot !== want.slot || met.merged_ht !== want.merged_ht) begin
            $error("cycle %0d: report fields differ", cycle);
          end
        end
        if (checked % ProgressVectors == 0) begin
          $display("tb_ym_met_mag: %0d reports checked at cycle %0d", checked, cycle);
        end
      end else if (met.valid) begin
        errors++;
        $error("cycle %0d: met valid with no merge %0d cycles before", cycle, Latency);
      end
    end
  endtask

  // Advance one cycle
  task automatic tick();
    @(negedge clk);
    cycle++;
    check();
  endtask

  // Send one merge and queue its result unless a clear will drop it
  task automatic send(input pair_t pair, input bit dropped = 1'b0);
    ym_met_t want;
    merge = random_merge();
    merge.valid = 1'b1;
    merge.merged.px = pair.met.px;
    merge.merged.py = pair.met.py;
    merge.merged_ht.px = pair.mht.px;
    merge.merged_ht.py = pair.mht.py;
    want = '{
        valid: 1'b1,
        slot: merge.slot,
        local_sums: merge.local_sums,
        merged: merge.merged,
        local_ht: merge.local_ht,
        merged_ht: merge.merged_ht,
        merged_partial: merge.merged_partial,
        incomplete: merge.incomplete,
        saturated: merge.saturated,
        ht_saturated: merge.ht_saturated,
        head: merge.head,
        met: pair.met.polar,
        mht: pair.mht.polar
    };
    if (!dropped) begin
      expected.push_back(want);
      due.push_back(cycle + Latency);
      saturated += pair.met.polar.mag_ovf + pair.mht.polar.mag_ovf;
    end
    tick();
    merge = random_merge();
    merge.valid = 1'b0;
  endtask

  // Send a merge and clear the pipeline a given number of cycles later. The
  // result is dropped when it would leave after the clear. A merge sent
  // right after the clear goes through.
  task automatic send_and_clear(input pair_t dropped_or_kept, input pair_t after,
                                input int unsigned offset, output int unsigned results);
    bit dropped;
    dropped = offset < Latency;
    results = dropped ? 1 : 2;
    if (offset == 0) pipe_clear = 1'b1;
    send(dropped_or_kept, dropped);
    pipe_clear = 1'b0;
    if (offset > 0) begin
      repeat (offset - 1) tick();
      pipe_clear = 1'b1;
      tick();
      pipe_clear = 1'b0;
    end
    send(after);
    repeat (Latency + 2) tick();
  endtask

  initial begin
    string cases;
    int fd;
    static int unsigned sent = 0;
    static int unsigned cleared_results = 0;
    static int unsigned paired_results = 0;
    int unsigned results;
    pair_t pair;
    logic [SumXyW-1:0] met_px;
    logic [SumXyW-1:0] met_py;
    logic [SumXyW-1:0] mht_px;
    logic [SumXyW-1:0] mht_py;
    logic [MetW-1:0] met_mag;
    logic [AngleW-1:0] met_angle;
    logic met_ovf;
    logic [MetW-1:0] mht_mag;
    logic [AngleW-1:0] mht_angle;
    logic mht_ovf;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_met_mag: +cases=DIR is missing");
    fd = $fopen({cases, "/met.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_met_mag: cannot open %s/met.txt", cases);

    merge = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Send one merge per gap of Latency to MaxGap cycles
    while ($fscanf(
        fd,
        "%h %h %h %h %d %h %h %h %h %d",
        met_px,
        met_py,
        met_mag,
        met_angle,
        met_ovf,
        mht_px,
        mht_py,
        mht_mag,
        mht_angle,
        mht_ovf
    ) == 10) begin
      pair.met = '{met_px, met_py, '{met_mag, met_angle, met_ovf}};
      pair.mht = '{mht_px, mht_py, '{mht_mag, mht_angle, mht_ovf}};
      pairs.push_back(pair);
      send(pair);
      sent++;
      repeat (Latency - 1 + next_random() % (MaxGap - Latency + 1)) tick();
    end
    $fclose(fd);
    repeat (Latency + 2) tick();

    if (sent == 0) $fatal(1, "tb_ym_met_mag: no pairs in %s/met.txt", cases);
    if (checked != sent) begin
      errors++;
      $error("%0d results for %0d merges", checked, sent);
    end

    // Clear in the merge cycle, in every cycle of the pipeline and just after
    for (int unsigned offset = 0; offset <= Latency + 1; offset++) begin
      send_and_clear(pairs[(2*offset)%pairs.size()], pairs[(2*offset+1)%pairs.size()], offset,
                     results);
      cleared_results += results;
    end
    $display("tb_ym_met_mag: clear at %0d offsets, %0d results expected, %0d checked in all",
             Latency + 2, cleared_results, checked);

    // Two merges in flight at every gap from the two vector slots up to the
    // latency, as when a late merge of one event meets the C of the next
    for (int unsigned gap = MinGap; gap < Latency; gap++) begin
      send(pairs[(3*gap)%pairs.size()]);
      repeat (gap - 1) tick();
      send(pairs[(3*gap+1)%pairs.size()]);
      repeat (Latency + 2) tick();
      paired_results += 2;
    end

    // A clear as the first of two results leaves keeps it and drops the other
    for (int unsigned gap = MinGap; gap < Latency; gap += 10) begin
      send(pairs[(5*gap)%pairs.size()]);
      repeat (gap - 1) tick();
      send(pairs[(5*gap+1)%pairs.size()], 1'b1);
      repeat (Latency - gap - 1) tick();
      pipe_clear = 1'b1;
      tick();
      pipe_clear = 1'b0;
      repeat (Latency + 2) tick();
      paired_results += 1;
    end
    $display("tb_ym_met_mag: two merges in flight, %0d results expected", paired_results);

    if (checked != sent + cleared_results + paired_results) begin
      errors++;
      $error("%0d results for %0d expected", checked, sent + cleared_results + paired_results);
    end
    $display("tb_ym_met_mag: %0d reports checked, %0d saturated magnitudes", checked, saturated);
    if (errors != 0) $fatal(1, "tb_ym_met_mag: %0d mismatches", errors);
    $display("PASS tb_ym_met_mag");
    $finish;
  end

  // Fail a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ym_met_mag: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
