// Pile-up weight unit test

module tb_ym_pu_weight;

  import ym_pkg::*;

  localparam int unsigned ResetCycles = 5;
  localparam int unsigned CycleLimit = 60000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        full_done;
  logic        reduced_done;
  int unsigned full_errors;
  int unsigned reduced_errors;
  int unsigned cycles = 0;

  always #1 clk = !clk;

  // One bench per configuration, run side by side
  tb_ym_pu_weight_bench #(
      .Cfg (YmCfgFull),
      .Name("full")
  ) u_full (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  tb_ym_pu_weight_bench #(
      .Cfg (YmCfgReduced),
      .Name("reduced")
  ) u_reduced (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (reduced_done),
      .errors_o(reduced_errors)
  );

  // Fail a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) $fatal(1, "tb_ym_pu_weight: no end after %0d cycles", CycleLimit);
  end

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_ym_pu_weight: reset released");
    wait (full_done === 1'b1 && reduced_done === 1'b1);
    if (full_errors + reduced_errors != 0) begin
      $fatal(1, "tb_ym_pu_weight: %0d errors", full_errors + reduced_errors);
    end
    $display("PASS tb_ym_pu_weight");
    $finish;
  end

endmodule
