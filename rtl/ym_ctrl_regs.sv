// Static and banked settings

module ym_ctrl_regs
  import ym_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic       [11:2] addr_i,
    input  logic              capture_i,
    input  logic       [31:0] wdata_i,
    input  logic       [ 3:0] strobe_i,
    input  logic       [31:0] write_word_i,
    input  logic              static_write_i,
    input  logic              bank_write_i,
    input  logic              staging_i,
    output logic              static_hit_o,
    output logic              bank_hit_o,
    output logic       [31:0] read_o,
    output logic              in_range_o,
    output ym_static_t        static_o,
    output ym_bank_t   [ 1:0] bank_o
);

  localparam int unsigned DataW = 32;
  localparam logic [LatencyW-1:0] LatencyLow = LatencyW'(LatencyMin);
  localparam logic [LatencyW-1:0] LatencyHigh = LatencyW'(LatencyMax);
  localparam logic [5:0] CascadeWindowHigh = 6'(CascadeWindowMax);
  localparam logic [JetDr2W-1:0] ConeHigh = JetDr2W'(JetConeMax);
  localparam int unsigned JetCalEnableBit = 0;
  localparam int unsigned JetCalShiftLsb = 8;

  typedef enum logic [5:0] {
    RegNone,
    RegLatency,
    RegLinkEnable,
    RegLinkId,
    RegChainPos,
    RegRelock,
    RegTimeout,
    RegSatPolicy,
    RegCascadeWindow,
    RegDefaultZ0,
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
    RegIsoEPt,
    RegIsoGPt,
    RegIsoTauPt,
    RegIsoEgConeDr2,
    RegIsoEgInnerDr2,
    RegIsoTauConeDr2,
    RegIsoTauInnerDr2,
    RegTauSignalDr2,
    RegTauPi0Pt,
    RegTauIsoRel,
    RegJetCalCtrl
  } ym_setting_e;

  // Give every code of the enum a slot, so that the select never runs off the end
  localparam int unsigned SettingW = $bits(ym_setting_e);
  localparam int unsigned NumCodes = 2 ** SettingW;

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
      iso_tau_inner_dr2: JetDr2W'(IsoTauInnerDefault),
      tau_signal_dr2: JetDr2W'(TauSignalDefault),
      tau_pi0_pt: PtW'(TauPi0PtDefault),
      tau_iso_rel: TauIsoRelW'(TauIsoRelDefault),
      jet_cal_enable: 1'b0,
      jet_cal_shift: JetCalShiftW'(JetCalShiftDefault)
  };

  // Byte address of each setting
  function automatic logic [11:0] setting_address(input ym_setting_e setting);
    logic [11:0] address;
    case (setting)
      RegLatency: address = 12'h020;
      RegLinkEnable: address = 12'h024;
      RegLinkId: address = 12'h028;
      RegChainPos: address = 12'h02C;
      RegRelock: address = 12'h030;
      RegTimeout: address = 12'h034;
      RegSatPolicy: address = 12'h038;
      RegCascadeWindow: address = 12'h03C;
      RegDefaultZ0: address = 12'h040;
      RegTrkCut: address = 12'h100;
      RegCluCut: address = 12'h104;
      RegMuCut: address = 12'h108;
      RegZ0Range: address = 12'h10C;
      RegLinkDr2: address = 12'h110;
      RegEnergyMargin: address = 12'h114;
      RegMuonDr2: address = 12'h118;
      RegPvDz: address = 12'h11C;
      RegConeDr2: address = 12'h120;
      RegMinDr2: address = 12'h124;
      RegZoneEta01: address = 12'h128;
      RegZoneEta2: address = 12'h12C;
      RegLogOffset: address = 12'h130;
      RegJetSeedPt: address = 12'h134;
      RegJetConeDr2: address = 12'h138;
      RegHtJetPt: address = 12'h13C;
      RegHtJetEta: address = 12'h144;
      RegIsoEPt: address = 12'h148;
      RegIsoGPt: address = 12'h14C;
      RegIsoTauPt: address = 12'h150;
      RegIsoEgConeDr2: address = 12'h154;
      RegIsoEgInnerDr2: address = 12'h158;
      RegIsoTauConeDr2: address = 12'h15C;
      RegIsoTauInnerDr2: address = 12'h160;
      RegTauSignalDr2: address = 12'h164;
      RegTauPi0Pt: address = 12'h168;
      RegTauIsoRel: address = 12'h16C;
      RegJetCalCtrl: address = 12'h170;
      default: address = '0;
    endcase
    return address;
  endfunction

  function automatic logic is_static(input ym_setting_e setting);
    return setting inside {RegLatency, RegLinkEnable, RegLinkId, RegChainPos, RegRelock, RegTimeout,
                           RegSatPolicy, RegCascadeWindow, RegDefaultZ0};
  endfunction

  function automatic logic is_banked(input ym_setting_e setting);
    return setting != RegNone && !is_static(setting);
  endfunction

  // Codes whose binary value has the given bit set
  function automatic logic [NumCodes-1:0] codes_with_bit(input int unsigned position);
    logic [NumCodes-1:0] codes;
    for (int unsigned s = 0; s < NumCodes; s++) begin
      codes[s] = 1'(s >> position);
    end
    return codes;
  endfunction

  function automatic logic [DataW-1:0] cut_word(input ym_cut_t cut);
    return {1'b0, cut.eta_max, 1'b0, cut.qual_min, 2'b00, cut.pt_min};
  endfunction

  function automatic logic [DataW-1:0] jet_cal_word(input logic enable,
                                                    input logic [JetCalShiftW-1:0] shift);
    logic [DataW-1:0] word;
    word = '0;
    word[JetCalEnableBit] = enable;
    word[JetCalShiftLsb+:JetCalShiftW] = shift;
    return word;
  endfunction

  // Register words hold reserved bits that no field takes
  // verilator lint_off UNUSEDSIGNAL
  function automatic ym_cut_t word_cut(input logic [DataW-1:0] word);
    return '{pt_min: word[13:0], qual_min: word[18:16], eta_max: word[30:20]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Settings as seen on the bus
  function automatic logic [DataW-1:0] static_word(input ym_setting_e setting,
                                                   input ym_static_t settings);
    logic [DataW-1:0] word;
    case (setting)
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

  function automatic logic [DataW-1:0] bank_word(input ym_setting_e setting, input ym_bank_t bank);
    logic [DataW-1:0] word;
    case (setting)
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
      RegIsoEPt: word = DataW'(bank.iso_e_pt);
      RegIsoGPt: word = DataW'(bank.iso_g_pt);
      RegIsoTauPt: word = DataW'(bank.iso_tau_pt);
      RegIsoEgConeDr2: word = DataW'(bank.iso_eg_cone_dr2);
      RegIsoEgInnerDr2: word = DataW'(bank.iso_eg_inner_dr2);
      RegIsoTauConeDr2: word = DataW'(bank.iso_tau_cone_dr2);
      RegIsoTauInnerDr2: word = DataW'(bank.iso_tau_inner_dr2);
      RegTauSignalDr2: word = DataW'(bank.tau_signal_dr2);
      RegTauPi0Pt: word = DataW'(bank.tau_pi0_pt);
      RegTauIsoRel: word = DataW'(bank.tau_iso_rel);
      RegJetCalCtrl: word = jet_cal_word(bank.jet_cal_enable, bank.jet_cal_shift);
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic logic [DataW-1:0] setting_word(
      input ym_setting_e setting, input ym_static_t settings, input ym_bank_t bank);
    return is_static(setting) ? static_word(setting, settings) : bank_word(setting, bank);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic ym_static_t static_update(
      input ym_setting_e setting, input ym_static_t settings, input logic [DataW-1:0] word);
    ym_static_t updated;
    updated = settings;
    case (setting)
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

  function automatic ym_bank_t bank_update(input ym_setting_e setting, input ym_bank_t bank,
                                           input logic [DataW-1:0] word);
    ym_bank_t updated;
    updated = bank;
    case (setting)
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
      RegIsoEPt: updated.iso_e_pt = word[PtW-1:0];
      RegIsoGPt: updated.iso_g_pt = word[PtW-1:0];
      RegIsoTauPt: updated.iso_tau_pt = word[PtW-1:0];
      RegIsoEgConeDr2: updated.iso_eg_cone_dr2 = word[JetDr2W-1:0];
      RegIsoEgInnerDr2: updated.iso_eg_inner_dr2 = word[JetDr2W-1:0];
      RegIsoTauConeDr2: updated.iso_tau_cone_dr2 = word[JetDr2W-1:0];
      RegIsoTauInnerDr2: updated.iso_tau_inner_dr2 = word[JetDr2W-1:0];
      RegTauSignalDr2: updated.tau_signal_dr2 = word[JetDr2W-1:0];
      RegTauPi0Pt: updated.tau_pi0_pt = word[PtW-1:0];
      RegTauIsoRel: updated.tau_iso_rel = word[TauIsoRelW-1:0];
      RegJetCalCtrl: begin
        updated.jet_cal_enable = word[JetCalEnableBit];
        updated.jet_cal_shift  = word[JetCalShiftLsb+:JetCalShiftW];
      end
      default: ;
    endcase
    return updated;
  endfunction

  // Check only the field bits, so that reserved bits never cause a refusal
  function automatic logic in_range(input ym_setting_e setting, input logic [DataW-1:0] word);
    logic valid;
    case (setting)
      RegLatency: valid = (word[LatencyW-1:0] >= LatencyLow) && (word[LatencyW-1:0] <= LatencyHigh);
      RegRelock, RegTimeout: valid = word[7:0] != '0;
      RegCascadeWindow: valid = word[5:0] <= CascadeWindowHigh;
      RegJetSeedPt, RegIsoEPt, RegIsoGPt, RegIsoTauPt, RegTauPi0Pt: valid = word[PtW-1:0] != '0;
      RegJetConeDr2, RegIsoEgConeDr2, RegIsoTauConeDr2, RegTauSignalDr2:
      valid = (word[JetDr2W-1:0] != '0) && (word[JetDr2W-1:0] <= ConeHigh);
      RegIsoEgInnerDr2, RegIsoTauInnerDr2: valid = word[JetDr2W-1:0] <= ConeHigh;
      default: valid = 1'b1;
    endcase
    return valid;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  ym_setting_e                           setting;
  ym_setting_e                           setup_setting_q;
  logic                                  setup_in_range_q;
  ym_static_t                            static_q;
  ym_bank_t    [         1:0]            bank_q;
  ym_bank_t                              staging_bank;
  logic        [NumCodes-1:0]            hit;
  logic        [NumCodes-1:0]            static_hit;
  logic        [NumCodes-1:0]            bank_hit;
  logic        [NumCodes-1:0][DataW-1:0] word;
  logic        [NumCodes-1:0]            setting_in_range;
  logic        [SettingW-1:0]            setting_code;

  assign staging_bank = bank_q[staging_i];

  // Decode, read and range-check every setting in parallel. The address only
  // picks among the finished results at the end, because paddr_i and pwdata_i
  // arrive late in the cycle and the decode would otherwise sit in front of
  // the read mux and the comparators.
  for (genvar s = 0; s < NumCodes; s++) begin : g_setting
    localparam ym_setting_e Setting = ym_setting_e'(s);
    localparam logic [11:0] Address = setting_address(Setting);

    if (Address != '0) begin : g_mapped
      assign hit[s] = addr_i == Address[11:2];
    end else begin : g_unmapped
      assign hit[s] = 1'b0;
    end

    assign static_hit[s] = hit[s] && is_static(Setting);
    assign bank_hit[s] = hit[s] && is_banked(Setting);
    assign word[s] = setting_word(Setting, static_q, staging_bank);
    assign setting_in_range[s] = in_range(Setting, merge_bytes(word[s], wdata_i, strobe_i));
  end

  // Select the addressed word
  for (genvar b = 0; b < DataW; b++) begin : g_read
    logic [NumCodes-1:0] column;

    for (genvar s = 0; s < NumCodes; s++) begin : g_column
      assign column[s] = word[s][b];
    end

    assign read_o[b] = |(column & hit);
  end

  // Encode the hit for the write in the access phase
  for (genvar b = 0; b < SettingW; b++) begin : g_code
    assign setting_code[b] = |(hit & codes_with_bit(b));
  end

  assign setting      = ym_setting_e'(setting_code);
  assign static_hit_o = |static_hit;
  assign bank_hit_o   = |bank_hit;

  // Register the decode and the check for the access phase. An address that
  // is no setting passes the check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_setting_q  <= RegNone;
      setup_in_range_q <= 1'b0;
    end else if (capture_i) begin
      setup_setting_q  <= setting;
      setup_in_range_q <= &(~hit | setting_in_range);
    end
  end

  assign in_range_o = setup_in_range_q;

  // Write the setting decoded in the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      static_q <= StaticReset;
      bank_q   <= {BankReset, BankReset};
    end else begin
      if (static_write_i) begin
        static_q <= static_update(setup_setting_q, static_q, write_word_i);
      end
      if (bank_write_i) begin
        bank_q[staging_i] <= bank_update(setup_setting_q, bank_q[staging_i], write_word_i);
      end
    end
  end

  assign static_o = static_q;
  assign bank_o   = bank_q;

  // Checks
  if (LatencyMin > LatencyMax || LatencyMax >= 2 ** LatencyW) begin : g_bad_latency
    $error(
        "ym_ctrl_regs: LATENCY of %0d to %0d does not fit %0d bits",
        LatencyMin,
        LatencyMax,
        LatencyW
    );
  end

  if (CascadeWindowMax >= 2 ** $bits(StaticReset.cascade_window)) begin : g_bad_window
    $error("ym_ctrl_regs: CASCADE_WINDOW up to %0d does not fit its field", CascadeWindowMax);
  end

  if (JetConeMax >= 2 ** JetDr2W) begin : g_bad_cone
    $error("ym_ctrl_regs: a dR2 bound of %0d does not fit %0d bits", JetConeMax, JetDr2W);
  end

  if (HtJetPtDefault >= 2 ** JetExactPtW || HtJetEtaDefault >= 2 ** (AngleW - 1))
  begin : g_bad_ht_reset
    $error("ym_ctrl_regs: the HT jet reset values do not fit their fields");
  end

  if (IsoEPtDefault == 0 || IsoGPtDefault == 0 || IsoTauPtDefault == 0 ||
      IsoEPtDefault >= 2 ** PtW || IsoGPtDefault >= 2 ** PtW || IsoTauPtDefault >= 2 ** PtW ||
      IsoEgConeDefault == 0 || IsoTauConeDefault == 0 || IsoEgConeDefault > JetConeMax ||
      IsoTauConeDefault > JetConeMax || IsoEgInnerDefault > JetConeMax ||
      IsoTauInnerDefault > JetConeMax)
  begin : g_bad_iso_reset
    $error("ym_ctrl_regs: the isolation reset values are outside their ranges");
  end

  if (TauSignalDefault == 0 || TauSignalDefault > JetConeMax || TauPi0PtDefault == 0 ||
      TauPi0PtDefault >= 2 ** PtW || TauIsoRelDefault >= 2 ** TauIsoRelW)
  begin : g_bad_tau_reset
    $error("ym_ctrl_regs: the tau reset values are outside their ranges");
  end

  if (JetCalShiftDefault >= 2 ** JetCalShiftW) begin : g_bad_jet_cal_reset
    $error("ym_ctrl_regs: JET_CAL_SHIFT reset %0d does not fit its field", JetCalShiftDefault);
  end

`ifndef SYNTHESIS
  a_static_write_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) static_write_i |-> is_static(
      setup_setting_q
  ) && !bank_write_i);

  a_bank_write_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_write_i |-> is_banked(
      setup_setting_q
  ));

  a_parallel_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setting_in_range[setting] == in_range(
      setting, merge_bytes(read_o, wdata_i, strobe_i)
  ));

  a_one_setting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));

  a_hit_matches_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setting != RegNone |-> setting_address(
      setting
  ) == {addr_i, 2'b00});

  a_written_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      static_write_i || bank_write_i |-> in_range(
      setup_setting_q, write_word_i
  ));

  for (genvar b = 0; b < 2; b++) begin : g_bank_range
    a_iso_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_q[b].iso_e_pt != '0 && bank_q[b].iso_g_pt != '0 && bank_q[b].iso_tau_pt != '0 &&
        bank_q[b].iso_eg_cone_dr2 != '0 && bank_q[b].iso_eg_cone_dr2 <= ConeHigh &&
        bank_q[b].iso_tau_cone_dr2 != '0 && bank_q[b].iso_tau_cone_dr2 <= ConeHigh &&
        bank_q[b].iso_eg_inner_dr2 <= ConeHigh && bank_q[b].iso_tau_inner_dr2 <= ConeHigh);

    a_tau_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_q[b].tau_signal_dr2 != '0 && bank_q[b].tau_signal_dr2 <= ConeHigh &&
        bank_q[b].tau_pi0_pt != '0);
  end
`endif

endmodule
