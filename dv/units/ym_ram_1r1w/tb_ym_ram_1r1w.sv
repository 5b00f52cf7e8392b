// One-read one-write RAM unit test

module tb_ym_ram_1r1w;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned NumRams = 3;
  localparam int unsigned Depths[NumRams] = '{12, 64, 128};
  localparam int unsigned Widths[NumRams] = '{57, 64, 64};

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;
  int unsigned collisions = 0;

  always #1 clk = ~clk;

  // Flops up to 4,096 bits, the register file macro above
  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    localparam int unsigned Depth = Depths[r];
    localparam int unsigned Width = Widths[r];
    localparam int unsigned AddrW = $clog2(Depth);

    typedef logic [Width-1:0] word_t;

    logic              we;
    logic  [AddrW-1:0] waddr;
    word_t             wdata;
    logic              re;
    logic  [AddrW-1:0] raddr;
    word_t             rdata;
    word_t             model        [Depth];
    logic              written      [Depth];
    word_t             expected;
    logic              expect_known;

    ym_ram_1r1w #(
        .data_t(word_t),
        .Depth (Depth)
    ) u_ram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    function automatic word_t random_word();
      word_t word = '0;
      for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
        word = (word << 32) | word_t'($urandom);
      end
      return word;
    endfunction

    initial begin
      for (int unsigned i = 0; i < Depth; i++) written[i] = 1'b0;
      expect_known = 1'b0;
    end

    // Drive random ports, reading the written address one time in four
    always @(negedge clk) begin
      logic [AddrW-1:0] next_waddr;
      next_waddr = AddrW'($urandom_range(Depth - 1));
      we    <= rst_n && ($urandom_range(1) != 0);
      waddr <= next_waddr;
      wdata <= random_word();
      re    <= rst_n && ($urandom_range(3) != 0);
      raddr <= ($urandom_range(3) == 0) ? next_waddr : AddrW'($urandom_range(Depth - 1));
    end

    // Compare the last read, then read the old word before this cycle's write
    always @(posedge clk) begin
      if (expect_known) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          $error("%0d x %0d: read %h, expected %h", Depth, Width, rdata, expected);
        end
      end
      if (rst_n && re) begin
        expected     = model[raddr];
        expect_known = written[raddr];
        if (we && waddr == raddr && written[raddr]) collisions++;
      end
      if (rst_n && we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
  end

  initial begin
    $display("tb_ym_ram_1r1w: %0d cycles of random traffic on %0d RAMs", Cycles, NumRams);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (reads == 0 || collisions == 0) $fatal(1, "tb_ym_ram_1r1w: too little traffic checked");
    if (errors != 0) $fatal(1, "tb_ym_ram_1r1w: %0d mismatches", errors);
    $display("tb_ym_ram_1r1w: %0d reads checked, %0d of them beside a write to the same word",
             reads, collisions);
    $display("PASS tb_ym_ram_1r1w");
    $finish;
  end

endmodule
