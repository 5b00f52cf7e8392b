// Particle-flow linker unit test

module tb_ym_pf_link;
  import ym_pkg::*;

  localparam int unsigned ResetCycles = 5;
  localparam int unsigned CycleLimit = 20000;

  logic        clk;
  logic        rst_n;
  logic        full_done;
  logic        reduced_done;
  int unsigned full_errors;
  int unsigned reduced_errors;
  int unsigned cycle;

  tb_ym_pf_link_env #(
      .Cfg (YmCfgFull),
      .Name("full"),
      .Seed(1)
  ) u_full (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  tb_ym_pf_link_env #(
      .Cfg (YmCfgReduced),
      .Name("reduced"),
      .Seed(2)
  ) u_reduced (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (reduced_done),
      .errors_o(reduced_errors)
  );

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Fail a hung test
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CycleLimit) $fatal(1, "tb_ym_pf_link: no end after %0d cycles", CycleLimit);
    end
  end

  // Wait for both configurations and report
  initial begin
    wait (full_done === 1'b1 && reduced_done === 1'b1);
    @(posedge clk);
    if (full_errors != 0 || reduced_errors != 0) begin
      $fatal(1, "tb_ym_pf_link: %0d errors in the full and %0d in the reduced configuration",
             full_errors, reduced_errors);
    end
    $display("PASS tb_ym_pf_link");
    $finish;
  end

endmodule
