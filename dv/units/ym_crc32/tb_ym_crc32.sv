// CRC-32 unit test

module tb_ym_crc32;

  localparam int unsigned CrcW = 32;
  localparam int unsigned NarrowW = 64;
  localparam int unsigned WideW = 256;
  localparam logic [CrcW-1:0] AllOnes = '1;

  logic        [   CrcW-1:0] narrow_crc_in;
  logic        [NarrowW-1:0] narrow_data;
  logic        [   CrcW-1:0] narrow_crc_out;
  logic        [   CrcW-1:0] wide_crc_in;
  logic        [  WideW-1:0] wide_data;
  logic        [   CrcW-1:0] wide_crc_out;
  int unsigned               errors = 0;

  ym_crc32 #(
      .DataW(NarrowW)
  ) u_narrow (
      .crc_i (narrow_crc_in),
      .data_i(narrow_data),
      .crc_o (narrow_crc_out)
  );

  ym_crc32 #(
      .DataW(WideW)
  ) u_wide (
      .crc_i (wide_crc_in),
      .data_i(wide_data),
      .crc_o (wide_crc_out)
  );

  // Apply one word to the instance of the given width
  task automatic step(input int unsigned width, input logic [CrcW-1:0] state,
                      input logic [WideW-1:0] word, output logic [CrcW-1:0] next_state);
    if (width == NarrowW) begin
      narrow_crc_in = state;
      narrow_data   = word[NarrowW-1:0];
      #1;
      next_state = narrow_crc_out;
    end else begin
      wide_crc_in = state;
      wide_data   = word;
      #1;
      next_state = wide_crc_out;
    end
  endtask

  // Check single steps from random states
  task automatic check_steps(input string path, input int unsigned width);
    int fd;
    int unsigned count = 0;
    logic [CrcW-1:0] state;
    logic [CrcW-1:0] expected;
    logic [CrcW-1:0] actual;
    logic [WideW-1:0] word;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ym_crc32: cannot open %s", path);
    while ($fscanf(
        fd, "%h %h %h", state, word, expected
    ) == 3) begin
      step(width, state, word, actual);
      if (actual !== expected) begin
        errors++;
        $error("%0d-bit step %0d: state %08h word %h gives %08h, expected %08h", width, count,
               state, word, actual, expected);
      end
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "tb_ym_crc32: no steps in %s", path);
    $display("tb_ym_crc32: %0d single steps of %0d bits checked", count, width);
  endtask

  // Check whole messages as a user of the block runs them
  task automatic check_messages(input string path, input int unsigned width);
    int fd;
    int unsigned count = 0;
    int unsigned words;
    logic [CrcW-1:0] state;
    logic [CrcW-1:0] expected;
    logic [WideW-1:0] word;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ym_crc32: cannot open %s", path);
    while ($fscanf(
        fd, "%d %h", words, expected
    ) == 2) begin
      state = AllOnes;
      for (int unsigned i = 0; i < words; i++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "tb_ym_crc32: %s ends inside a message", path);
        step(width, state, word, state);
      end
      if ((state ^ AllOnes) !== expected) begin
        errors++;
        $error("%0d-bit message %0d of %0d words: crc %08h, expected %08h", width, count, words,
               state ^ AllOnes, expected);
      end
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "tb_ym_crc32: no messages in %s", path);
    $display("tb_ym_crc32: %0d messages of %0d-bit words checked", count, width);
  endtask

  initial begin
    string cases;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_crc32: +cases=DIR is missing");

    check_steps({cases, "/steps64.txt"}, NarrowW);
    check_steps({cases, "/steps256.txt"}, WideW);
    check_messages({cases, "/messages64.txt"}, NarrowW);
    check_messages({cases, "/messages256.txt"}, WideW);

    if (errors != 0) $fatal(1, "tb_ym_crc32: %0d mismatches", errors);
    $display("PASS tb_ym_crc32");
    $finish;
  end

endmodule
