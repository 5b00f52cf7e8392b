// Control unit test

module tb_ym_ctrl;
  import ym_pkg::*;

  localparam int MaxCycles = 900000;
  localparam int RecordCycles = 55;
  localparam int TopnRecordCycles = 18;
  localparam int TopnLead = 74;
  localparam int EventBase = 100;
  localparam int SyncOffset = 17;
  localparam int CounterMax = 65535;
  localparam int WtableWords = 256;
  localparam int ClearDelays[6] = '{1, 2, 3, 4, 5, 6};
  localparam int StaleDelay = 5;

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
  localparam logic [11:0] AddrChainPos = 12'h02C;
  localparam logic [11:0] AddrCascadeWindow = 12'h03C;
  localparam logic [11:0] AddrSlotCount = 12'h050;
  localparam logic [11:0] AddrSyncErrors = 12'h054;
  localparam logic [11:0] AddrRecordDrops = 12'h058;
  localparam logic [11:0] AddrRecordCuts = 12'h05C;
  localparam logic [11:0] AddrCascadeDiscards = 12'h060;
  localparam logic [11:0] AddrWatchdogCount = 12'h064;
  localparam logic [11:0] AddrTopnCuts = 12'h068;
  localparam logic [11:0] AddrTopnDrops = 12'h06C;
  localparam logic [11:0] AddrTrkCut = 12'h100;
  localparam logic [11:0] AddrMinDr2 = 12'h124;
  localparam logic [11:0] AddrZoneEta01 = 12'h128;
  localparam logic [11:0] AddrJetSeedPt = 12'h134;
  localparam logic [11:0] AddrJetConeDr2 = 12'h138;
  localparam logic [11:0] AddrHtJetPt = 12'h13C;
  localparam logic [11:0] AddrCommit = 12'h140;
  localparam logic [11:0] AddrHtJetEta = 12'h144;
  localparam logic [11:0] AddrIsoEPt = 12'h148;
  localparam logic [11:0] AddrIsoGPt = 12'h14C;
  localparam logic [11:0] AddrIsoTauPt = 12'h150;
  localparam logic [11:0] AddrIsoEgConeDr2 = 12'h154;
  localparam logic [11:0] AddrIsoEgInnerDr2 = 12'h158;
  localparam logic [11:0] AddrIsoTauConeDr2 = 12'h15C;
  localparam logic [11:0] AddrIsoTauInnerDr2 = 12'h160;
  localparam logic [11:0] AddrJetCalCtrl = 12'h170;
  localparam logic [11:0] AddrDrops = 12'h400;
  localparam logic [11:0] AddrWtable = 12'h800;
  localparam logic [11:0] AddrJetCal = 12'hC00;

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
  localparam int IrqWatchdog = 5;
  localparam int IrqTopnCut = 6;
  localparam int IrqTopnDrop = 7;

  localparam logic [31:0] IdValue = 32'h594D_0107;
  localparam int JetSeedMax = 16383;
  localparam int JetConeMax = 261121;
  localparam int HtJetPtReset = 120;
  localparam int HtJetEtaReset = 2047;
  localparam logic [31:0] HtJetPtMask = 32'h1F_FFFF;
  localparam logic [31:0] HtJetEtaMask = 32'h7FF;

  // Jet calibration: JET_CAL_CTRL fields and the bus view of a table word
  localparam logic [31:0] JetCalCtrlReset = 32'h0000_0500;
  localparam logic [31:0] JetCalCtrlMask = 32'h0000_0F01;
  localparam logic [31:0] JetCalWordMask = 32'h0FFF_0FFF;
  localparam int JetCalWords = 256;

  // Isolation settings: thresholds, then cone and inner bounds
  localparam int NumIso = 7;
  localparam logic [11:0] IsoAddr[NumIso] = '{
      12'h148,
      12'h14C,
      12'h150,
      12'h154,
      12'h158,
      12'h15C,
      12'h160
  };
  localparam string IsoName[NumIso] = '{
      "ISO_E_PT",
      "ISO_G_PT",
      "ISO_TAU_PT",
      "ISO_EG_CONE_DR2",
      "ISO_EG_INNER_DR2",
      "ISO_TAU_CONE_DR2",
      "ISO_TAU_INNER_DR2"
  };
  localparam logic [31:0] IsoMask[NumIso] = '{
      32'h3FFF,
      32'h3FFF,
      32'h3FFF,
      32'h3FFFF,
      32'h3FFFF,
      32'h3FFFF,
      32'h3FFFF
  };
  localparam int IsoLow[NumIso] = '{1, 1, 1, 1, 0, 1, 0};
  localparam int IsoHigh[NumIso] = '{
      JetSeedMax,
      JetSeedMax,
      JetSeedMax,
      JetConeMax,
      JetConeMax,
      JetConeMax,
      JetConeMax
  };
  localparam int IsoReset[NumIso] = '{40, 40, 60, 36864, 64, 65536, 4096};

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
    int          low;
    int          high;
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
  logic                             jtab_req;
  logic                             jtab_write;
  logic                             jtab_bank;
  logic          [ JetCalAddrW-1:0] jtab_addr;
  ym_jtab_word_t                    jtab_wdata;
  ym_jtab_word_t                    jtab_rdata;
  ym_drop_t      [NumDropPorts-1:0] drop = '0;
  logic                             locked = 1'b0;
  logic                             out_busy;
  logic                             record_cut = 1'b0;
  logic                             record_drop = 1'b0;
  logic                             topn_busy;
  logic                             topn_cut = 1'b0;
  logic                             topn_drop = 1'b0;
  logic                             cascade_discard = 1'b0;
  ym_merge_t                        merge = '0;
  logic                             sync_error;
  logic                             pipe_clear;
  logic                             met_due;
  logic                             jet_due;
  ym_carry_t                        clear_carry;
  logic                             irq;

  // Inputs from the pipeline stand-in, merged with those the tasks drive
  ym_watch_t                        pipe_watch = '0;
  ym_merge_t                        pipe_merge = '0;
  ym_token_t                        align_token = '0;
  ym_drop_t      [NumDropPorts-1:0] pipe_drop = '0;
  ym_merge_t                        merge_in;
  ym_drop_t      [NumDropPorts-1:0] drop_in;

  assign merge_in = merge | pipe_merge;
  assign drop_in  = drop | pipe_drop;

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
      .jtab_req_o       (jtab_req),
      .jtab_write_o     (jtab_write),
      .jtab_bank_o      (jtab_bank),
      .jtab_addr_o      (jtab_addr),
      .jtab_wdata_o     (jtab_wdata),
      .jtab_rdata_i     (jtab_rdata),
      .drop_i           (drop_in),
      .locked_i         (locked),
      .out_busy_i       (out_busy),
      .record_cut_i     (record_cut),
      .record_drop_i    (record_drop),
      .topn_busy_i      (topn_busy),
      .topn_cut_i       (topn_cut),
      .topn_drop_i      (topn_drop),
      .cascade_discard_i(cascade_discard),
      .merge_i          (merge_in),
      .sync_error_o     (sync_error),
      .watch_i          (pipe_watch),
      .align_token_i    (align_token),
      .pipe_clear_o     (pipe_clear),
      .met_due_o        (met_due),
      .jet_due_o        (jet_due),
      .clear_carry_o    (clear_carry),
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

  // Calibration table banks, 24 bits a word, with one cycle of read latency
  ym_jtab_word_t jtable[2][JetCalWords];
  int jtab_reads = 0;
  int jtab_writes = 0;

  always @(posedge clk) begin
    if (jtab_req) begin
      if (jtab_write) begin
        jtable[jtab_bank][jtab_addr] <= jtab_wdata;
        jtab_writes++;
      end else begin
        jtab_rdata <= jtable[jtab_bank][jtab_addr];
        jtab_reads++;
      end
    end
  end

  // A table RAM is enabled only in a setup phase with no switch pending, or
  // in the access phase of a write with no switch pending in either phase,
  // and only the staging bank at the transfer's address
  bit setup_pending_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n && psel && !penable) setup_pending_seen = switch_pending;
    if (rst_n && (wtab_req === 1'b1 || jtab_req === 1'b1)) begin
      bit setup_read;
      bit access_write;
      setup_read   = psel && (!penable || !pready) && !switch_pending;
      access_write = psel && penable && pready && pwrite && !switch_pending && !setup_pending_seen;
      if (!(setup_read || access_write) || (wtab_req && jtab_req)) begin
        errors++;
        $error("cycle %0d: table RAM enabled outside its phases (wtab %b, jtab %b)", cycle,
               wtab_req, jtab_req);
      end
      if (jtab_req && (paddr[11:10] != 2'b11 || jtab_addr !== paddr[9:2] ||
                       jtab_bank !== !bank_active || jtab_write !== (psel && penable && pwrite))) begin
        errors++;
        $error("cycle %0d: calibration table request at %03h, bank %b, write %b", cycle, paddr,
               jtab_bank, jtab_write);
      end
      if (wtab_req && paddr[11:10] != 2'b10) begin
        errors++;
        $error("cycle %0d: weight table request at %03h", cycle, paddr);
      end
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

  // Top-N stand-in, busy for a record after each top-N release and while held
  int topn_busy_left = 0;
  bit topn_hold = 1'b0;
  assign topn_busy = topn_busy_left != 0 || topn_hold;

  always @(posedge clk) begin
    if (sched.topn_emit) topn_busy_left <= TopnRecordCycles;
    else if (topn_busy_left != 0) topn_busy_left <= topn_busy_left - 1;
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

  // Schedule monitor: read-out at slot start + D, top-N release at + L - 74
  // and release at + L
  int slot_start_cycle[int];
  bit slot_active[int];
  int readouts = 0;
  int emits = 0;
  int topn_emits = 0;
  int emit_cycle[int];
  int topn_emit_cycle[int];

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
      if (sched.topn_emit) begin
        int s;
        int expected_at;
        s = int'(sched.topn_emit_slot);
        topn_emits++;
        topn_emit_cycle[s] = cycle;
        expected_at = slot_start_cycle.exists(s) ?
            slot_start_cycle[s] + int'(static_cfg.latency) - TopnLead : -1;
        if (!slot_active.exists(s) || !slot_active[s] || cycle != expected_at) begin
          errors++;
          $error("top-N release of slot %0d at cycle %0d, expected %0d", s, cycle, expected_at);
        end
      end
    end
  end

  // Pipeline stand-in. Each read-out R sends the tokens of the interface
  // specification, section Watchdog: the aligner's at R + 2, decode R + 36,
  // collection store R + 68, linker R + 76, weights R + 136, rotation R + 160,
  // top-N release R + 210, jets R + 248, the sum tree's once in its window
  // from R + 252 and the MET 24 cycles after it, and the release at R + 284. A
  // clear at T loses the events read out at T - 2 or earlier, whose later
  // tokens and reports are never sent.
  typedef enum int {
    TokenAlign,
    TokenUnpack,
    TokenStore,
    TokenLink,
    TokenWeight,
    TokenCand,
    TokenJet,
    TokenRelease,
    TokenTopn,
    TokenMerge,
    TokenMet
  } token_kind_e;

  localparam int NumFixedKinds = 9;
  localparam int TokenOffset[NumFixedKinds] = '{2, 36, 68, 76, 136, 160, 248, 284, 210};
  localparam int WindowOpen = 252;
  localparam int MetDelay = 24;
  localparam int CarryMax = 4095;
  localparam int LinkObjects = 32;
  localparam int FirstUnpackPort = 12;
  localparam int FirstStorePort = 17;
  localparam int NumReportPorts = 10;
  localparam int CapReportOffset = 47;

  typedef enum int {
    FaultNone,
    FaultMissing,
    FaultShift,
    FaultWrongSlot,
    FaultTwice
  } fault_e;

  typedef struct {
    int          at;
    token_kind_e kind;
    int          slot;
    int          readout;
  } pipe_token_t;

  typedef struct {
    int at;
    int port;
    int link;
    int count;
    int readout;
  } pipe_report_t;

  pipe_token_t  pipe_tokens             [       $];
  int           topn_sent               [int];
  int           release_sent            [int];
  pipe_report_t pipe_reports            [       $];
  fault_e       fault_mode = FaultNone;
  token_kind_e  fault_kind = TokenAlign;
  int           fault_delta = 0;
  int           fault_readout = -1;
  int           fault_slot = -1;
  int           merge_offset_next = -1;
  int           wd_span = 0;
  bit           pipe_storm = 1'b0;
  bit           cut_next = 1'b0;
  int           cut_carry               [NumLinks];
  bit           align_fill = 1'b0;
  int           fill_base = 0;
  int           fill_events = 0;

  function automatic void push_token(input int at, input token_kind_e kind, input int slot,
                                     input int readout);
    pipe_tokens.push_back('{at: at, kind: kind, slot: slot, readout: readout});
  endfunction

  // The sum tree's token, followed by the MET
  function automatic void push_merge(input int at, input int slot, input int readout,
                                     input int met_shift = 0);
    push_token(at, TokenMerge, slot, readout);
    push_token(at + MetDelay + met_shift, TokenMet, slot, readout);
  endfunction

  // Schedule an event's tokens at its read-out, with the fault asked for
  function automatic void pipe_readout(input int r, input int slot);
    int merge_at;
    int met_shift = 0;
    int merge_slot = slot;
    bit faulty = fault_mode != FaultNone;
    merge_at = r + WindowOpen +
        (merge_offset_next >= 0 ? merge_offset_next : $urandom_range(wd_span, 0));
    for (int k = 0; k < NumFixedKinds; k++) begin
      int at = r + TokenOffset[k];
      if (faulty && fault_kind == token_kind_e'(k)) begin
        if (fault_mode == FaultMissing) continue;
        if (fault_mode == FaultShift) at += fault_delta;
      end
      push_token(at, token_kind_e'(k), slot, r);
    end
    if (faulty && fault_kind == TokenMet && fault_mode == FaultShift) met_shift = fault_delta;
    if (faulty && fault_kind == TokenMerge && fault_mode == FaultShift) merge_at += fault_delta;
    if (faulty && fault_mode == FaultWrongSlot) merge_slot = (slot + fault_delta) % 65536;
    if (!(faulty && fault_kind == TokenMerge && fault_mode == FaultMissing)) begin
      if (faulty && fault_kind == TokenMet && fault_mode == FaultMissing) begin
        push_token(merge_at, TokenMerge, merge_slot, r);
      end else begin
        push_merge(merge_at, merge_slot, r, met_shift);
      end
    end
    if (faulty && fault_mode == FaultTwice) push_merge(merge_at + fault_delta, merge_slot, r);
    if (faulty) begin
      fault_readout = r;
      fault_slot    = slot;
    end
    fault_mode        = FaultNone;
    merge_offset_next = -1;
  endfunction

  // A token that no read-out predicts. A sum tree token in a clear cycle is
  // lost there, so it is sent without its MET.
  function automatic void pipe_inject(input int at, input token_kind_e kind, input int slot = 0,
                                      input bit with_met = 1'b1);
    if (kind == TokenMerge && with_met) push_merge(at, slot, -1);
    else push_token(at, kind, slot, -1);
  endfunction

  function automatic int saturate_count(input int count);
    return count > CarryMax ? CarryMax : count;
  endfunction

  // The aligner's counts: its own objects plus the carry taken in its cut
  function automatic ym_token_t align_data(input pipe_token_t token, input int now);
    ym_token_t data = '0;
    data.slot = SlotW'(token.slot);
    if (token.readout < 0) return data;
    if (align_fill) fill_events++;
    for (int l = 0; l < NumLinks; l++) begin
      int own = $urandom_range(LinkObjects, 0);
      int dropped;
      // Give every link of a filled event objects, a different number on each
      // link, so that a clear of that event always loses objects everywhere
      if (align_fill) own = fill_base + 1 + (token.slot + 5 * l) % LinkObjects;
      dropped = $urandom_range(own, 0);
      data.link[l].received = 12'(saturate_count(own + cut_carry[l]));
      data.link[l].dropped = 12'(saturate_count(dropped + cut_carry[l]));
      // Decode drops on the lane of the link and cap drops after sorting
      if (l < FirstStorePort - FirstUnpackPort) begin
        for (int at = now + 2; at < now + 34; at++) begin
          if ($urandom_range(7, 0) == 0) begin
            pipe_reports.push_back('{at: at, port: FirstUnpackPort + l, link: l, count: 1,
                                   readout: token.readout});
          end
        end
        pipe_reports.push_back('{at: token.readout + CapReportOffset, port: FirstStorePort + l,
                               link: l, count: $urandom_range(6, 0), readout: token.readout});
      end
    end
    return data;
  endfunction

  task automatic pipe_step();
    int t = cycle;
    ym_watch_t watch_now = '0;
    ym_merge_t merge_now = '0;
    ym_token_t token_now = '0;
    ym_drop_t [NumDropPorts-1:0] drop_now = '0;

    // Lose what a clear takes: tokens of cycle T still leave, later ones do not
    if (pipe_clear === 1'b1) begin
      for (int i = pipe_tokens.size() - 1; i >= 0; i--) begin
        if (pipe_tokens[i].readout >= 0 && pipe_tokens[i].readout <= t - 2 &&
            pipe_tokens[i].at > t) begin
          pipe_tokens.delete(i);
        end
      end
      for (int i = pipe_reports.size() - 1; i >= 0; i--) begin
        if (pipe_reports[i].readout >= 0 && pipe_reports[i].readout <= t - 2 &&
            pipe_reports[i].at > t) begin
          pipe_reports.delete(i);
        end
      end
    end

    // The aligner adds the carry to the token it forms in its cut
    if (cut_next) begin
      for (int l = 0; l < NumLinks; l++) cut_carry[l] = int'(clear_carry[l]);
    end
    cut_next = sched.readout;
    if (sched.readout) pipe_readout(t, int'(sched.readout_slot));
    if (pipe_storm && (t % 2 == 0)) push_token(t, TokenCand, 0, -1);

    for (int i = pipe_tokens.size() - 1; i >= 0; i--) begin
      if (pipe_tokens[i].at == t) begin
        case (pipe_tokens[i].kind)
          TokenAlign: begin
            watch_now.align = 1'b1;
            token_now = align_data(pipe_tokens[i], t);
          end
          TokenUnpack: watch_now.unpack = 1'b1;
          TokenStore: watch_now.store = 1'b1;
          TokenLink: watch_now.link = 1'b1;
          TokenWeight: watch_now.weight = 1'b1;
          TokenCand: watch_now.cand = 1'b1;
          TokenJet: watch_now.jet = 1'b1;
          TokenRelease: begin
            watch_now.release_full = 1'b1;
            release_sent[pipe_tokens[i].readout] = t;
          end
          TokenTopn: begin
            watch_now.release_topn = 1'b1;
            topn_sent[pipe_tokens[i].readout] = t;
          end
          TokenMerge: begin
            merge_now.valid = 1'b1;
            merge_now.slot  = SlotW'(pipe_tokens[i].slot);
          end
          TokenMet: watch_now.met = 1'b1;
          default: ;
        endcase
      end
      if (pipe_tokens[i].at <= t) pipe_tokens.delete(i);
    end

    for (int i = pipe_reports.size() - 1; i >= 0; i--) begin
      if (pipe_reports[i].at == t && pipe_reports[i].count != 0) begin
        drop_now[pipe_reports[i].port] = '{
            valid: 1'b1,
            link: 3'(pipe_reports[i].link),
            reason: pipe_reports[i].port < FirstStorePort ? ReasonCut : ReasonCap,
            count: 12'(pipe_reports[i].count)
        };
      end
      if (pipe_reports[i].at <= t) pipe_reports.delete(i);
    end

    pipe_watch  = watch_now;
    pipe_merge  = merge_now;
    align_token = token_now;
    pipe_drop   = drop_now;
  endtask

  initial begin
    for (int l = 0; l < NumLinks; l++) cut_carry[l] = 0;
  end

  always @(posedge clk) begin
    #1;
    if (rst_n) pipe_step();
  end

  // Watchdog model, written from the interface specification and compared
  // with the unit in every cycle
  typedef struct {
    int r;
    int slot;
    bit merged;
  } model_readout_t;

  typedef struct {
    bit valid;
    int received[NumLinks];
    int counted[NumLinks];
  } model_event_t;

  // Five events can be in flight from the aligner's token to the release, and
  // they are kept by the low three bits of their slot
  localparam int ModelEvents = 8;

  typedef struct {
    int at;
    int count[NumLinks];
  } stale_due_t;

  model_readout_t model_readouts              [          $];
  int             model_met_due               [          $];
  bit             model_pending = 1'b0;
  int             model_clears = 0;
  int             model_last_clear = -1;
  int             model_first_miss = -1;
  string          model_miss_note = "";
  model_event_t   model_events                [ModelEvents];
  bit             model_newest_valid = 1'b0;
  int             model_newest = 0;
  int             model_carry                 [   NumLinks];
  bit             model_cut_next = 1'b0;
  int             model_stale                 [   NumLinks];
  stale_due_t     model_stale_due             [          $];
  int             model_last_stale            [   NumLinks];
  int             model_last_lost             [   NumLinks];
  int             model_watchdog_count = 0;
  bit             model_irq_watchdog = 1'b0;
  int             model_counter_clear_at = -1;
  int             model_jet_dues = 0;
  int             model_errors = 0;

  initial begin
    for (int l = 0; l < NumLinks; l++) begin
      model_carry[l] = 0;
      model_stale[l] = 0;
      model_last_stale[l] = 0;
      model_last_lost[l] = 0;
    end
    foreach (model_events[e]) model_events[e].valid = 1'b0;
  end

  function automatic void model_error(input string message);
    errors++;
    model_errors++;
    if (model_errors <= 20) $error("watchdog model, cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_miss(input string what);
    model_pending = 1'b1;
    if (model_first_miss < 0) begin
      model_first_miss = cycle;
      model_miss_note  = what;
    end
  endfunction

  function automatic bit apb_write_now(input logic [11:0] addr, input int bit_index);
    return psel && penable && pwrite && paddr == addr && pstrb[0] && pwdata[bit_index] && !pslverr;
  endfunction

  // Control outputs that are never unknown out of reset
  logic [15:0] control_out;
  assign control_out = {
    sched.running,
    sched.slot_start,
    sched.accept,
    sched.readout,
    sched.emit,
    sched.topn_emit,
    pipe_clear,
    met_due,
    jet_due,
    sync_error,
    irq,
    bank_active,
    switch_pending,
    wtab_req,
    jtab_req,
    pready
  };

  function automatic void model_step();
    int t = cycle;
    bit clear_now;
    bit fixed_seen[NumFixedKinds];
    int stale_add[NumLinks];
    int carry_add[NumLinks];
    int span = wd_span;
    bit align_due;

    fixed_seen[0] = pipe_watch.align;
    fixed_seen[1] = pipe_watch.unpack;
    fixed_seen[2] = pipe_watch.store;
    fixed_seen[3] = pipe_watch.link;
    fixed_seen[4] = pipe_watch.weight;
    fixed_seen[5] = pipe_watch.cand;
    fixed_seen[6] = pipe_watch.jet;
    fixed_seen[7] = pipe_watch.release_full;
    fixed_seen[8] = pipe_watch.release_topn;

    // An event's counts are taken in its predicted aligner cycle, whether or
    // not the token's valid bit arrived
    align_due = 1'b0;
    foreach (model_readouts[i]) begin
      if (model_readouts[i].r == t - 2) align_due = 1'b1;
    end

    // Flag unknown control outputs, because the checks below read X as low
    if ($isunknown(control_out)) begin
      errors++;
      $error("cycle %0d: unknown control output", t);
    end

    // A miss clears at the first phase 0 after it, or at once when stopped
    clear_now = model_pending && (sched.slot_start || !sched.running);
    if (pipe_clear !== clear_now)
      model_error($sformatf("pipe_clear_o %b, expected %b", pipe_clear, clear_now));
    if (clear_now) begin
      model_pending = 1'b0;
      model_clears++;
      model_last_clear = t;
      for (int i = model_readouts.size() - 1; i >= 0; i--) begin
        if (model_readouts[i].r <= t - 2) model_readouts.delete(i);
      end
      model_met_due.delete();
      // Leave jet_due_o unchecked in T as met_due_o. Jets due in T belong to
      // a read-out at T - 248, which the clear loses, so its record is empty.
    end else begin
      for (int k = 0; k < NumFixedKinds; k++) begin
        bit expected = 1'b0;
        foreach (model_readouts[i]) begin
          if (model_readouts[i].r + TokenOffset[k] == t) expected = 1'b1;
        end
        if (fixed_seen[k] != expected) begin
          token_kind_e kind = token_kind_e'(k);
          model_miss($sformatf("%s token %s", kind.name(), expected ? "missing" : "spurious"));
        end
      end
      if (merge_in.valid) begin
        bit found = 1'b0;
        foreach (model_readouts[i]) begin
          if (!found && model_readouts[i].slot == int'(merge_in.slot) &&
              !model_readouts[i].merged && t >= model_readouts[i].r + WindowOpen &&
              t <= model_readouts[i].r + WindowOpen + span) begin
            model_readouts[i].merged = 1'b1;
            found = 1'b1;
          end
        end
        if (!found) model_miss("merge outside an open window");
        model_met_due.push_back(t + MetDelay);
      end
      foreach (model_readouts[i]) begin
        if (!model_readouts[i].merged && t == model_readouts[i].r + WindowOpen + span) begin
          model_miss("window closed without a merge");
        end
      end
      begin
        bit due = 1'b0;
        for (int i = model_met_due.size() - 1; i >= 0; i--) begin
          if (model_met_due[i] == t) begin
            due = 1'b1;
            model_met_due.delete(i);
          end
        end
        if (pipe_watch.met != due) model_miss(due ? "MET missing" : "MET spurious");
        if (met_due !== due) model_error($sformatf("met_due_o %b, expected %b", met_due, due));
      end
      begin
        bit due = 1'b0;
        foreach (model_readouts[i]) begin
          if (model_readouts[i].r + TokenOffset[TokenJet] == t) due = 1'b1;
        end
        if (jet_due !== due) model_error($sformatf("jet_due_o %b, expected %b", jet_due, due));
        if (due) model_jet_dues++;
      end
    end
    if (sched.readout)
      model_readouts.push_back('{r: t, slot: int'(sched.readout_slot), merged: 0});
    for (int i = model_readouts.size() - 1; i >= 0; i--) begin
      if (model_readouts[i].r + 400 < t) model_readouts.delete(i);
    end

    // Events in flight from the aligner's token to the release of their slot
    if (align_due) begin
      int e = int'(align_token.slot) % ModelEvents;
      model_events[e].valid = 1'b1;
      for (int l = 0; l < NumLinks; l++) begin
        model_events[e].received[l] = int'(align_token.link[l].received);
        model_events[e].counted[l]  = int'(align_token.link[l].dropped);
      end
      model_newest_valid = 1'b1;
      model_newest = e;
    end
    for (int p = FirstUnpackPort; p < FirstUnpackPort + NumReportPorts; p++) begin
      if (drop_in[p].valid && model_newest_valid) begin
        model_events[model_newest].counted[drop_in[p].link] += int'(drop_in[p].count);
      end
    end
    if (sched.emit) begin
      int e = int'(sched.emit_slot) % ModelEvents;
      model_events[e].valid = 1'b0;
      if (model_newest == e) model_newest_valid = 1'b0;
    end
    for (int l = 0; l < NumLinks; l++) begin
      stale_add[l] = 0;
      carry_add[l] = 0;
    end
    if (clear_now) begin
      foreach (model_events[e]) begin
        if (model_events[e].valid) begin
          for (int l = 0; l < NumLinks; l++) begin
            int left = model_events[e].received[l] - model_events[e].counted[l];
            stale_add[l] += left > 0 ? left : 0;
            carry_add[l] += model_events[e].received[l];
          end
        end
        model_events[e].valid = 1'b0;
      end
      model_newest_valid = 1'b0;
      for (int l = 0; l < NumLinks; l++) begin
        model_last_stale[l] = stale_add[l];
        model_last_lost[l]  = carry_add[l];
      end
    end

    // Counters keep an increment made in the cycle of COUNTER_CLEAR. The
    // stale count of a clear reaches the counter at the edge that ends T + 5
    // (reported at T + 3, then the counter's two stages), so a counter clear
    // up to that cycle keeps it.
    if (apb_write_now(AddrCounterClear, 0)) begin
      model_counter_clear_at = t;
      model_watchdog_count   = 0;
      for (int l = 0; l < NumLinks; l++) model_stale[l] = 0;
    end
    if (clear_now) model_stale_due.push_back('{at: t + StaleDelay, count: stale_add});
    for (int i = model_stale_due.size() - 1; i >= 0; i--) begin
      if (model_stale_due[i].at == t) begin
        for (int l = 0; l < NumLinks; l++) begin
          int sum = model_stale[l] + model_stale_due[i].count[l];
          model_stale[l] = sum > CounterMax ? CounterMax : sum;
        end
        model_stale_due.delete(i);
      end
    end
    if (clear_now && model_watchdog_count < CounterMax) model_watchdog_count++;
    if (apb_write_now(AddrIrqStatus, IrqWatchdog)) model_irq_watchdog = 1'b0;
    if (clear_now) model_irq_watchdog = 1'b1;

    // The carry is taken in every cycle after a read-out start
    for (int l = 0; l < NumLinks; l++) begin
      int next;
      if (clear_carry[l] !== 12'(model_carry[l])) begin
        model_error($sformatf(
                    "clear_carry_o[%0d] %0d, expected %0d", l, clear_carry[l], model_carry[l]));
      end
      next = (model_cut_next ? 0 : model_carry[l]) + carry_add[l];
      model_carry[l] = next > CarryMax ? CarryMax : next;
    end
    model_cut_next = sched.readout;
  endfunction

  always @(negedge clk) begin
    if (rst_n) model_step();
  end

  // Side events driven in the access phase of the next transfer
  bit access_cut = 1'b0;
  bit access_drop_report = 1'b0;
  bit access_topn_cut = 1'b0;
  bit access_topn_drop = 1'b0;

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
    if (access_topn_cut) topn_cut = 1'b1;
    if (access_topn_drop) topn_drop = 1'b1;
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
    topn_cut           = 1'b0;
    topn_drop          = 1'b0;
    drop               = '0;
    access_cut         = 1'b0;
    access_drop_report = 1'b0;
    access_topn_cut    = 1'b0;
    access_topn_drop   = 1'b0;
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
      12'h134: word = 32'(b.jet_seed_pt);
      12'h138: word = 32'(b.jet_cone_dr2);
      12'h13C: word = 32'(b.ht_jet_pt);
      12'h144: word = 32'(b.ht_jet_eta);
      12'h148: word = 32'(b.iso_e_pt);
      12'h14C: word = 32'(b.iso_g_pt);
      12'h150: word = 32'(b.iso_tau_pt);
      12'h154: word = 32'(b.iso_eg_cone_dr2);
      12'h158: word = 32'(b.iso_eg_inner_dr2);
      12'h15C: word = 32'(b.iso_tau_cone_dr2);
      12'h160: word = 32'(b.iso_tau_inner_dr2);
      12'h164: word = 32'(b.tau_signal_dr2);
      12'h168: word = 32'(b.tau_pi0_pt);
      12'h16C: word = 32'(b.tau_iso_rel);
      12'h170: begin
        word[0]    = b.jet_cal_enable;
        word[11:8] = b.jet_cal_shift;
      end
      default: word = 'x;
    endcase
    return word;
  endfunction

  function automatic void add_reg(input logic [11:0] addr, input string name, input kind_e kind,
                                  input logic [31:0] reset, input logic [31:0] mask = '0,
                                  input logic [31:0] legal = '0, input int low = 0,
                                  input int high = -1);
    regs.push_back('{addr, name, kind, reset, mask, legal, low, high});
  endfunction

  // A random banked value within the register's range, reserved bits random
  function automatic logic [31:0] banked_value(input reg_t r);
    logic [31:0] value = $urandom();
    if (r.high < 0) return value;
    return (value & ~r.mask) | 32'($urandom_range(r.high, r.low));
  endfunction

  // The register map
  function automatic void build_map();
    add_reg(12'h000, "ID", KindRo, IdValue);
    add_reg(12'h004, "CTRL", KindRw, 0, 32'h1, 32'h1);
    add_reg(12'h008, "STATUS", KindRo, 0);
    add_reg(12'h00C, "IRQ_STATUS", KindW1c, 0);
    add_reg(12'h010, "IRQ_MASK", KindRw, 0, 32'hFF, 32'hAD);
    add_reg(12'h014, "COUNTER_CLEAR", KindWo, 0);
    add_reg(12'h020, "LATENCY", KindStatic, 384, 32'h1FF, 400, 352, 508);
    add_reg(12'h024, "LINK_ENABLE", KindStatic, 32'h3F, 32'h3F, 32'h15);
    add_reg(12'h028, "LINK_ID", KindStatic, 32'h2C688, 32'h3FFFF, 32'h12345);
    add_reg(12'h02C, "CHAIN_POS", KindStatic, 0, 32'h7, 5);
    add_reg(12'h030, "RELOCK", KindStatic, 4, 32'hFF, 200, 1, 255);
    add_reg(12'h034, "TIMEOUT", KindStatic, 16, 32'hFF, 77, 1, 255);
    add_reg(12'h038, "SAT_POLICY", KindStatic, 0, 32'h3F, 32'h2A);
    add_reg(12'h03C, "CASCADE_WINDOW", KindStatic, 32, 32'h3F, 35, 0, 35);
    add_reg(12'h040, "DEFAULT_Z0", KindStatic, 0, 32'h3FF, 32'h3A5);
    add_reg(12'h050, "SLOT_COUNT", KindRo, 0);
    add_reg(12'h054, "SYNC_ERRORS", KindRo, 0);
    add_reg(12'h058, "RECORD_DROPS", KindRo, 0);
    add_reg(12'h05C, "RECORD_CUTS", KindRo, 0);
    add_reg(12'h060, "CASCADE_DISCARDS", KindRo, 0);
    add_reg(12'h064, "WATCHDOG_COUNT", KindRo, 0);
    add_reg(12'h068, "TOPN_CUTS", KindRo, 0);
    add_reg(12'h06C, "TOPN_DROPS", KindRo, 0);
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
    add_reg(12'h134, "JET_SEED_PT", KindBanked, 20, 32'h3FFF, 0, 1, JetSeedMax);
    add_reg(12'h138, "JET_CONE_DR2", KindBanked, 65536, 32'h3FFFF, 0, 1, JetConeMax);
    add_reg(12'h13C, "HT_JET_PT", KindBanked, HtJetPtReset, HtJetPtMask);
    add_reg(12'h140, "COMMIT", KindWo, 0);
    add_reg(12'h144, "HT_JET_ETA", KindBanked, HtJetEtaReset, HtJetEtaMask);
    for (int i = 0; i < NumIso; i++) begin
      add_reg(IsoAddr[i], IsoName[i], KindBanked, IsoReset[i], IsoMask[i], 0, IsoLow[i],
              IsoHigh[i]);
    end
    add_reg(12'h164, "TAU_SIGNAL_DR2", KindBanked, 4096, 32'h3FFFF, 0, 1, JetConeMax);
    add_reg(12'h168, "TAU_PI0_PT", KindBanked, 10, 32'h3FFF, 0, 1, 16383);
    add_reg(12'h16C, "TAU_ISO_REL", KindBanked, 32, 32'hFF);
    add_reg(12'h170, "JET_CAL_CTRL", KindBanked, JetCalCtrlReset, JetCalCtrlMask);
  endfunction

  // Reset values of every register, then each access type
  task automatic check_map();
    logic [31:0] data;
    logic [31:0] value;
    int staging;
    logic [11:0] unmapped[$] = '{
        12'h018,
        12'h044,
        12'h070,
        12'h0FC,
        12'h174,
        12'h178,
        12'h1FC,
        12'h3FC,
        12'h580,
        12'h7FC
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
          value = banked_value(regs[i]);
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
    // Byte writes of the jet settings, range checked after the merge
    write_reg(AddrJetConeDr2, 32'h0000_0000, 1'b1, 4'b0100);
    expect_reg(AddrJetConeDr2, 65536, "JET_CONE_DR2 after a refused byte write");
    write_reg(AddrJetConeDr2, 32'h0000_00FF, 1'b0, 4'b0001);
    expect_reg(AddrJetConeDr2, 32'h1_00FF, "JET_CONE_DR2 byte 0");
    write_reg(AddrJetConeDr2, 32'h0007_0000, 1'b0, 4'b0100);
    expect_reg(AddrJetConeDr2, 32'h3_00FF, "JET_CONE_DR2 byte 2");
    write_reg(AddrJetConeDr2, 32'h0000_FF00, 1'b1, 4'b0010);
    expect_reg(AddrJetConeDr2, 32'h3_00FF, "JET_CONE_DR2 after a byte write past 261121");
    if (bank[!bank_active].jet_cone_dr2 !== 18'h3_00FF) begin
      errors++;
      $error("JET_CONE_DR2 byte writes not in the staging bank");
    end
    write_reg(AddrJetConeDr2, 65536);
    write_reg(AddrJetSeedPt, 32'h0000_4000, 1'b0, 4'b0010);
    expect_reg(AddrJetSeedPt, 20, "JET_SEED_PT after a reserved bit in byte 1");
    write_reg(AddrJetSeedPt, 32'h0000_0000, 1'b1, 4'b0001);
    expect_reg(AddrJetSeedPt, 20, "JET_SEED_PT after a refused byte write");
    write_reg(AddrJetSeedPt, 32'h0000_3F00, 1'b0, 4'b0010);
    expect_reg(AddrJetSeedPt, 32'h3F14, "JET_SEED_PT byte 1");
    write_reg(AddrJetSeedPt, 20);
    write_reg(AddrWtable + 12'h014, 32'h1122_3344);
    write_reg(AddrWtable + 12'h014, 32'hAABB_CCDD, 1'b0, 4'b1010);
    expect_reg(AddrWtable + 12'h014, 32'hAA22_CC44, "WTABLE[5] bytes 1 and 3");
    if (wtable[!bank_active][5] !== 32'hAA22_CC44) begin
      errors++;
      $error("WTABLE[5] not in the staging bank");
    end
    $display("tb_ym_ctrl: byte strobes checked");
  endtask

  // Bus view of a calibration table word: factor of the even bin in [11:0],
  // of the odd bin in [27:16]
  function automatic logic [31:0] jtab_view(input ym_jtab_word_t word);
    logic [31:0] view = '0;
    view[11:0]  = word[11:0];
    view[27:16] = word[23:12];
    return view;
  endfunction

  function automatic logic [31:0] merge_strobes(input logic [31:0] old_word,
                                                input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] merged = old_word;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [11:0] jtab_addr_of(input int index);
    return AddrJetCal + 12'(4 * index);
  endfunction

  // Complete a switch with the block idle, so that the staging bank flips
  task automatic switch_idle();
    int old_active = bank_active;
    write_reg(AddrCommit, 0);
    wait_cycles(2);
    if (switch_pending || bank_active == old_active) begin
      errors++;
      $error("COMMIT while idle: pending %b, active bank %0d", switch_pending, bank_active);
    end
  endtask

  // A table word, its RAM word in the staging bank and the other bank's copy
  task automatic expect_jtab(input int index, input logic [31:0] view, input ym_jtab_word_t other,
                             input string what);
    expect_reg(jtab_addr_of(index), view, what);
    if (jtab_view(
            jtable[!bank_active][index]
        ) !== view || jtable[bank_active][index] !== other) begin
      errors++;
      $error("%s: JET_CAL[%0d] RAM words %06h (staging) and %06h (active), expected %08h and %06h",
             what, index, jtable[!bank_active][index], jtable[bank_active][index], view, other);
    end
  endtask

  // JET_CAL_CTRL takes every value, in the staging bank alone, in both banks
  task automatic check_jet_cal_ctrl();
    logic [31:0] held[2];
    int staging;
    for (int b = 0; b < 2; b++) begin
      if (bank[b].jet_cal_enable !== 1'b0 || bank[b].jet_cal_shift !== 4'd5) begin
        errors++;
        $error("bank %0d: JET_CAL_CTRL out of reset %b %0d", b, bank[b].jet_cal_enable,
               bank[b].jet_cal_shift);
      end
      held[b] = JetCalCtrlReset;
    end

    // Every field value, reserved bits random, in each bank in turn
    for (int pass = 0; pass < 2; pass++) begin
      staging = !bank_active;
      for (int value = 0; value < 32; value++) begin
        logic [31:0] word;
        word = ($urandom() & ~JetCalCtrlMask) | 32'(value % 2) | (32'(value / 2) << 8);
        write_reg(AddrJetCalCtrl, word);
        held[staging] = word & JetCalCtrlMask;
        expect_reg(AddrJetCalCtrl, held[staging], $sformatf("JET_CAL_CTRL after %08h", word));
        if (bank[staging].jet_cal_enable !== 1'(value % 2) ||
            bank[staging].jet_cal_shift !== 4'(value / 2) ||
            bank_word(
                AddrJetCalCtrl, bank[!staging]
            ) !== held[!staging]) begin
          errors++;
          $error("JET_CAL_CTRL %08h: staging bank %0d holds %b %0d, other bank %08h", word,
                 staging, bank[staging].jet_cal_enable, bank[staging].jet_cal_shift, bank_word(
                 AddrJetCalCtrl, bank[!staging]));
        end
      end
      write_reg(AddrJetCalCtrl, '1);
      expect_reg(AddrJetCalCtrl, JetCalCtrlMask, "JET_CAL_CTRL after all ones");
      write_reg(AddrJetCalCtrl, 32'h0000_0000, 1'b0, 4'b0010);
      expect_reg(AddrJetCalCtrl, 32'h0000_0001, "JET_CAL_CTRL after byte 1");
      write_reg(AddrJetCalCtrl, 32'hFFFF_0000, 1'b0, 4'b1100);
      expect_reg(AddrJetCalCtrl, 32'h0000_0001, "JET_CAL_CTRL after bytes 2 and 3");
      write_reg(AddrJetCalCtrl, 32'h0000_0C00, 1'b0, 4'b0011);
      expect_reg(AddrJetCalCtrl, 32'h0000_0C00, "JET_CAL_CTRL after bytes 0 and 1");
      held[staging] = 32'h0000_0C00 | 32'(pass);
      write_reg(AddrJetCalCtrl, held[staging]);
      switch_idle();
    end

    // Each bank kept its own value through both switches
    for (int b = 0; b < 2; b++) begin
      if (bank_word(AddrJetCalCtrl, bank[b]) !== held[b]) begin
        errors++;
        $error("bank %0d: JET_CAL_CTRL %08h, expected %08h", b, bank_word(AddrJetCalCtrl, bank[b]),
               held[b]);
      end
    end
    expect_reg(AddrJetCalCtrl, held[!bank_active], "JET_CAL_CTRL of the staging bank");
    for (int pass = 0; pass < 2; pass++) begin
      write_reg(AddrJetCalCtrl, JetCalCtrlReset);
      switch_idle();
    end
    $display("tb_ym_ctrl: JET_CAL_CTRL takes every value in the staging bank of both banks");
  endtask

  // The calibration table through the RAM model: every word of both banks,
  // reserved bits dropped, then byte strobes merged with the setup-phase read
  task automatic check_jet_cal_table();
    ym_jtab_word_t written[2][JetCalWords];
    int staging;
    int reads_before;
    int writes_before;

    // Fill each bank in turn
    for (int pass = 0; pass < 2; pass++) begin
      staging = !bank_active;
      for (int i = 0; i < JetCalWords; i++) begin
        logic [31:0] word;
        word = $urandom();
        write_reg(jtab_addr_of(i), word);
        written[staging][i] = {word[27:16], word[11:0]};
      end
      switch_idle();
    end
    for (int pass = 0; pass < 2; pass++) begin
      staging = !bank_active;
      for (int i = 0; i < JetCalWords; i++) begin
        expect_jtab(i, jtab_view(written[staging][i]), written[!staging][i], $sformatf(
                    "JET_CAL[%0d] of bank %0d", i, staging));
      end
      switch_idle();
    end

    // Byte strobes: read in the setup phase, merge, write
    staging = !bank_active;
    for (int strobe = 0; strobe < 16; strobe++) begin
      for (int k = 0; k < 3; k++) begin
        int i;
        logic [31:0] data;
        logic [31:0] expected;
        i = (strobe * 37 + k * 101) % JetCalWords;
        data = $urandom();
        expected = merge_strobes(jtab_view(written[staging][i]), data, 4'(strobe)) & JetCalWordMask;
        reads_before = jtab_reads;
        writes_before = jtab_writes;
        write_reg(jtab_addr_of(i), data, 1'b0, 4'(strobe));
        if (jtab_reads != reads_before + 1 || jtab_writes != writes_before + 1) begin
          errors++;
          $error("JET_CAL[%0d] strobes %b: %0d reads and %0d writes of the RAM, expected 1 and 1",
                 i, 4'(strobe), jtab_reads - reads_before, jtab_writes - writes_before);
        end
        written[staging][i] = {expected[27:16], expected[11:0]};
        expect_jtab(i, expected, written[!staging][i], $sformatf(
                    "JET_CAL[%0d] after %08h with strobes %b", i, data, 4'(strobe)));
      end
    end

    // A read enables the RAM once, in its setup phase
    reads_before = jtab_reads;
    expect_reg(jtab_addr_of(255), jtab_view(written[staging][255]), "JET_CAL[255]");
    if (jtab_reads != reads_before + 1) begin
      errors++;
      $error("JET_CAL read: %0d reads of the RAM, expected 1", jtab_reads - reads_before);
    end
    $display("tb_ym_ctrl: JET_CAL in both banks, reserved bits and byte strobes checked");
  endtask

  // Two transfers back to back: a COMMIT, then a transfer whose setup phase
  // is the cycle after the commit's access phase
  task automatic commit_then(input bit write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe, output logic [31:0] rdata,
                             output logic error);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrCommit;
    pwdata  = 32'h0;
    pstrb   = 4'hF;
    @(posedge clk);
    #1 penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      errors++;
      $error("COMMIT before a back-to-back transfer: ready %b error %b", pready, pslverr);
    end
    @(posedge clk);
    #1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    @(negedge clk);
    if (switch_pending !== 1'b1) begin
      errors++;
      $error("switch not pending in the cycle after an idle COMMIT");
    end
    @(posedge clk);
    #1 penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1) begin
      errors++;
      $error("pready low in the access phase at %03h", addr);
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // A transfer whose setup phase falls in the one pending cycle of an idle
  // COMMIT is refused, although the switch has ended by its access phase
  task automatic check_commit_edge();
    logic [31:0] data;
    logic error;
    logic [31:0] old_wtable[2];
    ym_jtab_word_t old_jtable[2];
    int old_active;
    write_reg(AddrJetCal + 12'h010, 32'h0123_0456);
    write_reg(AddrWtable + 12'h010, 32'h1122_3344);
    switch_idle();
    write_reg(AddrJetCal + 12'h010, 32'h0789_0ABC);
    write_reg(AddrWtable + 12'h010, 32'h5566_7788);

    // Writes of both tables and of JET_CAL_CTRL, full and partial
    for (int k = 0; k < 6; k++) begin
      logic [11:0] addr;
      logic [ 3:0] strobe;
      strobe = (k % 2 == 0) ? 4'hF : 4'b0101;
      addr = (k < 2) ? AddrJetCal + 12'h010 : (k < 4) ? AddrWtable + 12'h010 : AddrJetCalCtrl;
      old_active = bank_active;
      for (int b = 0; b < 2; b++) begin
        old_wtable[b] = wtable[b][4];
        old_jtable[b] = jtable[b][4];
      end
      commit_then(1'b1, addr, 32'hFFFF_FFFF, strobe, data, error);
      if (error !== 1'b1) begin
        errors++;
        $error("write to %03h with strobes %b and its setup phase in the pending cycle: pslverr %b",
               addr, strobe, error);
      end
      if (bank_active == old_active) begin
        errors++;
        $error("idle COMMIT before the write to %03h did not switch", addr);
      end
      for (int b = 0; b < 2; b++) begin
        if (wtable[b][4] !== old_wtable[b] || jtable[b][4] !== old_jtable[b]) begin
          errors++;
          $error("refused write to %03h changed a table word of bank %0d", addr, b);
        end
      end
      if (bank_word(
              AddrJetCalCtrl, bank[0]
          ) !== JetCalCtrlReset || bank_word(
              AddrJetCalCtrl, bank[1]
          ) !== JetCalCtrlReset) begin
        errors++;
        $error("refused write to %03h changed JET_CAL_CTRL", addr);
      end
    end

    // Reads of both tables return zero with an error
    for (int k = 0; k < 2; k++) begin
      logic [11:0] addr;
      addr = (k == 0) ? AddrJetCal + 12'h010 : AddrWtable + 12'h010;
      commit_then(1'b0, addr, '0, '0, data, error);
      if (error !== 1'b1 || data !== 32'h0) begin
        errors++;
        $error("read of %03h with its setup phase in the pending cycle: %08h pslverr %b", addr,
               data, error);
      end
    end

    // One cycle later the new staging bank, the active one before the commit,
    // takes the write
    old_active = bank_active;
    for (int b = 0; b < 2; b++) old_jtable[b] = jtable[b][4];
    write_reg(AddrCommit, 0);
    write_reg(AddrJetCal + 12'h010, 32'h0FED_0CBA, 1'b0, 4'b0011);
    data = merge_strobes(jtab_view(old_jtable[old_active]), 32'h0FED_0CBA, 4'b0011);
    expect_jtab(4, data, old_jtable[!old_active],
                "JET_CAL[4] written with its setup phase two cycles after an idle COMMIT");
    $display("tb_ym_ctrl: transfers with their setup phase in the pending cycle refused");
  endtask

  // A register reads as it stood in the setup phase: SLOT_COUNT with its
  // setup phase at phase 63 of slot n reads n, at phase 0 of slot n + 1 reads n + 1
  task automatic check_read_phases();
    int first_sync;
    int setup_phases[4] = '{62, 63, 0, 1};
    sync_on = 1'b1;
    wait_cycles(2 * SlotCycles);
    do @(negedge clk); while (!slot_sync);
    write_reg(AddrCtrl, 1);
    do @(negedge clk); while (!slot_sync);
    first_sync = cycle;
    for (int round = 0; round < 4; round++) begin
      foreach (setup_phases[p]) begin
        int setup_cycle;
        int expected;
        do @(negedge clk); while (((cycle + 1 - first_sync) % SlotCycles) != setup_phases[p]);
        setup_cycle = cycle + 1;
        expected = (setup_cycle - first_sync) / SlotCycles;
        expect_reg(
            AddrSlotCount, 32'(expected), $sformatf(
            "SLOT_COUNT with its setup phase at phase %0d of slot %0d", setup_phases[p], expected));
      end
    end
    write_reg(AddrCtrl, 0);
    wait_idle();
    sync_on = 1'b0;
    $display("tb_ym_ctrl: SLOT_COUNT read as it stood in the setup phase, across phase 63");
  endtask

  // Static ranges
  task automatic check_ranges();
    write_reg(AddrLatency, 351, 1'b1);
    write_reg(AddrLatency, 509, 1'b1);
    write_reg(AddrLatency, 0, 1'b1);
    write_reg(AddrLatency, 511, 1'b1);
    expect_reg(AddrLatency, 384, "LATENCY after refused values");
    write_reg(AddrLatency, 352);
    expect_reg(AddrLatency, 352, "LATENCY low end");
    write_reg(AddrLatency, 508);
    expect_reg(AddrLatency, 508, "LATENCY high end");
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
    write_reg(AddrCascadeWindow, 36, 1'b1);
    write_reg(AddrCascadeWindow, 47, 1'b1);
    write_reg(AddrCascadeWindow, 63, 1'b1);
    expect_reg(AddrCascadeWindow, 32, "CASCADE_WINDOW after refused values");
    write_reg(AddrCascadeWindow, 0);
    expect_reg(AddrCascadeWindow, 0, "CASCADE_WINDOW low end");
    write_reg(AddrCascadeWindow, 35);
    expect_reg(AddrCascadeWindow, 35, "CASCADE_WINDOW high end");
    write_reg(AddrCascadeWindow, 32);
    check_banked_edges(AddrJetSeedPt, "JET_SEED_PT", 32'h3FFF, JetSeedMax, 20);
    check_banked_edges(AddrJetConeDr2, "JET_CONE_DR2", 32'h3FFFF, JetConeMax, 65536);
    $display("tb_ym_ctrl: out-of-range values refused");
  endtask

  // Range edges of a banked setting, with reserved bits set, in both banks
  task automatic check_banked_edges(input logic [11:0] addr, input string name,
                                    input logic [31:0] mask, input int high,
                                    input logic [31:0] reset);
    int staging = !bank_active;
    logic [31:0] held = reset;
    logic [31:0] values[$] = '{0, 1, high, high + 1, 32'hFFFF_FFFF, (mask + 1) | 5, 2};
    foreach (values[i]) begin
      int field = int'(values[i] & mask);
      bit legal = field >= 1 && field <= high;
      write_reg(addr, values[i], !legal);
      if (legal) held = values[i] & mask;
      expect_reg(addr, held, $sformatf("%s after writing %08h", name, values[i]));
      if (bank_word(
              addr, bank[staging]
          ) !== held || bank_word(
              addr, bank[!staging]
          ) !== reset) begin
        errors++;
        $error("%s after writing %08h: staging bank %08h, active bank %08h", name, values[i],
               bank_word(addr, bank[staging]), bank_word(addr, bank[!staging]));
      end
    end
    write_reg(addr, reset);
    expect_reg(addr, reset, {name, " restored"});
  endtask

  // HT jet settings take every value, in the staging bank alone
  task automatic check_ht_values(input logic [11:0] addr, input string name,
                                 input logic [31:0] mask, input logic [31:0] reset);
    int staging = !bank_active;
    logic [31:0] values[$] = '{0, 1, mask, mask - 1, '1, mask + 1, (mask >> 1) + 1, $urandom()};
    foreach (values[i]) begin
      write_reg(addr, values[i]);
      expect_reg(addr, values[i] & mask, $sformatf("%s after writing %08h", name, values[i]));
      if (bank_word(
              addr, bank[staging]
          ) !== (values[i] & mask) || bank_word(
              addr, bank[!staging]
          ) !== reset) begin
        errors++;
        $error("%s after writing %08h: staging bank %08h, active bank %08h", name, values[i],
               bank_word(addr, bank[staging]), bank_word(addr, bank[!staging]));
      end
    end

    // Merge a byte into the reset value
    write_reg(addr, reset);
    write_reg(addr, '1, 1'b0, 4'b0010);
    expect_reg(addr, (reset | 32'hFF00) & mask, {name, " byte 1"});
    write_reg(addr, reset);
    expect_reg(addr, reset, {name, " restored"});
  endtask

  task automatic check_ht_settings();
    for (int b = 0; b < 2; b++) begin
      if (bank[b].ht_jet_pt !== 21'(HtJetPtReset) || bank[b].ht_jet_eta !== 11'(HtJetEtaReset))
      begin
        errors++;
        $error("bank %0d: HT jet settings %0d and %0d out of reset", b, bank[b].ht_jet_pt,
               bank[b].ht_jet_eta);
      end
    end
    check_ht_values(AddrHtJetPt, "HT_JET_PT", HtJetPtMask, HtJetPtReset);
    check_ht_values(AddrHtJetEta, "HT_JET_ETA", HtJetEtaMask, HtJetEtaReset);
    $display("tb_ym_ctrl: HT_JET_PT and HT_JET_ETA take every value in the staging bank");
  endtask

  // Range model: only the field counts, reserved bits are dropped
  function automatic bit field_legal(input reg_t r, input logic [31:0] word);
    longint field = longint'(word & r.mask);
    return field >= r.low && field <= r.high;
  endfunction

  // The register's copy in the block: the static output or both banks
  task automatic check_held(input reg_t r, input logic [31:0] held, input string what);
    int staging = !bank_active;
    if (r.kind == KindStatic) begin
      if (static_word(r.addr, static_cfg) !== held) begin
        errors++;
        $error("%s %s: static output %08h, expected %08h", r.name, what, static_word(
               r.addr, static_cfg), held);
      end
    end else if (bank_word(
            r.addr, bank[staging]
        ) !== held || bank_word(
            r.addr, bank[!staging]
        ) !== r.reset) begin
      errors++;
      $error("%s %s: staging bank %08h, active bank %08h, expected %08h and %08h", r.name, what,
             bank_word(r.addr, bank[staging]), bank_word(r.addr, bank[!staging]), held, r.reset);
    end
  endtask

  // Write a word and compare the response and the register with the model
  task automatic model_write(input reg_t r, input logic [31:0] data, input logic [3:0] strobe,
                             inout logic [31:0] held, inout int refused);
    logic [31:0] merged = held;
    bit legal;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    legal = field_legal(r, merged);
    write_reg(r.addr, data, !legal, strobe);
    if (legal) held = merged & r.mask;
    else refused++;
    expect_reg(r.addr, held, $sformatf("%s after writing %08h with strobes %b", r.name, data, strobe
               ));
    check_held(r, held, $sformatf("after writing %08h with strobes %b", data, strobe));
  endtask

  // Both ends of each range and past them, with and without reserved bits
  task automatic check_range_edges(input reg_t r);
    logic [31:0] held = r.reset;
    int refused = 0;
    logic [31:0] mid = 32'($urandom_range(r.high, r.low));
    logic [31:0] values[$];
    values = '{
        r.low,
        r.high,
        32'(r.high) + 1,
        r.mask,
        ~r.mask | r.low,
        ~r.mask | r.high,
        (r.mask + 1) | mid,
        32'hFFFF_FFFF,
        ~r.mask,
        ($urandom() & ~r.mask) | mid,
        0
    };
    if (r.low > 0) values.push_front(32'(r.low - 1));
    expect_reg(r.addr, r.reset, {r.name, " before the range checks"});
    foreach (values[i]) model_write(r, values[i], 4'hF, held, refused);
    if (refused == 0) begin
      errors++;
      $error("%s: no value past the range was tried", r.name);
    end
    write_reg(r.addr, r.reset);
    expect_reg(r.addr, r.reset, {r.name, " restored"});
  endtask

  // Byte writes, of which some leave the merged field out of range
  task automatic check_range_strobes(input reg_t r);
    logic [31:0] held = r.reset;
    int refused = 0;
    for (int b = 0; b < 4; b++) begin
      model_write(r, 32'h0000_0000, 4'(1 << b), held, refused);
      model_write(r, 32'hFFFF_FFFF, 4'(1 << b), held, refused);
      model_write(r, r.reset, 4'hF, held, refused);
    end
    model_write(r, 32'hFFFF_FFFF, 4'b0110, held, refused);
    model_write(r, r.reset, 4'hF, held, refused);
    repeat (12) model_write(r, $urandom(), 4'($urandom()), held, refused);
    if (refused == 0) begin
      errors++;
      $error("%s: no byte write left the field out of range", r.name);
    end
    write_reg(r.addr, r.reset);
    expect_reg(r.addr, r.reset, {r.name, " restored"});
  endtask

  task automatic check_all_ranges();
    int ranged = 0;
    foreach (regs[i]) begin
      if (regs[i].high >= 0) begin
        check_range_edges(regs[i]);
        check_range_strobes(regs[i]);
        ranged++;
      end
    end
    $display("tb_ym_ctrl: edges, reserved bits and byte writes of %0d ranged registers checked",
             ranged);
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
    int topn_before = topn_emits;
    slot_start_cycle.delete();
    slot_active.delete();
    topn_emit_cycle.delete();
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
    if (topn_emits - topn_before != active_slots) begin
      errors++;
      $error("L %0d: %0d top-N releases for %0d active slots", latency, topn_emits - topn_before,
             active_slots);
    end
    for (int s = 0; s < active_slots; s++) begin
      if (!topn_emit_cycle.exists(s)) begin
        errors++;
        $error("L %0d: no top-N release of slot %0d", latency, s);
      end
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
    $display("tb_ym_ctrl: L %0d: %0d slots, read-outs at + %0d, top-N at + %0d, releases at + %0d",
             latency, active_slots, latency - PipeDepth, latency - TopnLead, latency);
  endtask

  // Active and inactive slots in one run: CTRL.enable is written in mid-slot
  // while the pending records keep the timer running, with at most three
  // inactive slots in a row
  task automatic run_mixed(input int latency, input int num_slots);
    int readouts_before = readouts;
    int emits_before = emits;
    int topn_before = topn_emits;
    int active_count = 1;
    int idle_run = 0;
    bit enable = 1'b1;
    slot_start_cycle.delete();
    slot_active.delete();
    topn_emit_cycle.delete();
    write_reg(AddrLatency, latency);
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    wait_slot_start(0);

    // Pick the enable of each later slot in the middle of the one before
    for (int s = 1; s < num_slots; s++) begin
      wait_cycles(20);
      enable   = (idle_run == 3) ? 1'b1 : 1'($urandom_range(1, 0));
      idle_run = enable ? 0 : idle_run + 1;
      if (enable) active_count++;
      write_reg(AddrCtrl, 32'(enable));
      wait_slot_start(s);
    end
    wait_cycles(20);
    write_reg(AddrCtrl, 0);
    wait_idle();
    sync_on = 1'b0;

    // Check the counts against the slots that the monitor saw active
    begin
      int seen_active = 0;
      foreach (slot_active[s]) begin
        if (!slot_active[s]) continue;
        seen_active++;
        if (!topn_emit_cycle.exists(s) || !emit_cycle.exists(s)) begin
          errors++;
          $error("mixed run, L %0d: slot %0d active without both releases", latency, s);
        end
      end
      if (seen_active != active_count || readouts - readouts_before != active_count ||
          emits - emits_before != active_count || topn_emits - topn_before != active_count) begin
        errors++;
        $error("mixed run, L %0d: %0d active, %0d enabled, %0d read-outs, %0d and %0d releases",
               latency, seen_active, active_count, readouts - readouts_before,
               emits - emits_before, topn_emits - topn_before);
      end
    end
    write_reg(AddrLatency, 384);
    $display("tb_ym_ctrl: mixed run, L %0d: %0d of %0d slots active, each with one top-N release",
             latency, active_count, num_slots);
  endtask

  // STATUS.busy and the timer's stop wait for the top-N stream
  task automatic check_topn_busy();
    logic [31:0] status;
    int release_at;
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    do @(negedge clk); while (!sched.topn_emit);
    topn_hold = 1'b1;
    write_reg(AddrCtrl, 0);

    // Every record is released and sent long before this
    wait_cycles(9 * SlotCycles);
    if (busy_left != 0) begin
      errors++;
      $error("record stand-in still busy %0d cycles after the disable", 9 * SlotCycles);
    end
    read_reg(AddrStatus, status);
    if (!status[StatusBusy] || !status[StatusRunning]) begin
      errors++;
      $error("STATUS %08h while the top-N stream is busy, expected busy and running", status);
    end

    // Release the hold in a known cycle: the timer runs two more cycles
    @(posedge clk);
    #1 topn_hold = 1'b0;
    release_at = cycle;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      if (sched.running !== (i < 2)) begin
        errors++;
        $error("timer running %b at top-N idle + %0d", sched.running, i);
      end
    end
    read_reg(AddrStatus, status);
    if (status[StatusBusy] || status[StatusRunning]) begin
      errors++;
      $error("STATUS %08h after the top-N stream went idle at %0d", status, release_at);
    end
    sync_on = 1'b0;
    $display("tb_ym_ctrl: STATUS.busy and the timer held by the top-N stream alone");
  endtask

  // Isolation settings of one bank against the expected words
  task automatic expect_iso_bank(input int b, input logic [31:0] expected[NumIso],
                                 input string what);
    for (int i = 0; i < NumIso; i++) begin
      if (bank_word(IsoAddr[i], bank[b]) !== expected[i]) begin
        errors++;
        $error("%s: %s of bank %0d is %08h, expected %08h", what, IsoName[i], b, bank_word(
               IsoAddr[i], bank[b]), expected[i]);
      end
    end
  endtask

  // Bank switches named before and after the event's read-out
  task automatic check_commits();
    logic [31:0] data;
    int old_active;
    int event_slot;
    logic [31:0] iso_staged[NumIso] = '{123, JetSeedMax, 1, JetConeMax, 0, 1, JetConeMax};
    ym_jtab_word_t jtab_staged;
    int reads_before;
    int writes_before;
    logic [31:0] iso_reset[NumIso];
    foreach (iso_reset[i]) iso_reset[i] = IsoReset[i];
    aligner_on = 1'b1;
    sync_on    = 1'b1;
    write_reg(AddrCtrl, 1);

    // Stage the calibration before slot 1, because slot 1 is full
    write_reg(AddrJetCalCtrl, 32'h0000_0A01);
    write_reg(AddrJetCal + 12'h020, 32'hFABC_FDEF);
    expect_reg(AddrJetCal + 12'h020, 32'h0ABC_0DEF, "JET_CAL[8] staged");
    jtab_staged = jtable[!bank_active][8];
    wait_slot_start(1);

    // Commit in slot 2 for the event of slot 3, before its read-out
    old_active = bank_active;
    write_reg(AddrTrkCut, 32'h7FF0_0123);
    write_reg(AddrJetSeedPt, 77);
    write_reg(AddrJetConeDr2, 1234);
    write_reg(AddrHtJetPt, 32'h1A_2B3C);
    write_reg(AddrHtJetEta, 700);
    write_reg(AddrWtable + 12'h020, 32'h5566_7788);
    for (int i = 0; i < NumIso; i++) begin
      write_reg(IsoAddr[i], iso_staged[i] | ~IsoMask[i]);
      expect_reg(IsoAddr[i], iso_staged[i], {IsoName[i], " staged"});
    end
    wait_slot_start(2);
    write_reg(AddrCommit, EventBase + 3);
    read_reg(AddrStatus, data);
    if (!data[StatusSwitchPending] || switch_event != EventW'(EventBase + 3)) begin
      errors++;
      $error("COMMIT did not make a switch pending");
    end
    write_reg(AddrTrkCut, 32'h1, 1'b1);
    write_reg(AddrJetSeedPt, 99, 1'b1);
    write_reg(AddrJetConeDr2, 4321, 1'b1);
    write_reg(AddrJetConeDr2, 0, 1'b1);
    write_reg(AddrHtJetPt, 5, 1'b1);
    write_reg(AddrHtJetEta, 5, 1'b1);
    write_reg(AddrCommit, EventBase + 9, 1'b1);
    write_reg(AddrWtable, 32'h1, 1'b1);
    expect_reg(AddrWtable + 12'h020, 0, "WTABLE read while pending", 1'b1);

    for (int i = 0; i < NumIso; i++) begin
      write_reg(IsoAddr[i], IsoReset[i], 1'b1);
      write_reg(IsoAddr[i], 32'h0000_0000, 1'b1, 4'b0001);
      expect_reg(IsoAddr[i], iso_staged[i], {IsoName[i], " after refused writes while pending"});
    end
    do begin
      @(negedge clk);
      if (!switch_take) expect_iso_bank(old_active, iso_reset, "before the switching event");
    end while (!switch_take);
    @(negedge clk);
    expect_iso_bank(bank_active, iso_staged, "at the switching event");
    expect_iso_bank(!bank_active, iso_reset, "staging bank at the switching event");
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

    // The calibration table and its control are refused while the switch is
    // still pending after the take, and no table RAM is enabled by the
    // refused transfers
    reads_before  = jtab_reads;
    writes_before = jtab_writes;
    write_reg(AddrJetCalCtrl, 32'h0000_0300, 1'b1);
    write_reg(AddrJetCalCtrl, 32'h0000_0000, 1'b1, 4'b0001);
    expect_reg(AddrJetCalCtrl, JetCalCtrlReset, "JET_CAL_CTRL after refused writes while pending");
    for (int i = 0; i < 8; i++) begin
      write_reg(jtab_addr_of((i * 37) % JetCalWords), $urandom(), 1'b1, 4'(1 << (i % 4)));
      write_reg(AddrJetCal + 12'h020, $urandom(), 1'b1);
      expect_reg(jtab_addr_of((i * 31) % JetCalWords), 0, "JET_CAL read while pending", 1'b1);
    end
    if (jtab_reads != reads_before || jtab_writes != writes_before ||
        jtable[bank_active][8] !== jtab_staged) begin
      errors++;
      $error("calibration table RAM used while pending: %0d reads, %0d writes, word %06h",
             jtab_reads - reads_before, jtab_writes - writes_before, jtable[bank_active][8]);
    end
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
    expect_reg(AddrJetSeedPt, 20, "JET_SEED_PT of the new staging bank");
    expect_reg(AddrJetConeDr2, 65536, "JET_CONE_DR2 of the new staging bank");
    for (int i = 0; i < NumIso; i++) begin
      expect_reg(IsoAddr[i], IsoReset[i], {IsoName[i], " of the new staging bank"});
    end
    expect_iso_bank(bank_active, iso_staged, "active bank after the release");
    if (bank[bank_active].trk.pt_min != 14'h123) begin
      errors++;
      $error("new active bank does not hold the staged TRK_CUT");
    end
    if (bank[bank_active].jet_seed_pt !== 14'd77 || bank[bank_active].jet_cone_dr2 !== 18'd1234 ||
        bank[!bank_active].jet_seed_pt !== 14'd20 ||
        bank[!bank_active].jet_cone_dr2 !== 18'd65536) begin
      errors++;
      $error("jet settings after the switch: active %0d %0d, staging %0d %0d",
             bank[bank_active].jet_seed_pt, bank[bank_active].jet_cone_dr2,
             bank[!bank_active].jet_seed_pt, bank[!bank_active].jet_cone_dr2);
    end

    // Each bank keeps its own HT jet settings across the switch
    expect_reg(AddrHtJetPt, HtJetPtReset, "HT_JET_PT of the new staging bank");
    expect_reg(AddrHtJetEta, HtJetEtaReset, "HT_JET_ETA of the new staging bank");
    if (bank[bank_active].ht_jet_pt !== 21'h1A_2B3C || bank[bank_active].ht_jet_eta !== 11'd700)
    begin
      errors++;
      $error("HT jet settings of the new active bank: %0d %0d", bank[bank_active].ht_jet_pt,
             bank[bank_active].ht_jet_eta);
    end
    write_reg(AddrHtJetPt, 0);
    write_reg(AddrHtJetEta, 2);
    expect_reg(AddrHtJetPt, 0, "HT_JET_PT written to the new staging bank");
    expect_reg(AddrHtJetEta, 2, "HT_JET_ETA written to the new staging bank");
    if (bank[!bank_active].ht_jet_pt !== 21'd0 || bank[!bank_active].ht_jet_eta !== 11'd2 ||
        bank[bank_active].ht_jet_pt !== 21'h1A_2B3C || bank[bank_active].ht_jet_eta !== 11'd700)
    begin
      errors++;
      $error("HT jet settings: active %0d %0d, staging %0d %0d", bank[bank_active].ht_jet_pt,
             bank[bank_active].ht_jet_eta, bank[!bank_active].ht_jet_pt,
             bank[!bank_active].ht_jet_eta);
    end
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after a commit in time");

    // The calibration settings and table moved with the bank
    expect_reg(AddrJetCalCtrl, JetCalCtrlReset, "JET_CAL_CTRL of the new staging bank");
    if (bank[bank_active].jet_cal_enable !== 1'b1 || bank[bank_active].jet_cal_shift !== 4'd10 ||
        jtable[bank_active][8] !== jtab_staged) begin
      errors++;
      $error("calibration of the new active bank: %b %0d, JET_CAL[8] %06h",
             bank[bank_active].jet_cal_enable, bank[bank_active].jet_cal_shift,
             jtable[bank_active][8]);
    end
    write_reg(AddrJetCal + 12'h020, 32'h0111_0222);
    expect_reg(AddrJetCal + 12'h020, 32'h0111_0222, "JET_CAL[8] of the new staging bank");
    if (jtable[bank_active][8] !== jtab_staged) begin
      errors++;
      $error("JET_CAL write to the staging bank reached the active bank");
    end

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

  // A switch taken in the cycle of a read-out start belongs to that event
  task automatic check_take_at_readout();
    int old_active;
    int event_slot;
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    wait_slot_start(1);
    old_active = bank_active;
    write_reg(AddrCommit, EventBase + 2);

    // Take it with the read-out of the next event
    do @(negedge clk); while (!sched.readout);
    event_slot  = int'(sched.readout_slot);
    switch_take = 1'b1;
    @(negedge clk);
    switch_take = 1'b0;
    if (!switch_pending || bank_active == old_active) begin
      errors++;
      $error("take at read-out: pending %b, active %b", switch_pending, bank_active);
    end

    // Pending until the release of that event, complete right after it
    do begin
      @(negedge clk);
      if (!switch_pending) begin
        errors++;
        $error("switch taken by slot %0d ended at cycle %0d, before its release", event_slot,
               cycle);
        break;
      end
    end while (!(sched.emit && int'(sched.emit_slot) == event_slot));
    @(negedge clk);
    if (switch_pending || bank_active == old_active) begin
      errors++;
      $error("switch taken at read-out: pending %b, active %b after the release of slot %0d",
             switch_pending, bank_active, event_slot);
    end
    write_reg(AddrCtrl, 0);
    wait_idle();
    sync_on = 1'b0;
    $display("tb_ym_ctrl: switch taken in the read-out cycle completes at its release");
  endtask

  // STATUS as a word, with locked low in this bench
  function automatic logic [31:0] status_word(input bit running, input bit busy, input int active,
                                              input bit pending);
    return (32'(running) << StatusRunning) | (32'(busy) << StatusBusy) |
        (32'(active) << StatusActiveBank) | (32'(pending) << StatusSwitchPending);
  endfunction

  // A COMMIT, two STATUS reads and a MIN_DR2 write back to back, the COMMIT
  // with its access phase in the given cycle
  logic [31:0] burst_data [4];
  logic        burst_error[4];

  task automatic commit_burst(input int commit_at, input logic [31:0] min_dr2);
    logic [11:0] addr[4] = '{AddrCommit, AddrStatus, AddrStatus, AddrMinDr2};
    logic [31:0] data[4] = '{EventBase + 1000, 0, 0, min_dr2};
    wait_until(commit_at - 2);
    @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      #1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = (k == 0 || k == 3);
      paddr   = addr[k];
      pwdata  = data[k];
      pstrb   = pwrite ? 4'hF : 4'h0;
      @(posedge clk);
      #1 penable = 1'b1;
      @(negedge clk);
      if (k == 0 && cycle != commit_at) begin
        errors++;
        $error("COMMIT access phase at cycle %0d, expected %0d", cycle, commit_at);
      end
      burst_data[k]  = prdata;
      burst_error[k] = pslverr;
      @(posedge clk);
    end
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Check a burst: STATUS at c + 1 and c + 3, and the write at c + 5 accepted
  task automatic expect_burst(input logic [31:0] status_first, input logic [31:0] status_third,
                              input string what);
    if (burst_error[0] !== 1'b0 || burst_data[1] !== status_first ||
        burst_data[2] !== status_third || burst_error[3] !== 1'b0) begin
      errors++;
      $error("%s: STATUS %08h and %08h, expected %08h and %08h, pslverr %b and %b", what,
             burst_data[1], burst_data[2], status_first, status_third, burst_error[0],
             burst_error[3]);
    end
  endtask

  // An idle COMMIT in the cycle of the sync that starts the timer, or in the
  // cycle before it, completes at once, and no event of the run takes it
  task automatic check_commit_at_start();
    logic [31:0] staged;
    int start_at;
    int old_active;
    aligner_on = 1'b1;
    for (int offset = -1; offset <= 0; offset++) begin
      staged = 32'h200 + 32'(offset + 1);
      write_reg(AddrMinDr2, staged);
      old_active = bank_active;
      slot_start_cycle.delete();
      slot_active.delete();
      sync_on = 1'b1;
      write_reg(AddrCtrl, 1);
      start_at = next_phase0(cycle + 2);
      commit_burst(start_at + offset, 32'h300);
      expect_burst(status_word(1, offset == 0, old_active, 1), status_word(1, 1, !old_active, 0),
                   $sformatf("COMMIT at the timer start, offset %0d", offset));
      if (!slot_start_cycle.exists(0) || slot_start_cycle[0] != start_at) begin
        errors++;
        $error("timer start expected at cycle %0d", start_at);
      end
      expect_reg(AddrMinDr2, 32'h300, "MIN_DR2 written after the switch");
      if (bank_word(AddrMinDr2, bank[bank_active]) !== staged) begin
        errors++;
        $error("MIN_DR2 of the new active bank %0d, expected %0d", bank_word(
               AddrMinDr2, bank[bank_active]), staged);
      end

      // Every event of the run uses the new bank
      do begin
        @(negedge clk);
        if (switch_pending || bank_active == old_active || switch_take) begin
          errors++;
          $error(
              "COMMIT at the timer start, offset %0d: pending %b, active %b, take %b at cycle %0d",
              offset, switch_pending, bank_active, switch_take, cycle);
          break;
        end
      end while (!(sched.readout && sched.readout_slot == 2));
      write_reg(AddrCtrl, 0);
      wait_idle();
      sync_on = 1'b0;
    end
    aligner_on = 1'b0;
    $display("tb_ym_ctrl: COMMIT at the timer start and in the cycle before it completes at once");
  endtask

  // Start the timer at a sync and disable it in the second slot, so that
  // every such run stops the same number of cycles after its start
  localparam int StopDisableAt = SlotCycles + 10;

  task automatic start_stop_run(output int start_at);
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    start_at = next_phase0(cycle + 2);
    write_at(start_at + StopDisableAt, AddrCtrl, 0);
  endtask

  // A COMMIT with busy set waits for the first cycle in which busy reads
  // clear, and one in that cycle completes at once
  task automatic check_commit_at_stop();
    int start_at;
    int stop_at;
    int old_active;

    // Commit while busy, then find the last cycle in which the timer runs
    aligner_on = 1'b1;
    old_active = bank_active;
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    start_at = next_phase0(cycle + 2);
    write_at(start_at + 20, AddrCommit, EventBase + 1000);
    write_at(start_at + StopDisableAt, AddrCtrl, 0);
    do begin
      @(negedge clk);
      if (!sched.running) break;
      if (!switch_pending || bank_active != old_active) begin
        errors++;
        $error("COMMIT while busy: switch ended at cycle %0d, with the timer running", cycle);
        break;
      end
    end while (1);
    stop_at = cycle - 1 - start_at;
    if (switch_pending || bank_active == old_active) begin
      errors++;
      $error("COMMIT while busy: pending %b, active %b after the stop", switch_pending,
             bank_active);
    end
    wait_idle();
    sync_on = 1'b0;

    // Commit in the cycle the timer stops, where busy is clear, then in the
    // last busy cycle before it
    for (int offset = 0; offset >= -1; offset--) begin
      old_active = bank_active;
      start_stop_run(start_at);
      commit_burst(start_at + stop_at + offset, 32'h400);
      expect_burst(status_word(offset != 0, 0, old_active, 1), status_word(0, 0, !old_active, 0),
                   $sformatf("COMMIT at the timer stop, offset %0d", offset));
      wait_idle();
      sync_on = 1'b0;
    end
    aligner_on = 1'b0;
    $display("tb_ym_ctrl: COMMIT at the timer stop, %0d cycles after the start, checked", stop_at);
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

  // A report on drop_i reaches its counter at the edge that ends two cycles
  // later, through the decode and the group sums
  localparam int DropCountDelay = 2;

  typedef struct {
    int         port;
    int         link;
    ym_reason_e reason;
    int         count;
  } drop_case_t;

  // Drive one drop report in the given cycle
  task automatic drop_at(input int at, input drop_case_t report);
    wait_until(at - 1);
    @(posedge clk);
    #1;
    drop[report.port] = '{
        valid: 1'b1,
        link: 3'(report.link),
        reason: report.reason,
        count: 12'(report.count)
    };
    @(posedge clk);
    #1 drop[report.port] = '0;
  endtask

  task automatic read_at(input int setup_at, input logic [11:0] addr, input logic [31:0] expected,
                         input string what);
    wait_until(setup_at - 1);
    expect_reg(addr, expected, what);
  endtask

  // COUNTER_CLEAR around the cycle in which a drop counter increments: a
  // clear in that cycle or before it keeps the increment, a later one not
  task automatic check_counter_clear_edges();
    drop_case_t cases[5] = '{
        '{port: 2, link: 2, reason: ReasonGarbage, count: 1},
        '{port: 7, link: 1, reason: ReasonWindow, count: 3},
        '{port: 10, link: 4, reason: ReasonSilent, count: 1},
        '{port: FirstUnpackPort + 3, link: 3, reason: ReasonCut, count: 2},
        '{port: FirstStorePort + 1, link: 0, reason: ReasonCap, count: 5}
    };
    foreach (cases[i]) begin
      logic [11:0] addr;
      string name;
      int report_at;
      addr = drops_addr(cases[i].link, cases[i].reason);
      name = $sformatf("DROPS[%0d][%s]", cases[i].link, cases[i].reason.name());

      // Alone, the counter shows the report from the cycle after the increment
      for (int after = 0; after <= 1; after++) begin
        write_reg(AddrCounterClear, 1);
        report_at = cycle + 6;
        fork
          drop_at(report_at, cases[i]);
          read_at(report_at + DropCountDelay + after, addr, after ? cases[i].count : 0, $sformatf(
                  "%s read %0d cycles after its report", name, DropCountDelay + after));
        join
      end

      // A clear from two cycles before the increment to one cycle after it
      for (int offset = -2; offset <= 1; offset++) begin
        write_reg(AddrCounterClear, 1);
        report_at = cycle + 6;
        fork
          drop_at(report_at, cases[i]);
          write_at(report_at + DropCountDelay + offset, AddrCounterClear, 1);
        join
        wait_cycles(20);
        expect_reg(addr, offset <= 0 ? cases[i].count : 0, $sformatf(
                   "%s after COUNTER_CLEAR at offset %0d from its increment", name, offset));
      end
    end
    $display("tb_ym_ctrl: drop counters keep an increment that meets COUNTER_CLEAR");
  endtask

  // Drive the top-N pulses for some cycles, then leave them low
  task automatic pulse_topn(input bit cut, input bit drop_pulse, input int cycles);
    @(posedge clk);
    #1;
    topn_cut  = cut;
    topn_drop = drop_pulse;
    repeat (cycles) @(posedge clk);
    #1;
    topn_cut  = 1'b0;
    topn_drop = 1'b0;
  endtask

  // TOPN_CUTS and TOPN_DROPS: single and joint pulses, saturation and clear
  task automatic check_topn_counters();
    write_reg(AddrCounterClear, 1);
    for (int i = 0; i < 5; i++) pulse_topn(1'b1, 1'b0, 1);
    pulse_topn(1'b1, 1'b1, 3);
    expect_reg(AddrTopnCuts, 8, "TOPN_CUTS after eight pulses");
    expect_reg(AddrTopnDrops, 3, "TOPN_DROPS after three pulses");
    expect_reg(AddrRecordCuts, 0, "RECORD_CUTS untouched by top-N cuts");
    expect_reg(AddrRecordDrops, 0, "RECORD_DROPS untouched by top-N drops");

    // Saturate the drops alone
    pulse_topn(1'b0, 1'b1, CounterMax + 5);
    expect_reg(AddrTopnDrops, CounterMax, "TOPN_DROPS saturated");
    expect_reg(AddrTopnCuts, 8, "TOPN_CUTS during the drop run");

    // An increment in the cycle of a clear is kept, and one just before it is not
    pulse_topn(1'b1, 1'b0, 1);
    access_topn_drop = 1'b1;
    write_reg(AddrCounterClear, 1);
    expect_reg(AddrTopnCuts, 0, "TOPN_CUTS after a clear");
    expect_reg(AddrTopnDrops, 1, "TOPN_DROPS with a drop in the clear cycle");
    access_topn_cut = 1'b1;
    write_reg(AddrCounterClear, 1);
    expect_reg(AddrTopnCuts, 1, "TOPN_CUTS with a cut in the clear cycle");
    expect_reg(AddrTopnDrops, 0, "TOPN_DROPS after a clear");
    write_reg(AddrCounterClear, 1);
    expect_reg(AddrTopnCuts, 0, "TOPN_CUTS after a second clear");

    // Writes are refused and leave the count
    pulse_topn(1'b1, 1'b1, 2);
    write_reg(AddrTopnCuts, 32'h1234, 1'b1);
    write_reg(AddrTopnDrops, 32'h0, 1'b1);
    expect_reg(AddrTopnCuts, 2, "TOPN_CUTS after a refused write");
    expect_reg(AddrTopnDrops, 2, "TOPN_DROPS after a refused write");
    write_reg(AddrCounterClear, 1);
    write_reg(AddrIrqStatus, (32'(1) << IrqTopnCut) | (32'(1) << IrqTopnDrop));
    $display("tb_ym_ctrl: TOPN_CUTS and TOPN_DROPS, saturation and clear checked");
  endtask

  // Top-N interrupt bits: set from the pulse, masked, W1C, and kept through a clear
  task automatic check_topn_irq();
    int bits[2] = '{IrqTopnCut, IrqTopnDrop};
    logic [31:0] expected;
    write_reg(AddrIrqStatus, 32'hFF);
    foreach (bits[i]) begin
      expected = 32'(1) << bits[i];
      write_reg(AddrIrqMask, expected);
      @(negedge clk);
      if (irq !== 1'b0) begin
        errors++;
        $error("irq_o set before the top-N pulse of bit %0d", bits[i]);
      end
      pulse_topn(i == 0, i == 1, 1);
      @(negedge clk);
      if (irq !== 1'b1) begin
        errors++;
        $error("irq_o clear two cycles after the top-N pulse of bit %0d", bits[i]);
      end
      expect_reg(AddrIrqStatus, expected, "IRQ_STATUS after one top-N pulse");
      write_reg(AddrIrqMask, ~expected & 32'hFF);
      @(negedge clk);
      if (irq !== 1'b0) begin
        errors++;
        $error("irq_o set with bit %0d masked", bits[i]);
      end
      write_reg(AddrIrqStatus, expected);
      expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing a top-N bit");
    end

    // A pulse in the cycle of its clear keeps the bit
    expected = 32'(1) << IrqTopnDrop;
    pulse_topn(1'b0, 1'b1, 1);
    access_topn_drop = 1'b1;
    write_reg(AddrIrqStatus, expected);
    expect_reg(AddrIrqStatus, expected, "topn_drop set in the cycle of its clear");
    expected = 32'(1) << IrqTopnCut;
    access_topn_cut = 1'b1;
    write_reg(AddrIrqStatus, 32'hFF);
    expect_reg(AddrIrqStatus, expected, "topn_cut set in the cycle of a clear of all");
    write_reg(AddrIrqStatus, 32'hFF);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing all");
    write_reg(AddrIrqMask, 0);
    $display("tb_ym_ctrl: topn_cut and topn_drop interrupts checked");
  endtask

  // Sticky interrupt bits, mask and write-one-to-clear
  task automatic check_irq();
    logic [31:0] expected;
    expected = (32'(1) << IrqSyncError) | (32'(1) << IrqRecordCut) | (32'(1) << IrqRecordDrop);
    // A merge while the timer is stopped is also a watchdog miss
    @(posedge clk);
    #1;
    merge.valid      = 1'b1;
    merge.incomplete = 1'b1;
    @(posedge clk);
    #1 merge = '0;
    expected |= (32'(1) << IrqCascadeIncomplete) | (32'(1) << IrqWatchdog);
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

  // Watchdog scenarios

  // First phase 0 of the sync grid after a cycle
  function automatic int next_phase0(input int after);
    int at = after + 1;
    while ((at % SlotCycles) != SyncOffset) at++;
    return at;
  endfunction

  task automatic wait_until(input int at);
    while (cycle < at) @(negedge clk);
  endtask

  // Place the access phase of a write in the given cycle
  task automatic write_at(input int access_cycle, input logic [11:0] addr, input logic [31:0] data);
    wait_until(access_cycle - 2);
    write_reg(addr, data);
  endtask

  // Restart the timer with the given settings and let the pipeline fill
  task automatic wd_start(input int latency, input int chain_pos, input int window);
    write_reg(AddrCtrl, 0);
    wait_idle();
    write_reg(AddrLatency, latency);
    write_reg(AddrChainPos, chain_pos);
    write_reg(AddrCascadeWindow, window);
    wd_span = (chain_pos == 0) ? 0 : window + 3 * chain_pos;
    sync_on = 1'b1;
    write_reg(AddrCtrl, 1);
    wait_cycles(6 * SlotCycles);
  endtask

  function automatic int wd_arm();
    model_first_miss = -1;
    return model_clears;
  endfunction

  // Exactly one clear, at the cycle the specification gives, and none after it
  task automatic expect_clear(input int clears_before, input int miss_at, input int clear_at,
                              input string what);
    wait_until(clear_at + 6 * SlotCycles);
    if (model_clears != clears_before + 1 || model_last_clear != clear_at) begin
      errors++;
      $error("%s: %0d clears, the last at %0d; expected one at %0d", what,
             model_clears - clears_before, model_last_clear, clear_at);
    end
    if (model_first_miss != miss_at) begin
      errors++;
      $error("%s: first miss at %0d (%s), expected at %0d", what, model_first_miss,
             model_miss_note, miss_at);
    end
  endtask

  task automatic expect_no_clear(input int clears_before, input string what);
    if (model_clears != clears_before || model_first_miss >= 0) begin
      errors++;
      $error("%s: %0d clears, first miss at %0d (%s)", what, model_clears - clears_before,
             model_first_miss, model_miss_note);
    end
  endtask

  // Read the watchdog registers back against the model
  task automatic expect_wd_registers(input string what);
    logic [31:0] data;
    wait_cycles(12);
    expect_reg(AddrWatchdogCount, model_watchdog_count, {what, ": WATCHDOG_COUNT"});
    read_reg(AddrIrqStatus, data);
    if (data[IrqWatchdog] !== model_irq_watchdog) begin
      errors++;
      $error("%s: IRQ_STATUS.watchdog %b, expected %b", what, data[IrqWatchdog],
             model_irq_watchdog);
    end
    for (int l = 0; l < NumLinks; l++) begin
      expect_reg(drops_addr(l, ReasonStale), model_stale[l], {what, ": DROPS[STALE]"});
    end
  endtask

  // Wait for the read-out that takes the fault
  task automatic fault_next_event(input fault_e mode, input token_kind_e kind, input int delta,
                                  output int r, output int slot);
    fault_readout = -1;
    fault_mode    = mode;
    fault_kind    = kind;
    fault_delta   = delta;
    while (fault_readout < 0) @(negedge clk);
    r    = fault_readout;
    slot = fault_slot;
  endtask

  // A missing fixed token is a miss in the cycle it was due
  task automatic wd_missing_fixed(input token_kind_e kind);
    int clears_seen = wd_arm();
    int r;
    int slot;
    int miss_at;
    fault_next_event(FaultMissing, kind, 0, r, slot);
    miss_at = r + TokenOffset[kind];
    expect_clear(clears_seen, miss_at, next_phase0(miss_at), {kind.name(), " missing"});
  endtask

  // A token where none is predicted
  task automatic wd_spurious(input token_kind_e kind, input int phase);
    int clears_seen = wd_arm();
    int miss_at = next_phase0(cycle + 2) + phase;
    pipe_inject(miss_at, kind, 16'h7777);
    expect_clear(clears_seen, miss_at, next_phase0(miss_at), {kind.name(), " spurious"});
  endtask

  // A fault on the sum tree's or the MET token of the next event
  task automatic wd_merge_fault(input fault_e mode, input token_kind_e kind, input int delta,
                                input int merge_offset, input int miss_offset, input string what);
    int clears_seen = wd_arm();
    int r;
    int slot;
    merge_offset_next = merge_offset;
    fault_next_event(mode, kind, delta, r, slot);
    expect_clear(clears_seen, r + miss_offset, next_phase0(r + miss_offset), what);
  endtask

  // Tokens for every kind, missing and spurious, and every merge and MET fault
  task automatic check_watchdog_misses();
    int clears_seen;
    int miss_at;
    int clear_at;
    wd_start(LatencyDefault, 0, 32);
    clears_seen = wd_arm();
    wait_cycles(6 * SlotCycles);
    expect_no_clear(clears_seen, "clean traffic at the head");
    expect_wd_registers("clean traffic");

    for (int k = 0; k < NumFixedKinds; k++) begin
      wd_missing_fixed(token_kind_e'(k));
      wd_spurious(token_kind_e'(k), 20);
    end
    expect_wd_registers("after the fixed token misses");
    $display("tb_ym_ctrl: missing and spurious fixed tokens cleared at the next phase 0");
    if (model_jet_dues == 0) begin
      errors++;
      $error("no jet_due_o predicted in clean traffic");
    end
    $display("tb_ym_ctrl: jet_due_o at R + %0d checked on %0d read-outs", TokenOffset[TokenJet],
             model_jet_dues);

    // Head: the window is C + 2 alone
    wd_merge_fault(FaultMissing, TokenMerge, 0, 0, WindowOpen, "head merge missing");
    wd_merge_fault(FaultShift, TokenMerge, -1, 0, WindowOpen - 1, "head merge early");
    wd_merge_fault(FaultShift, TokenMerge, 1, 0, WindowOpen, "head merge late");
    wd_merge_fault(FaultWrongSlot, TokenMerge, 5, 0, WindowOpen, "head merge of another slot");
    wd_merge_fault(FaultTwice, TokenMerge, 1, 0, WindowOpen + 1, "head merge twice");
    wd_spurious(TokenMerge, 20);
    wd_merge_fault(FaultMissing, TokenMet, 0, 0, WindowOpen + MetDelay, "MET missing");
    wd_merge_fault(FaultShift, TokenMet, 1, 0, WindowOpen + MetDelay, "MET late");
    wd_merge_fault(FaultShift, TokenMet, -1, 0, WindowOpen + MetDelay - 1, "MET early");
    wd_spurious(TokenMet, 20);
    expect_wd_registers("after the head merge and MET misses");
    $display("tb_ym_ctrl: head merge and MET misses checked");

    // A miss at phase 63 clears in the next cycle, one at phase 0 a slot later
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + SlotCycles - 1;
    pipe_inject(miss_at, TokenUnpack);
    expect_clear(clears_seen, miss_at, miss_at + 1, "miss at phase 63");
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2);
    pipe_inject(miss_at, TokenUnpack);
    expect_clear(clears_seen, miss_at, miss_at + SlotCycles, "miss at phase 0");

    // Several misses clear once, and tokens in the clear cycle are not checked
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 20;
    clear_at = next_phase0(miss_at);
    pipe_inject(miss_at, TokenStore);
    pipe_inject(miss_at + 5, TokenLink);
    pipe_inject(clear_at, TokenUnpack);
    pipe_inject(clear_at, TokenMerge, 16'h1234, 1'b0);
    expect_clear(clears_seen, miss_at, clear_at, "misses in one slot and in the clear cycle");
    expect_wd_registers("after the timing cases");
    $display("tb_ym_ctrl: clear at phase 0, one clear for several misses, cycle T unchecked");
  endtask

  // Windows of chained instances, up to W + 3k = 56
  task automatic check_watchdog_windows();
    int clears_seen;
    wd_start(LatencyDefault, 3, 32);
    clears_seen = wd_arm();
    wait_cycles(8 * SlotCycles);
    expect_no_clear(clears_seen, "merges anywhere in a window of 41");
    wd_merge_fault(FaultMissing, TokenMerge, 0, 0, WindowOpen + 41, "window of 41 timed out");
    wd_merge_fault(FaultShift, TokenMerge, -1, 0, WindowOpen - 1, "merge before the window");
    wd_merge_fault(FaultShift, TokenMerge, 1, 41, WindowOpen + 41, "merge after the window");
    wd_merge_fault(FaultTwice, TokenMerge, 7, 10, WindowOpen + 17, "second merge in a window");
    wd_merge_fault(FaultWrongSlot, TokenMerge, 1, 3, WindowOpen + 3, "merge of a later slot");

    // Alternate merges at the close of one window and the open of the next
    wd_start(LatencyDefault, 7, 35);
    clears_seen = wd_arm();
    for (int i = 0; i < 6; i++) begin
      merge_offset_next = (i % 2 == 0) ? 56 : 0;
      wait_cycles(SlotCycles);
    end
    wait_cycles(6 * SlotCycles);
    expect_no_clear(clears_seen, "widest windows of 56");
    wd_merge_fault(FaultMissing, TokenMerge, 0, 0, WindowOpen + 56, "window of 56 timed out");
    wd_merge_fault(FaultShift, TokenMerge, 1, 56, WindowOpen + 56, "merge after a window of 56");
    expect_wd_registers("after the chained windows");
    $display("tb_ym_ctrl: merge windows for k = 3 and k = 7 checked");
  endtask

  // Check that the filled events reached the clear. The model's lost counts
  // are the expected carry, and a zero on a link would leave that link's carry
  // unchecked, so it is a testbench fault.
  task automatic expect_carry_stimulus(input int lost[NumLinks], input string what);
    if (fill_events == 0) begin
      errors++;
      $error("carry check: no filled aligner token before %s", what);
    end
    for (int l = 0; l < NumLinks; l++) begin
      if (lost[l] == 0) begin
        errors++;
        $error("carry check: the model loses no objects of link %0d in %s", l, what);
      end
    end
  endtask

  // Stale counts and carries, the carry taken in the clear cycle, and counter clears
  task automatic check_watchdog_accounting();
    int clears_seen;
    int miss_at;
    int clear_at;
    int second_at;
    int first_lost  [NumLinks];
    int stale_total;

    // L = 411 reads out at phase 63 (D = 127), so every clear falls on a cut.
    // Every event in flight at either clear has objects on every link.
    align_fill  = 1'b1;
    fill_events = 0;
    wd_start(411, 0, 32);
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 20;
    clear_at = next_phase0(miss_at);
    second_at = clear_at + SlotCycles;
    pipe_inject(miss_at, TokenCand);
    pipe_inject(clear_at + 20, TokenCand);
    wait_until(clear_at + 1);
    for (int l = 0; l < NumLinks; l++) first_lost[l] = model_last_lost[l];
    expect_carry_stimulus(first_lost, "the first clear");

    // Compare the carry of each clear on every link with the model
    wait_until(second_at);
    for (int l = 0; l < NumLinks; l++) begin
      if (int'(clear_carry[l]) != first_lost[l]) begin
        errors++;
        $error("carry in the cut at the second clear: link %0d %0d, expected %0d", l,
               clear_carry[l], first_lost[l]);
      end
    end
    wait_until(second_at + 1);
    expect_carry_stimulus(model_last_lost, "the second clear");
    for (int l = 0; l < NumLinks; l++) begin
      if (int'(clear_carry[l]) != model_last_lost[l]) begin
        errors++;
        $error("carry after the second clear: link %0d %0d, expected %0d", l, clear_carry[l],
               model_last_lost[l]);
      end
    end
    align_fill = 1'b0;
    $display("tb_ym_ctrl: carries of %0d and %0d objects on link 0 across two clears",
             first_lost[0], model_last_lost[0]);
    wait_until(second_at + SlotCycles + 1);
    if (clear_carry != '0) begin
      errors++;
      $error("carry not taken by the next cut");
    end
    wait_until(second_at + 6 * SlotCycles);
    if (model_clears != clears_seen + 2) begin
      errors++;
      $error("%0d clears for two misses a slot apart", model_clears - clears_seen);
    end
    expect_wd_registers("after clears on a cut");

    // Four or more events of over 1500 objects per link saturate the carry
    align_fill = 1'b1;
    fill_base  = 1500;
    wait_cycles(6 * SlotCycles);
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 20;
    clear_at = next_phase0(miss_at);
    pipe_inject(miss_at, TokenCand);
    wait_until(clear_at + 2);
    for (int l = 0; l < NumLinks; l++) begin
      if (model_carry[l] != CarryMax) begin
        errors++;
        $error("carry check: the model carries %0d objects of link %0d, not the saturated %0d",
               model_carry[l], l, CarryMax);
      end
      if (int'(clear_carry[l]) != model_carry[l]) begin
        errors++;
        $error("saturated carry: link %0d %0d, expected %0d", l, clear_carry[l], model_carry[l]);
      end
    end
    align_fill = 1'b0;
    fill_base  = 0;
    wait_until(clear_at + SlotCycles + 1);
    if (clear_carry != '0) begin
      errors++;
      $error("saturated carry not taken by the next cut");
    end
    expect_clear(clears_seen, miss_at, clear_at, "clear of events with a saturated carry");
    expect_wd_registers("after a saturated carry");
    $display("tb_ym_ctrl: carry saturated at %0d on every link", CarryMax);

    // L = 410 reads out at phase 62: that event is lost, its aligner token
    // comes in T itself, and the event read out at phase 63 of L = 411 is kept
    wd_start(410, 0, 32);
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 20;
    clear_at = next_phase0(miss_at);
    pipe_inject(miss_at, TokenWeight);
    expect_clear(clears_seen, miss_at, clear_at, "clear two cycles after a read-out");
    expect_wd_registers("after a clear two cycles after a read-out");

    // COUNTER_CLEAR in the clear cycle keeps the increments of T, with a decode
    // drop of the newest event reported in T itself
    wd_start(LatencyDefault, 0, 32);
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 20;
    clear_at = next_phase0(miss_at);
    pipe_inject(miss_at, TokenCand);
    pipe_reports.push_back('{at: clear_at, port: FirstUnpackPort, link: 0, count: 1,
                           readout: -1});
    write_at(clear_at, AddrCounterClear, 1);
    if (model_counter_clear_at != clear_at) begin
      errors++;
      $error("COUNTER_CLEAR landed at %0d, not at the clear %0d", model_counter_clear_at, clear_at);
    end
    wait_cycles(12);
    stale_total = 0;
    for (int l = 0; l < NumLinks; l++) begin
      stale_total += model_last_stale[l];
      expect_reg(drops_addr(l, ReasonStale), model_last_stale[l],
                 "STALE kept through a clear at T");
    end
    if (stale_total == 0) begin
      errors++;
      $error("no stale objects in the events lost at T");
    end
    expect_reg(AddrWatchdogCount, 1, "WATCHDOG_COUNT after COUNTER_CLEAR at T");
    expect_clear(clears_seen, miss_at, clear_at, "clear with COUNTER_CLEAR at T");

    // COUNTER_CLEAR after T removes the count made at T, but keeps the stale
    // count unless the clear comes after the cycle in which it is added
    foreach (ClearDelays[i]) begin
      clears_seen = wd_arm();
      miss_at = next_phase0(cycle + 2) + 20;
      clear_at = next_phase0(miss_at);
      pipe_inject(miss_at, TokenCand);
      write_at(clear_at + ClearDelays[i], AddrCounterClear, 1);
      wait_cycles(12);
      stale_total = 0;
      for (int l = 0; l < NumLinks; l++) begin
        int expected = (ClearDelays[i] <= StaleDelay) ? model_last_stale[l] : 0;
        stale_total += model_last_stale[l];
        expect_reg(drops_addr(l, ReasonStale), expected, $sformatf(
                   "STALE after COUNTER_CLEAR at T + %0d", ClearDelays[i]));
      end
      if (stale_total == 0) begin
        errors++;
        $error("no stale objects in the events lost at T");
      end
      expect_reg(AddrWatchdogCount, 0, "WATCHDOG_COUNT after COUNTER_CLEAR after T");
      expect_clear(clears_seen, miss_at, clear_at, "clear with COUNTER_CLEAR after T");
    end
    expect_wd_registers("after the counter clears");
    $display("tb_ym_ctrl: stale counts, carries and counter clears around T checked");
  endtask

  // Clears while disabled, with the timer running and stopped
  task automatic check_watchdog_disabled();
    int clears_seen;
    int miss_at;
    int clear_at;
    int last_readout;
    int r;
    logic [31:0] status;

    // A disable while a clear is pending does not cancel it
    wd_start(LatencyDefault, 0, 32);
    clears_seen = wd_arm();
    miss_at = next_phase0(cycle + 2) + 10;
    pipe_inject(miss_at, TokenWeight);
    wait_until(miss_at + 1);
    write_reg(AddrCtrl, 0);
    expect_clear(clears_seen, miss_at, next_phase0(miss_at), "disable while pending");
    wait_idle();

    // A clear after the last read-out leaves the carry for the next enable
    write_reg(AddrCtrl, 1);
    wait_cycles(6 * SlotCycles);
    write_reg(AddrCtrl, 0);
    last_readout = cycle;
    while (cycle < last_readout + 2 * SlotCycles) begin
      @(negedge clk);
      if (sched.readout) last_readout = cycle;
    end
    clears_seen = wd_arm();
    miss_at = cycle + 3;
    pipe_inject(miss_at, TokenLink);
    wait_idle();
    if (model_clears != clears_seen + 1 || clear_carry == '0) begin
      errors++;
      $error("clear after the last read-out: %0d clears, carry %0h", model_clears - clears_seen,
             clear_carry);
    end
    expect_wd_registers("after a clear past the last read-out");

    // With the timer stopped, a miss clears in the next cycle
    clears_seen = wd_arm();
    miss_at = cycle + 4;
    pipe_inject(miss_at, TokenAlign, 16'h0005);
    expect_clear(clears_seen, miss_at, miss_at + 1, "miss while stopped");
    read_reg(AddrStatus, status);
    if (status[StatusRunning]) begin
      errors++;
      $error("timer ran after a clear while stopped");
    end

    // The carry goes to the first event read out after the enable
    write_reg(AddrCtrl, 1);
    while (!sched.readout) @(negedge clk);
    r = cycle;
    wait_until(r + 2);
    if (clear_carry != '0) begin
      errors++;
      $error("carry still held after the first cut");
    end
    wait_cycles(6 * SlotCycles);
    expect_wd_registers("after the enable following a carry");
    $display("tb_ym_ctrl: clears while disabled and while stopped checked");
  endtask

  // Top-N tokens around a clear at T = R + 209, 210 and 211. L = 604 - (T - R)
  // puts the clear on phase 0. The event read out at R is lost, and its top-N
  // token, sent before T, in T or never, must not be a miss.
  task automatic check_watchdog_topn();
    localparam int TopnGaps[3] = '{209, 210, 211};
    int clears_seen;
    int miss_at;
    int clear_at;
    int r;
    foreach (TopnGaps[i]) begin
      int gap = TopnGaps[i];
      wd_start(604 - gap, 0, 32);
      clears_seen = wd_arm();
      miss_at = next_phase0(cycle + 2) + 20;
      clear_at = next_phase0(miss_at);
      r = clear_at - gap;
      pipe_inject(miss_at, TokenUnpack);
      expect_clear(clears_seen, miss_at, clear_at, $sformatf("clear at R + %0d", gap));
      if (topn_sent.exists(r) != (r + TokenOffset[TokenTopn] <= clear_at)) begin
        errors++;
        $error("clear at R + %0d: top-N token of the lost event sent %b", gap, topn_sent.exists(r));
      end
      if (release_sent.exists(r)) begin
        errors++;
        $error("clear at R + %0d: the lost event's record released full", gap);
      end
    end
    expect_wd_registers("after clears around the top-N release");

    // Missing and spurious top-N tokens at the last latency
    wd_missing_fixed(TokenTopn);
    wd_spurious(TokenTopn, 40);
    expect_wd_registers("after the top-N misses");
    $display("tb_ym_ctrl: top-N tokens before, in and after a clear that loses the record");
  endtask

  // The switching event lost in a clear still completes the switch at its release
  task automatic check_watchdog_switch();
    int clears_seen;
    int miss_at;
    int clear_at;
    int event_slot;
    int old_active;
    aligner_on = 1'b1;
    wd_start(LatencyDefault, 0, 32);
    do @(posedge clk); while (switch_pending);
    old_active = bank_active;
    write_reg(AddrCommit, EventBase + int'(sched.slot) + 1);
    do @(negedge clk); while (!switch_take);
    event_slot = take_slot;
    clears_seen = wd_arm();
    miss_at = cycle + 3;
    pipe_inject(miss_at, TokenCand);
    clear_at = next_phase0(miss_at);
    wait_until(clear_at + 1);
    if (!switch_pending || bank_active == old_active) begin
      errors++;
      $error("switch changed by the clear that lost its event");
    end
    do @(negedge clk); while (!(sched.emit && int'(sched.emit_slot) == event_slot));
    if (!switch_pending || pipe_watch.release_full) begin
      errors++;
      $error("lost switching event: pending %b, full release %b", switch_pending,
             pipe_watch.release_full);
    end
    @(negedge clk);
    if (switch_pending || bank_active == old_active) begin
      errors++;
      $error("switch not completed at the empty release of its event");
    end
    expect_clear(clears_seen, miss_at, clear_at, "clear losing the switching event");
    aligner_on = 1'b0;
    $display("tb_ym_ctrl: a switch whose event is lost completes at its release");
  endtask

  // IRQ_STATUS.watchdog, irq_o and WATCHDOG_COUNT up to saturation
  task automatic check_watchdog_irq();
    logic [31:0] data;
    write_reg(AddrCtrl, 0);
    wait_idle();
    write_reg(AddrIrqStatus, 32'h3F);
    write_reg(AddrIrqMask, 32'(1) << IrqWatchdog);
    @(negedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq_o set with IRQ_STATUS.watchdog clear");
    end
    pipe_inject(cycle + 3, TokenRelease);
    wait_cycles(6);
    if (irq !== 1'b1) begin
      errors++;
      $error("irq_o clear after a watchdog clear");
    end
    expect_wd_registers("after a clear with the mask set");
    write_reg(AddrIrqStatus, 32'(1) << IrqWatchdog);
    @(negedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq_o set after IRQ_STATUS.watchdog was cleared");
    end
    write_reg(AddrIrqMask, 0);

    // A token every other cycle clears in every other cycle
    write_reg(AddrCounterClear, 1);
    pipe_storm = 1'b1;
    wait_cycles(2 * CounterMax + 20);
    pipe_storm = 1'b0;
    wait_cycles(4);
    expect_reg(AddrWatchdogCount, CounterMax, "WATCHDOG_COUNT saturated");
    expect_wd_registers("after saturation");
    write_reg(AddrCounterClear, 1);
    expect_reg(AddrWatchdogCount, 0, "WATCHDOG_COUNT after COUNTER_CLEAR");
    $display("tb_ym_ctrl: watchdog interrupt and count saturation checked");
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
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== IdValue) begin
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
    check_jet_cal_ctrl();
    check_jet_cal_table();
    check_commit_edge();
    check_ranges();
    check_ht_settings();
    check_all_ranges();

    // Schedule for the shortest, default and longest latency
    run_latency(LatencyMin, 6, 1'b1);
    expect_reg(AddrSyncErrors, 1, "SYNC_ERRORS after a wrong-phase sync");
    run_latency(LatencyDefault, 5, 1'b0);
    run_latency(LatencyMax, 7, 1'b0);
    run_mixed(437, 14);
    run_mixed(LatencyMin, 10);
    run_mixed(LatencyMax, 10);
    write_reg(AddrIrqStatus, 32'hFF);
    check_read_phases();

    check_commits();
    check_commit_at_start();
    check_commit_at_stop();
    check_counters();
    check_counter_clear_edges();
    check_topn_counters();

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
    check_topn_irq();
    check_topn_busy();

    check_watchdog_misses();
    check_watchdog_windows();
    check_watchdog_accounting();
    check_watchdog_disabled();
    check_watchdog_topn();
    check_watchdog_switch();
    check_watchdog_irq();
    check_take_at_readout();

    if (errors != 0) $fatal(1, "tb_ym_ctrl: %0d errors", errors);
    $display("PASS tb_ym_ctrl");
    $finish;
  end

endmodule
