// Missing transverse energy unit test

module tb_ym_met_mag;
  import ym_pkg::*;

  localparam int unsigned Latency = MetMagLatency;
  localparam int unsigned MaxGap = 40;
  localparam int unsigned ProgressVectors = 1000;
  localparam int unsigned WatchdogCycles = 1 << 20;
  localparam int unsigned MergeW = $bits(ym_merge_t);

  typedef struct {
    logic [SumXyW-1:0] px;
    logic [SumXyW-1:0] py;
    logic [MetW-1:0]   mag;
    logic [AngleW-1:0] angle;
    logic              mag_ovf;
  } vector_t;

  logic               clk = 1'b0;
  logic               rst_ni = 1'b0;
  logic               pipe_clear = 1'b0;
  ym_merge_t          merge;
  ym_met_t            met;
  vector_t            vectors                    [$];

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
          $error("cycle %0d: px %0d py %0d gives mag %0d angle %0d ovf %b, expected %0d %0d %b",
                 cycle, int'(want.merged.px), int'(want.merged.py), met.mag, met.angle,
                 met.mag_ovf, want.mag, want.angle, want.mag_ovf);
        end
        if (checked % ProgressVectors == 0) begin
          $display("tb_ym_met_mag: %0d vectors checked at cycle %0d", checked, cycle);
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
  task automatic send(input logic [SumXyW-1:0] px, input logic [SumXyW-1:0] py,
                      input logic [MetW-1:0] mag, input logic [AngleW-1:0] angle,
                      input logic mag_ovf, input bit dropped = 1'b0);
    ym_met_t want;
    merge = random_merge();
    merge.valid = 1'b1;
    merge.merged.px = px;
    merge.merged.py = py;
    want = '{
        valid: 1'b1,
        slot: merge.slot,
        local_sums: merge.local_sums,
        merged: merge.merged,
        merged_partial: merge.merged_partial,
        incomplete: merge.incomplete,
        saturated: merge.saturated,
        head: merge.head,
        mag: mag,
        angle: angle,
        mag_ovf: mag_ovf
    };
    if (!dropped) begin
      expected.push_back(want);
      due.push_back(cycle + Latency);
      if (mag_ovf) saturated++;
    end
    tick();
    merge = random_merge();
    merge.valid = 1'b0;
  endtask

  // Send a merge and clear the pipeline a given number of cycles later. The
  // result is dropped when it would leave after the clear. A merge sent
  // right after the clear goes through.
  task automatic send_and_clear(input vector_t dropped_or_kept, input vector_t after,
                                input int unsigned offset, output int unsigned results);
    bit dropped;
    dropped = offset < Latency;
    results = dropped ? 1 : 2;
    if (offset == 0) pipe_clear = 1'b1;
    send(dropped_or_kept.px, dropped_or_kept.py, dropped_or_kept.mag, dropped_or_kept.angle,
         dropped_or_kept.mag_ovf, dropped);
    pipe_clear = 1'b0;
    if (offset > 0) begin
      repeat (offset - 1) tick();
      pipe_clear = 1'b1;
      tick();
      pipe_clear = 1'b0;
    end
    send(after.px, after.py, after.mag, after.angle, after.mag_ovf);
    repeat (Latency + 2) tick();
  endtask

  initial begin
    string cases;
    int fd;
    static int unsigned sent = 0;
    int unsigned cleared_results = 0;
    int unsigned paired_results = 0;
    int unsigned results;
    vector_t vector;
    logic [SumXyW-1:0] px;
    logic [SumXyW-1:0] py;
    logic [MetW-1:0] mag;
    logic [AngleW-1:0] angle;
    logic mag_ovf;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_met_mag: +cases=DIR is missing");
    fd = $fopen({cases, "/met.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_met_mag: cannot open %s/met.txt", cases);

    merge = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // One merge per gap of Latency to MaxGap cycles
    while ($fscanf(
        fd, "%h %h %h %h %d", px, py, mag, angle, mag_ovf
    ) == 5) begin
      vector = '{px, py, mag, angle, mag_ovf};
      vectors.push_back(vector);
      send(px, py, mag, angle, mag_ovf);
      sent++;
      repeat (Latency - 1 + next_random() % (MaxGap - Latency + 1)) tick();
    end
    $fclose(fd);
    repeat (Latency + 2) tick();

    if (sent == 0) $fatal(1, "tb_ym_met_mag: no vectors in %s/met.txt", cases);
    if (checked != sent) begin
      errors++;
      $error("%0d results for %0d merges", checked, sent);
    end

    // Clear in the merge cycle, in every cycle of the pipeline and just after
    for (int unsigned offset = 0; offset <= Latency + 1; offset++) begin
      send_and_clear(vectors[(2*offset)%vectors.size()], vectors[(2*offset+1)%vectors.size()],
                     offset, results);
      cleared_results += results;
    end
    $display("tb_ym_met_mag: clear at %0d offsets, %0d results expected, %0d checked in all",
             Latency + 2, cleared_results, checked);

    // Two merges in flight at every gap below the latency, as when a late
    // merge of one event meets the C of the next
    for (int unsigned gap = 1; gap < Latency; gap++) begin
      vector_t first;
      vector_t second;
      first  = vectors[(3*gap)%vectors.size()];
      second = vectors[(3*gap+1)%vectors.size()];
      send(first.px, first.py, first.mag, first.angle, first.mag_ovf);
      repeat (gap - 1) tick();
      send(second.px, second.py, second.mag, second.angle, second.mag_ovf);
      repeat (Latency + 2) tick();
      paired_results += 2;
    end

    // A clear as the first of two results leaves keeps it and drops the other
    for (int unsigned gap = 1; gap < Latency; gap += 10) begin
      vector_t first;
      vector_t second;
      first  = vectors[(5*gap)%vectors.size()];
      second = vectors[(5*gap+1)%vectors.size()];
      send(first.px, first.py, first.mag, first.angle, first.mag_ovf);
      repeat (gap - 1) tick();
      send(second.px, second.py, second.mag, second.angle, second.mag_ovf, 1'b1);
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
    $display("tb_ym_met_mag: %0d vectors checked, %0d of them saturated", checked, saturated);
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
