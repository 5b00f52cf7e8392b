// One-port RAM unit test

module tb_ym_ram_1p;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned NumRams = 5;
  localparam int unsigned Depths[NumRams] = '{48, 16, 64, 256, 256};
  localparam int unsigned Widths[NumRams] = '{64, 32, 256, 32, 24};

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  always #1 clk = ~clk;

  // Flops below 4,096 bits, the macros above
  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    localparam int unsigned Depth = Depths[r];
    localparam int unsigned Width = Widths[r];
    localparam int unsigned AddrW = $clog2(Depth);

    typedef logic [Width-1:0] word_t;

    logic              req;
    logic              we;
    logic  [AddrW-1:0] addr;
    word_t             wdata;
    word_t             rdata;
    word_t             model        [Depth];
    logic              written      [Depth];
    word_t             expected;
    logic              expect_known;

    ym_ram_1p #(
        .data_t(word_t),
        .Depth (Depth)
    ) u_ram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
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

    // Drive a random access away from the clock edge
    always @(negedge clk) begin
      req   <= rst_n && ($urandom_range(3) != 0);
      we    <= 1'($urandom_range(1));
      addr  <= AddrW'($urandom_range(Depth - 1));
      wdata <= random_word();
    end

    // Compare the last read, then follow this cycle's access
    always @(posedge clk) begin
      if (expect_known) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          $error("%0d x %0d: read %h, expected %h", Depth, Width, rdata, expected);
        end
      end
      if (rst_n && req) begin
        if (we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end else begin
          expected     = model[addr];
          expect_known = written[addr];
        end
      end
    end
  end

  initial begin
    $display("tb_ym_ram_1p: %0d cycles of random traffic on %0d RAMs", Cycles, NumRams);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (reads == 0) $fatal(1, "tb_ym_ram_1p: no read was checked");
    if (errors != 0) $fatal(1, "tb_ym_ram_1p: %0d mismatches", errors);
    $display("tb_ym_ram_1p: %0d reads checked", reads);
    $display("PASS tb_ym_ram_1p");
    $finish;
  end

endmodule
