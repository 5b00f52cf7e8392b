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
  localparam int unsigned StrobeW = DataW / 8;
  localparam int unsigned CounterW = 16;
  localparam int unsigned IrqW = 6;
  localparam logic [DataW-1:0] BlockId = 32'h594D_0103;
  localparam logic [LatencyW-1:0] LatencyLow = LatencyW'(LatencyMin);
  localparam logic [LatencyW-1:0] LatencyHigh = LatencyW'(LatencyMax);
  localparam logic [5:0] CascadeWindowHigh = 6'(CascadeWindowMax);
  localparam logic [JetDr2W-1:0] JetConeHigh = JetDr2W'(JetConeMax);

  // Interrupt bits
  localparam int unsigned IrqSyncError = 0;
  localparam int unsigned IrqLateCommit = 1;
  localparam int unsigned IrqRecordCut = 2;
  localparam int unsigned IrqRecordDrop = 3;
  localparam int unsigned IrqCascadeIncomplete = 4;
  localparam int unsigned IrqWatchdog = 5;
  localparam int unsigned StaleW = CountW + 3;

  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegIrqMask,
    RegCounterClear,
    RegLatency,
    RegLinkEnable,
    RegLinkId,
    RegChainPos,
    RegRelock,
    RegTimeout,
    RegSatPolicy,
    RegCascadeWindow,
    RegDefaultZ0,
    RegSlotCount,
    RegSyncErrors,
    RegRecordDrops,
    RegRecordCuts,
    RegCascadeDiscards,
    RegWatchdogCount,
    RegTrkCut,
    RegCluCut,
    RegMuCut,
    RegZ0Range,
    RegLinkDr2,
    RegEnergyMargin,
    RegMuonDr2,
    RegPvDz,
    RegConeDr2,
    RegMinDr2,
    RegZoneEta01,
    RegZoneEta2,
    RegLogOffset,
    RegJetSeedPt,
    RegJetConeDr2,
    RegHtJetPt,
    RegHtJetEta,
    RegCommit,
    RegDrops,
    RegWtable
  } ym_reg_e;

  localparam ym_static_t StaticReset = '{
      latency: LatencyW'(LatencyDefault),
      link_enable: '1,
      link_id: 18'h2C688,
      chain_pos: '0,
      relock: 8'd4,
      timeout: 8'd16,
      sat_drop: '0,
      cascade_window: 6'(CascadeWindowDefault),
      default_z0: '0
  };

  localparam ym_cut_t CutReset = '{pt_min: '0, qual_min: '0, eta_max: '1};

  localparam ym_bank_t BankReset = '{
      trk: CutReset,
      clu: CutReset,
      mu: CutReset,
      z0_min: 10'sh200,
      z0_max: 10'sh1FF,
      link_dr2: 17'd1024,
      energy_margin: 14'h3FFF,
      muon_dr2: 17'd256,
      pv_dz: 10'd40,
      cone_dr2: 17'd16384,
      min_dr2: 17'd16,
      zone_eta: '1,
      log_offset: '0,
      jet_seed_pt: PtW'(JetSeedPtDefault),
      jet_cone_dr2: JetDr2W'(JetConeDefault),
      ht_jet_pt: JetExactPtW'(HtJetPtDefault),
      ht_jet_eta: (AngleW - 1)'(HtJetEtaDefault),
      iso_e_pt: PtW'(IsoEPtDefault),
      iso_g_pt: PtW'(IsoGPtDefault),
      iso_tau_pt: PtW'(IsoTauPtDefault),
      iso_eg_cone_dr2: JetDr2W'(IsoEgConeDefault),
      iso_eg_inner_dr2: JetDr2W'(IsoEgInnerDefault),
      iso_tau_cone_dr2: JetDr2W'(IsoTauConeDefault),
      iso_tau_inner_dr2: JetDr2W'(IsoTauInnerDefault)
  };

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
        12'h020: decoded = RegLatency;
        12'h024: decoded = RegLinkEnable;
        12'h028: decoded = RegLinkId;
        12'h02C: decoded = RegChainPos;
        12'h030: decoded = RegRelock;
        12'h034: decoded = RegTimeout;
        12'h038: decoded = RegSatPolicy;
        12'h03C: decoded = RegCascadeWindow;
        12'h040: decoded = RegDefaultZ0;
        12'h050: decoded = RegSlotCount;
        12'h054: decoded = RegSyncErrors;
        12'h058: decoded = RegRecordDrops;
        12'h05C: decoded = RegRecordCuts;
        12'h060: decoded = RegCascadeDiscards;
        12'h064: decoded = RegWatchdogCount;
        12'h100: decoded = RegTrkCut;
        12'h104: decoded = RegCluCut;
        12'h108: decoded = RegMuCut;
        12'h10C: decoded = RegZ0Range;
        12'h110: decoded = RegLinkDr2;
        12'h114: decoded = RegEnergyMargin;
        12'h118: decoded = RegMuonDr2;
        12'h11C: decoded = RegPvDz;
        12'h120: decoded = RegConeDr2;
        12'h124: decoded = RegMinDr2;
        12'h128: decoded = RegZoneEta01;
        12'h12C: decoded = RegZoneEta2;
        12'h130: decoded = RegLogOffset;
        12'h134: decoded = RegJetSeedPt;
        12'h138: decoded = RegJetConeDr2;
        12'h13C: decoded = RegHtJetPt;
        12'h140: decoded = RegCommit;
        12'h144: decoded = RegHtJetEta;
        default: decoded = RegNone;
      endcase
    end
    return decoded;
  endfunction

  function automatic logic is_static(input ym_reg_e register);
    return register inside {RegLatency, RegLinkEnable, RegLinkId, RegChainPos, RegRelock,
                            RegTimeout, RegSatPolicy, RegCascadeWindow, RegDefaultZ0};
  endfunction

  function automatic logic is_banked(input ym_reg_e register);
    return register inside {RegTrkCut, RegCluCut, RegMuCut, RegZ0Range, RegLinkDr2,
                            RegEnergyMargin, RegMuonDr2, RegPvDz, RegConeDr2, RegMinDr2,
                            RegZoneEta01, RegZoneEta2, RegLogOffset, RegJetSeedPt,
                            RegJetConeDr2, RegHtJetPt, RegHtJetEta};
  endfunction

  function automatic logic is_read_only(input ym_reg_e register);
    return register inside {RegId, RegStatus, RegSlotCount, RegSyncErrors, RegRecordDrops,
                            RegRecordCuts, RegCascadeDiscards, RegWatchdogCount, RegDrops};
  endfunction

  function automatic logic [DataW-1:0] cut_word(input ym_cut_t cut);
    return {1'b0, cut.eta_max, 1'b0, cut.qual_min, 2'b00, cut.pt_min};
  endfunction

  // Register words hold reserved bits that no field takes
  // verilator lint_off UNUSEDSIGNAL
  function automatic ym_cut_t word_cut(input logic [DataW-1:0] word);
    return '{pt_min: word[13:0], qual_min: word[18:16], eta_max: word[30:20]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Register contents as seen on the bus
  function automatic logic [DataW-1:0] static_word(input ym_reg_e register,
                                                   input ym_static_t settings);
    logic [DataW-1:0] word;
    case (register)
      RegLatency: word = DataW'(settings.latency);
      RegLinkEnable: word = DataW'(settings.link_enable);
      RegLinkId: word = DataW'(settings.link_id);
      RegChainPos: word = DataW'(settings.chain_pos);
      RegRelock: word = DataW'(settings.relock);
      RegTimeout: word = DataW'(settings.timeout);
      RegSatPolicy: word = DataW'(settings.sat_drop);
      RegCascadeWindow: word = DataW'(settings.cascade_window);
      RegDefaultZ0: word = DataW'(unsigned'(settings.default_z0));
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic logic [DataW-1:0] bank_word(input ym_reg_e register, input ym_bank_t bank);
    logic [DataW-1:0] word;
    case (register)
      RegTrkCut: word = cut_word(bank.trk);
      RegCluCut: word = cut_word(bank.clu);
      RegMuCut: word = cut_word(bank.mu);
      RegZ0Range: word = {6'd0, bank.z0_max, 6'd0, bank.z0_min};
      RegLinkDr2: word = DataW'(bank.link_dr2);
      RegEnergyMargin: word = DataW'(bank.energy_margin);
      RegMuonDr2: word = DataW'(bank.muon_dr2);
      RegPvDz: word = DataW'(bank.pv_dz);
      RegConeDr2: word = DataW'(bank.cone_dr2);
      RegMinDr2: word = DataW'(bank.min_dr2);
      RegZoneEta01: word = {5'd0, bank.zone_eta[1], 5'd0, bank.zone_eta[0]};
      RegZoneEta2: word = DataW'(bank.zone_eta[2]);
      RegLogOffset: word = DataW'(bank.log_offset);
      RegJetSeedPt: word = DataW'(bank.jet_seed_pt);
      RegJetConeDr2: word = DataW'(bank.jet_cone_dr2);
      RegHtJetPt: word = DataW'(bank.ht_jet_pt);
      RegHtJetEta: word = DataW'(bank.ht_jet_eta);
      default: word = '0;
    endcase
    return word;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic ym_static_t static_update(input ym_reg_e register, input ym_static_t settings,
                                               input logic [DataW-1:0] word);
    ym_static_t updated;
    updated = settings;
    case (register)
      RegLatency: updated.latency = word[LatencyW-1:0];
      RegLinkEnable: updated.link_enable = word[NumLinks-1:0];
      RegLinkId: updated.link_id = word[3*NumLinks-1:0];
      RegChainPos: updated.chain_pos = word[2:0];
      RegRelock: updated.relock = word[7:0];
      RegTimeout: updated.timeout = word[7:0];
      RegSatPolicy: updated.sat_drop = word[NumLinks-1:0];
      RegCascadeWindow: updated.cascade_window = word[5:0];
      RegDefaultZ0: updated.default_z0 = word[Z0W-1:0];
      default: ;
    endcase
    return updated;
  endfunction

  function automatic ym_bank_t bank_update(input ym_reg_e register, input ym_bank_t bank,
                                           input logic [DataW-1:0] word);
    ym_bank_t updated;
    updated = bank;
    case (register)
      RegTrkCut: updated.trk = word_cut(word);
      RegCluCut: updated.clu = word_cut(word);
      RegMuCut: updated.mu = word_cut(word);
      RegZ0Range: begin
        updated.z0_min = word[9:0];
        updated.z0_max = word[25:16];
      end
      RegLinkDr2: updated.link_dr2 = word[Dr2W-1:0];
      RegEnergyMargin: updated.energy_margin = word[PtW-1:0];
      RegMuonDr2: updated.muon_dr2 = word[Dr2W-1:0];
      RegPvDz: updated.pv_dz = word[Z0W-1:0];
      RegConeDr2: updated.cone_dr2 = word[Dr2W-1:0];
      RegMinDr2: updated.min_dr2 = word[Dr2W-1:0];
      RegZoneEta01: begin
        updated.zone_eta[0] = word[10:0];
        updated.zone_eta[1] = word[26:16];
      end
      RegZoneEta2: updated.zone_eta[2] = word[10:0];
      RegLogOffset: updated.log_offset = word[9:0];
      RegJetSeedPt: updated.jet_seed_pt = word[PtW-1:0];
      RegJetConeDr2: updated.jet_cone_dr2 = word[JetDr2W-1:0];
      RegHtJetPt: updated.ht_jet_pt = word[JetExactPtW-1:0];
      RegHtJetEta: updated.ht_jet_eta = word[AngleW-2:0];
      default: ;
    endcase
    return updated;
  endfunction

  // A static or banked value outside its stated range is refused
  function automatic logic in_range(input ym_reg_e register, input logic [DataW-1:0] word);
    logic valid;
    case (register)
      RegLatency: valid = (word[LatencyW-1:0] >= LatencyLow) && (word[LatencyW-1:0] <= LatencyHigh);
      RegRelock, RegTimeout: valid = word[7:0] != '0;
      RegCascadeWindow: valid = word[5:0] <= CascadeWindowHigh;
      RegJetSeedPt: valid = word[PtW-1:0] != '0;
      RegJetConeDr2: valid = (word[JetDr2W-1:0] != '0) && (word[JetDr2W-1:0] <= JetConeHigh);
      default: valid = 1'b1;
    endcase
    return valid;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [DataW-1:0] merge_bytes(input logic [DataW-1:0] old_word,
                                                   input logic [DataW-1:0] new_word,
                                                   input logic [StrobeW-1:0] strobe);
    logic [DataW-1:0] merged;
    for (int unsigned b = 0; b < StrobeW; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  logic                                                    enable_q;
  logic       [    IrqW-1:0]                               irq_status_q;
  logic       [    IrqW-1:0]                               irq_mask_q;
  ym_static_t                                              static_q;
  ym_bank_t   [         1:0]                               bank_q;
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
  logic                                                    busy;
  logic                                                    sync_error;
  logic       [NumLinks-1:0][NumReasons-1:0][CounterW-1:0] drops;
  logic       [CounterW-1:0]                               sync_errors;
  logic       [CounterW-1:0]                               record_drops;
  logic       [CounterW-1:0]                               record_cuts;
  logic       [CounterW-1:0]                               cascade_discards;
  logic       [CounterW-1:0]                               watchdog_count;
  logic                                                    next_boundary;
  logic                                                    pipe_clear;
  logic       [NumLinks-1:0][    StaleW-1:0]               stale;

  logic                                                    setup;
  logic                                                    access;
  logic                                                    capture;
  logic                                                    late_setup;
  logic                                                    setup_seen_q;
  logic                                                    write;
  ym_reg_e                                                 register;
  logic                                                    staging;
  logic       [   DataW-1:0]                               register_read;
  logic       [   DataW-1:0]                               merged;
  logic                                                    error;
  ym_reg_e                                                 setup_register_q;
  logic                                                    setup_in_range_q;
  logic       [   DataW-1:0]                               setup_word_q;
  logic                                                    setup_pending_q;
  logic       [   DataW-1:0]                               write_word;
  logic                                                    write_ok;
  logic                                                    counter_clear;
  logic       [    IrqW-1:0]                               irq_clear;
  logic       [    IrqW-1:0]                               irq_set;
  logic                                                    switch_done;

  // Timer and schedule
  ym_ctrl_timer u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_sync_i    (slot_sync_i),
      .enable_i       (enable_q),
      .latency_i      (static_q.latency),
      .out_busy_i     (out_busy_i),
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
      .stale_i           (stale),
      .drops_o           (drops),
      .sync_errors_o     (sync_errors),
      .record_drops_o    (record_drops),
      .record_cuts_o     (record_cuts),
      .cascade_discards_o(cascade_discards),
      .watchdog_count_o  (watchdog_count)
  );

  // Watchdog
  ym_ctrl_watchdog #(
      .merge_t(merge_t),
      .token_t(token_t)
  ) u_watchdog (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_i        (sched),
      .static_i       (static_q),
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
  assign register = decode(paddr_i[11:2]);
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
      RegDrops: register_read = DataW'(drop_count(drops, paddr_i[9:6], paddr_i[5:2]));
      RegCommit: register_read = DataW'(switch_event_q);
      default: begin
        if (is_static(register)) begin
          register_read = static_word(register, static_q);
        end else if (is_banked(register)) begin
          register_read = bank_word(register, bank_q[staging]);
        end
      end
    endcase
  end

  assign merged     = merge_bytes(register_read, pwdata_i, pstrb_i);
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

  // Decode, read and range-check in the setup phase, so that pslverr_o and the
  // register writes start from flops. Settings change only through the bus,
  // so the setup values still hold in the access phase. A bank write is
  // refused if a switch was pending in either phase, because the staging bank
  // can flip between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_register_q <= RegNone;
      setup_in_range_q <= 1'b0;
      setup_word_q     <= '0;
      setup_pending_q  <= 1'b0;
    end else if (capture) begin
      setup_register_q <= register;
      setup_in_range_q <= in_range(register, merged);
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
    end else if (is_static(setup_register_q)) begin
      error = pwrite_i && (enable_q || busy || !setup_in_range_q);
    end else if (is_banked(setup_register_q) || setup_register_q == RegCommit) begin
      error = pwrite_i && (pending_q || setup_pending_q || !setup_in_range_q);
    end
  end

  assign write_ok = write && !error;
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

  // Control, masks and settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      irq_mask_q <= '0;
      static_q   <= StaticReset;
      bank_q     <= {BankReset, BankReset};
    end else if (write_ok) begin
      if (setup_register_q == RegCtrl) begin
        enable_q <= write_word[0];
      end
      if (setup_register_q == RegIrqMask) begin
        irq_mask_q <= write_word[IrqW-1:0];
      end
      if (is_static(setup_register_q)) begin
        static_q <= static_update(setup_register_q, static_q, write_word);
      end
      if (is_banked(setup_register_q)) begin
        bank_q[staging] <= bank_update(setup_register_q, bank_q[staging], write_word);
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
  assign static_o         = static_q;
  assign bank_o           = bank_q;
  assign bank_active_o    = active_q;
  assign switch_pending_o = pending_q;
  assign switch_event_o   = switch_event_q;
  assign sync_error_o     = sync_error;
  assign pipe_clear_o     = pipe_clear;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // Checks
  if (LatencyMin > LatencyMax || LatencyMax >= 2 ** LatencyW) begin : g_bad_latency
    $error(
        "ym_ctrl: LATENCY of %0d to %0d does not fit %0d bits", LatencyMin, LatencyMax, LatencyW
    );
  end

  if (CascadeWindowMax >= 2 ** $bits(StaticReset.cascade_window)) begin : g_bad_window
    $error("ym_ctrl: CASCADE_WINDOW up to %0d does not fit its field", CascadeWindowMax);
  end

  if (HtJetPtDefault >= 2 ** JetExactPtW || HtJetEtaDefault >= 2 ** (AngleW - 1))
  begin : g_bad_ht_reset
    $error("ym_ctrl: the HT jet reset values do not fit their fields");
  end

`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(capture));

  a_decode_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> setup_register_q == register);

  a_address_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $stable(paddr_i));

  a_static_stable_while_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_q || busy |=> $stable(static_q));

  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    a_active_bank_untouched :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_q == 1'(b) |=> $stable(
        bank_q[b]
    ));
  end

  a_take_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_take_i |-> pending_q && !taken_q);

  logic bank_register;
  assign bank_register = is_banked(register) || register == RegWtable || register == RegCommit;

  a_pending_refuses_bank_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && write && bank_register |-> pslverr_o);

  a_clear_sets_watchdog_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_clear |=> irq_status_q[IrqWatchdog]);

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
