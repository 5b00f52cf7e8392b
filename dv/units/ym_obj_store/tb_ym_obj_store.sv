// Collection store unit test

module tb_ym_obj_store;
  import ym_pkg::*;

  localparam int unsigned NumCases = 2;
  localparam int unsigned TimeoutCycles = 40000;

  logic                       clk;
  logic                       rst_n;
  logic        [NumCases-1:0] done;
  int unsigned                errors[NumCases];

  tb_ym_obj_store_cfg #(
      .Cfg      (YmCfgFull),
      .Name     ("full"),
      .NumEvents(300),
      .Seed     (32'h0b1e_c7a5)
  ) u_full (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ym_obj_store_cfg #(
      .Cfg      (YmCfgReduced),
      .Name     ("reduced"),
      .NumEvents(300),
      .Seed     (32'h5ca1_ed00)
  ) u_reduced (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    int unsigned total;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_ym_obj_store: full and reduced configurations");

    for (int unsigned cycle = 0; cycle < TimeoutCycles && !(&done); cycle++) begin
      @(posedge clk);
    end
    if (!(&done)) $fatal(1, "tb_ym_obj_store: timed out with cases done %b", done);

    total = 0;
    for (int unsigned c = 0; c < NumCases; c++) total += errors[c];
    if (total != 0) $fatal(1, "tb_ym_obj_store: %0d mismatches", total);
    $display("PASS tb_ym_obj_store");
    $finish;
  end

endmodule
