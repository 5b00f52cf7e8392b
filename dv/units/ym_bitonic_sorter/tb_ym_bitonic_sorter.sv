// Bitonic sorter unit test

module tb_ym_bitonic_sorter;

  localparam int unsigned NumCases = 6;
  localparam int unsigned TimeoutCycles = 20000;

  logic                       clk;
  logic                       rst_n;
  logic        [NumCases-1:0] done;
  int unsigned                errors[NumCases];

  // Full size track sort as the store builds it, with clears
  tb_ym_bitonic_sorter_case #(
      .N              (64),
      .LayersPerStage (2),
      .PtBits         (4),
      .FullKey        (1),
      .Sets           (400),
      .ClearEvery     (40),
      .ExpectedLatency(11),
      .Seed           (32'h1234_5678)
  ) u_case_64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Full size sort keyed on a few bits only, so most keys tie
  tb_ym_bitonic_sorter_case #(
      .N              (64),
      .LayersPerStage (2),
      .PtBits         (3),
      .FullKey        (0),
      .Sets           (400),
      .ExpectedLatency(11),
      .Seed           (32'h0bad_cafe)
  ) u_case_64_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Muon sort, with clears
  tb_ym_bitonic_sorter_case #(
      .N              (16),
      .LayersPerStage (2),
      .PtBits         (2),
      .FullKey        (1),
      .Sets           (400),
      .ClearEvery     (12),
      .ExpectedLatency(5),
      .Seed           (32'h0001_0016)
  ) u_case_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Other stage splits, the second with a short first stage
  tb_ym_bitonic_sorter_case #(
      .N              (16),
      .LayersPerStage (1),
      .PtBits         (2),
      .FullKey        (0),
      .Sets           (300),
      .ClearEvery     (9),
      .ExpectedLatency(10),
      .Seed           (32'h0002_0016)
  ) u_case_16_layers (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ym_bitonic_sorter_case #(
      .N              (16),
      .LayersPerStage (3),
      .PtBits         (2),
      .FullKey        (1),
      .Sets           (300),
      .ExpectedLatency(4),
      .Seed           (32'h0004_0016)
  ) u_case_16_short_first (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ym_bitonic_sorter_case #(
      .N              (4),
      .LayersPerStage (3),
      .PtBits         (2),
      .FullKey        (1),
      .Sets           (300),
      .ClearEvery     (7),
      .ExpectedLatency(1),
      .Seed           (32'h0003_0004)
  ) u_case_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    int unsigned total;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_ym_bitonic_sorter: sorting random sets at sizes 64, 16 and 4, some cut by clears");

    for (int unsigned cycle = 0; cycle < TimeoutCycles && !(&done); cycle++) begin
      @(posedge clk);
    end
    if (!(&done)) $fatal(1, "tb_ym_bitonic_sorter: timed out with cases done %b", done);

    total = 0;
    for (int unsigned c = 0; c < NumCases; c++) total += errors[c];
    if (total != 0) $fatal(1, "tb_ym_bitonic_sorter: %0d failed sets", total);
    $display("PASS tb_ym_bitonic_sorter");
    $finish;
  end

endmodule
