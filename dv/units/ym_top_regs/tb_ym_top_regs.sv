// Top-level registers, resets and slot timer

module tb_ym_top_regs;

  import ym_pkg::*;

  localparam int MaxCycles = 200000;
  localparam int MaxMessages = 200;
  localparam int ApbTimeout = 16;
  localparam int ResetSyncCycles = 2;
  localparam int Slot = SlotCycles;
  localparam int ResetHold = 6;
  localparam int IdleCheckCycles = 800;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqMask = 12'h010;
  localparam logic [11:0] AddrCounterClear = 12'h014;
  localparam logic [11:0] AddrLatency = 12'h020;
  localparam logic [11:0] AddrLinkEnable = 12'h024;
  localparam logic [11:0] AddrLinkId = 12'h028;
  localparam logic [11:0] AddrChainPos = 12'h02C;
  localparam logic [11:0] AddrRelock = 12'h030;
  localparam logic [11:0] AddrTimeout = 12'h034;
  localparam logic [11:0] AddrSatPolicy = 12'h038;
  localparam logic [11:0] AddrCascadeWindow = 12'h03C;
  localparam logic [11:0] AddrDefaultZ0 = 12'h040;
  localparam logic [11:0] AddrSlotCount = 12'h050;
  localparam logic [11:0] AddrSyncErrors = 12'h054;
  localparam logic [11:0] AddrTrkCut = 12'h100;
  localparam logic [11:0] AddrZoneEta01 = 12'h128;
  localparam logic [11:0] AddrJetSeedPt = 12'h134;
  localparam logic [11:0] AddrJetConeDr2 = 12'h138;
  localparam logic [11:0] AddrHtJetPt = 12'h13C;
  localparam logic [11:0] AddrCommit = 12'h140;
  localparam logic [11:0] AddrHtJetEta = 12'h144;
  localparam logic [11:0] AddrIsoEPt = 12'h148;
  localparam logic [11:0] AddrIsoTauInnerDr2 = 12'h160;
  localparam logic [11:0] AddrTauSignalDr2 = 12'h164;
  localparam logic [11:0] AddrTauPi0Pt = 12'h168;
  localparam logic [11:0] AddrTauIsoRel = 12'h16C;
  localparam logic [11:0] AddrJetCalCtrl = 12'h170;
  localparam logic [11:0] AddrDrops = 12'h400;
  localparam logic [11:0] AddrWtable = 12'h800;
  localparam int WtableWords = 256;
  localparam logic [11:0] AddrJetCal = 12'hC00;
  localparam int JetCalWords = 256;
  localparam logic [31:0] JetCalWordMask = 32'h0FFF_0FFF;

  localparam logic [31:0] IdValue = 32'h594D_0107;
  localparam logic [7:0] RecordVersionValue = 8'h17;
  localparam int TopnLead = 74;
  localparam int RecordLength = 57;
  localparam int FirstJetBeat = 51;
  localparam int EventSumsBeat = 53;
  localparam int IsoBeat = 54;
  localparam int TauBeat = 55;
  localparam int TauPi0PtMax = 16383;
  localparam int TauIsoRelMax = 255;
  localparam int JetSeedMax = 16383;
  localparam int JetConeMax = 261121;
  localparam logic [31:0] LinkIdReset = 32'h0002_C688;

  // STATUS bits
  localparam int StatusRunning = 0;
  localparam int StatusLocked = 1;
  localparam int StatusBusy = 2;
  localparam int StatusActiveBank = 3;
  localparam int StatusSwitchPending = 4;

  // IRQ_STATUS bits
  localparam int IrqSyncError = 0;
  localparam int IrqWatchdog = 5;
  localparam int IrqTopnCut = 6;
  localparam int IrqTopnDrop = 7;
  localparam logic [31:0] IrqAll = 32'hFF;
  localparam logic [11:0] AddrWatchdogCount = 12'h064;
  localparam logic [11:0] AddrTopnCuts = 12'h068;
  localparam logic [11:0] AddrTopnDrops = 12'h06C;

  // Header beat fields
  localparam int HdrSlotLsb = 16;
  localparam int HdrSyncError = 37;
  localparam int HdrVersionLsb = 56;

  // Trailer beat fields
  localparam int TrlTruncated = 32;
  localparam int TrlBeatsLsb = 33;

  // Plain registers and their reset values
  localparam int NumPlain = 24;
  localparam logic [11:0] PlainAddr[NumPlain] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h06C,
      12'h140
  };
  localparam logic [31:0] PlainReset[NumPlain] = '{
      IdValue,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'd384,
      32'h3F,
      LinkIdReset,
      32'h0,
      32'd4,
      32'd16,
      32'h0,
      32'd32,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  // Read-only registers
  localparam int NumReadOnly = 11;
  localparam logic [11:0] ReadOnlyAddr[NumReadOnly] = '{
      12'h000,
      12'h008,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h06C,
      12'h57C
  };

  // Static registers with a legal value other than the reset value
  localparam int NumStatic = 9;
  localparam logic [11:0] StaticAddr[NumStatic] = '{
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040
  };
  localparam logic [31:0] StaticReset[NumStatic] = '{
      32'd384,
      32'h3F,
      LinkIdReset,
      32'h0,
      32'd4,
      32'd16,
      32'h0,
      32'd32,
      32'h0
  };
  localparam logic [31:0] StaticValue[NumStatic] = '{
      32'd400,
      32'h2A,
      32'h1B52D,
      32'h5,
      32'd9,
      32'd200,
      32'h15,
      32'd27,
      32'h2F0
  };

  // Banked registers, field masks and reset values, in address order
  localparam int NumBanked = 28;
  localparam int FirstIso = 17;
  localparam int FirstTau = 24;
  localparam logic [31:0] BankedMask[NumBanked] = '{
      32'h7FF7_3FFF,
      32'h7FF7_3FFF,
      32'h7FF7_3FFF,
      32'h03FF_03FF,
      32'h0001_FFFF,
      32'h0000_3FFF,
      32'h0001_FFFF,
      32'h0000_03FF,
      32'h0001_FFFF,
      32'h0001_FFFF,
      32'h07FF_07FF,
      32'h0000_07FF,
      32'h0000_03FF,
      32'h0000_3FFF,
      32'h0003_FFFF,
      32'h001F_FFFF,
      32'h0000_07FF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0003_FFFF,
      32'h0003_FFFF,
      32'h0003_FFFF,
      32'h0003_FFFF,
      32'h0003_FFFF,
      32'h0000_3FFF,
      32'h0000_00FF,
      32'h0000_0F01
  };
  localparam logic [31:0] BankedReset[NumBanked] = '{
      32'h7FF0_0000,
      32'h7FF0_0000,
      32'h7FF0_0000,
      32'h01FF_0200,
      32'd1024,
      32'h0000_3FFF,
      32'd256,
      32'd40,
      32'd16384,
      32'd16,
      32'h07FF_07FF,
      32'h0000_07FF,
      32'h0,
      32'd20,
      32'd65536,
      32'd120,
      32'd2047,
      32'd40,
      32'd40,
      32'd60,
      32'd36864,
      32'd64,
      32'd65536,
      32'd4096,
      32'd4096,
      32'd10,
      32'd32,
      32'h0000_0500
  };

  // Lower bounds of the ranged banked registers, -1 for none; every upper
  // bound is the field's maximum or 261121
  localparam int BankedLow[NumBanked] = '{
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      1,
      1,
      -1,
      -1,
      1,
      1,
      1,
      1,
      0,
      1,
      0,
      1,
      1,
      -1,
      -1
  };

  // Addresses that decode to no register
  localparam int NumUnmapped = 16;
  localparam logic [11:0] UnmappedAddr[NumUnmapped] = '{
      12'h018,
      12'h01C,
      12'h044,
      12'h048,
      12'h04C,
      12'h070,
      12'h0FC,
      12'h174,
      12'h200,
      12'h3FC,
      12'h580,
      12'h5C4,
      12'h7FC,
      12'h178,
      12'h300,
      12'h7C0
  };

  typedef enum int {
    ExpectOk,
    ExpectError,
    ExpectAny
  } response_e;

  // Ports
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b1;
  logic                                  slot_sync = 1'b0;
  logic        [NumLinks-1:0][WordW-1:0] link_tdata = '0;
  logic        [NumLinks-1:0]            link_tvalid = '0;
  logic        [NumLinks-1:0]            link_tready;
  logic        [NumLinks-1:0]            link_tlast = '0;
  logic        [NumLinks-1:0]            link_tuser = '0;
  ym_cascade_t                           cascade_in;
  ym_cascade_t                           cascade_out;
  logic        [        11:0]            paddr;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic        [        31:0]            pwdata;
  logic        [         3:0]            pstrb;
  logic        [         2:0]            pprot;
  logic        [        31:0]            prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic        [ RecordW-1:0]            rec_tdata;
  logic                                  rec_tvalid;
  logic                                  rec_tready;
  logic                                  rec_tlast;
  logic        [   TopnW-1:0]            topn_tdata;
  logic                                  topn_tvalid;
  logic                                  topn_tready;
  logic                                  topn_tlast;
  logic                                  irq;

  // Test state
  int                                    errors = 0;
  int                                    checks = 0;
  int                                    cycle = 0;
  logic                                  monitor_on = 1'b0;
  int                                    release_cycle = 0;
  logic                                  in_reset = 1'b0;

  // Slot sync source
  logic                                  sync_on = 1'b0;
  int                                    sync_base = 0;
  int                                    inject_cycle = -1;

  // Timer model
  logic                                  timer_armed = 1'b0;
  logic                                  timer_running = 1'b0;
  int                                    run_start = 0;
  int                                    run_latency = 384;
  int                                    sync_error_count = 0;
  logic                                  sync_error_flag = 1'b0;

  // Record monitor
  int                                    beat = 0;
  int                                    next_record_slot = 0;
  int                                    last_allowed_slot = -1;
  int                                    records_seen = 0;
  int                                    last_tlast_cycle = -1;
  int                                    last_active_slot = -1;
  logic        [        31:0]            static_seen                [NumStatic];

  // Top-N record monitor
  int                                    topn_beat = 0;
  int                                    next_topn_slot = 0;
  int                                    topn_records = 0;
  int                                    last_topn_tlast_cycle = -1;

  // Link traffic for the mid-traffic reset
  logic                                  frames_on = 1'b0;

  always #2 clk = ~clk;

  ym_top u_top (
      .clk          (clk),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync),
      .link_tdata_i (link_tdata),
      .link_tvalid_i(link_tvalid),
      .link_tready_o(link_tready),
      .link_tlast_i (link_tlast),
      .link_tuser_i (link_tuser),
      .cascade_i    (cascade_in),
      .cascade_o    (cascade_out),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .rec_tdata_o  (rec_tdata),
      .rec_tvalid_o (rec_tvalid),
      .rec_tready_i (rec_tready),
      .rec_tlast_o  (rec_tlast),
      .topn_tdata_o (topn_tdata),
      .topn_tvalid_o(topn_tvalid),
      .topn_tready_i(topn_tready),
      .topn_tlast_o (topn_tlast),
      .irq_o        (irq)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxMessages) $error("[cycle %0d] %s", cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("tb_ym_top_regs: [cycle %0d] %s", cycle, message);
  endfunction

  // Fold the ranged settings into their ranges
  function automatic logic [31:0] banked_pattern(input int set, input int index);
    logic [31:0] value;
    value = (32'h9E37_79B9 * (index + 1)) ^ (32'h85EB_CA6B * (set + 3)) ^ 32'h0005_A5A5;
    value = value & BankedMask[index];
    if (BankedLow[index] >= 0) begin
      if (value > JetConeMax) value = value - JetConeMax;
      if (value < BankedLow[index]) value = BankedLow[index];
    end
    return value;
  endfunction

  function automatic logic [31:0] wtable_pattern(input int set, input int index);
    return (32'h2545_F491 * (index + 7)) ^ (32'hC2B2_AE35 * (set + 1));
  endfunction

  function automatic logic [11:0] drops_addr(input int link, input int reason);
    return AddrDrops + 12'(64 * link + 4 * reason);
  endfunction

  // The banked registers are contiguous up to HT_JET_PT, and HT_JET_ETA, the
  // isolation settings and the tau settings follow COMMIT
  function automatic logic [11:0] banked_addr(input int index);
    return (index < 16) ? AddrTrkCut + 12'(4 * index) : AddrHtJetEta + 12'(4 * (index - 16));
  endfunction

  function automatic logic [11:0] wtable_addr(input int index);
    return AddrWtable + 12'(4 * index);
  endfunction

  // Calibration table words carry reserved bits above each factor, which
  // the pattern sets and the read drops
  function automatic logic [31:0] jtable_pattern(input int set, input int index);
    return (32'h9E37_79B1 * (index + 3)) ^ (32'h27D4_EB2F * (set + 5));
  endfunction

  function automatic logic [11:0] jtable_addr(input int index);
    return AddrJetCal + 12'(4 * index);
  endfunction

  // zlib CRC-32 of one word, least significant byte first
  function automatic logic [31:0] crc32_word(input logic [WordW-1:0] word);
    logic [31:0] crc;
    crc = '1;
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      if (crc[0] ^ word[bit_index]) crc = (crc >> 1) ^ 32'hEDB8_8320;
      else crc = crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic int grid_phase(input int at);
    return (at - sync_base) % Slot;
  endfunction

  function automatic int run_slot(input int at);
    return (at - run_start) / Slot;
  endfunction

  function automatic int run_phase(input int at);
    return (at - run_start) % Slot;
  endfunction

  // First cycle at least two ahead with the given phase of the sync grid
  function automatic int next_grid_cycle(input int phase);
    int at;
    at = cycle + 2;
    while (grid_phase(at) != phase) at++;
    return at;
  endfunction

  // First cycle at least two ahead with the given phase of the running timer
  function automatic int next_run_cycle(input int phase);
    int at;
    at = cycle + 2;
    while (run_phase(at) != phase) at++;
    return at;
  endfunction

  // Drive the sync grid and any injected pulse
  always @(negedge clk) begin
    slot_sync <= (sync_on && grid_phase(cycle) == 0) || (cycle == inject_cycle);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Check every port against reset and follow the timer and the records
  always @(posedge clk) begin
    if (monitor_on) begin
      in_reset = !rst_n || (cycle < release_cycle + ResetSyncCycles);
      if (in_reset) begin
        if (link_tready !== '0) fail($sformatf("link_tready_o %b in reset", link_tready));
        if (pready !== 1'b0) fail($sformatf("pready_o %b in reset", pready));
        if (rec_tvalid !== 1'b0) fail($sformatf("rec_tvalid_o %b in reset", rec_tvalid));
        if (topn_tvalid !== 1'b0) fail($sformatf("topn_tvalid_o %b in reset", topn_tvalid));
        if (cascade_out.valid !== 1'b0) begin
          fail($sformatf("cascade_o.valid %b in reset", cascade_out.valid));
        end
        if (irq !== 1'b0) fail($sformatf("irq_o %b in reset", irq));
        beat = 0;
        timer_armed = 1'b0;
        timer_running = 1'b0;
        sync_error_count = 0;
        sync_error_flag = 1'b0;
        next_record_slot = 0;
        last_allowed_slot = -1;
        topn_beat = 0;
        next_topn_slot = 0;
      end else begin
        if (link_tready !== '1) begin
          fail($sformatf(
               "link_tready_o %b, %0d cycles after rst_ni rose", link_tready, cycle - release_cycle
               ));
        end
        if (psel && penable && pready !== 1'b1) begin
          fail($sformatf("pready_o %b in an access phase", pready));
        end

        // Follow the timer
        if (slot_sync === 1'b1) begin
          if (timer_running) begin
            if (run_phase(cycle) != 0) begin
              sync_error_count++;
              sync_error_flag = 1'b1;
            end
          end else if (timer_armed) begin
            timer_armed = 1'b0;
            timer_running = 1'b1;
            run_start = cycle;
            next_record_slot = 0;
            next_topn_slot = 0;
            last_allowed_slot = 32'h7FFF_FFFF;
            note("timer started by slot_sync_i");
          end
        end

        // Check record beats
        if (rec_tvalid === 1'b1 && rec_tready) begin
          if (beat == 0) check_header();
          if (rec_tlast !== (beat == RecordLength - 1)) begin
            fail($sformatf("rec_tlast_o %b on beat %0d", rec_tlast, beat));
          end
          // No record of this test carries a candidate, so none has a jet or HT
          if ((beat == FirstJetBeat || beat == FirstJetBeat + 1) && rec_tdata !== '0) begin
            fail($sformatf("jet beat %0d of a record without candidates: %h", beat, rec_tdata));
          end
          if (beat == EventSumsBeat && rec_tdata !== '0) begin
            fail($sformatf("event-sums beat of a record without candidates: %h", rec_tdata));
          end
          if (beat == IsoBeat && rec_tdata !== '0) begin
            fail($sformatf("isolation beat of a record without candidates: %h", rec_tdata));
          end
          if (beat == TauBeat && rec_tdata !== '0) begin
            fail($sformatf("tau beat of a record without candidates: %h", rec_tdata));
          end
          if (beat == RecordLength - 1) begin
            check_trailer();
            beat = 0;
            last_tlast_cycle = cycle;
          end else begin
            beat++;
          end
        end else if (rec_tvalid !== 1'b0 && rec_tvalid !== 1'b1) begin
          fail($sformatf("rec_tvalid_o %b", rec_tvalid));
        end

        // Follow the top-N records, one for each active slot
        if (topn_tvalid === 1'b1 && topn_tready) begin
          if (topn_beat == 0) check_topn_header();
          if (topn_tlast === 1'b1) begin
            topn_beat = 0;
            topn_records++;
            last_topn_tlast_cycle = cycle;
          end else if (topn_tlast === 1'b0) begin
            topn_beat++;
          end else begin
            fail($sformatf("topn_tlast_o %b on top-N beat %0d", topn_tlast, topn_beat));
          end
        end else if (topn_tvalid !== 1'b0 && topn_tvalid !== 1'b1) begin
          fail($sformatf("topn_tvalid_o %b", topn_tvalid));
        end
      end
    end
  end

  function automatic void check_header();
    logic [SlotW-1:0] slot;
    logic             sync_error;
    logic [      7:0] version;
    int               expected_cycle;

    slot = rec_tdata[HdrSlotLsb+:SlotW];
    sync_error = rec_tdata[HdrSyncError];
    version = rec_tdata[HdrVersionLsb+:8];
    records_seen++;
    if (int'(slot) > last_allowed_slot || last_allowed_slot < 0) begin
      fail($sformatf("record of slot %0d offered, no record is due", slot));
    end else begin
      if (slot !== SlotW'(next_record_slot)) begin
        fail($sformatf("record header slot %0d, expected %0d", slot, next_record_slot));
      end
      expected_cycle = run_start + Slot * next_record_slot + run_latency;
      if (cycle != expected_cycle) begin
        fail($sformatf(
             "record of slot %0d first offered %0d cycles after its slot start, expected L = %0d",
             next_record_slot,
             cycle - (run_start + Slot * next_record_slot),
             run_latency
             ));
      end
    end
    if (version !== RecordVersionValue) fail($sformatf("record header version %h", version));
    if (sync_error !== sync_error_flag) begin
      fail(
          $sformatf(
          "record of slot %0d: header sync_error %b, expected %b", slot, sync_error, sync_error_flag
          ));
    end
    sync_error_flag = 1'b0;
    next_record_slot++;
  endfunction

  // The header names its slot, and it is not offered before the slot's top-N
  // release time, slot start + L - 74
  function automatic void check_topn_header();
    ym_topn_hdr_t header;
    int           release_at;
    header = ym_topn_hdr_t'(topn_tdata);
    if (int'(header.slot) > last_allowed_slot || last_allowed_slot < 0) begin
      fail($sformatf("top-N record of slot %0d offered, none is due", header.slot));
    end else begin
      if (header.slot !== SlotW'(next_topn_slot)) begin
        fail($sformatf("top-N header slot %0d, expected %0d", header.slot, next_topn_slot));
      end
      release_at = run_start + Slot * next_topn_slot + run_latency - TopnLead;
      if (cycle < release_at) begin
        fail($sformatf(
             "top-N record of slot %0d offered at cycle %0d, before its release at %0d",
             next_topn_slot,
             cycle,
             release_at
             ));
      end
    end
    next_topn_slot++;
  endfunction

  function automatic void check_trailer();
    logic [5:0] beats_sent;
    beats_sent = rec_tdata[TrlBeatsLsb+:6];
    if (rec_tdata[TrlTruncated] !== 1'b0 || beats_sent !== 6'(RecordLength - 1)) begin
      fail($sformatf(
           "trailer: truncated %b, beats_sent %0d, expected 0 and %0d",
           rec_tdata[TrlTruncated],
           beats_sent,
           RecordLength - 1
           ));
    end
  endfunction

  // Send one empty frame on link 0, holding each word until it is taken
  task automatic send_empty_frame(input logic [EventW-1:0] event_num);
    logic [WordW-1:0] words[2];
    words[0] = {HeaderMarker, 5'b0, 3'(LinkTrk0), event_num, 12'b0, 12'd0};
    words[1] = {32'b0, crc32_word(words[0])};
    for (int word = 0; word < 2; word++) begin
      link_tdata[LinkTrk0]  = words[word];
      link_tuser[LinkTrk0]  = (word == 0);
      link_tlast[LinkTrk0]  = (word == 1);
      link_tvalid[LinkTrk0] = 1'b1;
      do begin
        @(posedge clk);
        if (!rst_n) break;
      end while (link_tready[LinkTrk0] !== 1'b1);
      @(negedge clk);
      if (!rst_n) break;
    end
    link_tvalid[LinkTrk0] = 1'b0;
    link_tuser[LinkTrk0]  = 1'b0;
    link_tlast[LinkTrk0]  = 1'b0;
  endtask

  // One empty frame per slot on link 0 while frames_on is set
  initial begin : link_traffic
    logic [EventW-1:0] event_num;
    event_num = 16'd100;
    forever begin
      @(negedge clk);
      if (frames_on && rst_n && grid_phase(cycle) == 3) begin
        send_empty_frame(event_num);
        event_num++;
      end
    end
  end

  // Stop a hung run
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "tb_ym_top_regs: watchdog expired after %0d cycles, %0d errors", MaxCycles, errors);
  end

  // APB transfer, entered and left at a falling edge
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, input logic [2:0] prot,
                              output logic [31:0] rdata, output logic error,
                              output int sample_cycle);
    int waited;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom;
    pstrb   = write ? strb : 4'b0000;
    pprot   = prot;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waited < ApbTimeout) begin
      waited++;
      @(posedge clk);
    end
    rdata = prdata;
    error = pslverr;
    sample_cycle = cycle;
    if (pready !== 1'b1) begin
      fail($sformatf("APB %s of 0x%03h never completed", write ? "write" : "read", addr));
      error = 1'bx;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input response_e response, input string what);
    logic [31:0] rdata;
    logic        error;
    int          sample_cycle;
    apb_transfer(1'b1, addr, data, strb, 3'($urandom_range(7)), rdata, error, sample_cycle);
    if (response != ExpectAny) checks++;
    if (response == ExpectOk && error !== 1'b0) begin
      fail($sformatf(
           "%s: write 0x%08h to 0x%03h returned pslverr %b, expected 0", what, data, addr, error));
    end
    if (response == ExpectError && error !== 1'b1) begin
      fail($sformatf(
           "%s: write 0x%08h to 0x%03h returned pslverr %b, expected 1", what, data, addr, error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data, output logic error,
                          output int sample_cycle);
    apb_transfer(1'b0, addr, '0, '0, 3'($urandom_range(7)), data, error, sample_cycle);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    logic        error;
    int          sample_cycle;
    read_reg(addr, data, error, sample_cycle);
    checks++;
    if (error !== 1'b0)
      fail($sformatf("%s: read of 0x%03h returned pslverr %b", what, addr, error));
    if (data !== value) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, value));
    end
  endtask

  // Write a whole word and read it back
  task automatic write_read_back(input logic [11:0] addr, input logic [31:0] value,
                                 input string what);
    write_reg(addr, value, 4'hF, ExpectOk, what);
    expect_reg(addr, value, what);
  endtask

  // Write a word and compare the response and the read-back with the range
  // model, in which only the field counts
  task automatic model_write(input logic [11:0] addr, input string name, input logic [31:0] mask,
                             input int low, input int high, input logic [31:0] data,
                             input logic [3:0] strb, inout logic [31:0] held);
    logic   [31:0] merged;
    longint        field;
    logic          legal;
    merged = held;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) merged[8*byte_index+:8] = data[8*byte_index+:8];
    end
    field = longint'(merged & mask);
    legal = field >= low && field <= high;
    write_reg(addr, data, strb, legal ? ExpectOk : ExpectError, $sformatf(
              "%s 0x%08h, strobes %b", name, data, strb));
    if (legal) held = merged & mask;
    expect_reg(addr, held, $sformatf("%s after 0x%08h, strobes %b", name, data, strb));
  endtask

  // Range ends and past them, reserved bits around legal values, and byte
  // writes, some of which leave the merged field out of range
  task automatic check_range(input logic [11:0] addr, input string name, input logic [31:0] mask,
                             input int low, input int high, input logic [31:0] start);
    logic [31:0] held;
    logic [31:0] values[$];
    held = start;
    values = '{
        low,
        high,
        high + 1,
        ~mask | low,
        ~mask | high,
        (mask + 1) | ((low + high) / 2),
        32'hFFFF_FFFF,
        0
    };
    if (low > 0) values.push_front(low - 1);
    foreach (values[index]) model_write(addr, name, mask, low, high, values[index], 4'hF, held);
    model_write(addr, name, mask, low, high, start, 4'hF, held);
    for (int byte_index = 0; byte_index < 3; byte_index++) begin
      model_write(addr, name, mask, low, high, 32'h0, 4'(1 << byte_index), held);
      model_write(addr, name, mask, low, high, 32'hFFFF_FFFF, 4'(1 << byte_index), held);
      model_write(addr, name, mask, low, high, start, 4'hF, held);
    end
    model_write(addr, name, mask, low, high, 32'hFFFF_FFFF, 4'b0110, held);
    model_write(addr, name, mask, low, high, start, 4'hF, held);
    if (held !== start) fail($sformatf("%s not restored to 0x%08h", name, start));
  endtask

  // Isolation and tau settings of one bank, straight from the control unit's
  // outputs
  function automatic logic [31:0] bank_iso(input int bank, input int index);
    ym_bank_t settings;
    settings = u_top.u_ctrl.bank_o[bank];
    case (index)
      0: return 32'(settings.iso_e_pt);
      1: return 32'(settings.iso_g_pt);
      2: return 32'(settings.iso_tau_pt);
      3: return 32'(settings.iso_eg_cone_dr2);
      4: return 32'(settings.iso_eg_inner_dr2);
      5: return 32'(settings.iso_tau_cone_dr2);
      6: return 32'(settings.iso_tau_inner_dr2);
      7: return 32'(settings.tau_signal_dr2);
      8: return 32'(settings.tau_pi0_pt);
      9: return 32'(settings.tau_iso_rel);
      default: return {20'd0, settings.jet_cal_shift, 7'd0, settings.jet_cal_enable};
    endcase
  endfunction

  task automatic expect_active_iso(input int set, input string what);
    int active;
    active = int'(u_top.u_ctrl.bank_active_o);
    for (int index = FirstIso; index < NumBanked; index++) begin
      checks++;
      if (bank_iso(
              active, index - FirstIso
          ) !== (set < 0 ? BankedReset[index] : banked_pattern(
              set, index
          ))) begin
        fail($sformatf(
             "%s: active bank %0d holds 0x%08h at 0x%03h",
             what,
             active,
             bank_iso(
                 active, index - FirstIso
             ),
             banked_addr(
                 index
             )
             ));
      end
    end
  endtask

  task automatic wait_until(input int at);
    while (cycle < at) @(negedge clk);
    if (cycle > at) fail($sformatf("schedule missed cycle %0d", at));
  endtask

  // Place an access phase in the given cycle
  task automatic write_at(input int access_cycle, input logic [11:0] addr, input logic [31:0] data,
                          input response_e response, input string what);
    wait_until(access_cycle - 1);
    write_reg(addr, data, 4'hF, response, what);
  endtask

  task automatic expect_at(input int access_cycle, input logic [11:0] addr,
                           input logic [31:0] value, input string what);
    wait_until(access_cycle - 1);
    expect_reg(addr, value, what);
  endtask

  task automatic expect_irq(input logic value, input string what);
    repeat (3) @(negedge clk);
    if (irq !== value) fail($sformatf("%s: irq_o %b, expected %b", what, irq, value));
  endtask

  task automatic assert_reset();
    rst_n = 1'b0;
    release_cycle = 32'h3FFF_FFFF;
    monitor_on = 1'b1;
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  task automatic check_reset_map(input string what);
    for (int index = 0; index < NumPlain; index++) begin
      expect_reg(PlainAddr[index], PlainReset[index], what);
    end
    for (int index = 0; index < NumBanked; index++) begin
      expect_reg(banked_addr(index), BankedReset[index], what);
    end
    for (int link = 0; link < NumLinks; link++) begin
      for (int reason = 0; reason < NumReasons; reason++) begin
        expect_reg(drops_addr(link, reason), 32'h0, what);
      end
    end
  endtask

  task automatic write_banked(input int set, input string what);
    for (int index = 0; index < NumBanked; index++) begin
      write_reg(banked_addr(index), banked_pattern(set, index), 4'hF, ExpectOk, what);
    end
  endtask

  task automatic expect_banked(input int set, input string what);
    for (int index = 0; index < NumBanked; index++) begin
      expect_reg(banked_addr(index), banked_pattern(set, index), what);
    end
  endtask

  task automatic write_wtable(input int set, input string what);
    for (int index = 0; index < WtableWords; index++) begin
      write_reg(wtable_addr(index), wtable_pattern(set, index), 4'hF, ExpectOk, what);
    end
  endtask

  task automatic expect_wtable(input int set, input string what);
    for (int index = 0; index < WtableWords; index++) begin
      expect_reg(wtable_addr(index), wtable_pattern(set, index), what);
    end
  endtask

  task automatic write_jtable(input int set, input string what);
    for (int index = 0; index < JetCalWords; index++) begin
      write_reg(jtable_addr(index), jtable_pattern(set, index), 4'hF, ExpectOk, what);
    end
  endtask

  task automatic expect_jtable(input int set, input string what);
    for (int index = 0; index < JetCalWords; index++) begin
      expect_reg(jtable_addr(index), jtable_pattern(set, index) & JetCalWordMask, what);
    end
  endtask

  task automatic expect_counters_zero(input string what);
    for (int addr = 'h054; addr <= 'h06C; addr += 4) expect_reg(12'(addr), 32'h0, what);
    for (int link = 0; link < NumLinks; link++) begin
      for (int reason = 0; reason < NumReasons; reason++) begin
        expect_reg(drops_addr(link, reason), 32'h0, what);
      end
    end
  endtask

  // Enable, check the state before the first sync, and wait for the timer
  task automatic start_run(input int latency, input logic check_status,
                           input logic [31:0] status_running);
    int enable_cycle;
    int deadline;

    run_latency = latency;
    read_statics();
    enable_cycle = next_grid_cycle(20);
    write_at(enable_cycle, AddrCtrl, 32'h1, ExpectOk, "enable");
    timer_armed = 1'b1;

    // Check the state while enabled, before the first sync
    if (check_status) begin
      expect_reg(AddrStatus, status_running & (32'(1) << StatusActiveBank),
                 "STATUS while enabled, before the first slot_sync_i");
    end
    refuse_statics("static write while enabled, before the first sync");

    deadline = cycle + 2 * Slot;
    while (!timer_running && cycle < deadline) @(negedge clk);
    if (!timer_running) begin
      fail("no slot_sync_i seen after enable");
      return;
    end
    if (run_start != enable_cycle + (Slot - 20)) begin
      fail($sformatf(
           "timer model started at cycle %0d, not at the first sync after enable", run_start));
    end
    if (check_status) begin
      expect_at(run_start + 10, AddrStatus, status_running, "STATUS in the first active slot");
    end
    expect_statics("static register after a refused write while enabled");
  endtask

  task automatic read_statics();
    logic error;
    int   sample_cycle;
    for (int index = 0; index < NumStatic; index++) begin
      read_reg(StaticAddr[index], static_seen[index], error, sample_cycle);
      if (error !== 1'b0) fail($sformatf("read of 0x%03h returned pslverr", StaticAddr[index]));
    end
  endtask

  // Write another legal value to every static register and expect each refused
  task automatic refuse_statics(input string what);
    logic [31:0] value;
    for (int index = 0; index < NumStatic; index++) begin
      value = static_seen[index] == StaticValue[index] ? StaticReset[index] : StaticValue[index];
      write_reg(StaticAddr[index], value, 4'hF, ExpectError, what);
    end
  endtask

  task automatic expect_statics(input string what);
    for (int index = 0; index < NumStatic; index++) begin
      expect_reg(StaticAddr[index], static_seen[index], what);
    end
  endtask

  // Read SLOT_COUNT early and late in one slot and early in the next
  task automatic check_slot_edges();
    int slot;
    slot = run_slot(cycle) + 1;
    expect_at(run_start + Slot * slot + 2, AddrSlotCount, 32'(slot), "SLOT_COUNT at phase 2");
    expect_at(run_start + Slot * slot + 62, AddrSlotCount, 32'(slot), "SLOT_COUNT at phase 62");
    expect_at(run_start + Slot * (slot + 1) + 2, AddrSlotCount, 32'(slot + 1),
              "SLOT_COUNT at phase 2 of the next slot");
  endtask

  task automatic check_slot_count(input int slots);
    int slot;
    for (int count = 0; count < slots; count++) begin
      slot = run_slot(cycle) + 1;
      expect_at(run_start + Slot * slot + 30, AddrSlotCount, 32'(slot), "SLOT_COUNT at phase 30");
    end
  endtask

  task automatic inject_sync_error(input int phase);
    int at;
    at = next_run_cycle(phase);
    inject_cycle = at;
    wait_until(at + 2);
    note($sformatf("slot_sync_i pulse at phase %0d of slot %0d", run_phase(at), run_slot(at)));
  endtask

  // Disable in mid-slot and follow STATUS.busy until the last record has left
  task automatic stop_run(input logic check_status, input logic [31:0] status_idle);
    int          disable_cycle;
    int          last_slot;
    int          deadline;
    logic [31:0] data;
    logic        error;
    int          sample_cycle;
    logic        done;
    logic        late_reported;
    logic        final_sent;

    disable_cycle = next_run_cycle(20);
    last_slot = run_slot(disable_cycle);
    last_allowed_slot = last_slot;
    last_active_slot = last_slot;
    write_at(disable_cycle, AddrCtrl, 32'h0, ExpectOk, "disable");
    note($sformatf("disabled in slot %0d, its record is the last one due", last_slot));

    // Refuse static writes while disabled but busy, with the timer still running
    refuse_statics("static write while disabled and busy");
    expect_statics("static register after a refused write while busy");
    expect_reg(AddrCtrl, 32'h0, "CTRL after disable");
    check_slot_count(1);

    // A read shows STATUS as it stood in its setup phase, the cycle before
    // sample_cycle, and busy reads clear from the second cycle after the trailer
    deadline = run_start + Slot * last_slot + run_latency + RecordLength + 4 * Slot;
    done = 1'b0;
    late_reported = 1'b0;
    while (!done) begin
      read_reg(AddrStatus, data, error, sample_cycle);
      final_sent = next_record_slot > last_slot && beat == 0 && sample_cycle > last_tlast_cycle &&
          next_topn_slot > last_slot && topn_beat == 0 && sample_cycle > last_topn_tlast_cycle;
      if (error !== 1'b0 || $isunknown(data[StatusBusy])) begin
        fail($sformatf("STATUS read returned 0x%08h pslverr %b", data, error));
        done = 1'b1;
      end else if (data[StatusBusy] == 1'b0) begin
        if (!final_sent) begin
          fail($sformatf(
               "STATUS.busy clear at cycle %0d before the records of slot %0d left",
               sample_cycle,
               last_slot
               ));
        end
        done = 1'b1;
      end else if (data[StatusRunning] !== 1'b1) begin
        fail($sformatf("STATUS 0x%08h: busy without running", data));
        done = 1'b1;
      end else if (final_sent && sample_cycle >= last_tlast_cycle + 3 &&
                   sample_cycle >= last_topn_tlast_cycle + 3 && !late_reported) begin
        fail($sformatf(
             "STATUS.busy still set at cycle %0d, last record beat taken at cycle %0d",
             sample_cycle,
             last_tlast_cycle
             ));
        late_reported = 1'b1;
      end
      if (!done && cycle > deadline) begin
        fail("STATUS.busy never cleared");
        done = 1'b1;
      end
    end
    if (next_record_slot != last_slot + 1) begin
      fail($sformatf("%0d records of the %0d active slots left", next_record_slot, last_slot + 1));
    end
    if (next_topn_slot != last_slot + 1) begin
      fail($sformatf("%0d top-N records of the %0d active slots left", next_topn_slot, last_slot + 1
           ));
    end
    timer_running = 1'b0;
    last_allowed_slot = -1;
    if (check_status) expect_reg(AddrStatus, status_idle, "STATUS after the last record");
    note($sformatf(
         "%0d records and %0d top-N records left, STATUS.busy cleared",
         next_record_slot,
         next_topn_slot
         ));
  endtask

  // Place COUNTER_CLEAR in the cycle of the read-out's SILENT reports, which
  // the counters must keep. The report cycle is taken from the control unit's
  // drop port and repeats one slot later.
  task automatic clear_with_silent_reports();
    int report_cycle;
    int deadline;
    report_cycle = -1;
    deadline = cycle + 2 * Slot;
    while (report_cycle < 0 && cycle < deadline) begin
      @(negedge clk);
      for (int port = 0; port < NumAlignDrops; port++) begin
        if (u_top.u_ctrl.drop_i[port].valid === 1'b1 &&
            u_top.u_ctrl.drop_i[port].reason == ReasonSilent) begin
          report_cycle = cycle;
        end
      end
    end
    if (report_cycle < 0) begin
      fail("no SILENT report seen in two slots");
      return;
    end
    write_at(report_cycle + Slot, AddrCounterClear, 32'h1, ExpectOk, "COUNTER_CLEAR at a read-out");
    // Read once the report has passed the counter pipeline, before the next one
    repeat (4) @(negedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      expect_reg(drops_addr(link, ReasonSilent), 32'h1,
                 "SILENT reported in the cycle of the clear");
    end
  endtask

  initial begin
    logic [31:0] data;
    logic        error;
    int          sample_cycle;
    int          last_slot;
    logic [31:0] static_now   [NumStatic];

    cascade_in  = '0;
    paddr       = '0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    rec_tready  = 1'b1;
    topn_tready = 1'b1;

    // Reset ahead of the first clock edge and try an access while in reset
    note("reset: ports idle in reset, first access right after it");
    #1 assert_reset();
    repeat (3) @(negedge clk);
    psel  = 1'b1;
    paddr = AddrId;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (ResetHold) @(negedge clk);
    release_reset();
    repeat (ResetSyncCycles) @(negedge clk);
    expect_reg(AddrId, IdValue, "first access after reset");

    note("reset values of every register");
    check_reset_map("reset value");

    // Probe unmapped addresses
    note("unmapped addresses");
    write_reg(wtable_addr(0), 32'h1234_5678, 4'hF, ExpectOk, "WTABLE[0]");
    write_reg(jtable_addr(0), 32'hFEDC_BA98, 4'hF, ExpectOk, "JET_CAL[0]");
    for (int index = 0; index < NumUnmapped; index++) begin
      expect_reg(UnmappedAddr[index], 32'h0, "unmapped read");
      write_reg(UnmappedAddr[index], 32'hFFFF_FFFF, 4'hF, ExpectError, "unmapped write");
      expect_reg(UnmappedAddr[index], 32'h0, "unmapped read after a write");
    end
    check_reset_map("after unmapped writes");
    expect_reg(wtable_addr(0), 32'h1234_5678, "WTABLE[0] after unmapped writes");
    expect_reg(jtable_addr(0), 32'h0EDC_0A98, "JET_CAL[0] after unmapped writes");

    // Check each access type
    note("access types: RO, RW, W1C, WO");
    for (int index = 0; index < NumReadOnly; index++) begin
      read_reg(ReadOnlyAddr[index], data, error, sample_cycle);
      write_reg(ReadOnlyAddr[index], ~data, 4'hF, ExpectAny, "read-only write");
      expect_reg(ReadOnlyAddr[index], data, "read-only register after a write");
    end
    write_reg(AddrIrqMask, 32'hFFFF_FFFF, 4'hF, ExpectOk, "IRQ_MASK all ones");
    expect_reg(AddrIrqMask, IrqAll, "IRQ_MASK after all ones");
    write_reg(AddrIrqMask, (32'(1) << IrqTopnCut) | (32'(1) << IrqTopnDrop), 4'hF, ExpectOk,
              "IRQ_MASK topn_cut and topn_drop");
    expect_reg(AddrIrqMask, 32'hC0, "IRQ_MASK topn_cut and topn_drop");
    expect_irq(1'b0, "top-N bits unmasked, no status bit");
    write_read_back(AddrIrqMask, 32'h3F, "IRQ_MASK");
    write_read_back(AddrIrqMask, 32'h15, "IRQ_MASK");
    expect_irq(1'b0, "mask set, no status bit");
    write_read_back(AddrIrqMask, 32'h0, "IRQ_MASK");
    write_read_back(AddrCtrl, 32'h1, "CTRL");
    write_read_back(AddrCtrl, 32'h0, "CTRL");
    write_reg(AddrIrqStatus, IrqAll, 4'hF, ExpectOk, "IRQ_STATUS write one when clear");
    expect_reg(AddrIrqStatus, 32'h0, "IRQ_STATUS is write-one-to-clear");
    write_reg(AddrCounterClear, 32'h1, 4'hF, ExpectOk, "COUNTER_CLEAR");
    expect_reg(AddrCounterClear, 32'h0, "COUNTER_CLEAR is write-only");
    expect_reg(AddrStatus, 32'h0, "STATUS after the access type checks");

    // Write every static and banked register while idle
    note("static and banked registers written while idle");
    for (int index = 0; index < NumStatic; index++) begin
      write_reg(StaticAddr[index], StaticValue[index], 4'hF, ExpectOk, "static write while idle");
      expect_reg(StaticAddr[index], StaticValue[index], "static register");
    end
    for (int index = 0; index < NumStatic; index++) begin
      write_reg(StaticAddr[index], StaticReset[index], 4'hF, ExpectOk, "static write while idle");
      expect_reg(StaticAddr[index], StaticReset[index], "static register restored");
    end
    write_banked(0, "banked write while idle");
    expect_banked(0, "banked read-back");

    // Write with partial byte strobes
    note("byte strobes");
    write_reg(AddrIrqMask, IrqAll, 4'b0000, ExpectOk, "IRQ_MASK, no strobe");
    expect_reg(AddrIrqMask, 32'h0, "IRQ_MASK after a write with no strobe");
    write_reg(AddrIrqMask, IrqAll, 4'b0001, ExpectOk, "IRQ_MASK, byte 0");
    expect_reg(AddrIrqMask, IrqAll, "IRQ_MASK after byte 0");
    write_reg(AddrIrqMask, 32'h0, 4'b1110, ExpectOk, "IRQ_MASK, bytes 1 to 3");
    expect_reg(AddrIrqMask, IrqAll, "IRQ_MASK after bytes 1 to 3");
    write_reg(AddrIrqMask, 32'h0, 4'b0001, ExpectOk, "IRQ_MASK, byte 0");
    expect_reg(AddrIrqMask, 32'h0, "IRQ_MASK after byte 0");
    write_reg(AddrLinkId, 32'h0003_FFFF, 4'b0001, ExpectOk, "LINK_ID, byte 0");
    expect_reg(AddrLinkId, 32'h0002_C6FF, "LINK_ID after byte 0");
    write_reg(AddrLinkId, 32'h0003_0000, 4'b0100, ExpectOk, "LINK_ID, byte 2");
    expect_reg(AddrLinkId, 32'h0003_C6FF, "LINK_ID after byte 2");
    write_reg(AddrLinkId, 32'h0000_0000, 4'b0010, ExpectOk, "LINK_ID, byte 1");
    expect_reg(AddrLinkId, 32'h0003_00FF, "LINK_ID after byte 1");
    write_reg(AddrLinkId, LinkIdReset, 4'hF, ExpectOk, "LINK_ID");
    write_reg(AddrLatency, 32'h0000_0190, 4'b0001, ExpectOk, "LATENCY, byte 0");
    expect_reg(AddrLatency, 32'd400, "LATENCY after byte 0");
    write_reg(AddrLatency, 32'h0000_0000, 4'b0010, ExpectError, "LATENCY byte 1 giving 144");
    expect_reg(AddrLatency, 32'd400, "LATENCY after a refused byte write");
    write_reg(AddrLatency, 32'd384, 4'hF, ExpectOk, "LATENCY");
    write_reg(AddrZoneEta01, 32'h0000_0123, 4'b0011, ExpectOk, "ZONE_ETA01, bytes 0 and 1");
    data = banked_pattern(0, 10);
    expect_reg(AddrZoneEta01, {data[31:16], 16'h0123}, "ZONE_ETA01, bytes 0 and 1");
    write_reg(AddrZoneEta01, 32'h0456_0000, 4'b1100, ExpectOk, "ZONE_ETA01, bytes 2 and 3");
    expect_reg(AddrZoneEta01, 32'h0456_0123, "ZONE_ETA01, bytes 2 and 3");
    write_reg(wtable_addr(3), 32'hAABB_CCDD, 4'hF, ExpectOk, "WTABLE[3]");
    write_reg(wtable_addr(3), 32'h1122_3344, 4'b0101, ExpectOk, "WTABLE[3], bytes 0 and 2");
    expect_reg(wtable_addr(3), 32'hAA22_CC44, "WTABLE[3] after bytes 0 and 2");
    write_reg(jtable_addr(3), 32'hAABB_CCDD, 4'hF, ExpectOk, "JET_CAL[3]");
    expect_reg(jtable_addr(3), 32'h0ABB_0CDD, "JET_CAL[3] with its reserved bits dropped");
    write_reg(jtable_addr(3), 32'h1122_3344, 4'b0101, ExpectOk, "JET_CAL[3], bytes 0 and 2");
    expect_reg(jtable_addr(3), 32'h0A22_0C44, "JET_CAL[3] after bytes 0 and 2");
    write_reg(jtable_addr(3), 32'hFFFF_FFFF, 4'b1010, ExpectOk, "JET_CAL[3], bytes 1 and 3");
    expect_reg(jtable_addr(3), 32'h0F22_0F44, "JET_CAL[3] after bytes 1 and 3");
    write_reg(AddrJetCalCtrl, 32'hFFFF_FFFF, 4'b0010, ExpectOk, "JET_CAL_CTRL, byte 1");
    data = banked_pattern(0, NumBanked - 1);
    expect_reg(AddrJetCalCtrl, (data & 32'hFF) | 32'h0F00, "JET_CAL_CTRL after byte 1");
    write_reg(AddrJetCalCtrl, data, 4'hF, ExpectOk, "JET_CAL_CTRL");

    // Vary pprot, which is ignored
    note("pprot ignored");
    for (int prot = 0; prot < 8; prot++) begin
      apb_transfer(1'b1, AddrIrqMask, 32'(prot), 4'hF, 3'(prot), data, error, sample_cycle);
      if (error !== 1'b0) fail($sformatf("IRQ_MASK write with pprot %0d returned pslverr", prot));
      apb_transfer(1'b0, AddrIrqMask, '0, '0, 3'(7 - prot), data, error, sample_cycle);
      if (error !== 1'b0 || data !== 32'(prot)) begin
        fail($sformatf(
             "IRQ_MASK read with pprot %0d: 0x%08h pslverr %b, expected 0x%08h",
             7 - prot,
             data,
             error,
             prot
             ));
      end
    end
    write_reg(AddrIrqMask, 32'h0, 4'hF, ExpectOk, "IRQ_MASK");

    // Refuse values outside each range and accept the limits
    note("static ranges");
    write_reg(AddrLatency, 32'd0, 4'hF, ExpectError, "LATENCY 0");
    write_reg(AddrLatency, 32'd511, 4'hF, ExpectError, "LATENCY 511");
    write_reg(AddrLatency, 32'd351, 4'hF, ExpectError, "LATENCY 351");
    expect_reg(AddrLatency, 32'd384, "LATENCY after 351");
    write_reg(AddrLatency, 32'd509, 4'hF, ExpectError, "LATENCY 509");
    expect_reg(AddrLatency, 32'd384, "LATENCY after 509");
    write_read_back(AddrLatency, 32'd352, "LATENCY 352");
    write_read_back(AddrLatency, 32'd508, "LATENCY 508");
    write_reg(AddrLatency, 32'd384, 4'hF, ExpectOk, "LATENCY 384");
    write_reg(AddrCascadeWindow, 32'd63, 4'hF, ExpectError, "CASCADE_WINDOW 63");
    write_reg(AddrCascadeWindow, 32'd36, 4'hF, ExpectError, "CASCADE_WINDOW 36");
    write_reg(AddrCascadeWindow, 32'd47, 4'hF, ExpectError, "CASCADE_WINDOW 47");
    expect_reg(AddrCascadeWindow, 32'd32, "CASCADE_WINDOW after 36 and 47");
    write_read_back(AddrCascadeWindow, 32'd35, "CASCADE_WINDOW 35");
    write_read_back(AddrCascadeWindow, 32'd0, "CASCADE_WINDOW 0");
    write_reg(AddrCascadeWindow, 32'd32, 4'hF, ExpectOk, "CASCADE_WINDOW 32");
    write_reg(AddrRelock, 32'd0, 4'hF, ExpectError, "RELOCK 0");
    expect_reg(AddrRelock, 32'd4, "RELOCK after 0");
    write_read_back(AddrRelock, 32'd1, "RELOCK 1");
    write_read_back(AddrRelock, 32'd255, "RELOCK 255");
    write_reg(AddrRelock, 32'd4, 4'hF, ExpectOk, "RELOCK 4");
    write_reg(AddrTimeout, 32'd0, 4'hF, ExpectError, "TIMEOUT 0");
    expect_reg(AddrTimeout, 32'd16, "TIMEOUT after 0");
    write_read_back(AddrTimeout, 32'd1, "TIMEOUT 1");
    write_read_back(AddrTimeout, 32'd255, "TIMEOUT 255");
    write_reg(AddrTimeout, 32'd16, 4'hF, ExpectOk, "TIMEOUT 16");
    note("jet setting ranges");
    expect_reg(AddrJetSeedPt, banked_pattern(0, 13), "JET_SEED_PT before the range checks");
    write_reg(AddrJetSeedPt, 32'd0, 4'hF, ExpectError, "JET_SEED_PT 0");
    write_reg(AddrJetSeedPt, 32'd16384, 4'hF, ExpectError, "JET_SEED_PT 16384");
    expect_reg(AddrJetSeedPt, banked_pattern(0, 13), "JET_SEED_PT after 0 and 16384");
    write_read_back(AddrJetSeedPt, 32'd1, "JET_SEED_PT 1");
    write_read_back(AddrJetSeedPt, JetSeedMax, "JET_SEED_PT 16383");
    write_reg(AddrJetSeedPt, 32'h0000_0000, 4'b0001, ExpectOk, "JET_SEED_PT byte 0 giving 16128");
    expect_reg(AddrJetSeedPt, 32'd16128, "JET_SEED_PT after byte 0");
    write_reg(AddrJetConeDr2, 32'd0, 4'hF, ExpectError, "JET_CONE_DR2 0");
    write_reg(AddrJetConeDr2, JetConeMax + 1, 4'hF, ExpectError, "JET_CONE_DR2 261122");
    expect_reg(AddrJetConeDr2, banked_pattern(0, 14), "JET_CONE_DR2 after 0 and 261122");
    write_read_back(AddrJetConeDr2, 32'd1, "JET_CONE_DR2 1");
    write_read_back(AddrJetConeDr2, JetConeMax, "JET_CONE_DR2 261121");
    write_reg(AddrJetConeDr2, 32'h0000_FF00, 4'b0010, ExpectError,
              "JET_CONE_DR2 byte 1 giving 261889");
    expect_reg(AddrJetConeDr2, JetConeMax, "JET_CONE_DR2 after a refused byte write");

    // Check the tau settings at their range edges
    note("tau setting ranges");
    expect_reg(AddrTauSignalDr2, banked_pattern(0, FirstTau),
               "TAU_SIGNAL_DR2 before the range checks");
    write_reg(AddrTauSignalDr2, 32'd0, 4'hF, ExpectError, "TAU_SIGNAL_DR2 0");
    write_reg(AddrTauSignalDr2, JetConeMax + 1, 4'hF, ExpectError, "TAU_SIGNAL_DR2 261122");
    expect_reg(AddrTauSignalDr2, banked_pattern(0, FirstTau), "TAU_SIGNAL_DR2 after 0 and 261122");
    write_read_back(AddrTauSignalDr2, 32'd1, "TAU_SIGNAL_DR2 1");
    write_read_back(AddrTauSignalDr2, JetConeMax, "TAU_SIGNAL_DR2 261121");
    write_reg(AddrTauPi0Pt, 32'd0, 4'hF, ExpectError, "TAU_PI0_PT 0");
    write_reg(AddrTauPi0Pt, TauPi0PtMax + 1, 4'hF, ExpectError, "TAU_PI0_PT 16384");
    expect_reg(AddrTauPi0Pt, banked_pattern(0, FirstTau + 1), "TAU_PI0_PT after 0 and 16384");
    write_read_back(AddrTauPi0Pt, 32'd1, "TAU_PI0_PT 1");
    write_read_back(AddrTauPi0Pt, TauPi0PtMax, "TAU_PI0_PT 16383");
    for (int value = 0; value <= TauIsoRelMax; value++) begin
      write_read_back(AddrTauIsoRel, 32'(value), $sformatf("TAU_ISO_REL %0d", value));
    end
    write_reg(AddrTauIsoRel, 32'hFFFF_FF00, 4'hF, ExpectOk, "TAU_ISO_REL reserved bits");
    expect_reg(AddrTauIsoRel, 32'h0, "TAU_ISO_REL after reserved bits");
    write_reg(AddrTauSignalDr2, banked_pattern(0, FirstTau), 4'hF, ExpectOk, "TAU_SIGNAL_DR2");
    write_reg(AddrTauPi0Pt, banked_pattern(0, FirstTau + 1), 4'hF, ExpectOk, "TAU_PI0_PT");
    write_reg(AddrTauIsoRel, banked_pattern(0, FirstTau + 2), 4'hF, ExpectOk, "TAU_ISO_REL");

    // Every ranged register, reserved bits included
    note("ranges, reserved bits and byte writes of every ranged register");
    check_range(AddrLatency, "LATENCY", 32'h1FF, 352, 508, 32'd384);
    check_range(AddrRelock, "RELOCK", 32'hFF, 1, 255, 32'd4);
    check_range(AddrTimeout, "TIMEOUT", 32'hFF, 1, 255, 32'd16);
    check_range(AddrCascadeWindow, "CASCADE_WINDOW", 32'h3F, 0, 35, 32'd32);
    write_reg(AddrJetSeedPt, banked_pattern(0, 13), 4'hF, ExpectOk, "JET_SEED_PT");
    write_reg(AddrJetConeDr2, banked_pattern(0, 14), 4'hF, ExpectOk, "JET_CONE_DR2");
    for (int index = 0; index < NumBanked; index++) begin
      if (BankedLow[index] >= 0) begin
        check_range(banked_addr(index), $sformatf("banked 0x%03h", banked_addr(index)),
                    BankedMask[index], BankedLow[index],
                    BankedMask[index] > JetConeMax ? JetConeMax : BankedMask[index], banked_pattern(
                    0, index));
      end
    end

    // The HT jet settings have no range, and reserved bits are dropped
    note("HT jet settings take every value");
    write_read_back(AddrHtJetPt, 32'd0, "HT_JET_PT 0");
    write_reg(AddrHtJetPt, 32'hFFFF_FFFF, 4'hF, ExpectOk, "HT_JET_PT all ones");
    expect_reg(AddrHtJetPt, 32'h001F_FFFF, "HT_JET_PT after all ones");
    write_reg(AddrHtJetPt, 32'h0000_0000, 4'b0100, ExpectOk, "HT_JET_PT byte 2");
    expect_reg(AddrHtJetPt, 32'h0000_FFFF, "HT_JET_PT after byte 2");
    write_read_back(AddrHtJetEta, 32'd0, "HT_JET_ETA 0");
    write_reg(AddrHtJetEta, 32'hFFFF_FFFF, 4'hF, ExpectOk, "HT_JET_ETA all ones");
    expect_reg(AddrHtJetEta, 32'h0000_07FF, "HT_JET_ETA after all ones");
    write_reg(AddrHtJetEta, 32'h0000_0800, 4'hF, ExpectOk, "HT_JET_ETA reserved bit 11");
    expect_reg(AddrHtJetEta, 32'h0, "HT_JET_ETA after reserved bit 11");
    note("JET_CAL_CTRL takes every value");
    for (int value = 0; value < 32; value++) begin
      data = 32'($urandom()) & ~32'h0000_0F01 | 32'(value % 2) | (32'(value / 2) << 8);
      write_reg(AddrJetCalCtrl, data, 4'hF, ExpectOk, "JET_CAL_CTRL");
      expect_reg(AddrJetCalCtrl, data & 32'h0000_0F01, "JET_CAL_CTRL read back");
    end
    for (int index = 0; index < NumBanked; index++) begin
      write_reg(banked_addr(index), BankedReset[index], 4'hF, ExpectOk, "banked restore");
    end
    check_reset_map("after the idle register checks");

    // Pulse slot_sync_i while disabled
    note("slot timer: slot_sync_i while disabled");
    sync_base = cycle + 5;
    sync_on   = 1'b1;
    repeat (3 * Slot) @(negedge clk);
    expect_reg(AddrStatus, 32'h0, "STATUS with slot_sync_i while disabled");
    expect_reg(AddrSlotCount, 32'h0, "SLOT_COUNT with slot_sync_i while disabled");
    expect_reg(AddrSyncErrors, 32'h0, "SYNC_ERRORS with slot_sync_i while disabled");

    // Run A: check the timer, records, sync errors and a commit while running
    note("run A: timer started by the first slot_sync_i after enable");
    start_run(384, 1'b1, 32'h5);
    check_slot_count(4);
    check_slot_edges();
    refuse_statics("static write while enabled and busy");
    expect_statics("static register after a refused write while enabled and busy");

    note("run A: banked registers and weight table written to the staging bank");
    write_banked(1, "banked write while running");
    expect_banked(1, "banked read-back while running");
    write_wtable(1, "WTABLE write while running");
    expect_wtable(1, "WTABLE read-back while running");
    write_jtable(1, "JET_CAL write while running");
    expect_jtable(1, "JET_CAL read-back while running");

    note("run A: sync error, IRQ_STATUS, IRQ_MASK and irq_o");
    if (records_seen == 0) fail("no record left in the first slots of run A");
    inject_sync_error(58);
    expect_reg(AddrSyncErrors, 32'd1, "SYNC_ERRORS after one wrong-phase sync");
    expect_reg(AddrIrqStatus, 32'h1, "IRQ_STATUS after one wrong-phase sync");
    write_reg(AddrIrqStatus, 32'h1, 4'b0000, ExpectOk, "IRQ_STATUS write one with no strobe");
    expect_reg(AddrIrqStatus, 32'h1, "IRQ_STATUS after a write with no strobe");
    expect_irq(1'b0, "sync error with IRQ_MASK clear");
    write_reg(AddrIrqMask, 32'h1, 4'hF, ExpectOk, "IRQ_MASK sync_error");
    expect_irq(1'b1, "sync error with IRQ_MASK set");
    write_reg(AddrIrqMask, 32'hFE, 4'hF, ExpectOk, "IRQ_MASK other bits");
    expect_irq(1'b0, "sync error with only other IRQ_MASK bits");
    write_reg(AddrIrqMask, 32'h1, 4'hF, ExpectOk, "IRQ_MASK sync_error");
    write_reg(AddrIrqStatus, 32'hFE, 4'hF, ExpectOk, "IRQ_STATUS write zero to bit 0");
    expect_reg(AddrIrqStatus, 32'h1, "IRQ_STATUS after writing zero to the set bit");
    expect_irq(1'b1, "sync error still set");
    write_reg(AddrIrqStatus, 32'h1, 4'hF, ExpectOk, "IRQ_STATUS clear");
    expect_reg(AddrIrqStatus, 32'h0, "IRQ_STATUS after write-one-to-clear");
    expect_irq(1'b0, "sync error cleared");
    inject_sync_error(61);
    expect_irq(1'b1, "second sync error with IRQ_MASK set");
    expect_reg(AddrSyncErrors, 32'd2, "SYNC_ERRORS after two wrong-phase syncs");
    if (sync_error_count != 2) fail("testbench counted the wrong number of sync errors");
    check_slot_count(2);
    write_reg(AddrIrqStatus, 32'h1, 4'hF, ExpectOk, "IRQ_STATUS clear");
    write_reg(AddrIrqMask, 32'h0, 4'hF, ExpectOk, "IRQ_MASK");
    expect_irq(1'b0, "sync error cleared");

    note("run A: COMMIT while running makes the switch pending");
    write_reg(AddrCommit, 32'h1234, 4'hF, ExpectOk, "COMMIT");
    expect_reg(AddrStatus, 32'h15, "STATUS after COMMIT");
    expect_reg(AddrCommit, 32'h0, "COMMIT is write-only");
    write_reg(AddrTrkCut, 32'h0000_0055, 4'hF, ExpectError, "banked write while pending");
    write_reg(AddrZoneEta01, 32'h0, 4'b0011, ExpectError, "banked byte write while pending");
    write_reg(AddrJetSeedPt, 32'd300, 4'hF, ExpectError, "JET_SEED_PT write while pending");
    write_reg(AddrJetConeDr2, 32'd300, 4'hF, ExpectError, "JET_CONE_DR2 write while pending");
    for (int index = FirstIso; index < NumBanked; index++) begin
      write_reg(banked_addr(index), BankedReset[index], 4'hF, ExpectError,
                "isolation or tau setting write while pending");
      write_reg(banked_addr(index), 32'h0000_0001, 4'b0001, ExpectError,
                "isolation or tau setting byte write while pending");
    end
    expect_active_iso(-1, "isolation and tau settings while the switch is pending");
    expect_banked(1, "banked read-back after refused writes");
    write_reg(wtable_addr(5), 32'hDEAD_BEEF, 4'hF, ExpectError, "WTABLE write while pending");
    write_reg(wtable_addr(200), 32'h0, 4'b1000, ExpectError, "WTABLE byte write while pending");
    read_reg(wtable_addr(5), data, error, sample_cycle);
    if (error !== 1'b1 || data !== 32'h0) begin
      fail($sformatf(
           "WTABLE read while pending returned 0x%08h pslverr %b, expected 0 and 1", data, error));
    end
    write_reg(jtable_addr(5), 32'hDEAD_BEEF, 4'hF, ExpectError, "JET_CAL write while pending");
    write_reg(jtable_addr(255), 32'h0, 4'b0100, ExpectError, "JET_CAL byte write while pending");
    read_reg(jtable_addr(5), data, error, sample_cycle);
    if (error !== 1'b1 || data !== 32'h0) begin
      fail($sformatf(
           "JET_CAL read while pending returned 0x%08h pslverr %b, expected 0 and 1", data, error));
    end
    write_reg(AddrCommit, 32'h1235, 4'hF, ExpectError, "COMMIT while pending");
    expect_reg(AddrStatus, 32'h15, "STATUS after the refused writes");

    note("run A: disable, records of active slots still leave");
    stop_run(1'b1, 32'(1) << StatusActiveBank);
    expect_active_iso(1, "isolation and tau settings after the switch");
    last_slot = last_active_slot;
    for (int index = 0; index < NumBanked; index++) begin
      expect_reg(banked_addr(index), BankedReset[index], "staging bank after the switch");
    end
    expect_reg(AddrIrqStatus, 32'h0, "IRQ_STATUS after run A");
    expect_reg(AddrSyncErrors, 32'd2, "SYNC_ERRORS after run A");
    for (int addr = 'h058; addr <= 'h06C; addr += 4) expect_reg(12'(addr), 32'h0, "run A counters");
    for (int link = 0; link < NumLinks; link++) begin
      for (int reason = 0; reason < NumReasons; reason++) begin
        expect_reg(drops_addr(link, reason), reason == ReasonSilent ? 32'(last_slot + 1) : 32'h0,
                   "DROPS after run A");
      end
    end
    write_reg(AddrCounterClear, 32'h0, 4'hF, ExpectOk, "COUNTER_CLEAR zero");
    expect_reg(AddrSyncErrors, 32'd2, "SYNC_ERRORS after writing zero to COUNTER_CLEAR");
    write_reg(AddrCounterClear, 32'h1, 4'b0000, ExpectOk, "COUNTER_CLEAR with no strobe");
    expect_reg(AddrSyncErrors, 32'd2, "SYNC_ERRORS after COUNTER_CLEAR with no strobe");
    write_reg(AddrCounterClear, 32'h1, 4'hF, ExpectOk, "COUNTER_CLEAR");
    expect_counters_zero("after COUNTER_CLEAR");

    note("run A: static registers accepted after busy cleared");
    write_reg(AddrTimeout, 32'd50, 4'hF, ExpectOk, "static write when idle again");
    expect_reg(AddrTimeout, 32'd50, "TIMEOUT");
    write_reg(AddrTimeout, 32'd16, 4'hF, ExpectOk, "TIMEOUT");

    // Run B: realign on a shifted sync grid and commit back to the first bank
    note("run B: realign on a shifted slot_sync_i");
    sync_base = sync_base + 17;
    start_run(384, 1'b1, 32'hD);
    check_slot_count(2);
    write_banked(2, "banked write in run B");
    expect_banked(2, "banked read-back in run B");
    write_wtable(2, "WTABLE write in run B");
    expect_wtable(2, "WTABLE read-back in run B");
    write_jtable(2, "JET_CAL write in run B");
    expect_jtable(2, "JET_CAL read-back in run B");
    write_reg(AddrCommit, 32'h0042, 4'hF, ExpectOk, "COMMIT");
    expect_reg(AddrStatus, 32'h1D, "STATUS after COMMIT in run B");
    note("run B: COUNTER_CLEAR in the cycle of the SILENT reports keeps them");
    clear_with_silent_reports();
    stop_run(1'b1, 32'h0);
    note("run B: first bank back in staging, refused writes left it unchanged");
    expect_banked(1, "staging bank after the second switch");
    expect_wtable(1, "WTABLE staging bank after the second switch");
    expect_jtable(1, "JET_CAL staging bank after the second switch");

    // Run at the latency limits
    note("run C: LATENCY 352");
    write_reg(AddrLatency, 32'd352, 4'hF, ExpectOk, "LATENCY 352");
    start_run(352, 1'b1, 32'h5);
    check_slot_count(3);
    stop_run(1'b1, 32'h0);
    note("run D: LATENCY 508");
    write_reg(AddrLatency, 32'd508, 4'hF, ExpectOk, "LATENCY 508");
    start_run(508, 1'b1, 32'h5);
    check_slot_count(2);
    stop_run(1'b1, 32'h0);

    // No slot of runs A to D may trip the watchdog
    note("no watchdog clear in runs A to D");
    expect_reg(AddrWatchdogCount, 32'h0, "WATCHDOG_COUNT after runs A to D");
    read_reg(AddrIrqStatus, data, error, sample_cycle);
    checks++;
    if (error !== 1'b0 || data[IrqWatchdog] !== 1'b0) begin
      fail($sformatf("IRQ_STATUS 0x%08h after runs A to D, watchdog bit set", data));
    end

    // Run E: reset while records are being sent
    note("run E: every register away from its reset value");
    for (int index = 0; index < NumStatic; index++) static_now[index] = StaticValue[index];
    static_now[1] = 32'h21;
    static_now[2] = 32'h3FFF8;
    static_now[3] = 32'h0;
    for (int index = 0; index < NumStatic; index++) begin
      write_reg(StaticAddr[index], static_now[index], 4'hF, ExpectOk, "static write before run E");
      expect_reg(StaticAddr[index], static_now[index], "static register before run E");
    end
    write_banked(3, "banked write before run E");
    write_reg(AddrIrqMask, IrqAll, 4'hF, ExpectOk, "IRQ_MASK");
    frames_on = 1'b1;
    start_run(static_now[0], 1'b0, 32'h0);
    inject_sync_error(40);
    expect_irq(1'b1, "sync error before the reset");
    while (records_seen == 0 || next_record_slot < 3) @(negedge clk);
    while (beat != 20) @(negedge clk);
    note("run E: reset asserted on beat 20 of a record");
    assert_reset();
    frames_on = 1'b0;
    repeat (ResetHold) @(negedge clk);
    release_reset();
    repeat (ResetSyncCycles) @(negedge clk);
    write_reg(AddrIrqMask, 32'hAA, 4'hF, ExpectOk, "first access after a reset in mid-traffic");
    expect_reg(AddrIrqMask, 32'hAA, "IRQ_MASK written in the first cycle after reset");
    write_reg(AddrIrqMask, 32'h0, 4'hF, ExpectOk, "IRQ_MASK");
    check_reset_map("reset value after a reset in mid-traffic");
    timer_running = 1'b0;
    note("run E: record port idle after the reset");
    repeat (IdleCheckCycles) @(negedge clk);
    expect_reg(AddrStatus, 32'h0, "STATUS long after the reset");

    note($sformatf(
         "%0d register checks, %0d records and %0d top-N records checked",
         checks,
         records_seen,
         topn_records
         ));
    if (topn_records == 0) fail("no top-N record seen");
    if (errors != 0) $fatal(1, "tb_ym_top_regs: %0d errors", errors);
    $display("PASS tb_ym_top_regs");
    $finish;
  end

endmodule
