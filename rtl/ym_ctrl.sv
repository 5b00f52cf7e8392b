// Control registers, bank switch and interrupts

module ym_ctrl
  import ym_pkg::*;
#(
    parameter type merge_t = ym_pkg::ym_merge_t,
    parameter type token_t = ym_pkg::ym_token_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             slot_sync_i,
    input  logic          [            11:0] paddr_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic          [            31:0] pwdata_i,
    input  logic          [             3:0] pstrb_i,
    input  logic          [             2:0] pprot_i,
    output logic          [            31:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output ym_sched_t                        sched_o,
    output ym_static_t                       static_o,
    output ym_bank_t      [             1:0] bank_o,
    output logic                             bank_active_o,
    output logic                             switch_pending_o,
    output logic          [      EventW-1:0] switch_event_o,
    input  logic                             switch_take_i,
    input  logic                             late_commit_i,
    output logic                             wtab_req_o,
    output logic                             wtab_write_o,
    output logic                             wtab_bank_o,
    output logic          [             7:0] wtab_addr_o,
    output ym_wtab_word_t                    wtab_wdata_o,
    input  ym_wtab_word_t                    wtab_rdata_i,
    output logic                             jtab_req_o,
    output logic                             jtab_write_o,
    output logic                             jtab_bank_o,
    output logic          [ JetCalAddrW-1:0] jtab_addr_o,
    output ym_jtab_word_t                    jtab_wdata_o,
    input  ym_jtab_word_t                    jtab_rdata_i,
    input  ym_drop_t      [NumDropPorts-1:0] drop_i,
    input  logic                             locked_i,
    input  logic                             out_busy_i,
    input  logic                             record_cut_i,
    input  logic                             record_drop_i,
    input  logic                             topn_busy_i,
    input  logic                             topn_cut_i,
    input  logic                             topn_drop_i,
    input  logic                             cascade_discard_i,
    input  merge_t                           merge_i,
    output logic                             sync_error_o,
    input  ym_watch_t                        watch_i,
    input  token_t                           align_token_i,
    output logic                             pipe_clear_o,
    output logic                             met_due_o,
    output logic                             jet_due_o,
    output ym_carry_t                        clear_carry_o,
    output logic                             irq_o
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CounterW = 16;
  localparam int unsigned IrqW = 8;
  localparam logic [DataW-1:0] BlockId = 32'h594D_0107;

  // Interrupt bits
  localparam int unsigned IrqSyncError = 0;
  localparam int unsigned IrqLateCommit = 1;
  localparam int unsigned IrqRecordCut = 2;
  localparam int unsigned IrqRecordDrop = 3;
  localparam int unsigned IrqCascadeIncomplete = 4;
  localparam int unsigned IrqWatchdog = 5;
  localparam int unsigned IrqTopnCut = 6;
  localparam int unsigned IrqTopnDrop = 7;
  localparam int unsigned StaleW = CountW + 3;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegIrqMask,
    RegCounterClear,
    RegStatic,
    RegBanked,
    RegSlotCount,
    RegSyncErrors,
    RegRecordDrops,
    RegRecordCuts,
    RegCascadeDiscards,
    RegWatchdogCount,
    RegTopnCuts,
    RegTopnDrops,
    RegCommit,
    RegDrops,
    RegWtable,
    RegJtable
  } ym_reg_e;

  localparam int unsigned RegW = $bits(ym_reg_e);
  localparam int unsigned RegCodeW = $clog2(RegW);

  // Registers of this module, with their byte addresses
  localparam int unsigned NumOwn = 15;
  localparam ym_reg_e OwnReg[NumOwn] = '{
      RegId,
      RegCtrl,
      RegStatus,
      RegIrqStatus,
      RegIrqMask,
      RegCounterClear,
      RegSlotCount,
      RegSyncErrors,
      RegRecordDrops,
      RegRecordCuts,
      RegCascadeDiscards,
      RegWatchdogCount,
      RegTopnCuts,
      RegTopnDrops,
      RegCommit
  };
  localparam logic [11:0] OwnAddr[NumOwn] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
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

  // Drop counters and tables
  localparam int unsigned NumDropWords = NumLinks * NumReasons;
  localparam logic [11:0] DropsBase = 12'h400;
  localparam logic [11:10] WtableBase = 2'b10;
  localparam logic [11:10] JtableBase = 2'b11;
  localparam int unsigned NumWords = NumOwn + NumDropWords;

  // Every decode that the setup phase registers: the own registers, then the
  // drop counters, the settings and the two tables
  localparam int unsigned NumKinds = NumOwn + 5;
  localparam int unsigned KindDrops = NumOwn;
  localparam int unsigned KindStatic = NumOwn + 1;
  localparam int unsigned KindBanked = NumOwn + 2;
  localparam int unsigned KindWtable = NumOwn + 3;
  localparam int unsigned KindJtable = NumOwn + 4;

  function automatic ym_reg_e kind_register(input int unsigned index);
    ym_reg_e register;
    case (index)
      KindDrops: register = RegDrops;
      KindStatic: register = RegStatic;
      KindBanked: register = RegBanked;
      KindWtable: register = RegWtable;
      KindJtable: register = RegJtable;
      default: register = OwnReg[index];
    endcase
    return register;
  endfunction

  // Kinds whose register code has the given bit set
  function automatic logic [NumKinds-1:0] kinds_with_bit(input logic [RegCodeW-1:0] position);
    logic [NumKinds-1:0] kinds;
    ym_reg_e register;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      register = kind_register(k);
      kinds[k] = register[position];
    end
    return kinds;
  endfunction

  // Calibration table word as the bus sees it: even bin low, odd bin high
  localparam int unsigned JtabOddLsb = 16;

  function automatic logic [DataW-1:0] jtab_view(input ym_jtab_word_t word);
    logic [DataW-1:0] view;
    view = '0;
    view[JetCalFactorW-1:0] = word[JetCalFactorW-1:0];
    view[JtabOddLsb+:JetCalFactorW] = word[JetCalFactorW+:JetCalFactorW];
    return view;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic ym_jtab_word_t jtab_pack(input logic [DataW-1:0] view);
    return {view[JtabOddLsb+:JetCalFactorW], view[JetCalFactorW-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic is_read_only(input ym_reg_e register);
    return register inside {RegId, RegStatus, RegSlotCount, RegSyncErrors, RegRecordDrops,
                            RegRecordCuts, RegCascadeDiscards, RegWatchdogCount, RegTopnCuts,
                            RegTopnDrops, RegDrops};
  endfunction

  logic                                                    enable_q;
  logic       [    IrqW-1:0]                               irq_status_q;
  logic       [    IrqW-1:0]                               irq_mask_q;
  logic                                                    active_q;
  logic                                                    pending_q;
  logic                                                    taken_q;
  logic                                                    commit_idle_q;
  logic       [  EventW-1:0]                               switch_event_q;
  logic       [   SlotW-1:0]                               take_slot_q;
  logic       [   SlotW-1:0]                               last_readout_slot_q;
  logic       [   DataW-1:0]                               prdata_q;
  logic                                                    wtab_read_q;
  logic                                                    jtab_read_q;

  ym_sched_t                                               sched;
  logic       [   SlotW-1:0]                               slot_count;
  logic                                                    stream_busy;
  logic                                                    busy;
  logic                                                    sync_error;
  logic       [NumLinks-1:0][NumReasons-1:0][CounterW-1:0] drops;
  logic       [CounterW-1:0]                               sync_errors;
  logic       [CounterW-1:0]                               record_drops;
  logic       [CounterW-1:0]                               record_cuts;
  logic       [CounterW-1:0]                               cascade_discards;
  logic       [CounterW-1:0]                               watchdog_count;
  logic       [CounterW-1:0]                               topn_cuts;
  logic       [CounterW-1:0]                               topn_drops;
  logic                                                    next_boundary;
  logic                                                    pipe_clear;
  logic       [NumLinks-1:0][    StaleW-1:0]               stale;
  ym_static_t                                              static_settings;
  ym_bank_t   [         1:0]                               banks;

  logic                                                    setup;
  logic                                                    access;
  logic                                                    capture;
  logic                                                    late_setup;
  logic                                                    setup_seen_q;
  logic                                                    write;
  ym_reg_e                                                 register;
  logic                                                    staging;
  logic       [   DataW-1:0]                               register_read;
  logic                                                    error;
  ym_reg_e                                                 setup_register_q;
  logic                                                    setup_in_range;
  logic       [   DataW-1:0]                               setup_word_q;
  logic                                                    setup_pending_q;
  logic       [   DataW-1:0]                               write_word;
  logic                                                    write_ok;
  logic                                                    counter_clear;
  logic       [    IrqW-1:0]                               irq_clear;
  logic       [    IrqW-1:0]                               irq_set;
  logic                                                    switch_done;
  logic                                                    static_hit;
  logic                                                    bank_hit;
  logic       [   DataW-1:0]                               setting_read;
  logic                                                    static_write;
  logic                                                    bank_write;

  // Read select
  logic       [  NumOwn-1:0]                               own_hit;
  logic       [NumWords-1:0]                               word_hit;
  logic       [NumWords-1:0][     DataW-1:0]               word;
  logic       [  NumOwn-1:0][     DataW-1:0]               old_word;
  logic       [   DataW-1:0]                               setup_word;
  logic       [NumKinds-1:0]                               kind_hit;
  logic       [    RegW-1:0]                               register_code;
  logic                                                    wtab_hit;
  logic                                                    jtab_hit;
  logic                                                    table_read;
  logic                                                    table_write;

  // Static and banked settings
  ym_ctrl_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .addr_i        (paddr_i[11:2]),
      .capture_i     (capture),
      .wdata_i       (pwdata_i),
      .strobe_i      (pstrb_i),
      .write_word_i  (write_word),
      .static_write_i(static_write),
      .bank_write_i  (bank_write),
      .staging_i     (staging),
      .static_hit_o  (static_hit),
      .bank_hit_o    (bank_hit),
      .read_o        (setting_read),
      .in_range_o    (setup_in_range),
      .static_o      (static_settings),
      .bank_o        (banks)
  );

  // Hold busy until both output streams are idle
  assign stream_busy = out_busy_i || topn_busy_i;

  // Timer and schedule
  ym_ctrl_timer u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_sync_i    (slot_sync_i),
      .enable_i       (enable_q),
      .latency_i      (static_settings.latency),
      .out_busy_i     (stream_busy),
      .sched_o        (sched),
      .slot_count_o   (slot_count),
      .busy_o         (busy),
      .sync_error_o   (sync_error),
      .next_boundary_o(next_boundary)
  );

  // Counters
  ym_ctrl_counters u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (counter_clear),
      .drop_i            (drop_i),
      .sync_error_i      (sync_error),
      .record_drop_i     (record_drop_i),
      .record_cut_i      (record_cut_i),
      .cascade_discard_i (cascade_discard_i),
      .watchdog_i        (pipe_clear),
      .topn_cut_i        (topn_cut_i),
      .topn_drop_i       (topn_drop_i),
      .stale_i           (stale),
      .drops_o           (drops),
      .sync_errors_o     (sync_errors),
      .record_drops_o    (record_drops),
      .record_cuts_o     (record_cuts),
      .cascade_discards_o(cascade_discards),
      .watchdog_count_o  (watchdog_count),
      .topn_cuts_o       (topn_cuts),
      .topn_drops_o      (topn_drops)
  );

  // Watchdog
  ym_ctrl_watchdog #(
      .merge_t(merge_t),
      .token_t(token_t)
  ) u_watchdog (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_i        (sched),
      .static_i       (static_settings),
      .merge_i        (merge_i),
      .token_i        (align_token_i),
      .drop_i         (drop_i),
      .next_boundary_i(next_boundary),
      .watch_i        (watch_i),
      .clear_o        (pipe_clear),
      .met_due_o      (met_due_o),
      .jet_due_o      (jet_due_o),
      .stale_o        (stale),
      .carry_o        (clear_carry_o)
  );

  // Decode the transfer
  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i && setup_seen_q;
  assign write   = access && pwrite_i;
  assign staging = !active_q;

  // Form every readable word and decode every address in parallel
  always_comb begin
    for (int unsigned k = 0; k < NumOwn; k++) begin
      own_hit[k] = paddr_i[11:2] == OwnAddr[k][11:2];
      case (OwnReg[k])
        RegId: word[k] = BlockId;
        RegCtrl: word[k] = DataW'(enable_q);
        RegStatus: word[k] = DataW'({pending_q, active_q, busy, locked_i, sched.running});
        RegIrqStatus: word[k] = DataW'(irq_status_q);
        RegIrqMask: word[k] = DataW'(irq_mask_q);
        RegSlotCount: word[k] = DataW'(slot_count);
        RegSyncErrors: word[k] = DataW'(sync_errors);
        RegRecordDrops: word[k] = DataW'(record_drops);
        RegRecordCuts: word[k] = DataW'(record_cuts);
        RegCascadeDiscards: word[k] = DataW'(cascade_discards);
        RegWatchdogCount: word[k] = DataW'(watchdog_count);
        RegTopnCuts: word[k] = DataW'(topn_cuts);
        RegTopnDrops: word[k] = DataW'(topn_drops);
        default: word[k] = '0;
      endcase
      case (OwnReg[k])
        RegCtrl: old_word[k] = DataW'(enable_q);
        RegIrqMask: old_word[k] = DataW'(irq_mask_q);
        RegCommit: old_word[k] = DataW'(switch_event_q);
        default: old_word[k] = '0;
      endcase
    end
    for (int unsigned i = 0; i < NumDropWords; i++) begin
      word_hit[NumOwn+i] = paddr_i[11:2] == DropsBase[11:2] + 10'(i);
      word[NumOwn+i] = DataW'(drops[i/NumReasons][i%NumReasons]);
    end
    word_hit[NumOwn-1:0] = own_hit;
  end

  // Select the addressed word through a balanced OR of one-hot terms. A chain
  // of priority muxes behind the decode missed timing from paddr_i.
  for (genvar b = 0; b < DataW; b++) begin : g_read_bit
    logic [NumWords-1:0] column;
    logic [  NumOwn-1:0] old_column;

    for (genvar k = 0; k < NumWords; k++) begin : g_column
      assign column[k] = word[k][b];
    end

    for (genvar k = 0; k < NumOwn; k++) begin : g_old_column
      assign old_column[k] = old_word[k][b];
    end

    assign register_read[b] = |(column & word_hit) || setting_read[b];
    assign setup_word[b] = |(old_column & own_hit) || setting_read[b];
  end

  // Encode the decoded register for the access phase
  assign kind_hit = {
    paddr_i[11:10] == JtableBase,
    paddr_i[11:10] == WtableBase,
    bank_hit,
    static_hit,
    |word_hit[NumWords-1:NumOwn],
    own_hit
  };

  for (genvar b = 0; b < RegW; b++) begin : g_register_bit
    assign register_code[b] = |(kind_hit & kinds_with_bit(RegCodeW'(b)));
  end

  assign register = ym_reg_e'(register_code);

  assign write_word = merge_bytes(setup_word_q, pwdata_i, pstrb_i);

  // Give one wait state to a transfer whose setup phase fell in reset, so
  // that its access phase still starts from a decoded setup
  assign late_setup = psel_i && penable_i && !setup_seen_q;
  assign capture    = setup || late_setup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= capture;
    end
  end

  // Decode and read in the setup phase, so that pslverr_o and the register
  // writes start from flops. The settings module range-checks the merged word
  // in the same phase. Settings change only through the bus, so the setup
  // values still hold in the access phase. A bank or table write is refused if
  // a switch was pending in either phase, because the staging bank can flip
  // between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_register_q <= RegNone;
      setup_word_q     <= '0;
      setup_pending_q  <= 1'b0;
    end else if (capture) begin
      setup_register_q <= register;
      setup_word_q     <= setup_word;
      setup_pending_q  <= pending_q;
    end
  end

  // Refuse the write or read as the access rules say
  always_comb begin
    error = 1'b0;
    if (setup_register_q == RegWtable || setup_register_q == RegJtable) begin
      error = pending_q || setup_pending_q;
    end else if (setup_register_q == RegNone || is_read_only(setup_register_q)) begin
      error = pwrite_i;
    end else if (setup_register_q == RegStatic) begin
      error = pwrite_i && (enable_q || busy || !setup_in_range);
    end else if (setup_register_q == RegBanked || setup_register_q == RegCommit) begin
      error = pwrite_i && (pending_q || setup_pending_q || !setup_in_range);
    end
  end

  assign write_ok = write && !error;
  assign static_write = write_ok && (setup_register_q == RegStatic);
  assign bank_write = write_ok && (setup_register_q == RegBanked);
  assign counter_clear = write_ok && (setup_register_q == RegCounterClear) && pstrb_i[0] &&
      pwdata_i[0];

  // Capture read data in the setup phase. The tables and COMMIT have no word
  // in the select, so they read zero here.
  assign wtab_hit = paddr_i[11:10] == WtableBase;
  assign jtab_hit = paddr_i[11:10] == JtableBase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q    <= '0;
      wtab_read_q <= 1'b0;
      jtab_read_q <= 1'b0;
    end else if (capture) begin
      prdata_q    <= pwrite_i ? '0 : register_read;
      wtab_read_q <= !pwrite_i && wtab_hit && !pending_q;
      jtab_read_q <= !pwrite_i && jtab_hit && !pending_q;
    end
  end

  // Join the table word, read in the setup phase, where prdata_q holds zero
  always_comb begin
    prdata_o = prdata_q;
    if (wtab_read_q) prdata_o = prdata_o | DataW'(wtab_rdata_i);
    if (jtab_read_q) prdata_o = prdata_o | jtab_view(jtab_rdata_i);
  end

  assign pready_o = rst_ni && !late_setup;
  assign pslverr_o = access && error;

  // Read a table in the setup phase, so that a partial write can merge
  assign table_read = capture && !pending_q;
  assign table_write = write && !pending_q && !setup_pending_q;

  // Weight table
  assign wtab_req_o = (table_read && wtab_hit) || (table_write && setup_register_q == RegWtable);
  assign wtab_write_o = write;
  assign wtab_bank_o = staging;
  assign wtab_addr_o = paddr_i[9:2];
  assign wtab_wdata_o = merge_bytes(wtab_rdata_i, pwdata_i, pstrb_i);

  // Calibration table
  assign jtab_req_o = (table_read && jtab_hit) || (table_write && setup_register_q == RegJtable);
  assign jtab_write_o = write;
  assign jtab_bank_o = staging;
  assign jtab_addr_o = paddr_i[JetCalAddrW+1:2];
  assign jtab_wdata_o = jtab_pack(merge_bytes(jtab_view(jtab_rdata_i), pwdata_i, pstrb_i));

  // Control and masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      irq_mask_q <= '0;
    end else if (write_ok) begin
      if (setup_register_q == RegCtrl) begin
        enable_q <= write_word[0];
      end
      if (setup_register_q == RegIrqMask) begin
        irq_mask_q <= write_word[IrqW-1:0];
      end
    end
  end

  // Bank switch: flip when the aligner takes it, or when the block goes idle
  // with the switch still waiting for an event. A COMMIT accepted while busy
  // is clear completes from its own flag, because the sync that starts the
  // timer in the COMMIT's cycle sets busy in the next one.
  assign switch_done = pending_q &&
      ((taken_q && sched.emit && (sched.emit_slot == take_slot_q)) || !busy || commit_idle_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q            <= 1'b0;
      pending_q           <= 1'b0;
      taken_q             <= 1'b0;
      commit_idle_q       <= 1'b0;
      switch_event_q      <= '0;
      take_slot_q         <= '0;
      last_readout_slot_q <= '0;
    end else begin
      commit_idle_q <= write_ok && (setup_register_q == RegCommit) && !busy;
      if (sched.readout) begin
        last_readout_slot_q <= sched.readout_slot;
      end
      if (write_ok && setup_register_q == RegCommit) begin
        pending_q      <= 1'b1;
        taken_q        <= 1'b0;
        switch_event_q <= write_word[EventW-1:0];
      end else if (pending_q && !taken_q && switch_take_i) begin
        active_q    <= !active_q;
        taken_q     <= 1'b1;
        take_slot_q <= sched.readout ? sched.readout_slot : last_readout_slot_q;
      end else if (switch_done) begin
        active_q  <= taken_q ? active_q : !active_q;
        pending_q <= 1'b0;
        taken_q   <= 1'b0;
      end
    end
  end

  // Sticky interrupt status, where a new event wins over a clear
  always_comb begin
    irq_set                       = '0;
    irq_set[IrqSyncError]         = sync_error;
    irq_set[IrqLateCommit]        = late_commit_i;
    irq_set[IrqRecordCut]         = record_cut_i;
    irq_set[IrqRecordDrop]        = record_drop_i;
    irq_set[IrqCascadeIncomplete] = merge_i.valid && merge_i.incomplete;
    irq_set[IrqWatchdog]          = pipe_clear;
    irq_set[IrqTopnCut]           = topn_cut_i;
    irq_set[IrqTopnDrop]          = topn_drop_i;
  end
  assign irq_clear = (write_ok && setup_register_q == RegIrqStatus) ?
      pwdata_i[IrqW-1:0] & {IrqW{pstrb_i[0]}} : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  // Outputs
  assign irq_o            = |(irq_status_q & irq_mask_q);
  assign sched_o          = sched;
  assign static_o         = static_settings;
  assign bank_o           = banks;
  assign bank_active_o    = active_q;
  assign switch_pending_o = pending_q;
  assign switch_event_o   = switch_event_q;
  assign sync_error_o     = sync_error;
  assign pipe_clear_o     = pipe_clear;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // Checks
`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(capture));

  a_decode_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> setup_register_q == register);

  a_address_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $stable(paddr_i));

  a_static_stable_while_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_q || busy |=> $stable(
      static_settings
  ));

  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    a_active_bank_untouched :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_q == 1'(b) |=> $stable(
        banks[b]
    ));
  end

  a_take_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_take_i |-> pending_q && !taken_q);

  a_idle_commit_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_ok && setup_register_q == RegCommit && !busy |=> pending_q ##1 !pending_q);

  logic bank_register;
  assign bank_register = register inside {RegBanked, RegWtable, RegJtable, RegCommit};

  a_pending_refuses_bank_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && write && bank_register |-> pslverr_o);

  a_one_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(word_hit) && $onehot0(kind_hit));

  a_no_switch_inside_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> !pending_q || setup_pending_q);

  a_table_request_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wtab_req_o || jtab_req_o |-> !pending_q && (capture || (write && !setup_pending_q)));

  a_one_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wtab_req_o && jtab_req_o));

  a_table_refused_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && setup_register_q inside {RegWtable, RegJtable} && setup_pending_q |->
      pslverr_o && prdata_o == '0);

  a_clear_sets_watchdog_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_clear |=> irq_status_q[IrqWatchdog]);

  a_topn_cut_sets_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) topn_cut_i |=> irq_status_q[IrqTopnCut]);

  a_topn_drop_sets_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      topn_drop_i |=> irq_status_q[IrqTopnDrop]);

  a_busy_holds_for_topn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) topn_busy_i |=> busy);

  a_clear_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear && !counter_clear && watchdog_count != '1 |=> watchdog_count == $past(
      watchdog_count
  ) + 1'b1);

  a_clear_at_slot_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear |-> sched.slot_start || !sched.running);

`endif

endmodule
