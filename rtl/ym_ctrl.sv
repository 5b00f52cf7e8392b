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
  localparam logic [DataW-1:0] BlockId = 32'h594D_0106;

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
    RegWtable
  } ym_reg_e;

  // Map a byte address to a register
  function automatic ym_reg_e decode(input logic [11:2] addr);
    ym_reg_e decoded;
    if (addr[11:10] == 2'b10) begin
      decoded = RegWtable;
    end else if (addr[11:10] == 2'b01) begin
      decoded = (addr[9:6] < 4'(NumLinks)) ? RegDrops : RegNone;
    end else begin
      case ({
        addr, 2'b00
      })
        12'h000: decoded = RegId;
        12'h004: decoded = RegCtrl;
        12'h008: decoded = RegStatus;
        12'h00C: decoded = RegIrqStatus;
        12'h010: decoded = RegIrqMask;
        12'h014: decoded = RegCounterClear;
        12'h050: decoded = RegSlotCount;
        12'h054: decoded = RegSyncErrors;
        12'h058: decoded = RegRecordDrops;
        12'h05C: decoded = RegRecordCuts;
        12'h060: decoded = RegCascadeDiscards;
        12'h064: decoded = RegWatchdogCount;
        12'h068: decoded = RegTopnCuts;
        12'h06C: decoded = RegTopnDrops;
        12'h140: decoded = RegCommit;
        default: decoded = RegNone;
      endcase
    end
    return decoded;
  endfunction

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
  logic       [  EventW-1:0]                               switch_event_q;
  logic       [   SlotW-1:0]                               take_slot_q;
  logic       [   SlotW-1:0]                               last_readout_slot_q;
  logic       [   DataW-1:0]                               prdata_q;
  logic                                                    wtab_read_q;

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
      .counter_clear_i(counter_clear),
      .clear_o        (pipe_clear),
      .met_due_o      (met_due_o),
      .jet_due_o      (jet_due_o),
      .stale_o        (stale),
      .carry_o        (clear_carry_o)
  );

  // Select a drop counter without reading past the last link
  function automatic logic [CounterW-1:0] drop_count(
      input logic [NumLinks-1:0][NumReasons-1:0][CounterW-1:0] counters, input logic [3:0] link,
      input logic [3:0] reason);
    logic [CounterW-1:0] value = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      if (link == 4'(l)) value = counters[l][reason];
    end
    return value;
  endfunction

  // Decode the transfer
  assign setup    = psel_i && !penable_i;
  assign access   = psel_i && penable_i && setup_seen_q;
  assign write    = access && pwrite_i;
  assign register = static_hit ? RegStatic : bank_hit ? RegBanked : decode(paddr_i[11:2]);
  assign staging  = !active_q;

  // Read the addressed register
  always_comb begin
    register_read = '0;
    case (register)
      RegId: register_read = BlockId;
      RegCtrl: register_read = DataW'(enable_q);
      RegStatus: register_read = DataW'({pending_q, active_q, busy, locked_i, sched.running});
      RegIrqStatus: register_read = DataW'(irq_status_q);
      RegIrqMask: register_read = DataW'(irq_mask_q);
      RegSlotCount: register_read = DataW'(slot_count);
      RegSyncErrors: register_read = DataW'(sync_errors);
      RegRecordDrops: register_read = DataW'(record_drops);
      RegRecordCuts: register_read = DataW'(record_cuts);
      RegCascadeDiscards: register_read = DataW'(cascade_discards);
      RegWatchdogCount: register_read = DataW'(watchdog_count);
      RegTopnCuts: register_read = DataW'(topn_cuts);
      RegTopnDrops: register_read = DataW'(topn_drops);
      RegDrops: register_read = DataW'(drop_count(drops, paddr_i[9:6], paddr_i[5:2]));
      RegCommit: register_read = DataW'(switch_event_q);
      RegStatic, RegBanked: register_read = setting_read;
      default: ;
    endcase
  end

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
  // values still hold in the access phase. A bank write is refused if a switch
  // was pending in either phase, because the staging bank can flip between
  // them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_register_q <= RegNone;
      setup_word_q     <= '0;
      setup_pending_q  <= 1'b0;
    end else if (capture) begin
      setup_register_q <= register;
      setup_word_q     <= register_read;
      setup_pending_q  <= pending_q;
    end
  end

  // Refuse the write or read as the access rules say
  always_comb begin
    error = 1'b0;
    if (setup_register_q == RegWtable) begin
      error = pending_q;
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

  // Capture read data in the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q    <= '0;
      wtab_read_q <= 1'b0;
    end else if (capture) begin
      prdata_q <= (pwrite_i || register == RegWtable || register == RegCommit) ? '0 : register_read;
      wtab_read_q <= !pwrite_i && (register == RegWtable) && !pending_q;
    end
  end

  assign prdata_o = wtab_read_q ? DataW'(wtab_rdata_i) : prdata_q;
  assign pready_o = rst_ni && !late_setup;
  assign pslverr_o = access && error;

  // Weight table, read in the setup phase so that a partial write can merge
  assign wtab_req_o = (capture || write) && (register == RegWtable) && !pending_q;
  assign wtab_write_o = write;
  assign wtab_bank_o = staging;
  assign wtab_addr_o = paddr_i[9:2];
  assign wtab_wdata_o = merge_bytes(wtab_rdata_i, pwdata_i, pstrb_i);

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
  // with the switch still waiting for an event
  assign switch_done = pending_q &&
      ((taken_q && sched.emit && (sched.emit_slot == take_slot_q)) || !busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q            <= 1'b0;
      pending_q           <= 1'b0;
      taken_q             <= 1'b0;
      switch_event_q      <= '0;
      take_slot_q         <= '0;
      last_readout_slot_q <= '0;
    end else begin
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

  logic bank_register;
  assign bank_register = register == RegBanked || register == RegWtable || register == RegCommit;

  a_pending_refuses_bank_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && write && bank_register |-> pslverr_o);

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
