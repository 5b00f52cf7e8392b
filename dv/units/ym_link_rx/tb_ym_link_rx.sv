// Link receiver unit test

module tb_ym_link_rx;
  import ym_pkg::*;

  localparam int unsigned NumDuts = 2;
  localparam int unsigned WideCap = 32;
  localparam int unsigned NarrowCap = 1;
  localparam logic [2:0] LinkId = 3'd3;
  localparam int unsigned MaxCycles = 100000;

  typedef struct {
    int unsigned phase;
    ym_rx_t      expected[NumDuts];
  } check_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      enable = 1'b0;
  logic        [        7:0] timeout = 8'd16;
  logic        [  WordW-1:0] tdata = '0;
  logic                      tvalid = 1'b0;
  logic                      tlast = 1'b0;
  logic                      tuser = 1'b0;
  logic        [NumDuts-1:0] tready;
  ym_rx_t      [NumDuts-1:0] rx;

  check_t                    checks          [$];
  int unsigned               errors = 0;
  int unsigned               cycle = 0;
  int unsigned               counts          [string];

  ym_link_rx #(
      .LinkCap(WideCap)
  ) u_wide (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (enable),
      .link_id_i(LinkId),
      .timeout_i(timeout),
      .tdata_i  (tdata),
      .tvalid_i (tvalid),
      .tready_o (tready[0]),
      .tlast_i  (tlast),
      .tuser_i  (tuser),
      .rx_o     (rx[0])
  );

  ym_link_rx #(
      .LinkCap(NarrowCap)
  ) u_narrow (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (enable),
      .link_id_i(LinkId),
      .timeout_i(timeout),
      .tdata_i  (tdata),
      .tvalid_i (tvalid),
      .tready_o (tready[1]),
      .tlast_i  (tlast),
      .tuser_i  (tuser),
      .rx_o     (rx[1])
  );

  always #1 clk = !clk;

  // Fail a hung test
  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) $fatal(1, "tb_ym_link_rx: watchdog expired at cycle %0d", cycle);
  end

  // Compare the fields that the outcome makes meaningful
  function automatic bit rx_matches(input ym_rx_t actual, input ym_rx_t expected);
    if ({actual.hdr, actual.obj, actual.done, actual.garbage} !==
        {expected.hdr, expected.obj, expected.done, expected.garbage})
      return 0;
    if (actual.fault !== expected.fault) return 0;
    if (expected.hdr && {actual.event_num, actual.count} !== {expected.event_num, expected.count})
      return 0;
    if (expected.obj && {actual.obj_index, actual.obj_data} !==
        {expected.obj_index, expected.obj_data})
      return 0;
    return 1;
  endfunction

  function automatic string rx_text(input ym_rx_t value);
    return $sformatf(
        "hdr %0d ev %04h n %0d obj %0d idx %0d data %016h done %0d fault %02h garb %0d",
        value.hdr,
        value.event_num,
        value.count,
        value.obj,
        value.obj_index,
        value.obj_data,
        value.done,
        value.fault,
        value.garbage
    );
  endfunction

  // Tally what the model expects, to show that each outcome was exercised
  function automatic void tally(input ym_rx_t value);
    if (value.hdr) counts["header"]++;
    if (value.obj) counts["object"]++;
    if (value.garbage) counts["garbage"]++;
    if (value.done) begin
      unique case (1'b1)
        value.fault.crc: counts["crc"]++;
        value.fault.short_frame: counts["short"]++;
        value.fault.long_frame: counts["long"]++;
        value.fault.timeout: counts["timeout"]++;
        value.fault.overcap: counts["overcap"]++;
        default: counts["good"]++;
      endcase
    end
  endfunction

  // Check the receivers RxLatency cycles after each port cycle
  always @(posedge clk) begin
    if (checks.size() > RxLatency) begin
      check_t check;
      check = checks.pop_front();
      for (int unsigned d = 0; d < NumDuts; d++) begin
        if (!rx_matches(rx[d], check.expected[d])) begin
          errors++;
          if (errors < 20) begin
            $error("cycle %0d phase %0d dut %0d:\n  got      %s\n  expected %s", cycle,
                   check.phase, d, rx_text(rx[d]), rx_text(check.expected[d]));
          end
        end
      end
    end
  end

  initial begin
    string cases;
    string names[$];
    string name;
    int fd;
    int phase_now;
    int unsigned lines;

    phase_now = -1;
    lines = 0;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_link_rx: +cases=DIR is missing");
    fd = $fopen({cases, "/phases.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_link_rx: cannot open %s/phases.txt", cases);
    while ($fscanf(fd, "%s", name) == 1) names.push_back(name);
    $fclose(fd);

    // Reset
    repeat (4) @(posedge clk);
    if (tready !== '0) $fatal(1, "tb_ym_link_rx: tready high in reset");
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (tready !== '1) $fatal(1, "tb_ym_link_rx: tready low out of reset");

    fd = $fopen({cases, "/cycles.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_link_rx: cannot open %s/cycles.txt", cases);
    forever begin
      check_t check;
      localparam int unsigned PortFields = 7;
      localparam int unsigned RxFields = 9;
      logic [WordW-1:0] field[PortFields+NumDuts*RxFields];
      logic [WordW-1:0] value;
      int unsigned phase;
      bit complete;

      // Read one line: port word and settings, then each receiver's outcome
      complete = 1'b1;
      foreach (field[i]) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          complete = 1'b0;
          break;
        end
        field[i] = value;
      end
      if (!complete) break;
      lines++;
      phase = int'(field[0]);
      if (int'(phase) != phase_now) begin
        phase_now = phase;
        $display("tb_ym_link_rx: cycle %0d, phase %0d: %s", cycle, phase, names[phase]);
      end

      // Drive one port cycle
      @(negedge clk);
      enable = field[1][0];
      tvalid = field[2][0];
      tlast = field[3][0];
      tuser = field[4][0];
      tdata = field[5];
      timeout = field[6][7:0];

      check.phase = phase;
      for (int unsigned d = 0; d < NumDuts; d++) begin
        int unsigned base;
        base = PortFields + d * RxFields;
        check.expected[d] = '{
            hdr: field[base][0],
            event_num: field[base+1][EventW-1:0],
            count: field[base+2][CountW-1:0],
            obj: field[base+3][0],
            obj_index: field[base+4][CountW-1:0],
            obj_data: field[base+5],
            done: field[base+6][0],
            fault: ym_fault_t'(field[base+7][7:0]),
            garbage: field[base+8][0]
        };
        tally(check.expected[d]);
      end
      checks.push_back(check);
    end
    $fclose(fd);
    if (lines == 0) $fatal(1, "tb_ym_link_rx: no cycles in %s/cycles.txt", cases);

    // Drain
    @(negedge clk);
    tvalid = 1'b0;
    repeat (RxLatency + 2) @(posedge clk);

    foreach (counts[kind]) $display("tb_ym_link_rx: %0d expected %s outcomes", counts[kind], kind);
    foreach (counts[kind]) begin
      if (counts[kind] == 0) $fatal(1, "tb_ym_link_rx: no %s outcome was exercised", kind);
    end
    if (errors != 0) $fatal(1, "tb_ym_link_rx: %0d mismatches in %0d cycles", errors, lines);
    $display("PASS tb_ym_link_rx");
    $finish;
  end

endmodule
