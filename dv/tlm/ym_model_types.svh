// Model types and constants

  typedef bit [RecordW-1:0] ym_beat_t;
  typedef bit [$bits(ym_cascade_t)-1:0] ym_casc_bits_t;

  // Exact sums of one set, wider than the record fields
  typedef struct {
    longint px;
    longint py;
    longint sum;
  } ym_msums_t;

  // Input ports as sampled at one clock edge
  typedef struct {
    bit                           rst_n;
    bit                           slot_sync;
    bit [NumLinks-1:0]            tvalid;
    bit [NumLinks-1:0]            tlast;
    bit [NumLinks-1:0]            tuser;
    bit [NumLinks-1:0][WordW-1:0] tdata;
    ym_casc_bits_t                cascade;
    bit                           psel;
    bit                           penable;
    bit                           pwrite;
    bit [11:0]                    paddr;
    bit [31:0]                    pwdata;
    bit [3:0]                     pstrb;
    bit                           rec_done;
    bit                           topn_done;
  } ym_sample_t;

  // Expected APB response of one access phase
  typedef struct {
    bit access;
    bit         wait_state;
    bit         check_rdata;
    bit         check_err;
    bit [31:0]  rdata;
    bit         err;
    longint     setup_cycle;
    bit [31:0]  state;
  } ym_apb_expect_t;

  typedef struct {
    longint        cycle;
    ym_casc_bits_t value;
    longint        slot;
  } ym_casc_out_t;

  // Cover points seen by the model and the scoreboard
  typedef enum int {
    CovSeamDr2,
    CovSeamQuadrant,
    CovLostTrailerMerge,
    CovSilentResumeMidFrame,
    CovSaturatedEvent,
    CovSaturatedChainSum,
    CovCommitInNamedSlot,
    CovCommitLate,
    CovDropCrc,
    CovDropShort,
    CovDropLong,
    CovDropTimeout,
    CovDropOvercap,
    CovDropSkipped,
    CovDropStale,
    CovDropDuplicate,
    CovDropWindow,
    CovDropIncomplete,
    CovDropRange,
    CovDropCut,
    CovDropSaturated,
    CovDropCap,
    CovDropGarbage,
    CovDropSilent,
    CovRecordCut,
    CovRecordDrop,
    CovDr01LinkerOverlap,
    CovDr02CandBufOverlap,
    CovDr03ZeroPuSum,
    CovDr04ClaimedTrack,
    CovDr05SumsAfterNextMet,
    CovDr08FaultyPartialInChain,
    CovDr09SyncOffPhase,
    CovDr10DisableMidSlot,
    CovDr11BankWritePending,
    CovDr12OvercapPastReadout,
    CovDr13MuonBeats,
    CovDr14WeightClamp,
    CovR21Relock,
    CovR22WatchdogRecovery,
    CovR23StaticWriteBusy,
    CovR24CommitUnreadEvent,
    CovR25LateObjects,
    CovHtSaturatedChainSum,
    CovHtSaturatedApart,
    CovMhtOverflow,
    CovStallAtBudget,
    CovTrailerAtCheck,
    CovStallCheckLate,
    CovMuonClaimedVertex,
    CovMuonClaimedOffVertex,
    CovTrkSaturatedUpstream,
    CovTrkSaturatedChainSum,
    CovTrkMetOverflow,
    CovIsoElectron,
    CovIsoPhoton,
    CovIsoTau,
    CovIsoOverflow,
    CovIsoQuotaElectron,
    CovIsoQuotaPhoton,
    CovIsoQuotaTau,
    CovIsoSeedThreshold,
    CovIsoInnerEdge,
    CovIsoConeEdge,
    CovIsoSeam,
    CovIsoInnerPastCone,
    CovEmCharged,
    CovEmNeutral,
    CovTopnFull,
    CovTopnFew,
    CovTopnNone,
    CovTopnUnlocked,
    CovTopnTie,
    CovTopnTieInBeat,
    CovTopnTieAcrossBeats,
    CovTopnTieAtLast,
    CovTopnSaturated,
    CovTopnEmpty,
    CovTopnStandsMainEmpty,
    CovTopnClearOnBus,
    CovTopnReleaseAtClear,
    CovTopnCut,
    CovTopnDrop,
    CovTopnStallAtBudget,
    CovTopnTrailerAtCheck,
    CovTopnStallCheckLate,
    CovTopnBothStalled,
    CovTopnCheckPastBudget,
    CovTopnTokenLost,
    CovTopnTokenSpurious,
    CovTauOneProng,
    CovTauOneProngPi0,
    CovTauThreeProngs,
    CovTauOtherProngs,
    CovTauIsolated,
    CovTauNotIsolated,
    CovTauIsoEdge,
    CovTauPi0Edge,
    CovTauSignalEdge,
    CovTauShared,
    CovTauBoth,
    CovTauSaturated,
    CovTauProngsSaturated,
    CovTauNearNeutralHadron,
    CovTauNearMuon,
    CovTauNearOffVertex,
    NumCover
  } ym_cover_e;

  localparam string CoverNames[NumCover] = '{
      "c_seam_dr2",
      "c_seam_quadrant",
      "c_lost_trailer_merge",
      "c_silent_resume_mid_frame",
      "c_saturated_event",
      "c_saturated_chain_sum",
      "c_commit_in_named_slot",
      "c_commit_late",
      "c_drop_crc",
      "c_drop_short",
      "c_drop_long",
      "c_drop_timeout",
      "c_drop_overcap",
      "c_drop_skipped",
      "c_drop_stale",
      "c_drop_duplicate",
      "c_drop_window",
      "c_drop_incomplete",
      "c_drop_range",
      "c_drop_cut",
      "c_drop_saturated",
      "c_drop_cap",
      "c_drop_garbage",
      "c_drop_silent",
      "c_record_cut",
      "c_record_drop",
      "c_dr01_linker_overlap",
      "c_dr02_cand_buf_overlap",
      "c_dr03_zero_pu_sum",
      "c_dr04_claimed_track",
      "c_dr05_sums_after_next_met",
      "c_dr08_faulty_partial_in_chain",
      "c_dr09_sync_off_phase",
      "c_dr10_disable_mid_slot",
      "c_dr11_bank_write_pending",
      "c_dr12_overcap_past_readout",
      "c_dr13_muon_beats",
      "c_dr14_weight_clamp",
      "c_r2_1_relock",
      "c_r2_2_watchdog_recovery",
      "c_r2_3_static_write_busy",
      "c_r2_4_commit_unread_event",
      "c_r2_5_late_objects",
      "c_ht_saturated_chain_sum",
      "c_ht_saturated_apart",
      "c_mht_ovf",
      "c_stall_at_budget",
      "c_trailer_at_check",
      "c_stall_check_late",
      "c_muon_claimed_vertex",
      "c_muon_claimed_off_vertex",
      "c_trk_saturated_upstream",
      "c_trk_saturated_chain_sum",
      "c_trkmet_ovf",
      "c_iso_electron",
      "c_iso_photon",
      "c_iso_tau",
      "c_iso_ovf",
      "c_iso_quota_electron",
      "c_iso_quota_photon",
      "c_iso_quota_tau",
      "c_iso_seed_threshold",
      "c_iso_inner_edge",
      "c_iso_cone_edge",
      "c_iso_seam",
      "c_iso_inner_past_cone",
      "c_em_charged",
      "c_em_neutral",
      "c_topn_full",
      "c_topn_few",
      "c_topn_none",
      "c_topn_unlocked",
      "c_topn_tie",
      "c_topn_tie_in_beat",
      "c_topn_tie_across_beats",
      "c_topn_tie_at_last",
      "c_topn_saturated",
      "c_topn_empty",
      "c_topn_stands_main_empty",
      "c_topn_clear_on_bus",
      "c_topn_release_at_clear",
      "c_topn_cut",
      "c_topn_drop",
      "c_topn_stall_at_budget",
      "c_topn_trailer_at_check",
      "c_topn_stall_check_late",
      "c_topn_both_stalled",
      "c_topn_check_past_budget",
      "c_topn_token_lost",
      "c_topn_token_spurious",
      "c_tau_one_prong",
      "c_tau_one_prong_pi0",
      "c_tau_three_prongs",
      "c_tau_other_prongs",
      "c_tau_isolated",
      "c_tau_not_isolated",
      "c_tau_iso_edge",
      "c_tau_pi0_edge",
      "c_tau_signal_edge",
      "c_tau_shared",
      "c_tau_both",
      "c_tau_saturated",
      "c_tau_prongs_saturated",
      "c_tau_near_neutral_hadron",
      "c_tau_near_muon",
      "c_tau_near_off_vertex"
  };

  typedef bit [NumCover-1:0] ym_cover_t;

  // Tokens checked by the watchdog, in pipeline order up to the record's release, then the
  // top-N release
  typedef enum int {
    StageAlign,
    StageUnpack,
    StageStore,
    StageLink,
    StageWeight,
    StageCand,
    StageJet,
    StageMerge,
    StageMet,
    StageRelease,
    StageTopn,
    NumStages
  } ym_stage_e;

  localparam string StageNames[NumStages] = '{
      "align",
      "unpack",
      "store",
      "link",
      "weight",
      "cand",
      "jet",
      "merge",
      "met",
      "release_full",
      "release_topn"
  };

  // Token cycles after the read-out start; the sum tree and MET tokens follow the close
  localparam int StageOffset[NumStages] = '{
      2, 36, 68, 76, 136, 160, OffJets, -1, -1, PipeDepth, OffTopnRelease
  };
  localparam int OffCapDecided = 47;
  localparam int ReadoutCycles = 32;
  localparam int WatchdogCountMax = 65535;

  // Interrupt status bits
  localparam int IrqSyncError = 0;
  localparam int IrqLateCommit = 1;
  localparam int IrqRecordCut = 2;
  localparam int IrqRecordDrop = 3;
  localparam int IrqCascadeIncomplete = 4;
  localparam int IrqWatchdog = 5;
  localparam int IrqTopnCut = 6;
  localparam int IrqTopnDrop = 7;
  localparam int NumIrq = 8;

  typedef bit [NumStages-1:0] ym_stages_t;

  // Token upset that the testbench injects
  typedef struct {
    ym_stage_e stage;
    longint    cycle;
    bit        spurious;
  } ym_upset_t;

  // Interrupt bit set somewhere inside a window of cycles
  typedef struct {
    int     irq_bit;
    longint first;
    longint last;
  } ym_irq_set_t;

  // Write-one-to-clear, mask write or reset of the interrupt status
  typedef struct {
    bit [NumIrq-1:0] clear;
    bit              mask_write;
    bit [NumIrq-1:0] mask;
    longint          cycle;
  } ym_irq_write_t;

  // Frame outcomes
  typedef enum int {
    OutOpen,
    OutGood,
    OutCrc,
    OutShort,
    OutLong,
    OutTimeout
  } ym_outcome_e;

  typedef enum int {
    RoleSlot,
    RoleDuplicate,
    RoleWindow
  } ym_role_e;

  // Decoded object
  typedef struct {
    int pt;
    int eta;
    int phi;
    int z0;
    bit charge;
    int quality;
    bit sat;
    bit em;
    int link;
    int index;
    int key;
  } ym_mobj_t;

  // Register addresses
  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrCtrl = 12'h004;
  localparam bit [11:0] AddrStatus = 12'h008;
  localparam bit [11:0] AddrIrqStatus = 12'h00C;
  localparam bit [11:0] AddrIrqMask = 12'h010;
  localparam bit [11:0] AddrCounterClear = 12'h014;
  localparam bit [11:0] AddrLatency = 12'h020;
  localparam bit [11:0] AddrLinkEnable = 12'h024;
  localparam bit [11:0] AddrLinkId = 12'h028;
  localparam bit [11:0] AddrChainPos = 12'h02C;
  localparam bit [11:0] AddrRelock = 12'h030;
  localparam bit [11:0] AddrTimeout = 12'h034;
  localparam bit [11:0] AddrSatPolicy = 12'h038;
  localparam bit [11:0] AddrCascadeWindow = 12'h03C;
  localparam bit [11:0] AddrDefaultZ0 = 12'h040;
  localparam bit [11:0] AddrSlotCount = 12'h050;
  localparam bit [11:0] AddrSyncErrors = 12'h054;
  localparam bit [11:0] AddrRecordDrops = 12'h058;
  localparam bit [11:0] AddrRecordCuts = 12'h05C;
  localparam bit [11:0] AddrCascadeDiscards = 12'h060;
  localparam bit [11:0] AddrWatchdogCount = 12'h064;
  localparam bit [11:0] AddrTopnCuts = 12'h068;
  localparam bit [11:0] AddrTopnDrops = 12'h06C;
  localparam bit [11:0] AddrBankFirst = 12'h100;
  localparam bit [11:0] AddrTrkCut = 12'h100;
  localparam bit [11:0] AddrCluCut = 12'h104;
  localparam bit [11:0] AddrMuCut = 12'h108;
  localparam bit [11:0] AddrZ0Range = 12'h10C;
  localparam bit [11:0] AddrLinkDr2 = 12'h110;
  localparam bit [11:0] AddrEnergyMargin = 12'h114;
  localparam bit [11:0] AddrMuonDr2 = 12'h118;
  localparam bit [11:0] AddrPvDz = 12'h11C;
  localparam bit [11:0] AddrConeDr2 = 12'h120;
  localparam bit [11:0] AddrMinDr2 = 12'h124;
  localparam bit [11:0] AddrZoneEta01 = 12'h128;
  localparam bit [11:0] AddrZoneEta2 = 12'h12C;
  localparam bit [11:0] AddrLogOffset = 12'h130;
  localparam bit [11:0] AddrJetSeedPt = 12'h134;
  localparam bit [11:0] AddrJetConeDr2 = 12'h138;
  localparam bit [11:0] AddrHtJetPt = 12'h13C;
  localparam bit [11:0] AddrCommit = 12'h140;
  localparam bit [11:0] AddrHtJetEta = 12'h144;
  localparam bit [11:0] AddrIsoEPt = 12'h148;
  localparam bit [11:0] AddrIsoGPt = 12'h14C;
  localparam bit [11:0] AddrIsoTauPt = 12'h150;
  localparam bit [11:0] AddrIsoEgConeDr2 = 12'h154;
  localparam bit [11:0] AddrIsoEgInnerDr2 = 12'h158;
  localparam bit [11:0] AddrIsoTauConeDr2 = 12'h15C;
  localparam bit [11:0] AddrIsoTauInnerDr2 = 12'h160;
  localparam bit [11:0] AddrTauSignalDr2 = 12'h164;
  localparam bit [11:0] AddrTauPi0Pt = 12'h168;
  localparam bit [11:0] AddrTauIsoRel = 12'h16C;
  localparam bit [11:0] AddrWtable = 12'h800;

  // Banked registers from 0x100 to 0x16C. COMMIT sits at index 16 and is not banked.
  localparam int unsigned NumBankRegs = 28;
  localparam int unsigned BankIsoFirst = 18;
  localparam int unsigned BankTauFirst = 25;
  localparam bit [31:0] IdValue = 32'h594D_0106;
  localparam bit [7:0] RecordVersionValue = RecordVersion;

  // Top-N stream
  localparam int TopnEntries = 16;
  localparam int TopnBeats = TopnEntries + 2;
  localparam int TopnLead = PipeDepth - OffTopnRelease;

  localparam bit [31:0] BankMask[NumBankRegs] = '{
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
      32'h0000_0000,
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
      32'h0000_00FF
  };

  localparam bit [31:0] BankReset[NumBankRegs] = '{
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
      32'd0,
      32'(JetSeedPtDefault),
      32'(JetConeDefault),
      32'(HtJetPtDefault),
      32'd0,
      32'(HtJetEtaDefault),
      32'(IsoEPtDefault),
      32'(IsoGPtDefault),
      32'(IsoTauPtDefault),
      32'(IsoEgConeDefault),
      32'(IsoEgInnerDefault),
      32'(IsoTauConeDefault),
      32'(IsoTauInnerDefault),
      32'(TauSignalDefault),
      32'(TauPi0PtDefault),
      32'(TauIsoRelDefault)
  };

  localparam int AtanTable[CordicStages] = '{
      524288,
      309505,
      163534,
      83012,
      41667,
      20854,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20
  };
