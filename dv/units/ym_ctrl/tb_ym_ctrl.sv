// Control unit test

module tb_ym_ctrl;
  import ym_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int RecordCycles = 52;
  localparam int EventBase = 100;
  localparam int SyncOffset = 17;
  localparam int CounterMax = 65535;
  localparam int WtableWords = 256;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqMask = 12'h010;
  localparam logic [11:0] AddrCounterClear = 12'h014;
  localparam logic [11:0] AddrLatency = 12'h020;
  localparam logic [11:0] AddrLinkId = 12'h028;
  localparam logic [11:0] AddrRelock = 12'h030;
  localparam logic [11:0] AddrTimeout = 12'h034;
  localparam logic [11:0] AddrCascadeWindow = 12'h03C;
  localparam logic [11:0] AddrSlotCount = 12'h050;
  localparam logic [11:0] AddrSyncErrors = 12'h054;
  localparam logic [11:0] AddrRecordDrops = 12'h058;
  localparam logic [11:0] AddrRecordCuts = 12'h05C;
  localparam logic [11:0] AddrCascadeDiscards = 12'h060;
  localparam logic [11:0] AddrWatchdogCount = 12'h064;
  localparam logic [11:0] AddrTrkCut = 12'h100;
  localparam logic [11:0] AddrZoneEta01 = 12'h128;
  localparam logic [11:0] AddrCommit = 12'h140;
  localparam logic [11:0] AddrDrops = 12'h400;
  localparam logic [11:0] AddrWtable = 12'h800;

  // STATUS and IRQ_STATUS bits
  localparam int StatusRunning = 0;
  localparam int StatusBusy = 2;
  localparam int StatusActiveBank = 3;
  localparam int StatusSwitchPending = 4;
  localparam int IrqSyncError = 0;
  localparam int IrqLateCommit = 1;
  localparam int IrqRecordCut = 2;
  localparam int IrqRecordDrop = 3;
  localparam int IrqCascadeIncomplete = 4;

  typedef enum {
    KindRo,
    KindRw,
    KindW1c,
    KindWo,
    KindStatic,
    KindBanked
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    string       name;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] legal;
  } reg_t;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             slot_sync = 1'b0;
  logic          [            11:0] paddr = '0;
  logic                             psel = 1'b0;
  logic                             penable = 1'b0;
  logic                             pwrite = 1'b0;
  logic          [            31:0] pwdata = '0;
  logic          [             3:0] pstrb = '0;
  logic          [             2:0] pprot = '0;
  logic          [            31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  ym_sched_t                        sched;
  ym_static_t                       static_cfg;
  ym_bank_t      [             1:0] bank;
  logic                             bank_active;
  logic                             switch_pending;
  logic          [      EventW-1:0] switch_event;
  logic                             switch_take = 1'b0;
  logic                             late_commit = 1'b0;
  logic                             wtab_req;
  logic                             wtab_write;
  logic                             wtab_bank;
  logic          [             7:0] wtab_addr;
  ym_wtab_word_t                    wtab_wdata;
  ym_wtab_word_t                    wtab_rdata;
  ym_drop_t      [NumDropPorts-1:0] drop = '0;
  logic                             locked = 1'b0;
  logic                             out_busy;
  logic                             record_cut = 1'b0;
  logic                             record_drop = 1'b0;
  logic                             cascade_discard = 1'b0;
  ym_merge_t                        merge = '0;
  logic                             sync_error;
  logic                             pipe_clear;
  logic                             irq;

  ym_ctrl u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slot_sync_i      (slot_sync),
      .paddr_i          (paddr),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .sched_o          (sched),
      .static_o         (static_cfg),
      .bank_o           (bank),
      .bank_active_o    (bank_active),
      .switch_pending_o (switch_pending),
      .switch_event_o   (switch_event),
      .switch_take_i    (switch_take),
      .late_commit_i    (late_commit),
      .wtab_req_o       (wtab_req),
      .wtab_write_o     (wtab_write),
      .wtab_bank_o      (wtab_bank),
      .wtab_addr_o      (wtab_addr),
      .wtab_wdata_o     (wtab_wdata),
      .wtab_rdata_i     (wtab_rdata),
      .drop_i           (drop),
      .locked_i         (locked),
      .out_busy_i       (out_busy),
      .record_cut_i     (record_cut),
      .record_drop_i    (record_drop),
      .cascade_discard_i(cascade_discard),
      .merge_i          (merge),
      .sync_error_o     (sync_error),
      .pipe_clear_o     (pipe_clear),
      .irq_o            (irq)
  );

  always #5 clk = !clk;

  int          cycle = 0;
  int          errors = 0;
  reg_t        regs       [$];

  // Weight table banks with one cycle of read latency
  logic [31:0] wtable     [2] [WtableWords];

  always @(posedge clk) begin
    if (wtab_req) begin
      if (wtab_write) wtable[wtab_bank][wtab_addr] <= wtab_wdata;
      else wtab_rdata <= wtable[wtab_bank][wtab_addr];
    end
  end

  // Slot syncs every 64 cycles, plus one injected at another phase
  bit sync_on = 1'b0;
  bit sync_extra = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "tb_ym_ctrl: watchdog expired at cycle %0d", cycle);
  end

  always @(posedge clk) begin
    #1 slot_sync = (sync_on && ((cycle % SlotCycles) == SyncOffset)) || sync_extra;
  end

  // Record packer stand-in, busy for a record after each release
  int busy_left = 0;
  assign out_busy = busy_left != 0;

  always @(posedge clk) begin
    if (sched.emit) busy_left <= RecordCycles;
    else if (busy_left != 0) busy_left <= busy_left - 1;
  end

  // Aligner stand-in: take a pending switch two cycles after the read-out of
  // the first event at or after the committed number
  bit aligner_on = 1'b0;
  bit taken = 1'b0;
  int take_in = 0;
  bit take_late = 1'b0;
  int take_slot = -1;

  always @(posedge clk) begin
    #1;
    switch_take = 1'b0;
    late_commit = 1'b0;
    if (!switch_pending) taken = 1'b0;
    if (take_in > 0) begin
      take_in--;
      if (take_in == 0) begin
        switch_take = 1'b1;
        late_commit = take_late;
      end
    end
  end

  always @(posedge clk) begin
    if (aligner_on && sched.readout && switch_pending && !taken) begin
      logic [EventW-1:0] event_num;
      event_num = EventW'(EventBase + int'(sched.readout_slot));
      if (event_at_or_after(event_num, switch_event)) begin
        taken = 1'b1;
        take_in = 2;
        take_late = (event_num != switch_event);
        take_slot = int'(sched.readout_slot);
      end
    end
  end

  // Schedule monitor: read-out at slot start + D and release at + L
  int slot_start_cycle[int];
  bit slot_active[int];
  int readouts = 0;
  int emits = 0;
  int emit_cycle[int];

  always @(posedge clk) begin
    if (rst_n) begin
      int d;
      d = int'(static_cfg.latency) - PipeDepth;
      if (sched.slot_start) begin
        slot_start_cycle[int'(sched.slot)] = cycle;
        slot_active[int'(sched.slot)] = sched.accept;
      end
      if (sched.readout) begin
        int s;
        s = int'(sched.readout_slot);
        readouts++;
        if (!slot_active.exists(s) || !slot_active[s] || cycle != slot_start_cycle[s] + d) begin
          errors++;
          $error("read-out of slot %0d at cycle %0d, expected slot start %0d + %0d", s, cycle,
                 slot_start_cycle[s], d);
        end
      end
      if (sched.emit) begin
        int s;
        s = int'(sched.emit_slot);
        emits++;
        emit_cycle[s] = cycle;
        if (!slot_active.exists(
                s
            ) || !slot_active[s] || cycle != slot_start_cycle[s] + int'(static_cfg.latency)) begin
          errors++;
          $error("release of slot %0d at cycle %0d, expected slot start + %0d", s, cycle,
                 static_cfg.latency);
        end
      end
    end
  end

  // Side events driven in the access phase of the next transfer
  bit access_cut = 1'b0;
  bit access_drop_report = 1'b0;

  // One APB transfer with no wait states
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    if (access_cut) record_cut = 1'b1;
    if (access_drop_report) begin
      drop[0] = '{valid: 1'b1, link: 3'd1, reason: ReasonCrc, count: 12'd9};
    end
    @(negedge clk);
    if (pready !== 1'b1) begin
      errors++;
      $error("pready low in the access phase at %03h", addr);
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel               = 1'b0;
    penable            = 1'b0;
    record_cut         = 1'b0;
    drop               = '0;
    access_cut         = 1'b0;
    access_drop_report = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, strobe, rdata, error);
    if (error !== expect_error) begin
      errors++;
      $error("write %08h to %03h: pslverr %b, expected %b", data, addr, error, expect_error);
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    logic error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error !== expect_error) begin
      errors++;
      $error("read of %03h: pslverr %b, expected %b", addr, error, expect_error);
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected, input string what,
                            input logic expect_error = 1'b0);
    logic [31:0] data;
    read_reg(addr, data, expect_error);
    if (data !== expected) begin
      errors++;
      $error("%s: %03h reads %08h, expected %08h", what, addr, data, expected);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic logic [31:0] drops_addr(input int link, input int reason);
    return AddrDrops + 12'(64 * link + 4 * reason);
  endfunction

  // Settings as the register map lays them out
  function automatic logic [31:0] static_word(input logic [11:0] addr, input ym_static_t s);
    case (addr)
      12'h020: return 32'(s.latency);
      12'h024: return 32'(s.link_enable);
      12'h028: return 32'(s.link_id);
      12'h02C: return 32'(s.chain_pos);
      12'h030: return 32'(s.relock);
      12'h034: return 32'(s.timeout);
      12'h038: return 32'(s.sat_drop);
      12'h03C: return 32'(s.cascade_window);
      12'h040: return 32'(unsigned'(s.default_z0));
      default: return 'x;
    endcase
  endfunction

  function automatic logic [31:0] cut_word(input ym_cut_t c);
    logic [31:0] word = '0;
    word[13:0]  = c.pt_min;
    word[18:16] = c.qual_min;
    word[30:20] = c.eta_max;
    return word;
  endfunction

  function automatic logic [31:0] bank_word(input logic [11:0] addr, input ym_bank_t b);
    logic [31:0] word = '0;
    case (addr)
      12'h100: word = cut_word(b.trk);
      12'h104: word = cut_word(b.clu);
      12'h108: word = cut_word(b.mu);
      12'h10C: begin
        word[9:0]   = b.z0_min;
        word[25:16] = b.z0_max;
      end
      12'h110: word = 32'(b.link_dr2);
      12'h114: word = 32'(b.energy_margin);
      12'h118: word = 32'(b.muon_dr2);
      12'h11C: word = 32'(b.pv_dz);
      12'h120: word = 32'(b.cone_dr2);
      12'h124: word = 32'(b.min_dr2);
      12'h128: begin
        word[10:0]  = b.zone_eta[0];
        word[26:16] = b.zone_eta[1];
      end
      12'h12C: word = 32'(b.zone_eta[2]);
      12'h130: word = 32'(b.log_offset);
      default: word = 'x;
    endcase
    return word;
  endfunction

  function automatic void add_reg(input logic [11:0] addr, input string name, input kind_e kind,
                                  input logic [31:0] reset, input logic [31:0] mask = '0,
                                  input logic [31:0] legal = '0);
    regs.push_back('{addr, name, kind, reset, mask, legal});
  endfunction

  // The register map
  function automatic void build_map();
    add_reg(12'h000, "ID", KindRo, 32'h594D_0001);
    add_reg(12'h004, "CTRL", KindRw, 0, 32'h1, 32'h1);
    add_reg(12'h008, "STATUS", KindRo, 0);
    add_reg(12'h00C, "IRQ_STATUS", KindW1c, 0);
    add_reg(12'h010, "IRQ_MASK", KindRw, 0, 32'h3F, 32'h2D);
    add_reg(12'h014, "COUNTER_CLEAR", KindWo, 0);
    add_reg(12'h020, "LATENCY", KindStatic, 384, 32'h1FF, 400);
    add_reg(12'h024, "LINK_ENABLE", KindStatic, 32'h3F, 32'h3F, 32'h15);
    add_reg(12'h028, "LINK_ID", KindStatic, 32'h2C688, 32'h3FFFF, 32'h12345);
    add_reg(12'h02C, "CHAIN_POS", KindStatic, 0, 32'h7, 5);
    add_reg(12'h030, "RELOCK", KindStatic, 4, 32'hFF, 200);
    add_reg(12'h034, "TIMEOUT", KindStatic, 16, 32'hFF, 77);
    add_reg(12'h038, "SAT_POLICY", KindStatic, 0, 32'h3F, 32'h2A);
    add_reg(12'h03C, "CASCADE_WINDOW", KindStatic, 32, 32'h3F, 47);
    add_reg(12'h040, "DEFAULT_Z0", KindStatic, 0, 32'h3FF, 32'h3A5);
    add_reg(12'h050, "SLOT_COUNT", KindRo, 0);
    add_reg(12'h054, "SYNC_ERRORS", KindRo, 0);
    add_reg(12'h058, "RECORD_DROPS", KindRo, 0);
    add_reg(12'h05C, "RECORD_CUTS", KindRo, 0);
    add_reg(12'h060, "CASCADE_DISCARDS", KindRo, 0);
    add_reg(12'h064, "WATCHDOG_COUNT", KindRo, 0);
    add_reg(12'h100, "TRK_CUT", KindBanked, 32'h7FF0_0000, 32'h7FF7_3FFF);
    add_reg(12'h104, "CLU_CUT", KindBanked, 32'h7FF0_0000, 32'h7FF7_3FFF);
    add_reg(12'h108, "MU_CUT", KindBanked, 32'h7FF0_0000, 32'h7FF7_3FFF);
    add_reg(12'h10C, "Z0_RANGE", KindBanked, 32'h01FF_0200, 32'h03FF_03FF);
    add_reg(12'h110, "LINK_DR2", KindBanked, 1024, 32'h1FFFF);
    add_reg(12'h114, "ENERGY_MARGIN", KindBanked, 32'h3FFF, 32'h3FFF);
    add_reg(12'h118, "MUON_DR2", KindBanked, 256, 32'h1FFFF);
    add_reg(12'h11C, "PV_DZ", KindBanked, 40, 32'h3FF);
    add_reg(12'h120, "CONE_DR2", KindBanked, 16384, 32'h1FFFF);
    add_reg(12'h124, "MIN_DR2", KindBanked, 16, 32'h1FFFF);
    add_reg(12'h128, "ZONE_ETA01", KindBanked, 32'h07FF_07FF, 32'h07FF_07FF);
    add_reg(12'h12C, "ZONE_ETA2", KindBanked, 32'h7FF, 32'h7FF);
    add_reg(12'h130, "LOG_OFFSET", KindBanked, 0, 32'h3FF);
    add_reg(12'h140, "COMMIT", KindWo, 0);
  endfunction

  // Reset values of every register, then each access type
  task automatic check_map();
    logic [31:0] data;
    logic [31:0] value;
    int staging;
    logic [11:0] unmapped[$] = '{
        12'h018,
        12'h044,
        12'h068,
        12'h0FC,
        12'h134,
        12'h144,
        12'h3FC,
        12'h580,
        12'h7FC,
        12'hC00,
        12'hFFC
    };
    foreach (regs[i]) expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " reset"});
    for (int l = 0; l < NumLinks; l++) begin
      for (int r = 0; r < NumReasons; r++) expect_reg(drops_addr(l, r), 0, "DROPS reset");
    end
    foreach (regs[i]) begin
      if (regs[i].kind == KindBanked) begin
        if (bank_word(
                regs[i].addr, bank[0]
            ) !== regs[i].reset || bank_word(
                regs[i].addr, bank[1]
            ) !== regs[i].reset) begin
          errors++;
          $error("%s: bank outputs do not hold the reset value", regs[i].name);
        end
      end else if (regs[i].kind == KindStatic) begin
        if (static_word(regs[i].addr, static_cfg) !== regs[i].reset) begin
          errors++;
          $error("%s: static output does not hold the reset value", regs[i].name);
        end
      end
    end
    $display("tb_ym_ctrl: reset values of %0d registers and 96 drop counters checked", regs.size());

    staging = !bank_active;
    foreach (regs[i]) begin
      case (regs[i].kind)
        KindRo: begin
          write_reg(regs[i].addr, '1, 1'b1);
          expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " after a refused write"});
        end
        KindRw, KindStatic: begin
          // Reserved bits are written as ones and read back as zero
          value = regs[i].legal | ~regs[i].mask;
          write_reg(regs[i].addr, value);
          expect_reg(regs[i].addr, regs[i].legal, {regs[i].name, " written"});
          if (regs[i].kind == KindStatic && static_word(
                  regs[i].addr, static_cfg
              ) !== regs[i].legal) begin
            errors++;
            $error("%s: static output %08h, expected %08h", regs[i].name, static_word(
                   regs[i].addr, static_cfg), regs[i].legal);
          end
          write_reg(regs[i].addr, regs[i].reset);
          expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " restored"});
        end
        KindBanked: begin
          value = $urandom();
          write_reg(regs[i].addr, value);
          expect_reg(regs[i].addr, value & regs[i].mask, {regs[i].name, " written"});
          if (bank_word(
                  regs[i].addr, bank[staging]
              ) !== (value & regs[i].mask) || bank_word(
                  regs[i].addr, bank[!staging]
              ) !== regs[i].reset) begin
            errors++;
            $error("%s: write did not land in the staging bank alone", regs[i].name);
          end
          write_reg(regs[i].addr, regs[i].reset);
        end
        KindWo: begin
          if (regs[i].addr == AddrCounterClear) begin
            write_reg(regs[i].addr, 32'h1);
          end
          expect_reg(regs[i].addr, 0, {regs[i].name, " reads zero"});
        end
        default: ;
      endcase
    end

    // Unmapped addresses read zero and refuse writes
    foreach (unmapped[i]) begin
      expect_reg(unmapped[i], 0, "unmapped");
      write_reg(unmapped[i], '1, 1'b1);
    end

    // Drop counters are read-only
    write_reg(drops_addr(2, 3), '1, 1'b1);
    expect_reg(drops_addr(2, 3), 0, "DROPS after a refused write");
    $display("tb_ym_ctrl: access types checked");
  endtask

  // Byte strobes on settings, masks and the weight table
  task automatic check_strobes();
    logic [31:0] data;
    write_reg(AddrLinkId, 32'hFFFF_FFFF, 1'b0, 4'b0010);
    expect_reg(AddrLinkId, (32'h2C688 & ~32'hFF00) | 32'hFF00, "LINK_ID byte 1");
    write_reg(AddrLinkId, 32'h2C688);
    write_reg(AddrZoneEta01, 32'h0123_4567, 1'b0, 4'b0100);
    expect_reg(AddrZoneEta01, 32'h0723_07FF, "ZONE_ETA01 byte 2");
    write_reg(AddrIrqMask, 32'h3F, 1'b0, 4'b0000);
    expect_reg(AddrIrqMask, 0, "IRQ_MASK with no strobe");
    // A strobed write whose merged value is out of range is refused
    write_reg(AddrLatency, 32'h0000_0000, 1'b1, 4'b0001);
    expect_reg(AddrLatency, 384, "LATENCY after a refused byte write");
    write_reg(AddrLatency, 32'h0000_01C4, 1'b0, 4'b0001);
    expect_reg(AddrLatency, 32'h1C4, "LATENCY byte 0");
    write_reg(AddrLatency, 384);
    write_reg(AddrWtable + 12'h014, 32'h1122_3344);
    write_reg(AddrWtable + 12'h014, 32'hAABB_CCDD, 1'b0, 4'b1010);
    expect_reg(AddrWtable + 12'h014, 32'hAA22_CC44, "WTABLE[5] bytes 1 and 3");
    if (wtable[!bank_active][5] !== 32'hAA22_CC44) begin
      errors++;
      $error("WTABLE[5] not in the staging bank");
    end
    $display("tb_ym_ctrl: byte strobes checked");
  endtask

  // Static ranges
  task automatic check_ranges();
    write_reg(AddrLatency, 323, 1'b1);
    write_reg(AddrLatency, 481, 1'b1);
    write_reg(AddrLatency, 0, 1'b1);
    expect_reg(AddrLatency, 384, "LATENCY after refused values");
    write_reg(AddrLatency, 324);
    expect_reg(AddrLatency, 324, "LATENCY low end");
    write_reg(AddrLatency, 480);
    expect_reg(AddrLatency, 480, "LATENCY high end");
    write_reg(AddrLatency, 384);
    write_reg(AddrRelock, 0, 1'b1);
    write_reg(AddrRelock, 32'h100, 1'b1);
    expect_reg(AddrRelock, 4, "RELOCK after refused values");
    write_reg(AddrRelock, 1);
    write_reg(AddrRelock, 255);
    expect_reg(AddrRelock, 255, "RELOCK high end");
    write_reg(AddrRelock, 4);
    write_reg(AddrTimeout, 0, 1'b1);
    expect_reg(AddrTimeout, 16, "TIMEOUT after a refused value");
    write_reg(AddrCascadeWindow, 48, 1'b1);
    write_reg(AddrCascadeWindow, 63, 1'b1);
    expect_reg(AddrCascadeWindow, 32, "CASCADE_WINDOW after refused values");
    write_reg(AddrCascadeWindow, 0);
    expect_reg(AddrCascadeWindow, 0, "CASCADE_WINDOW low end");
    write_reg(AddrCascadeWindow, 32);
    $display("tb_ym_ctrl: out-of-range values refused");
  endtask

  // One sync at whatever phase the timer is in
  task automatic inject_sync();
    @(negedge clk);
    sync_extra = 1'b1;
    @(negedge clk);
    sync_extra = 1'b0;
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    do begin
      wait_cycles(16);
      read_reg(AddrStatus, status);
    end while (status[StatusBusy] || status[StatusRunning]);
  endtask

  task automatic wait_slot_start(input int slot);
    do @(posedge clk); while (!(sched.slot_start && int'(sched.slot) == slot));
  endtask

  // Timer start, wrong-phase sync and the schedule for one latency
  task automatic run_latency(input int latency, input int active_slots, input bit extra_sync);
    logic [31:0] data;
    int first_sync;
    int readouts_before = readouts;
    int emits_before = emits;
    slot_start_cycle.delete();
    slot_active.delete();
    write_reg(AddrLatency, latency);
    sync_on = 1'b1;
    wait_cycles(3 * SlotCycles);
    if (sched.running !== 1'b0) begin
      errors++;
      $error("timer runs while disabled");
    end
    do @(negedge clk); while (!slot_sync);
    write_reg(AddrCtrl, 1);
    // Static settings are refused while enabled
    write_reg(AddrLatency, 400, 1'b1);

    // The next sync is phase 0 of slot 0
    do @(negedge clk); while (!slot_sync);
    first_sync = cycle;
    if (!(sched.running && sched.slot_start && sched.phase == 0 && sched.slot == 0 &&
          sched.accept)) begin
      errors++;
      $error("timer did not start at the first sync after enable");
    end

    if (extra_sync) begin
      wait_cycles(20);
      inject_sync();
      @(negedge clk);
      if (sync_error !== 1'b1) begin
        errors++;
        $error("no sync_error pulse after a sync at phase %0d", sched.phase - 1);
      end
    end

    wait_slot_start(active_slots - 1);
    wait_cycles(10);
    write_reg(AddrCtrl, 0);
    // Static settings are refused while busy
    read_reg(AddrStatus, data);
    if (!data[StatusBusy]) begin
      errors++;
      $error("STATUS.busy clear with releases pending");
    end
    write_reg(AddrLatency, 400, 1'b1);
    wait_idle();
    expect_reg(AddrSlotCount, 32'(slot_start_cycle.size() - 1), "SLOT_COUNT after the stop");
    if (readouts - readouts_before != active_slots || emits - emits_before != active_slots) begin
      errors++;
      $error("L %0d: %0d read-outs and %0d releases for %0d active slots", latency,
             readouts - readouts_before, emits - emits_before, active_slots);
    end
    foreach (slot_start_cycle[s]) begin
      if (slot_start_cycle[s] != first_sync + SlotCycles * s) begin
        errors++;
        $error("slot %0d started at cycle %0d, expected %0d", s, slot_start_cycle[s],
               first_sync + SlotCycles * s);
      end
    end
    sync_on = 1'b0;
    write_reg(AddrLatency, 384);
    $display("tb_ym_ctrl: L %0d: %0d slots active, read-outs at + %0d and releases at + %0d",
             latency, active_slots, latency - PipeDepth, latency);
  endtask

  // Bank switches named before and after the event's read-out
  task automatic check_commits();
    logic [31:0] data;
    int old_active;
    int event_slot;
    aligner_on = 1'b1;
    sync_on    = 1'b1;
    write_reg(AddrCtrl, 1);
    wait_slot_start(1);

    // Commit in slot 2 for the event of slot 3, before its read-out
    old_active = bank_active;
    write_reg(AddrTrkCut, 32'h7FF0_0123);
    write_reg(AddrWtable + 12'h020, 32'h5566_7788);
    wait_slot_start(2);
    write_reg(AddrCommit, EventBase + 3);
    read_reg(AddrStatus, data);
    if (!data[StatusSwitchPending] || switch_event != EventW'(EventBase + 3)) begin
      errors++;
      $error("COMMIT did not make a switch pending");
    end
    write_reg(AddrTrkCut, 32'h1, 1'b1);
    write_reg(AddrCommit, EventBase + 9, 1'b1);
    write_reg(AddrWtable, 32'h1, 1'b1);
    expect_reg(AddrWtable + 12'h020, 0, "WTABLE read while pending", 1'b1);
    do @(negedge clk); while (!switch_take);
    @(negedge clk);
    if (bank_active == old_active || take_late) begin
      errors++;
      $error("switch taken at the named event did not flip the bank cleanly");
    end
    event_slot = take_slot;
    if (event_slot != 3) begin
      errors++;
      $error("switch taken by slot %0d, expected 3", event_slot);
    end
    write_reg(AddrTrkCut, 32'h1, 1'b1);
    do @(negedge clk); while (!(sched.emit && int'(sched.emit_slot) == event_slot));
    if (!switch_pending) begin
      errors++;
      $error("switch ended before the switching event's release");
    end
    @(negedge clk);
    if (switch_pending) begin
      errors++;
      $error("switch still pending after the switching event's release");
    end
    expect_reg(AddrTrkCut, 32'h7FF0_0000, "TRK_CUT of the new staging bank");
    if (bank[bank_active].trk.pt_min != 14'h123) begin
      errors++;
      $error("new active bank does not hold the staged TRK_CUT");
    end
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after a commit in time");

    // Commit after the read-out of the named event: the next one takes it, late
    old_active = bank_active;
    wait_slot_start(int'(sched.slot) + 1);
    do @(negedge clk); while (!sched.readout);
    event_slot = int'(sched.readout_slot);
    wait_cycles(4);
    write_reg(AddrCommit, event_slot + EventBase);
    do @(negedge clk); while (!switch_take);
    @(negedge clk);
    if (bank_active == old_active || !take_late || take_slot != event_slot + 1) begin
      errors++;
      $error("late commit: active %b, late %b, slot %0d", bank_active, take_late, take_slot);
    end
    @(posedge clk);
    expect_reg(AddrIrqStatus, 32'(1) << IrqLateCommit, "IRQ_STATUS after a late commit");
    write_reg(AddrIrqStatus, 32'(1) << IrqLateCommit);

    // A switch no event takes completes when the block goes idle
    do @(posedge clk); while (switch_pending);
    old_active = bank_active;
    write_reg(AddrCommit, EventBase + 1000);
    write_reg(AddrCtrl, 0);
    wait_idle();
    wait_cycles(2);
    if (switch_pending || bank_active == old_active) begin
      errors++;
      $error("switch did not complete when the block went idle");
    end
    aligner_on = 1'b0;
    sync_on    = 1'b0;
    $display("tb_ym_ctrl: commits before and after the read-out, and at idle, checked");
  endtask

  // Counters with several reports in one cycle, saturation and clear
  task automatic check_counters();
    logic [31:0] data;
    write_reg(AddrCounterClear, 1);
    @(posedge clk);
    #1;
    drop[0]  = '{valid: 1'b1, link: 3'd2, reason: ReasonCrc, count: 12'd5};
    drop[3]  = '{valid: 1'b1, link: 3'd2, reason: ReasonCrc, count: 12'd7};
    drop[7]  = '{valid: 1'b1, link: 3'd2, reason: ReasonCrc, count: 12'd9};
    drop[11] = '{valid: 1'b1, link: 3'd0, reason: ReasonSilent, count: 12'd1};
    drop[12] = '{valid: 1'b1, link: 3'd1, reason: ReasonCut, count: 12'd1};
    drop[14] = '{valid: 1'b1, link: 3'd1, reason: ReasonCut, count: 12'd1};
    drop[16] = '{valid: 1'b1, link: 3'd1, reason: ReasonCut, count: 12'd1};
    drop[13] = '{valid: 1'b1, link: 3'd1, reason: ReasonRange, count: 12'd1};
    drop[17] = '{valid: 1'b1, link: 3'd4, reason: ReasonCap, count: 12'd30};
    drop[21] = '{valid: 1'b1, link: 3'd4, reason: ReasonCap, count: 12'd12};
    @(posedge clk);
    #1;
    drop = '0;
    drop[5] = '{valid: 1'b1, link: 3'd2, reason: ReasonCrc, count: 12'd100};
    @(posedge clk);
    #1;
    drop = '0;
    wait_cycles(6);
    expect_reg(drops_addr(2, ReasonCrc), 121, "DROPS[2][CRC] from four reports");
    expect_reg(drops_addr(0, ReasonSilent), 1, "DROPS[0][SILENT]");
    expect_reg(drops_addr(1, ReasonCut), 3, "DROPS[1][CUT] from three lanes");
    expect_reg(drops_addr(1, ReasonRange), 1, "DROPS[1][RANGE]");
    expect_reg(drops_addr(4, ReasonCap), 42, "DROPS[4][CAP]");
    expect_reg(drops_addr(4, ReasonCut), 0, "DROPS[4][CUT] untouched");

    // Twelve full reports a cycle saturate within two cycles
    @(posedge clk);
    #1;
    for (int p = 0; p < NumAlignDrops; p++) begin
      drop[p] = '{valid: 1'b1, link: 3'd5, reason: ReasonGarbage, count: 12'hFFF};
    end
    repeat (3) @(posedge clk);
    #1;
    drop = '0;
    wait_cycles(6);
    expect_reg(drops_addr(5, ReasonGarbage), CounterMax, "DROPS[5][GARBAGE] saturated");

    // Single-event counters
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      #1 record_drop = 1'b1;
      @(posedge clk);
      #1 record_drop = 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      #1 cascade_discard = 1'b1;
      @(posedge clk);
      #1 cascade_discard = 1'b0;
    end
    @(posedge clk);
    #1 record_cut = 1'b1;
    repeat (CounterMax + 5) @(posedge clk);
    #1 record_cut = 1'b0;
    expect_reg(AddrRecordDrops, 3, "RECORD_DROPS");
    expect_reg(AddrCascadeDiscards, 4, "CASCADE_DISCARDS");
    expect_reg(AddrRecordCuts, CounterMax, "RECORD_CUTS saturated");
    expect_reg(AddrWatchdogCount, 0, "WATCHDOG_COUNT");
    if (pipe_clear !== 1'b0) begin
      errors++;
      $error("pipe_clear_o set");
    end

    // An increment in the cycle of a clear is kept, and one just before it is not
    @(posedge clk);
    #1 record_drop = 1'b1;
    @(posedge clk);
    #1 record_drop = 1'b0;
    access_drop_report = 1'b1;
    access_cut = 1'b1;
    write_reg(AddrCounterClear, 1);
    wait_cycles(6);
    for (int l = 0; l < NumLinks; l++) begin
      for (int r = 0; r < NumReasons; r++) begin
        expect_reg(drops_addr(l, r), (l == 1 && r == ReasonCrc) ? 9 : 0, "DROPS after clear");
      end
    end
    expect_reg(AddrRecordDrops, 0, "RECORD_DROPS after clear");
    expect_reg(AddrRecordCuts, 1, "RECORD_CUTS with a cut in the clear cycle");
    expect_reg(AddrCascadeDiscards, 0, "CASCADE_DISCARDS after clear");
    expect_reg(AddrSyncErrors, 0, "SYNC_ERRORS after clear");
    write_reg(AddrCounterClear, 1);
    expect_reg(drops_addr(1, ReasonCrc), 0, "DROPS[1][CRC] after a second clear");
    expect_reg(AddrRecordCuts, 0, "RECORD_CUTS after a second clear");
    $display("tb_ym_ctrl: counters, saturation and clear checked");
  endtask

  // Sticky interrupt bits, mask and write-one-to-clear
  task automatic check_irq();
    logic [31:0] expected;
    expected = (32'(1) << IrqSyncError) | (32'(1) << IrqRecordCut) | (32'(1) << IrqRecordDrop);
    @(posedge clk);
    #1;
    merge.valid      = 1'b1;
    merge.incomplete = 1'b1;
    @(posedge clk);
    #1 merge = '0;
    expected |= 32'(1) << IrqCascadeIncomplete;
    expect_reg(AddrIrqStatus, expected, "IRQ_STATUS sticky bits");
    if (irq !== 1'b0) begin
      errors++;
      $error("irq_o set with every bit masked");
    end
    write_reg(AddrIrqMask, 32'(1) << IrqRecordDrop);
    @(negedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $error("irq_o clear with an unmasked bit set");
    end
    write_reg(AddrIrqStatus, 32'(1) << IrqRecordDrop);
    expected &= ~(32'(1) << IrqRecordDrop);
    expect_reg(AddrIrqStatus, expected, "IRQ_STATUS after clearing record_drop");
    @(negedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq_o set after its bit was cleared");
    end
    // A bit set in the cycle of its clear stays set
    access_cut = 1'b1;
    write_reg(AddrIrqStatus, 32'(1) << IrqRecordCut);
    expect_reg(AddrIrqStatus, expected, "IRQ_STATUS after a clear that met a set");
    write_reg(AddrIrqStatus, 32'hFF, 1'b0, 4'b0000);
    expect_reg(AddrIrqStatus, expected, "IRQ_STATUS after a write with no strobe");
    write_reg(AddrIrqStatus, 32'hFF);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing all");
    write_reg(AddrIrqMask, 0);
    $display("tb_ym_ctrl: interrupt status, mask and W1C checked");
  endtask

  initial begin
    logic [31:0] data;
    logic error;
    build_map();

    // Reset: pready low, then an access in the first cycle out of reset
    repeat (4) @(posedge clk);
    if (pready !== 1'b0 || irq !== 1'b0) begin
      errors++;
      $error("pready or irq set in reset");
    end
    #1 rst_n = 1'b1;
    #1;
    psel  = 1'b1;
    paddr = AddrId;
    @(posedge clk);
    #1 penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'h594D_0001) begin
      errors++;
      $error("access in the first cycle out of reset: ready %b error %b data %08h", pready,
             pslverr, prdata);
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    $display("tb_ym_ctrl: access in the first cycle after reset checked");

    check_map();
    check_strobes();
    check_ranges();

    // Schedule for the shortest, default and longest latency
    run_latency(LatencyMin, 6, 1'b1);
    expect_reg(AddrSyncErrors, 1, "SYNC_ERRORS after a wrong-phase sync");
    run_latency(LatencyDefault, 5, 1'b0);
    run_latency(LatencyMax, 7, 1'b0);
    write_reg(AddrIrqStatus, 32'h3F);

    check_commits();
    check_counters();

    // Raise sync_error again for the interrupt checks
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    wait_slot_start(1);
    wait_cycles(5);
    inject_sync();
    write_reg(AddrCtrl, 0);
    wait_idle();
    sync_on = 1'b0;
    record_drop = 1'b1;
    record_cut = 1'b1;
    @(posedge clk);
    #1;
    record_drop = 1'b0;
    record_cut  = 1'b0;
    check_irq();

    if (errors != 0) $fatal(1, "tb_ym_ctrl: %0d errors", errors);
    $display("PASS tb_ym_ctrl");
    $finish;
  end

endmodule
