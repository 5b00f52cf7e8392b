// Missing transverse energy unit test

module tb_ym_met_mag;
  import ym_pkg::*;

  localparam int unsigned Latency = MetMagLatency;
  localparam int unsigned MaxGap = 40;
  localparam int unsigned ProgressVectors = 1000;
  localparam int unsigned WatchdogCycles = 1 << 20;
  localparam int unsigned MergeW = $bits(ym_merge_t);
  localparam int unsigned MinGap = MetVectors;

  // Components at the MHT width, the widest of the three vectors
  typedef struct {
    logic [HtSumXyW-1:0] px;
    logic [HtSumXyW-1:0] py;
    ym_polar_t           polar;
  } vector_t;

  typedef enum int unsigned {
    FlagRandom,
    FlagClear,
    FlagSet
  } flag_e;

  typedef struct {
    vector_t met;
    vector_t mht;
    vector_t trk;
  } report_vectors_t;

  logic                   clk = 1'b0;
  logic                   rst_ni = 1'b0;
  logic                   pipe_clear = 1'b0;
  ym_merge_t              merge;
  ym_met_t                met;
  report_vectors_t        reports                    [$];

  ym_met_t                expected                   [$];
  int unsigned            due                        [$];
  int unsigned            cycle = 0;
  int unsigned            errors = 0;
  int unsigned            checked = 0;
  int unsigned            saturated = 0;
  int unsigned            flagged = 0;
  int unsigned            wide_mht = 0;
  logic            [31:0] rand_state = 32'h0bad_cafe;

  ym_met_mag dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .pipe_clear_i(pipe_clear),
      .merge_i     (merge),
      .met_o       (met)
  );

  always #1 clk = ~clk;

  `include "dv/units/ym_unit_random.svh"

  // Draw a pseudo-random word
  function automatic logic [31:0] next_random();
    rand_state = xorshift(rand_state);
    return rand_state;
  endfunction

  function automatic ym_merge_t random_merge();
    logic [MergeW-1:0] bits;
    for (int unsigned i = 0; i < MergeW; i += 32) begin
      bits = {bits[MergeW-33:0], next_random()};
    end
    return ym_merge_t'(bits);
  endfunction

  // Note an MHT component that the candidate sums could not hold
  function automatic bit fits_sum_width(input logic [HtSumXyW-1:0] value);
    return value[HtSumXyW-1:SumXyW-1] == '0 || value[HtSumXyW-1:SumXyW-1] == '1;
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
        flagged += want.vtx_missing;
        if (met !== want) begin
          errors++;
          $error("cycle %0d: MET px %0d py %0d gives %p, expected %p", cycle, int'(want.merged.px),
                 int'(want.merged.py), met.met, want.met);
          $error("cycle %0d: MHT px %0d py %0d gives %p, expected %p", cycle,
                 int'(want.merged_ht.px), int'(want.merged_ht.py), met.mht, want.mht);
          $error("cycle %0d: track MET px %0d py %0d gives %p, expected %p", cycle,
                 int'(want.merged_trk.px), int'(want.merged_trk.py), met.trkmet, want.trkmet);
          if (met.slot !== want.slot || met.merged_ht !== want.merged_ht ||
              met.merged_trk !== want.merged_trk) begin
            $error("cycle %0d: report fields differ", cycle);
          end
          if (met.vtx_missing !== want.vtx_missing) begin
            $error("cycle %0d: vtx_missing %b, expected %b", cycle, met.vtx_missing,
                   want.vtx_missing);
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

  // Send one merge and queue its result unless a clear will drop it. The
  // vertex flag is left random unless the caller sets it.
  task automatic send(input report_vectors_t vectors, input bit dropped = 1'b0,
                      input flag_e flag = FlagRandom);
    ym_met_t want;
    merge = random_merge();
    merge.valid = 1'b1;
    if (flag != FlagRandom) merge.vtx_missing = flag == FlagSet;
    merge.merged.px = SumXyW'(vectors.met.px);
    merge.merged.py = SumXyW'(vectors.met.py);
    merge.merged_ht.px = vectors.mht.px;
    merge.merged_ht.py = vectors.mht.py;
    merge.merged_trk.px = SumXyW'(vectors.trk.px);
    merge.merged_trk.py = SumXyW'(vectors.trk.py);
    want = '{
        valid: 1'b1,
        slot: merge.slot,
        local_sums: merge.local_sums,
        merged: merge.merged,
        local_ht: merge.local_ht,
        merged_ht: merge.merged_ht,
        local_trk: merge.local_trk,
        merged_trk: merge.merged_trk,
        merged_partial: merge.merged_partial,
        incomplete: merge.incomplete,
        saturated: merge.saturated,
        trk_saturated: merge.trk_saturated,
        vtx_missing: merge.vtx_missing,
        head: merge.head,
        met: vectors.met.polar,
        mht: vectors.mht.polar,
        trkmet: vectors.trk.polar
    };
    if (!dropped) begin
      expected.push_back(want);
      due.push_back(cycle + Latency);
      saturated += vectors.met.polar.mag_ovf + vectors.mht.polar.mag_ovf +
          vectors.trk.polar.mag_ovf;
      wide_mht += !fits_sum_width(vectors.mht.px) || !fits_sum_width(vectors.mht.py);
    end
    tick();
    merge = random_merge();
    merge.valid = 1'b0;
  endtask

  // Send a merge and clear the pipeline a given number of cycles later. The
  // result is dropped when it would leave after the clear. A merge sent
  // right after the clear goes through.
  task automatic send_and_clear(input report_vectors_t dropped_or_kept,
                                input report_vectors_t after, input int unsigned offset,
                                output int unsigned results);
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
    report_vectors_t vectors;
    logic [SumXyW-1:0] met_px;
    logic [SumXyW-1:0] met_py;
    logic [HtSumXyW-1:0] mht_px;
    logic [HtSumXyW-1:0] mht_py;
    logic [MetW-1:0] met_mag;
    logic [AngleW-1:0] met_angle;
    logic met_ovf;
    logic [MetW-1:0] mht_mag;
    logic [AngleW-1:0] mht_angle;
    logic mht_ovf;
    logic [SumXyW-1:0] trk_px;
    logic [SumXyW-1:0] trk_py;
    logic [MetW-1:0] trk_mag;
    logic [AngleW-1:0] trk_angle;
    logic trk_ovf;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_met_mag: +cases=DIR is missing");
    fd = $fopen({cases, "/met.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_met_mag: cannot open %s/met.txt", cases);

    merge = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Send one merge per gap of Latency to MaxGap cycles
    while ($fscanf(
        fd,
        "%h %h %h %h %d %h %h %h %h %d %h %h %h %h %d",
        met_px,
        met_py,
        met_mag,
        met_angle,
        met_ovf,
        mht_px,
        mht_py,
        mht_mag,
        mht_angle,
        mht_ovf,
        trk_px,
        trk_py,
        trk_mag,
        trk_angle,
        trk_ovf
    ) == 15) begin
      vectors.met = '{
          HtSumXyW'($signed(met_px)),
          HtSumXyW'($signed(met_py)),
          '{met_mag, met_angle, met_ovf}
      };
      vectors.mht = '{mht_px, mht_py, '{mht_mag, mht_angle, mht_ovf}};
      vectors.trk = '{
          HtSumXyW'($signed(trk_px)),
          HtSumXyW'($signed(trk_py)),
          '{trk_mag, trk_angle, trk_ovf}
      };
      reports.push_back(vectors);
      send(vectors);
      sent++;
      repeat (Latency - 1 + next_random() % (MaxGap - Latency + 1)) tick();
    end
    $fclose(fd);
    repeat (Latency + 2) tick();

    if (sent == 0) $fatal(1, "tb_ym_met_mag: no reports in %s/met.txt", cases);
    if (checked != sent) begin
      errors++;
      $error("%0d results for %0d merges", checked, sent);
    end

    // Clear in the merge cycle, in every cycle of the pipeline and just after
    for (int unsigned offset = 0; offset <= Latency + 1; offset++) begin
      send_and_clear(reports[(2*offset)%reports.size()], reports[(2*offset+1)%reports.size()],
                     offset, results);
      cleared_results += results;
    end
    $display("tb_ym_met_mag: clear at %0d offsets, %0d results expected, %0d checked in all",
             Latency + 2, cleared_results, checked);

    // Two merges in flight at every gap from the three vector slots up to the
    // latency, as when a late merge of one event meets the C of the next.
    // Their vertex flags differ, so a result that takes the other's fields fails.
    for (int unsigned gap = MinGap; gap < Latency; gap++) begin
      send(reports[(3*gap)%reports.size()], 1'b0, (gap % 2 == 0) ? FlagSet : FlagClear);
      repeat (gap - 1) tick();
      send(reports[(3*gap+1)%reports.size()], 1'b0, (gap % 2 == 0) ? FlagClear : FlagSet);
      repeat (Latency + 2) tick();
      paired_results += 2;
    end

    // A clear as the first of two results leaves keeps it and drops the other
    for (int unsigned gap = MinGap; gap < Latency; gap += 10) begin
      send(reports[(5*gap)%reports.size()]);
      repeat (gap - 1) tick();
      send(reports[(5*gap+1)%reports.size()], 1'b1);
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
    $display("tb_ym_met_mag: %0d reports checked, %0d saturated magnitudes, %0d with vtx_missing",
             checked, saturated, flagged);
    $display("tb_ym_met_mag: %0d MHT vectors wider than %0d bits", wide_mht, SumXyW);
    if (wide_mht == 0) begin
      errors++;
      $error("no MHT vector past %0d bits", SumXyW);
    end
    if (flagged == 0 || flagged == checked) begin
      errors++;
      $error("%0d of %0d results with vtx_missing, expected some but not all", flagged, checked);
    end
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
