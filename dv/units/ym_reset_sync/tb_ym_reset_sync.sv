// Reset synchronizer unit test

module tb_ym_reset_sync;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned Stages = 2;
  localparam int unsigned Trials = 50;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        rst_sync_n;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  ym_reset_sync u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    int unsigned edges;

    $display("tb_ym_reset_sync: %0d resets at random points of the clock period", Trials);
    for (int unsigned trial = 0; trial < Trials; trial++) begin
      // Assert in the middle of a cycle, with no clock edge needed
      #($urandom_range(9) + 1);
      rst_n = 1'b0;
      #0.1;
      if (rst_sync_n !== 1'b0) begin
        errors++;
        $error("trial %0d: output %b right after reset asserted", trial, rst_sync_n);
      end
      repeat ($urandom_range(3) + 1) @(posedge clk);

      // Release away from an edge and count the edges to release
      #($urandom_range(3) + 1);
      rst_n = 1'b1;
      edges = 0;
      while (rst_sync_n !== 1'b1 && edges <= Stages) begin
        @(posedge clk);
        #0.1;
        edges++;
      end
      if (edges != Stages) begin
        errors++;
        $error("trial %0d: released after %0d edges, expected %0d", trial, edges, Stages);
      end
      repeat ($urandom_range(4)) @(posedge clk);
    end

    if (errors != 0) $fatal(1, "tb_ym_reset_sync: %0d errors", errors);
    $display("PASS tb_ym_reset_sync");
    $finish;
  end

endmodule
