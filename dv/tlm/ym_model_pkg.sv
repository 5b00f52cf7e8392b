// yurt-met transaction-level model

package ym_model_pkg;

  import ym_pkg::*;
  import ym_model_iso_pkg::*;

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
      "c_em_neutral"
  };

  typedef bit [NumCover-1:0] ym_cover_t;

  // Tokens checked by the watchdog, in pipeline order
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
      "release_full"
  };

  // Token cycles after the read-out start; the sum tree and MET tokens follow the close
  localparam int StageOffset[NumStages] = '{2, 36, 68, 76, 136, 160, OffJets, -1, -1, PipeDepth};
  localparam int OffCapDecided = 47;
  localparam int WatchdogCountMax = 65535;

  // Interrupt status bits
  localparam int IrqSyncError = 0;
  localparam int IrqLateCommit = 1;
  localparam int IrqRecordCut = 2;
  localparam int IrqRecordDrop = 3;
  localparam int IrqCascadeIncomplete = 4;
  localparam int IrqWatchdog = 5;
  localparam int NumIrq = 6;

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
  localparam bit [11:0] AddrWtable = 12'h800;

  // Banked registers from 0x100 to 0x160. COMMIT sits at index 16 and is not banked.
  localparam int unsigned NumBankRegs = 25;
  localparam int unsigned BankIsoFirst = 18;
  localparam bit [31:0] IdValue = 32'h594D_0104;
  localparam bit [7:0] RecordVersionValue = RecordVersion;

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
      32'h0003_FFFF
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
      32'(IsoTauInnerDefault)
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

  // Arithmetic helpers

  function automatic int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic int sext(longint unsigned value, int width);
    longint shifted;
    shifted = longint'(value << (64 - width));
    return int'(shifted >>> (64 - width));
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // CRC-32 as zlib computes it, byte at a time, least significant byte first
  function automatic bit [31:0] crc_table(bit [7:0] index);
    bit [31:0] value = 32'(index);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
    end
    return value;
  endfunction

  class ym_crc;
    static bit [31:0] table_value[256];
    static bit        table_ready       = 0;

    static function void build();
      if (table_ready) return;
      for (int index = 0; index < 256; index++) table_value[index] = crc_table(8'(index));
      table_ready = 1;
    endfunction

    // Update a running state (held inverted) with the bytes of a word
    static function bit [31:0] update(bit [31:0] state, bit [RecordW-1:0] data, int num_bytes);
      build();
      for (int index = 0; index < num_bytes; index++) begin
        state = (state >> 8) ^ table_value[state[7:0]^data[8*index+:8]];
      end
      return state;
    endfunction
  endclass

  function automatic bit [31:0] crc_of_beats(ym_beat_t beats[$], int count);
    bit [31:0] state = '1;
    for (int index = 0; index < count; index++) state = ym_crc::update(state, beats[index], 32);
    return ~state;
  endfunction

  // Rotation of p by a binary angle
  function automatic void cordic_rotate(input int p, input int phi, output int px, output int py);
    int quadrant;
    longint residual, x, y, z, x_next, y_next, big_x, big_y;
    quadrant = ((phi + 512) >> 10) & 3;
    residual = ((phi - 1024 * quadrant + 512) & 4095) - 512;
    x = longint'(p) <<< 6;
    y = 0;
    z = residual <<< 10;
    for (int i = 0; i < CordicStages; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - AtanTable[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + AtanTable[i];
      end
      x = x_next;
      y = y_next;
    end
    big_x = (x * 39797 + (longint'(1) <<< 21)) >>> 22;
    big_y = (y * 39797 + (longint'(1) <<< 21)) >>> 22;
    case (quadrant)
      0: begin
        px = int'(big_x);
        py = int'(big_y);
      end
      1: begin
        px = int'(-big_y);
        py = int'(big_x);
      end
      2: begin
        px = int'(-big_x);
        py = int'(-big_y);
      end
      default: begin
        px = int'(big_y);
        py = int'(-big_x);
      end
    endcase
  endfunction

  // MET angle of (-px, -py)
  function automatic int cordic_angle(longint px, longint py);
    longint big_x, big_y, a, b, x, y, z, x_next, y_next, turn;
    bit swapped;
    int shift;
    big_x = -px;
    big_y = -py;
    a = big_x < 0 ? -big_x : big_x;
    b = big_y < 0 ? -big_y : big_y;
    swapped = b > a;
    if (swapped) begin
      x = a;
      a = b;
      b = x;
    end
    if (a == 0) return 0;
    shift = 28 - bit_length(a);
    x = a <<< shift;
    y = b <<< shift;
    z = 0;
    for (int i = 0; i < CordicStages; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + AtanTable[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - AtanTable[i];
      end
      x = x_next;
      y = y_next;
    end
    turn = (z + 512) >>> 10;
    if (swapped) turn = 1024 - turn;
    if (big_x < 0) turn = 2048 - turn;
    if (big_y < 0) turn = -turn;
    return int'(turn & 4095);
  endfunction

  // MET magnitude by alpha-max-beta-min
  function automatic void met_magnitude(input longint px, input longint py, output int mag,
                                        output bit overflow);
    longint a, b, first, second, big_m, rounded;
    a = px < 0 ? -px : px;
    b = py < 0 ? -py : py;
    if (b > a) begin
      first = a;
      a = b;
      b = first;
    end
    first = 127 * a + 24 * b;
    second = 106 * a + 74 * b;
    big_m = first > second ? first : second;
    rounded = (big_m + 64) >>> 7;
    overflow = rounded > 65535;
    mag = overflow ? 65535 : int'(rounded);
  endfunction

  // Reciprocal table entry
  function automatic longint recip(int f);
    longint denominator = 513 + 2 * f;
    return ((longint'(1) <<< 26) / denominator + 1) >>> 1;
  endfunction

  // Distance with the seam
  function automatic int delta_r2(int eta_a, int phi_a, int eta_b, int phi_b);
    int deta, dphi;
    deta = sext(longint'(eta_a - eta_b), 13);
    dphi = sext(longint'((phi_a - phi_b) & 4095), 12);
    if (abs_int(deta) > DeltaClamp || abs_int(dphi) > DeltaClamp) return 131071;
    return deta * deta + dphi * dphi;
  endfunction

  // Log2 table index of a neutral's sum
  function automatic int log_index(longint unsigned sum, int offset);
    int exponent, fraction, value;
    if (sum == 0) return 0;
    exponent = bit_length(sum) - 1;
    fraction = int'(((sum << 4) >> exponent) & 15);
    value = 16 * exponent + fraction - offset;
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return value;
  endfunction

  // One pile-up term
  function automatic longint unsigned weight_term(int pt, int dr2);
    longint unsigned q, m_q, product;
    int e_q, e_r, f, r;
    q   = longint'(pt) * longint'(pt);
    e_q = bit_length(q) - 16;
    if (e_q < 0) e_q = 0;
    m_q = q >> e_q;
    r = dr2;
    e_r = bit_length(longint'(r)) - 1;
    f = ((r << (16 - e_r)) >> 8) & 8'hFF;
    product = (m_q * longint'(recip(f))) & 64'hFFFF_FFFF;
    return (product << e_q) >> e_r;
  endfunction

  function automatic bit [127:0] pack_cand(
      int ctype, int pt, int eta, int phi, int z0, bit charge, int weight, int px, int py, int link,
      int index, bit sat, bit absorbed, bit claimed, int pt_raw, bit vertex = 0, bit em = 0);
    bit [127:0] cand = '0;
    cand[1:0]     = 2'(ctype);
    cand[15:2]    = 14'(pt);
    cand[27:16]   = 12'(eta);
    cand[39:28]   = 12'(phi);
    cand[49:40]   = 10'(z0);
    cand[50]      = charge;
    cand[58:51]   = 8'(weight);
    cand[74:59]   = 16'(px);
    cand[90:75]   = 16'(py);
    cand[93:91]   = 3'(link);
    cand[98:94]   = 5'(index);
    cand[99]      = sat;
    cand[100]     = absorbed;
    cand[101]     = claimed;
    cand[115:102] = 14'(pt_raw);
    cand[116]     = vertex;
    cand[117]     = em;
    return cand;
  endfunction

  function automatic bit [73:0] pack_sums(longint px, longint py, longint sum);
    bit [73:0] value;
    value[23:0]  = 24'(sum);
    value[48:24] = 25'(py);
    value[73:49] = 25'(px);
    return value;
  endfunction

  function automatic longint clamp_signed(longint value, int width, inout bit saturated);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    if (value > high) begin
      saturated = 1;
      return high;
    end
    if (value < low) begin
      saturated = 1;
      return low;
    end
    return value;
  endfunction

  // Jet with its exact sums, and the candidate slot of its seed
  typedef struct {
    int pt;
    int px;
    int py;
    int eta;
    int phi;
    int members;
    bit sat;
    int seed;
  } ym_mjet_t;

  // Seed to candidate distance, each difference clamped to 511
  function automatic int jet_dr2(int eta_seed, int phi_seed, int eta, int phi);
    int deta, dphi;
    deta = abs_int(sext(longint'(eta - eta_seed), 13));
    dphi = abs_int(sext(longint'((phi - phi_seed) & 4095), 12));
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Candidate of slot 2k (lower half of beat k) or 2k + 1 (upper half), from record beats
  function automatic bit [127:0] cand_of_slot(ym_beat_t beats[$], int slot);
    return beats[1+slot/2][128*(slot%2)+:128];
  endfunction

  // Seeded-cone jets of a record's candidate beats, in record order
  function automatic void cluster_jets(input ym_beat_t beats[$], input int seed_pt,
                                       input int cone_dr2, ref ym_mjet_t jets[$]);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots];
    int px[NumCandSlots], py[NumCandSlots];
    bit sat[NumCandSlots], claimed[NumCandSlots];
    ym_mjet_t formed[$];
    ym_mjet_t jet;
    int seed;

    // Slot fields
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = cand_of_slot(beats, slot);
      pt[slot] = int'(cand[15:2]);
      eta[slot] = sext(longint'(cand[27:16]), 12);
      phi[slot] = int'(cand[39:28]);
      px[slot] = sext(longint'(cand[74:59]), 16);
      py[slot] = sext(longint'(cand[90:75]), 16);
      sat[slot] = cand[99];
      claimed[slot] = 0;
    end

    // Form the jets hardest seed first
    for (int count = 0; count < NumJets; count++) begin
      seed = -1;
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] < seed_pt) continue;
        if (seed < 0 || pt[slot] > pt[seed]) seed = slot;
      end
      if (seed < 0) break;
      claimed[seed] = 1;
      jet = '{
          pt: pt[seed],
          px: px[seed],
          py: py[seed],
          eta: eta[seed],
          phi: phi[seed],
          members: 1,
          sat: sat[seed],
          seed: seed
      };
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] == 0) continue;
        if (jet_dr2(eta[seed], phi[seed], eta[slot], phi[slot]) >= cone_dr2) continue;
        claimed[slot] = 1;
        jet.pt += pt[slot];
        jet.px += px[slot];
        jet.py += py[slot];
        jet.members++;
        jet.sat |= sat[slot];
      end
      formed.push_back(jet);
    end

    // Sort by exact pT, ties to the jet formed first
    jets.delete();
    foreach (formed[index]) begin
      int position = jets.size();
      for (int other = 0; other < jets.size(); other++) begin
        if (formed[index].pt > jets[other].pt) begin
          position = other;
          break;
        end
      end
      jets.insert(position, formed[index]);
    end
  endfunction

  // Jet as the record carries it
  function automatic bit [JetW-1:0] pack_jet(ym_mjet_t jet);
    bit [JetW-1:0] value = '0;
    value[15:0]  = jet.pt > 65535 ? 16'hFFFF : 16'(jet.pt);
    value[27:16] = 12'(jet.eta);
    value[39:28] = 12'(jet.phi);
    value[46:40] = 7'(jet.members);
    value[47]    = jet.sat;
    value[48]    = jet.pt > 65535;
    return value;
  endfunction

  // Jet beat 0 (jets 0 to 3) or 1 (jets 4 to 7), zero past the last jet
  function automatic ym_beat_t jet_beat(ym_mjet_t jets[$], int beat_index);
    ym_beat_t beat = '0;
    for (int entry = 0; entry < JetsPerBeat; entry++) begin
      int index = JetsPerBeat * beat_index + entry;
      if (index < jets.size()) beat[JetW*entry+:JetW] = pack_jet(jets[index]);
    end
    return beat;
  endfunction

  // HT jet: exact pT at least the threshold and seed |eta| at most the bound
  function automatic bit ht_jet(ym_mjet_t jet, int pt_min, int eta_max);
    return jet.pt >= pt_min && abs_int(jet.eta) <= eta_max;
  endfunction

  // HT sums of a record's jets
  function automatic ym_msums_t ht_sums(ym_mjet_t jets[$], int pt_min, int eta_max);
    ym_msums_t sums = '{px: 0, py: 0, sum: 0};
    foreach (jets[index]) begin
      if (!ht_jet(jets[index], pt_min, eta_max)) continue;
      sums.px += jets[index].px;
      sums.py += jets[index].py;
      sums.sum = sums.sum + jets[index].pt;
    end
    return sums;
  endfunction

  function automatic ym_sums_t sums_value(ym_msums_t sums);
    ym_sums_t value;
    value.px  = SumXyW'(sums.px);
    value.py  = SumXyW'(sums.py);
    value.sum = SumPtW'(sums.sum);
    return value;
  endfunction

  function automatic ym_msums_t sums_of(ym_sums_t value);
    ym_msums_t sums;
    sums.px  = longint'(value.px);
    sums.py  = longint'(value.py);
    sums.sum = longint'(value.sum);
    return sums;
  endfunction

  // Add a partial to one set, each sum saturating on its own
  function automatic ym_msums_t merge_sums(ym_msums_t own, ym_msums_t partial, inout bit saturated);
    ym_msums_t merged;
    merged.px  = clamp_signed(own.px + partial.px, SumXyW, saturated);
    merged.py  = clamp_signed(own.py + partial.py, SumXyW, saturated);
    merged.sum = own.sum + partial.sum;
    if (merged.sum > (longint'(1) <<< SumPtW) - 1) begin
      merged.sum = (longint'(1) <<< SumPtW) - 1;
      saturated  = 1;
    end
    return merged;
  endfunction

  // Jet output of the jet unit: jet[j] and exact[j] hold record jet j, with the local HT sums
  function automatic ym_jets_t jets_value(ym_mjet_t jets[$], longint slot,
                                          int ht_pt_min = HtJetPtDefault,
                                          int ht_eta_max = HtJetEtaDefault);
    ym_jets_t value = '0;
    value.valid = 1;
    value.slot  = 16'(slot);
    foreach (jets[index]) begin
      value.jet[index] = ym_jet_t'(pack_jet(jets[index]));
      value.exact[index].pt = JetExactPtW'(jets[index].pt);
      value.exact[index].px = JetExactXyW'(jets[index].px);
      value.exact[index].py = JetExactXyW'(jets[index].py);
    end
    value.ht = sums_value(ht_sums(jets, ht_pt_min, ht_eta_max));
    return value;
  endfunction

  // Settings bank
  class ym_bank;
    bit [31:0] regs[NumBankRegs];
    bit [31:0] wtable[256];

    function void reset_regs();
      for (int index = 0; index < NumBankRegs; index++) regs[index] = BankReset[index];
    endfunction

    function void copy_from(ym_bank other);
      regs   = other.regs;
      wtable = other.wtable;
    endfunction

    function int pt_min(int collection);
      return int'(regs[collection][13:0]);
    endfunction
    function int qual_min(int collection);
      return int'(regs[collection][18:16]);
    endfunction
    function int eta_max(int collection);
      return int'(regs[collection][30:20]);
    endfunction
    function int z0_min();
      return sext(longint'(regs[3][9:0]), 10);
    endfunction
    function int z0_max();
      return sext(longint'(regs[3][25:16]), 10);
    endfunction
    function int link_dr2();
      return int'(regs[4][16:0]);
    endfunction
    function int energy_margin();
      return int'(regs[5][13:0]);
    endfunction
    function int muon_dr2();
      return int'(regs[6][16:0]);
    endfunction
    function int pv_dz();
      return int'(regs[7][9:0]);
    endfunction
    function int cone_dr2();
      return int'(regs[8][16:0]);
    endfunction
    function int min_dr2();
      int value = int'(regs[9][16:0]);
      return value == 0 ? 1 : value;
    endfunction
    function int zone_bound(int zone);
      case (zone)
        0: return int'(regs[10][10:0]);
        1: return int'(regs[10][26:16]);
        default: return int'(regs[11][10:0]);
      endcase
    endfunction
    function int log_offset();
      return int'(regs[12][9:0]);
    endfunction
    function int jet_seed_pt();
      return int'(regs[13][13:0]);
    endfunction
    function int jet_cone_dr2();
      return int'(regs[14][17:0]);
    endfunction
    function int ht_jet_pt();
      return int'(regs[15][20:0]);
    endfunction
    function int ht_jet_eta();
      return int'(regs[17][10:0]);
    endfunction
    function ym_iso_settings_t iso();
      ym_iso_settings_t settings;
      settings.e_pt      = int'(regs[BankIsoFirst][13:0]);
      settings.g_pt      = int'(regs[BankIsoFirst+1][13:0]);
      settings.tau_pt    = int'(regs[BankIsoFirst+2][13:0]);
      settings.eg_cone   = int'(regs[BankIsoFirst+3][17:0]);
      settings.eg_inner  = int'(regs[BankIsoFirst+4][17:0]);
      settings.tau_cone  = int'(regs[BankIsoFirst+5][17:0]);
      settings.tau_inner = int'(regs[BankIsoFirst+6][17:0]);
      return settings;
    endfunction
  endclass

  // Range of a banked register's value, where it has one
  function automatic bit bank_value_ok(int bank_reg, bit [31:0] value);
    case (bank_reg)
      13: return value[13:0] != 0;
      14: return value[17:0] != 0 && value[17:0] <= JetConeMax;
      18, 19, 20: return value[13:0] != 0;
      21, 23: return value[17:0] != 0 && value[17:0] <= JetConeMax;
      22, 24: return value[17:0] <= JetConeMax;
      default: return 1;
    endcase
  endfunction

  // One received frame
  class ym_frame;
    ym_role_e           role;
    longint             slot;
    bit          [15:0] event_num;
    int                 count;
    bit                 overcap;
    bit          [63:0] objects        [$];
    int                 received_early;
    int                 seen;
    ym_outcome_e        outcome;
    longint             end_cycle;
    bit          [31:0] crc_state;
  endclass

  // Expected record
  class ym_record;
    longint           slot;
    longint           release_cycle;
    longint           met_cycle;
    bit               ready;
    bit               locked;
    int               num_tracks;
    int               num_clusters;
    ym_beat_t         beats             [RecordBeats];

    // Watchdog view of the event
    longint           readout_at;
    longint           token_cycle       [  NumStages];
    int               received          [   NumLinks];
    int               dropped           [   NumLinks];
    int               early_drops       [   NumLinks];
    int               late_link         [          $];
    longint           late_cycle        [          $];
    int               late_stage        [          $];
    int               cut_stage;
    bit               cut;
    bit               empty;
    bit               sums_lost;
    bit               sums_missing;
    bit               jets_lost;
    int               jet_seed_pt;
    int               jet_cone_dr2;
    int               ht_jet_pt;
    int               ht_jet_eta;
    ym_iso_settings_t iso;
    bit               chain_vtx_missing;
    ym_mjet_t         jets              [          $];
    ym_msums_t        local_ht;
    ym_msums_t        local_trk;
    int               pv_dz;
    longint           sums_cycle;
    bit               irq_pending;
    longint           merge_first;
    longint           merge_last;
    longint           merge_seen;

    function new();
      foreach (token_cycle[stage]) token_cycle[stage] = -1;
      cut = 0;
      empty = 0;
      sums_lost = 0;
      sums_missing = 0;
      jets_lost = 0;
      jet_seed_pt = JetSeedPtDefault;
      jet_cone_dr2 = JetConeDefault;
      ht_jet_pt = HtJetPtDefault;
      ht_jet_eta = HtJetEtaDefault;
      iso = IsoSettingsReset;
      chain_vtx_missing = 0;
      local_ht = '{px: 0, py: 0, sum: 0};
      local_trk = '{px: 0, py: 0, sum: 0};
      pv_dz = int'(BankReset[7]);
      sums_cycle = -1;
      irq_pending = 0;
      merge_first = -1;
      merge_last = -1;
      merge_seen = -1;
    endfunction

    // Received and dropped counts of the status beat
    function void write_counts();
      for (int link = 0; link < NumLinks; link++) begin
        beats[BeatStatus][32*link+8+:12]  = 12'(received[link] > 4095 ? 4095 : received[link]);
        beats[BeatStatus][32*link+20+:12] = 12'(dropped[link] > 4095 ? 4095 : dropped[link]);
      end
    endfunction

    // Objects of a lost event not yet dropped for another reason by the clear
    function int stale_objects(int link, longint clear);
      int count = received[link] - early_drops[link];
      foreach (late_link[index]) begin
        if (late_link[index] != link || late_cycle[index] > clear) continue;
        if (cut && late_stage[index] > cut_stage) continue;
        count--;
      end
      return count;
    endfunction

    // Drops counted as done by stale_objects that units after a spurious token may have skipped
    function int open_drops(int link, longint clear, longint extra, ym_stage_e stage);
      int count = 0;
      if (extra < 0) return 0;
      foreach (late_link[index]) begin
        if (late_link[index] != link || late_cycle[index] > clear) continue;
        if (cut && late_stage[index] > cut_stage) continue;
        if (late_cycle[index] >= extra && late_stage[index] > stage) count++;
      end
      return count;
    endfunction

    // Only the slot and the fixed fields remain
    function void make_empty(bit [2:0] chain_pos);
      foreach (beats[index]) beats[index] = '0;
      beats[BeatHeader][31:16] = 16'(slot);
      beats[BeatHeader][33] = 1;
      beats[BeatHeader][50:48] = chain_pos;
      beats[BeatHeader][63:56] = RecordVersionValue;
      empty = 1;
      ready = 1;
      jets.delete();
      local_ht  = '{px: 0, py: 0, sum: 0};
      local_trk = '{px: 0, py: 0, sum: 0};
      foreach (token_cycle[stage]) token_cycle[stage] = -1;
      merge_first = -1;
    endfunction

    // Jets that never reached the packer leave both jet beats and the isolation beat zero. Their
    // HT sums never reach the sum tree either, so the event's local HT sums are taken as zero.
    function void lose_jets();
      for (int beat = 0; beat < JetBeats; beat++) beats[BeatJets+beat] = '0;
      beats[BeatIso] = '0;
      jets.delete();
      local_ht  = '{px: 0, py: 0, sum: 0};
      jets_lost = 1;
    endfunction

    // Lost sums take the event sums with them
    function void lose_sums();
      beats[BeatSums] = '0;
      beats[BeatSums][181] = 1;
      beats[BeatEventSums] = '0;
      sums_lost = 1;
      ready = 1;
    endfunction

    // Fill the fields taken when the record starts and return the beats sent
    function void finish(int dropped_records, bit prev_truncated, bit sync_error, int beats_sent,
                         bit truncated, ref ym_beat_t sent[$]);
      ym_beat_t trailer = '0;
      sent.delete();
      beats[BeatHeader][37]    = sync_error;
      beats[BeatHeader][47:40] = 8'(dropped_records > 255 ? 255 : dropped_records);
      beats[BeatStatus][193]   = prev_truncated;
      for (int index = 0; index < beats_sent; index++) sent.push_back(beats[index]);
      trailer[31:0] = crc_of_beats(sent, beats_sent);
      trailer[32] = truncated;
      trailer[38:33] = 6'(beats_sent);
      sent.push_back(trailer);
    endfunction
  endclass

  // Event between read-out and its cascade close
  class ym_event;
    ym_record        record;
    bit              locked;
    bit       [15:0] event_num;
    longint          complete_cycle;
    longint          close_cycle;
    longint          local_px;
    longint          local_py;
    longint          local_sum;
    bit              merged;
    bit              done;
  endclass

  class ym_model;
    // Configuration
    ym_cfg_t              cfg;
    bit                   enable;
    bit            [ 8:0] latency;
    bit            [ 5:0] link_enable;
    bit            [17:0] link_id;
    bit            [ 2:0] chain_pos;
    bit            [ 7:0] relock;
    bit            [ 7:0] timeout;
    bit            [ 5:0] sat_policy;
    bit            [ 5:0] cascade_window;
    bit            [ 9:0] default_z0;
    bit            [ 5:0] irq_mask;
    ym_bank               bank                 [       2];
    bit                   active_bank;
    bit                   switch_pending;
    bit                   switch_taken;
    longint               switch_slot;
    bit            [15:0] commit_event;
    longint               commit_cycle;
    bit                   commit_while_busy;

    // Timer
    longint               cycle;
    bit            [ 2:0] reset_history;
    bit                   in_reset;
    bit                   running;
    int                   phase;
    longint               slot;
    bit                   slot_active[longint];
    longint               slot_start[longint];
    longint               first_start;
    int                   outstanding;
    bit                   busy_previous;
    bit                   busy_status;
    longint               sync_error_cycles    [       $];
    int                   sync_errors;

    // Receivers
    ym_frame              current              [NumLinks];
    longint               last_word            [NumLinks];
    ym_frame              slot_frame[longint];
    int                   pending_received     [NumLinks];
    int                   garbage              [NumLinks];
    int                   silent_run           [NumLinks];
    bit                   resume_armed         [NumLinks];

    // Aligner
    bit                   locked;
    bit            [15:0] expected;
    int                   relock_run;
    longint               expected_slot;

    // Cascade
    ym_event              events               [       $];
    bit                   held_valid;
    ym_casc_bits_t        held_value;
    int                   cascade_discards;
    bit                   discard_before_merge;

    // Results
    ym_record             records              [       $];
    ym_record             releasing            [       $];
    ym_casc_out_t         cascade_out          [       $];
    int                   events_done;
    int                   late_commits;
    bit                   verbose;

    // APB transfer phases
    bit                   setup_in_reset;
    bit                   setup_pending;
    longint               setup_cycle;
    bit            [31:0] setup_rdata;
    bit            [31:0] setup_state;

    // Cover points hit in the current step, and the previous read-out
    ym_cover_t            cover_now;
    ym_record             last_readout;

    // Watchdog
    ym_record             readouts             [       $];
    ym_upset_t            upsets               [       $];
    bit                   miss_pending;
    longint               miss_cycle;
    longint               clear_cycles         [       $];
    int                   watchdog_count;
    int                   carry                [NumLinks];
    longint               stale_drops          [NumLinks];
    longint               stale_pending        [NumLinks];
    longint               stale_due;
    longint               stale_clear;
    longint               stale_open           [NumLinks];
    longint               stale_open_pending   [NumLinks];
    longint               extra_cycle;
    ym_stage_e            extra_stage;
    longint               dropped_total        [NumLinks];

    // Interrupt status
    ym_irq_set_t          irq_sets             [       $];
    ym_irq_write_t        irq_writes           [       $];
    int                   base_sync;
    int                   base_discards;
    int                   base_watchdog;
    longint               base_stale           [NumLinks];
    longint               base_stale_open      [NumLinks];

    function new(ym_cfg_t sizes = YmCfgFull);
      cfg = sizes;
      bank[0] = new();
      bank[1] = new();
      for (int index = 0; index < 256; index++) begin
        bank[0].wtable[index] = '0;
        bank[1].wtable[index] = '0;
      end
      cycle = 0;
      reset_history = '0;
      verbose = 0;
      setup_in_reset = 0;
      setup_cycle = 0;
      setup_rdata = 0;
      setup_state = 0;
      do_reset();
    endfunction

    function void do_reset();
      enable = 0;
      latency = 9'(LatencyDefault);
      link_enable = 6'h3F;
      link_id = 18'h2C688;
      chain_pos = 0;
      relock = 4;
      timeout = 16;
      sat_policy = 0;
      cascade_window = 6'(CascadeWindowDefault);
      default_z0 = 0;
      irq_mask = 0;
      bank[0].reset_regs();
      bank[1].reset_regs();
      active_bank = 0;
      switch_pending = 0;
      switch_taken = 0;
      commit_event = 0;
      commit_cycle = 0;
      commit_while_busy = 0;
      setup_pending = 0;
      running = 0;
      busy_previous = 0;
      busy_status = 0;
      phase = 0;
      slot = -1;
      slot_active.delete();
      slot_start.delete();
      outstanding = 0;
      sync_error_cycles.delete();
      sync_errors = 0;
      for (int link = 0; link < NumLinks; link++) begin
        current[link] = null;
        last_word[link] = 0;
        pending_received[link] = 0;
        silent_run[link] = 0;
        resume_armed[link] = 0;
      end
      slot_frame.delete();
      locked = 0;
      expected = 0;
      relock_run = 0;
      events.delete();
      held_valid = 0;
      cascade_discards = 0;
      discard_before_merge = 0;
      last_readout = null;
      records.delete();
      releasing.delete();
      cascade_out.delete();
      readouts.delete();
      upsets.delete();
      clear_cycles.delete();
      miss_pending   = 0;
      watchdog_count = 0;
      stale_due      = -1;
      extra_cycle    = -1;
      for (int link = 0; link < NumLinks; link++) begin
        carry[link] = 0;
        stale_drops[link] = 0;
        stale_pending[link] = 0;
        stale_open[link] = 0;
        stale_open_pending[link] = 0;
        dropped_total[link] = 0;
      end
      irq_writes.push_back('{clear: '1, mask_write: 1, mask: '0, cycle: cycle});
    endfunction

    function int delay_d();
      return int'(latency) - PipeDepth;
    endfunction

    function int link_cap(int link);
      if (link == LinkVtx) return VtxLinkCap;
      if (link == LinkMu) return int'(cfg.mu_link_cap);
      if (link >= LinkClu0) return int'(cfg.clu_link_cap);
      return int'(cfg.trk_link_cap);
    endfunction

    function bit busy();
      return outstanding > 0;
    endfunction

    // A record dropped whole never shows a trailer
    function void record_dropped();
      if (outstanding > 0) outstanding--;
    endfunction

    // Called once per clock edge with the sampled inputs
    function ym_apb_expect_t step(ym_sample_t in);
      ym_apb_expect_t response = '{default: 0};
      bit was_busy;
      cycle++;
      cover_now = '0;
      reset_history = {reset_history[1:0], in.rst_n};
      if (!in.rst_n || reset_history != 3'b111) begin
        if (!in_reset) do_reset();
        in_reset = 1;
        if (in.psel && !in.penable) setup_in_reset = 1;
        return response;
      end
      in_reset = 0;

      // The block is still busy in the cycle its last trailer is accepted
      was_busy = busy();
      if (in.rec_done && outstanding > 0) outstanding--;
      base_sync = sync_errors;
      base_discards = cascade_discards;
      base_watchdog = watchdog_count;
      base_stale = stale_drops;
      base_stale_open = stale_open;
      step_timer(in.slot_sync);
      step_watchdog();
      step_release();
      step_readout();
      for (int link = 0; link < NumLinks; link++) begin
        if (!link_enable[link]) continue;
        if (in.tvalid[link]) begin
          receive(link, in.tdata[link], in.tlast[link], in.tuser[link]);
          last_word[link] = cycle;
        end else if (current[link] != null && cycle - last_word[link] > longint'(timeout)) begin
          end_frame(link, OutTimeout);
        end
      end
      step_cascade(in.cascade);

      // STATUS.busy still reads set in the cycle of the last trailer and the one after it
      busy_status = busy() || was_busy || busy_previous;

      // A transfer whose setup phase fell in reset waits one cycle and reads the reset values
      if (in.psel && in.penable && setup_in_reset) begin
        response.access = 1;
        response.wait_state = 1;
        setup_in_reset = 0;
        take_read(in);
      end else if (in.psel && in.penable) begin
        response = apb(in);
        response.setup_cycle = setup_cycle;
        if (!in.pwrite) begin
          response.rdata = setup_rdata;
          response.state = setup_state;
        end
      end else if (in.psel) begin
        setup_in_reset = 0;
        setup_pending  = switch_pending;
        take_read(in);
      end
      // STATUS.busy clears two cycles after the last trailer, and the timer runs up to then
      if (running && !enable && !busy_previous) running = 0;
      busy_previous = was_busy;

      // The aligner unlocks when the timer stops
      if (!running) locked = 0;

      // Complete a switch that no read-out took, but never in the cycle of its COMMIT, because a
      // transfer whose setup phase is in the next cycle must still see it pending. A COMMIT taken
      // while STATUS.busy read clear completes in that next cycle whatever STATUS.busy shows.
      if (switch_pending && !switch_taken && cycle > commit_cycle &&
          (!busy_status || !commit_while_busy)) begin
        if (commit_while_busy) cover_now[CovR24CommitUnreadEvent] = 1;
        active_bank = !active_bank;
        switch_pending = 0;
      end
      return response;
    endfunction

    // Slot timer
    function void step_timer(bit sync);
      if (running) begin
        phase = (phase + 1) % SlotCycles;
        if (sync && phase != 0) begin
          sync_error_cycles.push_back(cycle);
          sync_errors++;
          irq_set(IrqSyncError, cycle - 1, cycle + 4);
          cover_now[CovDr09SyncOffPhase] = 1;
        end
        if (phase == 0) begin
          slot++;
          slot_start[slot]  = cycle;
          slot_active[slot] = enable;
          if (enable) outstanding++;
        end
      end else if (enable && !busy() && sync) begin
        running = 1;
        phase = 0;
        slot = 0;
        first_start = cycle;
        slot_start[slot] = cycle;
        slot_active[slot] = 1;
        outstanding++;
      end
    endfunction

    // Watchdog: misses from the injected upsets, and the clear at the next phase 0
    function void step_watchdog();
      bit cleared = 0;
      ym_record record;

      // The stale objects of a clear are counted three cycles after it
      if (cycle == stale_due) begin
        for (int link = 0; link < NumLinks; link++) begin
          stale_drops[link] += stale_pending[link];
          stale_pending[link] = 0;
          stale_open[link] += stale_open_pending[link];
          stale_open_pending[link] = 0;
        end
      end
      if (miss_pending && cycle > miss_cycle && (!running || phase == 0)) begin
        watchdog_clear();
        cleared = 1;
      end
      for (int index = upsets.size() - 1; index >= 0; index--)
      if (upsets[index].cycle < cycle) upsets.delete(index);
      foreach (upsets[index]) begin
        if (upsets[index].cycle != cycle) continue;
        if (!upsets[index].spurious) remove_token(upsets[index].stage);
        if (upsets[index].spurious && !cleared && extra_cycle < 0) begin
          extra_cycle = cycle;
          extra_stage = upsets[index].stage;
        end
        if (cleared || miss_pending) continue;
        miss_pending = 1;
        miss_cycle   = cycle;
        if (verbose)
          $display(
              "ym_model: cycle %0d watchdog miss on %s", cycle, StageNames[upsets[index].stage]
          );
      end

      // Interrupts of incomplete merges that reached the control unit
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.irq_pending && record.merge_first >= 0 && record.merge_last == cycle)
          irq_set(IrqCascadeIncomplete, record.token_cycle[StageMerge] - 2, cycle + 2);
      end
      while (readouts.size() > 0 && readouts[0].readout_at + 4 * PipeDepth < cycle)
      void'(readouts.pop_front());
    endfunction

    function bit clear_now();
      return clear_cycles.size() > 0 && clear_cycles[$] == cycle;
    endfunction

    // A removed token: the units after it never see the event
    function void remove_token(ym_stage_e stage);
      ym_record record;
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.token_cycle[stage] != cycle) continue;
        record.token_cycle[stage] = -1;

        // The jet unit feeds only the packer, which then leaves the jet beats zero
        if (stage == StageJet) begin
          record.lose_jets();
        end else begin
          if (!record.cut || stage < record.cut_stage) begin
            record.cut = 1;
            record.cut_stage = stage;
          end
          if (stage <= StageMet) record.sums_missing = 1;
          if (stage <= StageMerge) record.merge_first = -1;

          // Sums that can no longer reach the packer are sent as lost, whether or not a clear
          // comes before the sums beat
          if (stage == StageMerge || stage == StageMet) record.lose_sums();
          for (int later = stage + 1; later < NumStages; later++) begin
            if (stage <= StageCand || (stage == StageMerge && later == StageMet))
              record.token_cycle[later] = -1;
          end
        end
        if (verbose)
          $display(
              "ym_model: cycle %0d %s token of slot %0d removed",
              cycle,
              StageNames[stage],
              record.slot
          );
        return;
      end
    endfunction

    // Clear in this cycle
    function void watchdog_clear();
      int lost = 0;
      int sums_lost = 0;
      int open_total = 0;
      ym_record record;
      miss_pending = 0;
      clear_cycles.push_back(cycle);
      stale_due   = cycle + 3;
      stale_clear = cycle;
      if (watchdog_count < WatchdogCountMax) watchdog_count++;
      irq_set(IrqWatchdog, cycle, cycle + 2);
      foreach (readouts[index]) begin
        record = readouts[index];
        if (record.empty) continue;
        if (record.readout_at <= cycle - 2 && record.release_cycle > cycle) begin
          for (int link = 0; link < NumLinks; link++) begin
            int open_count = record.open_drops(link, cycle, extra_cycle, extra_stage);
            stale_pending[link] += record.stale_objects(link, cycle);
            stale_open_pending[link] += open_count;
            open_total += open_count;
            carry[link] += record.received[link];
            dropped_total[link] -= record.dropped[link];
            record.received[link] = 0;
            record.dropped[link]  = 0;
          end
          record.make_empty(chain_pos);
          abandon_event(record);
          lost++;
        end else if (record.release_cycle <= cycle && !record.sums_lost &&
                     (record.sums_missing || record.sums_cycle < 0 || record.sums_cycle > cycle)) begin
          // Sums whose MET arrives in the cycle of the clear or earlier are kept
          record.lose_sums();
          abandon_event(record);
          sums_lost++;
        end
        if (record.readout_at <= cycle - 2) begin
          foreach (record.token_cycle[stage])
          if (record.token_cycle[stage] >= cycle) record.token_cycle[stage] = -1;
          if (record.merge_seen < 0) record.merge_first = -1;
          if (record.merge_seen + MetMagLatency >= cycle) record.merge_seen = -1;
        end
      end
      $display(
          "ym_model: cycle %0d watchdog clear after the miss at %0d, %0d events lost, %0d sums lost",
          cycle, miss_cycle, lost, sums_lost);
      if (open_total > 0)
        $display(
            "ym_model: %0d drops after the spurious %s token at %0d may be counted as STALE",
            open_total,
            StageNames[extra_stage],
            extra_cycle
        );
      extra_cycle = -1;
    endfunction

    // Work of an event that stops at the clear: no more merges or transfers
    function void abandon_event(ym_record record);
      foreach (events[index]) begin
        if (events[index].record != record) continue;
        events.delete(index);
        break;
      end
      for (int index = cascade_out.size() - 1; index >= 0; index--) begin
        if (cascade_out[index].slot == record.slot && cascade_out[index].cycle > cycle)
          cascade_out.delete(index);
      end
    endfunction

    // Upset that the testbench will inject; false if it does not fit the tokens
    function bit add_upset(ym_stage_e stage, longint at, bit spurious);
      bit predicted = token_predicted(stage, at);
      if (at <= cycle || predicted == spurious) return 0;
      upsets.push_back('{stage: stage, cycle: at, spurious: spurious});
      return 1;
    endfunction

    function bit token_predicted(ym_stage_e stage, longint at);
      foreach (readouts[index]) if (readouts[index].token_cycle[stage] == at) return 1;
      return 0;
    endfunction

    // Predicted cycle of a stage's token for the event of a slot, or -1
    function longint token_of_slot(longint record_slot, ym_stage_e stage);
      foreach (readouts[index])
      if (readouts[index].slot == record_slot) return readouts[index].token_cycle[stage];
      return -1;
    endfunction

    // Record of a slot's recent read-out, or null
    function ym_record readout_of_slot(longint record_slot);
      foreach (readouts[index]) if (readouts[index].slot == record_slot) return readouts[index];
      return null;
    endfunction

    // Expected jets of a slot's record, false if the slot has no recent read-out
    function bit jets_of_slot(longint record_slot, ref ym_mjet_t jets[$]);
      jets.delete();
      foreach (readouts[index]) begin
        if (readouts[index].slot != record_slot) continue;
        jets = readouts[index].jets;
        return 1;
      end
      return 0;
    endfunction

    // Tokens expected on the nets in this cycle, and the stages that can be checked. The sum
    // tree's token is taken anywhere in its event's interval, as the watchdog takes it, and the
    // MET token is expected MetMagLatency cycles after it.
    function ym_stages_t tokens_due(ym_stages_t seen, bit [15:0] seen_slot,
                                    output ym_stages_t care);
      ym_stages_t due = '0;
      ym_record   record;
      bit         matched = 0;
      bit         missed = 0;
      care = '1;
      foreach (readouts[index]) begin
        record = readouts[index];
        for (int stage = 0; stage < StageMerge; stage++)
        due[stage] |= record.token_cycle[stage] == cycle;
        due[StageRelease] |= record.token_cycle[StageRelease] == cycle;
        if (record.merge_seen >= 0 && record.merge_seen + MetMagLatency == cycle) due[StageMet] = 1;
        if (record.merge_first < 0 || record.merge_seen >= 0 || cycle < record.merge_first ||
            cycle > record.merge_last)
          continue;
        if (seen[StageMerge] && seen_slot == 16'(record.slot)) begin
          record.merge_seen = cycle;
          matched = 1;
        end else if (cycle == record.merge_last) begin
          missed = 1;
        end
      end
      due[StageMerge] = missed ? !seen[StageMerge] : seen[StageMerge] && matched;

      // Nothing is predicted between a miss and its clear, except the upset itself
      if (miss_pending || clear_now()) care = '0;
      foreach (upsets[index]) begin
        if (upsets[index].cycle != cycle) continue;
        care[upsets[index].stage] = 1;
        due[upsets[index].stage]  = upsets[index].spurious;
      end
      return due;
    endfunction

    // Interrupt status as checked afterwards: 1, 0, or -1 where a set or a clear was too close
    bit irq_sets_sorted = 0;

    function void irq_set(int irq_bit, longint first, longint last);
      if (verbose)
        $display(
            "ym_model: cycle %0d interrupt bit %0d set from %0d to %0d", cycle, irq_bit, first, last
        );
      irq_sets.push_back('{irq_bit, first, last});
      irq_sets_sorted = 0;
    endfunction

    // Last write at or before a cycle, or -1
    function int irq_write_before(longint at);
      int low = 0;
      int high = irq_writes.size() - 1;
      int found = -1;
      int middle;
      while (low <= high) begin
        middle = (low + high) / 2;
        if (irq_writes[middle].cycle <= at) begin
          found = middle;
          low   = middle + 1;
        end else begin
          high = middle - 1;
        end
      end
      return found;
    endfunction

    function int irq_bit_expected(int irq_bit, longint at);
      longint settled = -1;
      longint unsettled = -1;
      bit set_sure = 0;
      int last_write;
      ym_irq_set_t entry;
      if (!irq_sets_sorted) begin
        irq_sets.sort() with (item.first);
        irq_sets_sorted = 1;
      end

      // Clears that surely took effect before this cycle, and any that may not have yet
      last_write = irq_write_before(at);
      for (int index = last_write; index >= 0; index--) begin
        if (!irq_writes[index].clear[irq_bit]) continue;
        if (irq_writes[index].cycle + 2 < at) begin
          settled = irq_writes[index].cycle;
          break;
        end
        if (unsettled < 0) unsettled = irq_writes[index].cycle;
      end

      // Sets after the last settled clear
      for (int index = irq_sets.size() - 1; index >= 0; index--) begin
        entry = irq_sets[index];
        if (entry.first < settled - 4 * longint'(PipeDepth)) break;
        if (entry.irq_bit != irq_bit || entry.first > at || entry.last < settled) continue;
        if (entry.first <= settled + 2 || entry.last >= at) return -1;
        if (unsettled >= 0 && unsettled + 2 >= entry.first) return -1;
        set_sure = 1;
      end
      return set_sure ? 1 : 0;
    endfunction

    function int irq_line_expected(longint at);
      int last_write = irq_write_before(at);
      bit [NumIrq-1:0] mask = '0;
      bit unknown = 0;
      int value;
      for (int index = last_write; index >= 0; index--) begin
        if (!irq_writes[index].mask_write) continue;
        if (irq_writes[index].cycle + 1 >= at) return -1;
        mask = irq_writes[index].mask;
        break;
      end
      for (int irq_bit = 0; irq_bit < NumIrq; irq_bit++) begin
        if (!mask[irq_bit]) continue;
        value = irq_bit_expected(irq_bit, at);
        if (value == 1) return 1;
        if (value < 0) unknown = 1;
      end
      return unknown ? -1 : 0;
    endfunction

    // Release bookkeeping
    function void step_release();
      while (releasing.size() > 0 && releasing[0].release_cycle <= cycle) begin
        ym_record record = releasing.pop_front();
        if (switch_pending && switch_taken && switch_slot == record.slot) begin
          switch_pending = 0;
          switch_taken   = 0;
        end
      end
    endfunction

    // Frame reception
    function bit valid_header(int link, bit [63:0] data, bit last, bit user);
      return user && !last && data[63:48] == HeaderMarker && data[42:40] == link_id[3*link+:3];
    endfunction

    function void receive(int link, bit [63:0] data, bit last, bit user);
      ym_frame frame = current[link];
      bit header = valid_header(link, data, last, user);
      if (frame == null) begin
        if (header) start_frame(link, data);
        else count_garbage(link);
        return;
      end
      if (frame.seen < frame.count) begin
        if (header) begin
          end_frame(link, OutShort);
          start_frame(link, data);
        end else if (last) begin
          end_frame(link, OutShort);
        end else begin
          take_object(link, frame, data);
        end
      end else begin
        if (header) begin
          cover_now[CovLostTrailerMerge] = 1;
          end_frame(link, OutLong);
          start_frame(link, data);
        end else if (!last) begin
          end_frame(link, OutLong);
          count_garbage(link);
        end else if (data[31:0] != ~frame.crc_state) begin
          end_frame(link, OutCrc);
        end else begin
          end_frame(link, OutGood);
        end
      end
    endfunction

    // A link back after silent read-outs sends the rest of a frame as garbage first
    function void count_garbage(int link);
      garbage[link]++;
      cover_now[CovDropGarbage] = 1;
      if (silent_run[link] >= 2) resume_armed[link] = 1;
    endfunction

    function void start_frame(int link, bit [63:0] data);
      ym_frame frame = new();
      longint  key;
      frame.event_num = data[39:24];
      frame.count = int'(data[11:0]);
      frame.overcap = frame.count > link_cap(link);
      frame.seen = 0;
      frame.received_early = 0;
      frame.outcome = OutOpen;
      frame.crc_state = ym_crc::update('1, RecordW'(data), 8);
      frame.slot = slot;
      if (running && phase < WindowCycles && slot_active.exists(slot) && slot_active[slot]) begin
        key = slot * 8 + link;
        if (slot_frame.exists(key)) begin
          frame.role = RoleDuplicate;
          cover_now[CovDropDuplicate] = 1;
        end else begin
          frame.role = RoleSlot;
          slot_frame[key] = frame;
        end
      end else begin
        frame.role = RoleWindow;
        if (running && phase >= WindowCycles) cover_now[CovDropWindow] = 1;
      end
      current[link] = frame;
    endfunction

    function void take_object(int link, ym_frame frame, bit [63:0] data);
      frame.crc_state = ym_crc::update(frame.crc_state, RecordW'(data), 8);
      frame.seen++;
      if (frame.role == RoleSlot && cycle < slot_start[frame.slot] + delay_d()) begin
        frame.received_early++;
        if (!frame.overcap) frame.objects.push_back(data);
      end else begin
        pending_received[link]++;
        if (frame.role == RoleSlot) cover_now[CovR25LateObjects] = 1;
      end
    endfunction

    function void end_frame(int link, ym_outcome_e outcome);
      if (current[link].overcap) cover_now[CovDropOvercap] = 1;
      else
        case (outcome)
          OutCrc:     cover_now[CovDropCrc] = 1;
          OutShort:   cover_now[CovDropShort] = 1;
          OutLong:    cover_now[CovDropLong] = 1;
          OutTimeout: cover_now[CovDropTimeout] = 1;
          default:    ;
        endcase
      if (outcome == OutGood && resume_armed[link]) cover_now[CovSilentResumeMidFrame] = 1;
      resume_armed[link] = 0;
      current[link].outcome = outcome;
      current[link].end_cycle = cycle;
      current[link] = null;
    endfunction

    // Read-out of the slot whose start was D cycles ago
    function void step_readout();
      longint readout_slot;
      if (slot < 0) return;
      for (readout_slot = slot; readout_slot >= 0 && readout_slot >= slot - 4; readout_slot--) begin
        if (slot_start.exists(readout_slot) && slot_start[readout_slot] + delay_d() == cycle) begin
          if (slot_active[readout_slot]) readout(readout_slot);
        end
      end
    endfunction

    // Good and complete at the read-out
    function bit frame_good(ym_frame frame);
      return frame != null && !frame.overcap && frame.outcome == OutGood && frame.end_cycle < cycle;
    endfunction

    // Majority number: ties go to the lowest link among the tied groups
    function void majority(ym_frame frames[NumLinks], bit exclude_valid, bit [15:0] exclude,
                           output int best_count, output bit [15:0] best_num);
      best_count = 0;
      best_num   = 0;
      for (int link = 0; link < NumLinks; link++) begin
        int count = 0;
        if (!link_enable[link] || !frame_good(frames[link])) continue;
        if (exclude_valid && frames[link].event_num == exclude) continue;
        for (int other = 0; other < NumLinks; other++) begin
          if (link_enable[other] && frame_good(
                  frames[other]
              ) && frames[other].event_num == frames[link].event_num)
            count++;
        end
        if (count > best_count) begin
          best_count = count;
          best_num   = frames[link].event_num;
        end
      end
    endfunction

    function void readout(longint readout_slot);
      ym_frame       frames  [NumLinks];
      int            received[NumLinks];
      int            used    [NumLinks];
      bit      [7:0] faults  [NumLinks];
      bit            use_link[NumLinks];
      int count, other_count, match_count;
      bit [15:0] number, other_num;
      bit       event_locked;
      ym_record record;
      ym_event  state;
      int       contribution;

      // Contributions
      for (int link = 0; link < NumLinks; link++) begin
        longint key = readout_slot * 8 + link;
        frames[link] = slot_frame.exists(key) ? slot_frame[key] : null;
        if (slot_frame.exists(key)) slot_frame.delete(key);
        received[link] = pending_received[link] + (frames[link] != null ?
                                                   frames[link].received_early : 0);
        pending_received[link] = 0;
        if (!link_enable[link]) received[link] = 0;
      end

      // Lock and relock
      if (!locked) begin
        majority(frames, 0, 0, count, number);
        if (count > 0) begin
          locked = 1;
          expected = number;
          relock_run = 0;
          expected_slot = readout_slot;
        end
      end else begin
        // The expected number advances with the slot count, also across slots not active
        expected = expected + 16'(readout_slot - expected_slot);
        expected_slot = readout_slot;
        match_count = 0;
        for (int link = 0; link < NumLinks; link++) begin
          if (link_enable[link] && frame_good(frames[link]) && frames[link].event_num == expected)
            match_count++;
        end
        majority(frames, 1, expected, other_count, other_num);
        if (other_count > match_count) begin
          relock_run++;
          if (relock_run >= int'(relock)) begin
            expected = other_num;
            relock_run = 0;
            cover_now[CovR21Relock] = 1;
          end
        end else begin
          relock_run = 0;
        end
      end
      event_locked = locked;

      for (int link = 0; link < NumLinks; link++) begin
        bit [15:0] diff;
        faults[link]   = '0;
        use_link[link] = 0;
        if (!link_enable[link]) continue;
        silent_run[link] = frames[link] == null ? silent_run[link] + 1 : 0;
        if (frames[link] != null && frames[link].overcap &&
            (frames[link].outcome == OutOpen || frames[link].end_cycle >= cycle))
          cover_now[CovDr12OvercapPastReadout] = 1;
        if (frames[link] == null) faults[link][6] = 1;
        else if (frames[link].overcap) faults[link][4] = 1;
        else if (frames[link].outcome != OutOpen && frames[link].end_cycle < cycle &&
                 frames[link].outcome != OutGood) begin
          case (frames[link].outcome)
            OutCrc:   faults[link][0] = 1;
            OutShort: faults[link][1] = 1;
            OutLong:  faults[link][2] = 1;
            default:  faults[link][3] = 1;
          endcase
        end else if (!frame_good(frames[link])) faults[link][7] = 1;
        else if (!event_locked) faults[link][5] = 1;
        else begin
          diff = frames[link].event_num - expected;
          if (diff != 0) faults[link][5] = 1;
          else use_link[link] = 1;
          if (diff != 0 && !diff[15]) cover_now[CovDropSkipped] = 1;
          if (diff[15]) cover_now[CovDropStale] = 1;
          if (diff[15]) stale_drops[link] += frames[link].received_early;
        end
        if (faults[link][6]) cover_now[CovDropSilent] = 1;
        if (faults[link][7]) cover_now[CovDropIncomplete] = 1;
      end

      record = new();
      record.slot = readout_slot;
      record.release_cycle = slot_start[readout_slot] + int'(latency);
      record.locked = event_locked;
      record.ready = 0;
      process_event(record, frames, use_link, used, event_locked);

      // Status beat
      for (int link = 0; link < NumLinks; link++) begin
        int dropped = received[link] - used[link];
        record.beats[BeatStatus][32*link+:8] = faults[link];
        record.beats[BeatStatus][32*link+8+:12] =
            12'(received[link] > 4095 ? 4095 : received[link]);
        record.beats[BeatStatus][32*link+20+:12] = 12'(dropped > 4095 ? 4095 : dropped);
      end
      record.beats[BeatStatus][192] = record.beats[BeatHeader][36];

      // Objects carried from events lost to a clear count as received and dropped
      record.readout_at = cycle;
      for (int link = 0; link < NumLinks; link++) begin
        contribution = use_link[link] ? frames[link].objects.size() : 0;
        record.received[link] = received[link] + carry[link];
        record.dropped[link] = received[link] - used[link] + carry[link];
        record.early_drops[link] = received[link] - contribution + carry[link];
        dropped_total[link] += record.dropped[link];
        carry[link] = 0;
      end
      record.write_counts();
      for (int stage = 0; stage < NumStages; stage++) begin
        if (StageOffset[stage] >= 0) record.token_cycle[stage] = cycle + StageOffset[stage];
      end
      readouts.push_back(record);
      records.push_back(record);
      releasing.push_back(record);

      state = new();
      state.record = record;
      state.locked = event_locked;
      state.event_num = event_locked ? expected : 16'd0;
      state.complete_cycle = cycle + OffLocalSums;
      state.close_cycle = chain_pos == 0 ? state.complete_cycle :
          state.complete_cycle + int'(cascade_window) + 3 * int'(chain_pos);
      state.local_px = sext(longint'(record.beats[BeatSums][73:49]), 25);
      state.local_py = sext(longint'(record.beats[BeatSums][48:24]), 25);
      state.local_sum = longint'(record.beats[BeatSums][23:0]);
      state.merged = 0;
      state.done = 0;
      events.push_back(state);
      record.met_cycle = state.close_cycle + MetLatency;

      // The sum tree's token falls between C + 2 and close + 2, and an unlocked event passes
      // at C + 2 whatever its window
      if (event_locked) begin
        record.merge_first = state.complete_cycle + MergeLatency;
        record.merge_last  = state.close_cycle + MergeLatency;
      end else begin
        record.merge_first = state.complete_cycle + MergeLatency;
        record.merge_last = record.merge_first;
        record.token_cycle[StageMerge] = state.complete_cycle + MergeLatency;
        record.token_cycle[StageMet] = state.complete_cycle + MetLatency;
        record.sums_cycle = state.complete_cycle + MetLatency;
      end

      // Back-to-back events that share the linker and the candidate buffer
      if (last_readout != null && last_readout.slot + 1 == readout_slot && last_readout.locked &&
          event_locked) begin
        if (last_readout.num_tracks > int'(SlotCycles + OffClusterLoad - OffTrackStream) &&
            record.num_clusters > 0)
          cover_now[CovDr01LinkerOverlap] = 1;
        if (last_readout.num_tracks + last_readout.num_clusters > 0 &&
            record.num_tracks + record.num_clusters > 0)
          cover_now[CovDr02CandBufOverlap] = 1;
      end
      last_readout = record;
    endfunction

    // Decode, cuts, collections, linking, weights, momenta and local sums
    function void process_event(ym_record record, ym_frame frames[NumLinks], bit use_link[NumLinks],
                                ref int used[NumLinks], input bit event_locked);
      ym_bank settings;
      bit     bank_index;
      bit     late;
      bit     vtx_missing;
      int     vtx_z0;
      ym_mobj_t tracks[$], clusters[$], muons[$];
      int num_objects, num_saturated;
      bit [127:0] charged[48], neutral[40], muon_cand[8];
      longint sum_px, sum_py, sum_pt;
      ym_msums_t trk_sums;
      int        track_weight      [48];
      bit        track_claims      [48];
      int        claim_of_muon     [ 8];
      int        cluster_link_sum  [40];
      int        cluster_link_count[40];
      int        track_cluster     [48];

      for (int link = 0; link < NumLinks; link++) used[link] = 0;
      foreach (charged[index]) charged[index] = '0;
      foreach (neutral[index]) neutral[index] = '0;
      foreach (muon_cand[index]) muon_cand[index] = '0;

      // Bank of the event
      bank_index = active_bank;
      late = 0;
      // A COMMIT taken while STATUS.busy read clear completes on its own and is never taken here
      if (event_locked && switch_pending && !switch_taken && commit_while_busy && event_at_or_after(
              expected, commit_event
          )) begin
        bank_index = !active_bank;
        active_bank = !active_bank;
        switch_taken = 1;
        switch_slot = record.slot;
        late = expected != commit_event;
        if (late) late_commits++;
        if (late) irq_set(IrqLateCommit, cycle - 1, cycle + 8);
        if (!late && commit_cycle >= slot_start[record.slot]) cover_now[CovCommitInNamedSlot] = 1;
        if (late && 16'(expected - commit_event) == 16'd1) cover_now[CovCommitLate] = 1;
      end
      settings = bank[bank_index];

      // Vertex
      vtx_missing = 1;
      vtx_z0 = sext(longint'(default_z0), 10);
      if (use_link[LinkVtx] && frames[LinkVtx].objects.size() > 0) begin
        vtx_missing = 0;
        vtx_z0 = sext(longint'(frames[LinkVtx].objects[0][47:38]), 10);
        used[LinkVtx] = 1;
      end

      // Decode and cuts
      num_objects   = 0;
      num_saturated = 0;
      for (int link = 0; link < LinkVtx; link++) begin
        int collection = link < LinkClu0 ? 0 : (link < LinkMu ? 1 : 2);
        int first_link = collection == 0 ? LinkTrk0 : (collection == 1 ? LinkClu0 : LinkMu);
        if (!use_link[link]) continue;
        foreach (frames[link].objects[index]) begin
          bit [63:0] word = frames[link].objects[index];
          ym_mobj_t object;
          object.pt = int'(word[13:0]);
          object.eta = sext(longint'(word[25:14]), 12);
          object.phi = int'(word[37:26]);
          object.z0 = collection == 0 ? sext(longint'(word[47:38]), 10) : 0;
          object.charge = collection == 0 ? word[48] : 1'b0;
          object.quality = int'(word[51:49]);
          object.sat = object.pt == int'(PtSaturated);
          object.em = collection == 1 ? word[52] : 1'b0;
          object.link = link;
          object.index = index;
          object.key = 32 * (link - first_link) + index;
          num_objects++;
          if (object.sat) num_saturated++;
          if (object.sat && sat_policy[link]) begin
            cover_now[CovDropSaturated] = 1;
            note_drop(record, link, cycle + OffUnpackOut + index, StageUnpack);
            continue;
          end
          if (object.pt < settings.pt_min(
                  collection
              ) || object.quality < settings.qual_min(
                  collection
              )) begin
            cover_now[CovDropCut] = 1;
            note_drop(record, link, cycle + OffUnpackOut + index, StageUnpack);
            continue;
          end
          if (abs_int(
                  object.eta
              ) > settings.eta_max(
                  collection
              ) || (collection == 0 &&
                    (object.z0 < settings.z0_min() || object.z0 > settings.z0_max()))) begin
            cover_now[CovDropRange] = 1;
            note_drop(record, link, cycle + OffUnpackOut + index, StageUnpack);
            continue;
          end
          case (collection)
            0: insert_sorted(tracks, object);
            1: insert_sorted(clusters, object);
            default: insert_sorted(muons, object);
          endcase
        end
      end

      if (num_objects > 0 && num_saturated == num_objects) cover_now[CovSaturatedEvent] = 1;

      // Caps
      if (tracks.size() > cfg.trk_cap || clusters.size() > cfg.clu_cap || muons.size() > cfg.mu_cap)
        cover_now[CovDropCap] = 1;
      for (int rank = cfg.trk_cap; rank < tracks.size(); rank++)
      note_drop(record, tracks[rank].link, cycle + OffCapDecided, StageStore);
      for (int rank = cfg.clu_cap; rank < clusters.size(); rank++)
      note_drop(record, clusters[rank].link, cycle + OffCapDecided, StageStore);
      for (int rank = cfg.mu_cap; rank < muons.size(); rank++)
      note_drop(record, muons[rank].link, cycle + OffCapDecided, StageStore);
      while (tracks.size() > cfg.trk_cap) void'(tracks.pop_back());
      while (clusters.size() > cfg.clu_cap) void'(clusters.pop_back());
      while (muons.size() > cfg.mu_cap) void'(muons.pop_back());
      record.num_tracks   = tracks.size();
      record.num_clusters = clusters.size();

      // Pairs across the phi seam that are inside the clamp
      foreach (tracks[rank]) begin
        foreach (clusters[other])
        if (seam_pair(tracks[rank], clusters[other])) cover_now[CovSeamDr2] = 1;
        foreach (muons[other]) if (seam_pair(tracks[rank], muons[other])) cover_now[CovSeamDr2] = 1;
      end
      foreach (tracks[index]) used[tracks[index].link]++;
      foreach (clusters[index]) used[clusters[index].link]++;
      foreach (muons[index]) used[muons[index].link]++;

      // Muon claims, then cluster links
      foreach (claim_of_muon[index]) claim_of_muon[index] = -1;
      foreach (cluster_link_sum[index]) begin
        cluster_link_sum[index]   = 0;
        cluster_link_count[index] = 0;
      end
      foreach (tracks[rank]) begin
        int best = -1;
        int best_dr2 = 0;
        track_claims[rank]  = 0;
        track_cluster[rank] = -1;
        foreach (muons[muon]) begin
          int dr2;
          if (claim_of_muon[muon] >= 0) continue;
          dr2 = delta_r2(tracks[rank].eta, tracks[rank].phi, muons[muon].eta, muons[muon].phi);
          if (dr2 <= settings.muon_dr2() && (best < 0 || dr2 < best_dr2)) begin
            best = muon;
            best_dr2 = dr2;
          end
        end
        if (best >= 0) begin
          claim_of_muon[best] = rank;
          track_claims[rank] = 1;
          cover_now[CovDr04ClaimedTrack] = 1;
          continue;
        end
        foreach (clusters[cluster]) begin
          int dr2;
          dr2 = delta_r2(tracks[rank].eta, tracks[rank].phi, clusters[cluster].eta,
                         clusters[cluster].phi);
          if (dr2 <= settings.link_dr2() &&
              tracks[rank].pt <= clusters[cluster].pt + settings.energy_margin() &&
              (best < 0 || dr2 < best_dr2)) begin
            best = cluster;
            best_dr2 = dr2;
          end
        end
        if (best >= 0) begin
          cluster_link_sum[best] += tracks[rank].pt;
          cluster_link_count[best]++;
          track_cluster[rank] = best;
        end
      end

      // Charged candidates
      sum_px   = 0;
      sum_py   = 0;
      sum_pt   = 0;
      trk_sums = '{px: 0, py: 0, sum: 0};
      foreach (tracks[rank]) begin
        ym_mobj_t track = tracks[rank];
        int weight, pt, px, py;
        bit em = track_cluster[rank] >= 0 && clusters[track_cluster[rank]].em;
        weight = abs_int(track.z0 - vtx_z0) <= settings.pv_dz() ? WeightOne : 0;
        track_weight[rank] = weight;
        if (track_claims[rank]) begin
          charged[rank] =
              pack_cand(0, 0, 0, 0, 0, 0, 0, 0, 0, track.link, track.index, 0, 0, 1, track.pt);
          continue;
        end
        pt = (track.pt * weight + 64) >> 7;
        cordic_rotate(pt, track.phi, px, py);
        charged[rank] = pack_cand(
            1,
            pt,
            track.eta,
            track.phi,
            track.z0,
            track.charge,
            weight,
            px,
            py,
            track.link,
            track.index,
            track.sat,
            0,
            0,
            track.pt,
            weight == WeightOne,
            em
        );
        if (em) cover_now[CovEmCharged] = 1;
        sum_px += px;
        sum_py += py;
        sum_pt += pt;
        if (weight == WeightOne) add_trk(trk_sums, px, py, pt);
      end

      // Neutral candidates
      foreach (clusters[rank]) begin
        ym_mobj_t cluster = clusters[rank];
        longint unsigned weight_sum = 0;
        longint unsigned limit = (longint'(1) <<< 52) - 1;
        int residual, index, zone, weight, pt, px, py;
        bit absorbed;
        foreach (tracks[track]) begin
          int dr2;
          if (track_weight[track] != WeightOne || track_claims[track]) continue;
          dr2 = delta_r2(tracks[track].eta, tracks[track].phi, cluster.eta, cluster.phi);
          if (dr2 < settings.min_dr2() || dr2 >= settings.cone_dr2()) continue;
          weight_sum += weight_term(tracks[track].pt, dr2);
          if (weight_sum > limit) weight_sum = limit;
        end
        residual = cluster.pt - cluster_link_sum[rank];
        if (residual < 0) residual = 0;
        absorbed = residual == 0 && cluster_link_count[rank] > 0;
        index = log_index(weight_sum, settings.log_offset());
        if (weight_sum == 0) cover_now[CovDr03ZeroPuSum] = 1;
        zone = 3;
        for (int bound = 2; bound >= 0; bound--) begin
          if (abs_int(cluster.eta) < settings.zone_bound(bound)) zone = bound;
        end
        weight = int'(settings.wtable[index][8*zone+:8]);
        if (weight > WeightOne) begin
          weight = WeightOne;
          cover_now[CovDr14WeightClamp] = 1;
        end
        pt = residual == 0 ? 0 : (residual * weight + 64) >> 7;
        cordic_rotate(pt, cluster.phi, px, py);
        neutral[rank] = pack_cand(
            2,
            pt,
            cluster.eta,
            cluster.phi,
            0,
            0,
            weight,
            px,
            py,
            cluster.link,
            cluster.index,
            cluster.sat,
            absorbed,
            0,
            residual,
            0,
            cluster.em
        );
        if (cluster.em) cover_now[CovEmNeutral] = 1;
        sum_px += px;
        sum_py += py;
        sum_pt += pt;
      end

      // Muon candidates
      foreach (muons[rank]) begin
        ym_mobj_t muon = muons[rank];
        int px, py;
        if (claim_of_muon[rank] >= 0) begin
          ym_mobj_t track = tracks[claim_of_muon[rank]];
          bit vertex = track_weight[claim_of_muon[rank]] == WeightOne;
          cordic_rotate(track.pt, track.phi, px, py);
          muon_cand[rank] = pack_cand(
              3,
              track.pt,
              track.eta,
              track.phi,
              track.z0,
              track.charge,
              WeightOne,
              px,
              py,
              muon.link,
              muon.index,
              track.sat,
              0,
              1,
              track.pt,
              vertex
          );
          sum_pt += track.pt;

          // The muon keeps weight 128 off the vertex, but stays out of the track sums
          if (vertex) add_trk(trk_sums, px, py, track.pt);
          if (vertex) cover_now[CovMuonClaimedVertex] = 1;
          else cover_now[CovMuonClaimedOffVertex] = 1;
        end else begin
          cordic_rotate(muon.pt, muon.phi, px, py);
          muon_cand[rank] = pack_cand(
              3,
              muon.pt,
              muon.eta,
              muon.phi,
              0,
              0,
              WeightOne,
              px,
              py,
              muon.link,
              muon.index,
              muon.sat,
              0,
              0,
              muon.pt
          );
          sum_pt += muon.pt;
        end
        sum_px += px;
        sum_py += py;
      end

      // Record beats
      foreach (record.beats[index]) record.beats[index] = '0;
      record.beats[BeatHeader][15:0] = event_locked ? expected : 16'd0;
      record.beats[BeatHeader][31:16] = 16'(record.slot);
      record.beats[BeatHeader][32] = event_locked;
      record.beats[BeatHeader][34] = bank_index;
      record.beats[BeatHeader][35] = late;
      record.beats[BeatHeader][36] = vtx_missing;
      record.beats[BeatHeader][50:48] = chain_pos;
      record.beats[BeatHeader][63:56] = RecordVersionValue;
      record.beats[BeatHeader][73:64] = 10'(vtx_z0);
      for (int beat = 0; beat < CandBeats; beat++) begin
        record.beats[1+beat][127:0]   = charged[beat];
        record.beats[1+beat][255:128] = beat < 40 ? neutral[beat] : muon_cand[beat-40];
        for (int half = 0; half < 2; half++) begin
          bit [127:0] cand = record.beats[1+beat][128*half+:128];
          if (cand[1:0] != 0 && quadrant_edge(int'(cand[39:28]))) cover_now[CovSeamQuadrant] = 1;
        end
      end
      record.beats[BeatSums][73:0] = pack_sums(sum_px, sum_py, sum_pt);
      record.local_trk = trk_sums;
      record.pv_dz = settings.pv_dz();

      // Jets from the record's own candidates, with the event's bank
      record.jet_seed_pt = settings.jet_seed_pt();
      record.jet_cone_dr2 = settings.jet_cone_dr2();
      record.jets.delete();
      if (event_locked) begin
        ym_beat_t cand_beats[$];
        foreach (record.beats[index]) cand_beats.push_back(record.beats[index]);
        cluster_jets(cand_beats, record.jet_seed_pt, record.jet_cone_dr2, record.jets);
      end
      for (int beat = 0; beat < JetBeats; beat++)
      record.beats[BeatJets+beat] = jet_beat(record.jets, beat);

      // HT sums of the jets, with the same bank
      record.ht_jet_pt = settings.ht_jet_pt();
      record.ht_jet_eta = settings.ht_jet_eta();
      record.local_ht = ht_sums(record.jets, record.ht_jet_pt, record.ht_jet_eta);

      // Isolation sums from the same candidates and bank
      record.iso = settings.iso();
      if (event_locked) begin
        ym_beat_t cand_beats[$];
        ym_iso_cases_t cases;
        foreach (record.beats[index]) cand_beats.push_back(record.beats[index]);
        record.beats[BeatIso] = iso_beat(cand_beats, record.iso, cases);
        note_iso_cases(cases);
      end
    endfunction

    function void note_iso_cases(ym_iso_cases_t cases);
      if (cases.kind[IsoElectron]) cover_now[CovIsoElectron] = 1;
      if (cases.kind[IsoPhoton]) cover_now[CovIsoPhoton] = 1;
      if (cases.kind[IsoTau]) cover_now[CovIsoTau] = 1;
      if (cases.ovf) cover_now[CovIsoOverflow] = 1;
      if (cases.quota_full[IsoElectron]) cover_now[CovIsoQuotaElectron] = 1;
      if (cases.quota_full[IsoPhoton]) cover_now[CovIsoQuotaPhoton] = 1;
      if (cases.quota_full[IsoTau]) cover_now[CovIsoQuotaTau] = 1;
      if (cases.threshold) cover_now[CovIsoSeedThreshold] = 1;
      if (cases.inner_edge) cover_now[CovIsoInnerEdge] = 1;
      if (cases.cone_edge) cover_now[CovIsoConeEdge] = 1;
      if (cases.seam) cover_now[CovIsoSeam] = 1;
      if (cases.inner_past_cone) cover_now[CovIsoInnerPastCone] = 1;
    endfunction

    function void add_trk(ref ym_msums_t sums, input int px, input int py, input int pt);
      sums.px += px;
      sums.py += py;
      sums.sum = sums.sum + pt;
    endfunction

    // Drop decided after the read-out, kept if the event is lost after it
    function void note_drop(ym_record record, int link, longint decided, ym_stage_e stage);
      record.late_link.push_back(link);
      record.late_cycle.push_back(decided);
      record.late_stage.push_back(stage);
    endfunction

    // Phi difference that wraps at the seam, with a distance inside the clamp
    function bit seam_pair(ym_mobj_t track, ym_mobj_t other);
      int raw = track.phi - other.phi;
      if (raw >= -2048 && raw < 2048) return 0;
      return delta_r2(track.eta, track.phi, other.eta, other.phi) < 131071;
    endfunction

    // Phi 0 or 4095, or either side of a quadrant boundary of the rotation
    function bit quadrant_edge(int phi);
      int offset = (phi + 512) % 1024;
      return phi == 0 || phi == 4095 || offset == 0 || offset == 1023;
    endfunction

    function void insert_sorted(ref ym_mobj_t list[$], input ym_mobj_t object);
      int position = list.size();
      for (int index = 0; index < list.size(); index++) begin
        if (object.pt > list[index].pt ||
            (object.pt == list[index].pt && object.key < list[index].key)) begin
          position = index;
          break;
        end
      end
      list.insert(position, object);
    endfunction

    // Cascade windows, merges and forwarding
    function void step_cascade(ym_casc_bits_t partial);
      ym_cascade_t arriving = ym_cascade_t'(partial);
      ym_cascade_t held = ym_cascade_t'(held_value);
      // Events reaching their local sums; a held partial meets the next locked event and
      // leaves the hold register free for a partial that arrives in the same cycle
      foreach (events[index]) begin
        ym_event state = events[index];
        if (state.done || state.complete_cycle != cycle) continue;
        if (chain_pos == 0) begin
          finish_event(state, own_sums(state), state.record.local_ht, state.record.local_trk, 0, 0,
                       0, 0, 0);
          if (state.locked) send_cascade(cycle + HopLatency, state, 0, 0, 0, 0);
        end else if (state.locked && held_valid) begin
          held_valid = 0;
          if (held.event_num == state.event_num) merge_partial(state, held_value);
          else discard_partial(held_value, "held");
        end
      end

      // A partial merges into the open window of its event, or waits in the hold register
      if (chain_pos != 0 && arriving.valid) begin
        ym_event window = null;
        foreach (events[index]) begin
          ym_event state = events[index];
          if (state.locked && !state.merged && !state.done && cycle >= state.complete_cycle &&
              cycle <= state.close_cycle && state.event_num == arriving.event_num &&
              window == null)
            window = state;
        end
        if (window != null) begin
          merge_partial(window, partial);
        end else if (!held_valid) begin
          held_valid = 1;
          held_value = partial;
          if (verbose) $display("ym_model: cycle %0d partial %0d held", cycle, arriving.event_num);
        end else begin
          discard_partial(partial, "arriving");
        end
      end

      // Windows closing now
      foreach (events[index]) begin
        ym_event state = events[index];
        if (state.done || chain_pos == 0 || state.close_cycle != cycle) continue;
        finish_event(state, own_sums(state), state.record.local_ht, state.record.local_trk, 0,
                     state.locked, 0, 0, 0);
        if (state.locked) send_cascade(cycle + HopLatency, state, 1, 0, 0, 0);
      end

      while (events.size() > 0 && events[0].done && events[0].close_cycle < cycle)
      void'(events.pop_front());
    endfunction

    function void discard_partial(ym_casc_bits_t partial, string reason);
      ym_cascade_t value = ym_cascade_t'(partial);
      cascade_discards++;
      discard_before_merge = 1;
      if (verbose)
        $display("ym_model: cycle %0d partial %0d discarded (%s)", cycle, value.event_num, reason);
    endfunction

    function ym_msums_t own_sums(ym_event state);
      return '{px: state.local_px, py: state.local_py, sum: state.local_sum};
    endfunction

    // The three sets merge as one, each with its own saturation flag
    function void merge_partial(ym_event state, ym_casc_bits_t partial);
      ym_cascade_t value = ym_cascade_t'(partial);
      ym_msums_t merged, merged_ht, merged_trk;
      bit saturated = 0;
      bit ht_saturated = 0;
      bit trk_saturated = 0;
      if (verbose) $display("ym_model: cycle %0d partial %0d merged", cycle, value.event_num);
      merged = merge_sums(own_sums(state), sums_of(value.sums), saturated);
      merged_ht = merge_sums(state.record.local_ht, sums_of(value.ht), ht_saturated);
      merged_trk = merge_sums(state.record.local_trk, sums_of(value.trk), trk_saturated);
      if (saturated) cover_now[CovSaturatedChainSum] = 1;
      if (ht_saturated) cover_now[CovHtSaturatedChainSum] = 1;
      if (saturated != ht_saturated) cover_now[CovHtSaturatedApart] = 1;
      if (trk_saturated) cover_now[CovTrkSaturatedChainSum] = 1;
      if (value.trk_saturated && state.locked) cover_now[CovTrkSaturatedUpstream] = 1;
      if (discard_before_merge) cover_now[CovDr08FaultyPartialInChain] = 1;
      discard_before_merge = 0;
      state.merged = 1;
      finish_event(state, merged, merged_ht, merged_trk, 1, value.incomplete,
                   saturated | value.saturated, ht_saturated | value.ht_saturated,
                   trk_saturated | value.trk_saturated, value.vtx_missing);
      send_cascade(cycle + HopLatency, state, value.incomplete, saturated | value.saturated,
                   ht_saturated | value.ht_saturated, trk_saturated | value.trk_saturated);
    endfunction

    function void finish_event(ym_event state, ym_msums_t merged, ym_msums_t merged_ht,
                               ym_msums_t merged_trk, bit merged_partial, bit incomplete,
                               bit saturated, bit ht_saturated, bit trk_saturated,
                               bit vtx_missing_up = 0);
      ym_record  record = state.record;
      ym_msums_t local_ht = record.local_ht;
      ym_msums_t local_trk = record.local_trk;
      int mag, mht_mag, trkmet_mag;
      bit overflow, mht_overflow, trkmet_overflow;
      incomplete |= record.jets_lost;
      if (!state.locked) begin
        merged = '{px: 0, py: 0, sum: 0};
        merged_ht = '{px: 0, py: 0, sum: 0};
        merged_trk = '{px: 0, py: 0, sum: 0};
        local_ht = '{px: 0, py: 0, sum: 0};
        local_trk = '{px: 0, py: 0, sum: 0};
        incomplete = 0;
        saturated = 0;
        ht_saturated = 0;
        trk_saturated = 0;
        merged_partial = 0;
      end

      // Sums beat
      met_magnitude(merged.px, merged.py, mag, overflow);
      record.beats[BeatSums][147:74] = pack_sums(merged.px, merged.py, merged.sum);
      record.beats[BeatSums][163:148] = 16'(mag);
      record.beats[BeatSums][175:164] = 12'(cordic_angle(merged.px, merged.py));
      record.beats[BeatSums][176] = overflow;
      record.beats[BeatSums][177] = saturated;
      record.beats[BeatSums][178] = merged_partial;
      record.beats[BeatSums][179] = incomplete;
      record.beats[BeatSums][180] = chain_pos == 0;

      // The merged vtx_missing starts from the header's own, also for an unlocked event
      record.chain_vtx_missing = record.beats[BeatHeader][36] | vtx_missing_up;
      record.beats[BeatSums][182] = record.chain_vtx_missing;

      // Event-sums beat
      met_magnitude(merged_ht.px, merged_ht.py, mht_mag, mht_overflow);
      if (mht_overflow) cover_now[CovMhtOverflow] = 1;
      record.beats[BeatEventSums] = '0;
      record.beats[BeatEventSums][73:0] = pack_sums(merged_ht.px, merged_ht.py, merged_ht.sum);
      record.beats[BeatEventSums][89:74] = 16'(mht_mag);
      record.beats[BeatEventSums][101:90] = 12'(cordic_angle(merged_ht.px, merged_ht.py));
      record.beats[BeatEventSums][102] = mht_overflow;
      record.beats[BeatEventSums][103] = ht_saturated;
      record.beats[BeatEventSums][127:104] = 24'(local_ht.sum);

      // Track sums and track MET
      met_magnitude(merged_trk.px, merged_trk.py, trkmet_mag, trkmet_overflow);
      if (trkmet_overflow) cover_now[CovTrkMetOverflow] = 1;
      record.beats[BeatEventSums][201:128] =
          pack_sums(merged_trk.px, merged_trk.py, merged_trk.sum);
      record.beats[BeatEventSums][217:202] = 16'(trkmet_mag);
      record.beats[BeatEventSums][229:218] = 12'(cordic_angle(merged_trk.px, merged_trk.py));
      record.beats[BeatEventSums][230] = trkmet_overflow;
      record.beats[BeatEventSums][231] = trk_saturated;
      record.beats[BeatEventSums][255:232] = 24'(local_trk.sum);
      record.ready = 1;
      if (verbose)
        $display(
            "ym_model: cycle %0d slot %0d sums done, incomplete %0d, saturated %0d %0d %0d",
            cycle,
            record.slot,
            incomplete,
            saturated,
            ht_saturated,
            trk_saturated
        );

      // The sums go on to the MET two cycles after the merge or the close
      if (state.locked) begin
        record.sums_cycle = cycle + MetLatency;
        record.token_cycle[StageMerge] = cycle + MergeLatency;
        record.token_cycle[StageMet] = cycle + MetLatency;
        record.irq_pending = incomplete;
      end
      state.done = 1;
      events_done++;
    endfunction

    function void send_cascade(longint when, ym_event state, bit incomplete, bit saturated,
                               bit ht_saturated, bit trk_saturated);
      ym_casc_out_t transfer;
      ym_cascade_t  value = '0;
      value.valid = 1;
      value.event_num = state.event_num;
      value.sums = ym_sums_t'(state.record.beats[BeatSums][147:74]);
      value.ht = ym_sums_t'(state.record.beats[BeatEventSums][73:0]);
      value.trk = ym_sums_t'(state.record.beats[BeatEventSums][201:128]);
      value.incomplete = incomplete || state.record.jets_lost;
      value.saturated = saturated;
      value.ht_saturated = ht_saturated;
      value.trk_saturated = trk_saturated;
      value.vtx_missing = state.record.chain_vtx_missing;
      transfer.cycle = when;
      transfer.value = ym_casc_bits_t'(value);
      transfer.slot = state.record.slot;

      // Windows never overlap with W + 3k at most 56, but two transfers due in one cycle would
      // still leave the newer one a cycle later
      foreach (cascade_out[index]) begin
        if (cascade_out[index].cycle != when) continue;
        if (cascade_out[index].slot < transfer.slot) transfer.cycle = when + 1;
        else cascade_out[index].cycle = when + 1;
        if (verbose) $display("ym_model: cycle %0d two transfers due at %0d", cycle, when);
      end
      cascade_out.push_back(transfer);
      for (int index = cascade_out.size() - 1; index > 0; index--) begin
        if (cascade_out[index-1].cycle <= cascade_out[index].cycle) break;
        transfer = cascade_out[index-1];
        cascade_out[index-1] = cascade_out[index];
        cascade_out[index] = transfer;
      end
    endfunction

    // Register access

    // Take a read's value in its setup phase
    function void take_read(ym_sample_t in);
      ym_apb_expect_t response;
      setup_cycle = cycle;
      if (in.pwrite) return;
      response = apb(in, 0);
      setup_rdata = response.rdata;
      setup_state = model_state({in.paddr[11:2], 2'b00});
    endfunction

    // Register bits the model knows but does not check on every read
    function bit [31:0] model_state(bit [11:0] address);
      case (address)
        AddrStatus: return {27'b0, switch_pending, active_bank, busy_status, 2'b00};
        AddrSlotCount: return 32'(16'(slot));
        AddrSyncErrors: return 32'(sync_errors);
        AddrCascadeDiscards: return 32'(cascade_discards);
        AddrWatchdogCount: return 32'(watchdog_count);
        default: return 0;
      endcase
    endfunction

    function bit [31:0] merge_bytes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strobe);
      bit [31:0] value = old_value;
      for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[8*lane+:8] = data[8*lane+:8];
      return value;
    endfunction

    function ym_apb_expect_t apb(ym_sample_t in, bit apply = 1);
      ym_apb_expect_t response = '{default: 0};
      bit [11:0] address = {in.paddr[11:2], 2'b00};
      bit static_open = !enable && !busy_status;
      bit pending = switch_pending || setup_pending;
      bit [31:0] value;
      int bank_reg;
      response.access = 1;
      response.check_err = 1;
      response.check_rdata = !in.pwrite;
      if (apply) setup_pending = 0;

      if (address >= AddrWtable && address < 12'hC00) begin
        int index = int'((address - AddrWtable) >> 2);
        if (pending) begin
          response.err   = 1;
          response.rdata = 0;
          if (apply) cover_now[CovDr11BankWritePending] = 1;
        end else if (in.pwrite) begin
          if (apply)
            bank[!active_bank].wtable[index] = merge_bytes(
                bank[!active_bank].wtable[index], in.pwdata, in.pstrb
            );
        end else begin
          response.rdata = bank[!active_bank].wtable[index];
        end
        return response;
      end

      if (address >= AddrBankFirst && address < AddrBankFirst + 4 * NumBankRegs &&
          address != AddrCommit) begin
        bank_reg = int'((address - AddrBankFirst) >> 2);
        value = merge_bytes(bank[!active_bank].regs[bank_reg], in.pwdata, in.pstrb) &
            BankMask[bank_reg];
        if (in.pwrite) begin
          if (pending) begin
            response.err = 1;
            cover_now[CovDr11BankWritePending] = 1;
          end else if (!bank_value_ok(bank_reg, value)) begin
            response.err = 1;
          end else if (apply) begin
            bank[!active_bank].regs[bank_reg] = value;
          end
        end else begin
          response.rdata = bank[!active_bank].regs[bank_reg];
        end
        return response;
      end

      // Read-only status and counters: a write is refused, a read is not predicted
      if ((address >= 12'h400 && address < 12'h580) || address == AddrStatus ||
          (address >= AddrSlotCount && address <= 12'h064)) begin
        response.check_rdata = 0;
        response.err = in.pwrite;
        return response;
      end

      // Sticky interrupt bits are checked later, when every set is known
      if (address == AddrIrqStatus) begin
        response.check_rdata = 0;
        value = merge_bytes(32'(0), in.pwdata, in.pstrb);
        if (in.pwrite && apply && value[NumIrq-1:0] != 0)
          irq_writes.push_back('{clear: value[NumIrq-1:0], mask_write: 0, mask: '0, cycle: cycle
                               });
        return response;
      end

      if (in.pwrite && (address == AddrLatency || address == AddrLinkEnable ||
                        address == AddrLinkId || address == AddrChainPos ||
                        address == AddrRelock || address == AddrTimeout ||
                        address == AddrSatPolicy || address == AddrCascadeWindow ||
                        address == AddrDefaultZ0) && !enable && busy_status)
        cover_now[CovR23StaticWriteBusy] = 1;

      case (address)
        AddrId: begin
          response.rdata = IdValue;
          response.err   = in.pwrite;
        end
        AddrCtrl: begin
          if (in.pwrite && apply) begin
            value = merge_bytes(32'(enable), in.pwdata, in.pstrb);
            if (enable && !value[0] && running && phase != 0) cover_now[CovDr10DisableMidSlot] = 1;
            enable = value[0];
          end
          response.rdata = 32'(enable);
        end
        AddrIrqMask: begin
          if (in.pwrite && apply) begin
            irq_mask = 6'(merge_bytes(32'(irq_mask), in.pwdata, in.pstrb));
            irq_writes.push_back('{clear: '0, mask_write: 1, mask: irq_mask, cycle: cycle});
          end
          response.rdata = 32'(irq_mask);
        end
        AddrCounterClear: begin
          // Keep the increments of this cycle, which were applied before the write
          value = merge_bytes(32'(0), in.pwdata, in.pstrb);
          if (in.pwrite && apply && value[0]) begin
            sync_errors = sync_errors - base_sync;
            cascade_discards = cascade_discards - base_discards;
            watchdog_count = watchdog_count - base_watchdog;
            for (int link = 0; link < NumLinks; link++) begin
              stale_drops[link] = stale_drops[link] - base_stale[link];
              stale_open[link]  = stale_open[link] - base_stale_open[link];

              // A clear between T and the stale count discards the count
              if (cycle > stale_clear && cycle < stale_due) begin
                stale_pending[link] = 0;
                stale_open_pending[link] = 0;
              end
            end
          end
        end
        AddrCommit: begin
          if (in.pwrite) begin
            if (pending) begin
              response.err = 1;
              cover_now[CovDr11BankWritePending] = 1;
            end else if (apply) begin
              value = merge_bytes(32'(commit_event), in.pwdata, in.pstrb);
              commit_event = value[15:0];
              commit_cycle = cycle;
              commit_while_busy = busy_status;
              switch_pending = 1;
              switch_taken = 0;
            end
          end
        end
        AddrLatency: begin
          value = merge_bytes(32'(latency), in.pwdata, in.pstrb) & 32'h1FF;
          if (in.pwrite) begin
            if (!static_open || value < LatencyMin || value > LatencyMax) response.err = 1;
            else if (apply) latency = 9'(value);
          end
          response.rdata = 32'(latency);
        end
        AddrLinkEnable: begin
          value = merge_bytes(32'(link_enable), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) link_enable = 6'(value);
          end
          response.rdata = 32'(link_enable);
        end
        AddrLinkId: begin
          value = merge_bytes(32'(link_id), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) link_id = 18'(value);
          end
          response.rdata = 32'(link_id);
        end
        AddrChainPos: begin
          value = merge_bytes(32'(chain_pos), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) chain_pos = 3'(value);
          end
          response.rdata = 32'(chain_pos);
        end
        AddrRelock: begin
          value = merge_bytes(32'(relock), in.pwdata, in.pstrb) & 32'hFF;
          if (in.pwrite) begin
            if (!static_open || value == 0) response.err = 1;
            else if (apply) relock = 8'(value);
          end
          response.rdata = 32'(relock);
        end
        AddrTimeout: begin
          value = merge_bytes(32'(timeout), in.pwdata, in.pstrb) & 32'hFF;
          if (in.pwrite) begin
            if (!static_open || value == 0) response.err = 1;
            else if (apply) timeout = 8'(value);
          end
          response.rdata = 32'(timeout);
        end
        AddrSatPolicy: begin
          value = merge_bytes(32'(sat_policy), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) sat_policy = 6'(value);
          end
          response.rdata = 32'(sat_policy);
        end
        AddrCascadeWindow: begin
          value = merge_bytes(32'(cascade_window), in.pwdata, in.pstrb) & 32'h3F;
          if (in.pwrite) begin
            if (!static_open || value > CascadeWindowMax) response.err = 1;
            else if (apply) cascade_window = 6'(value);
          end
          response.rdata = 32'(cascade_window);
        end
        AddrDefaultZ0: begin
          value = merge_bytes(32'(default_z0), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) default_z0 = 10'(value);
          end
          response.rdata = 32'(default_z0);
        end
        default: begin
          response.err   = in.pwrite;
          response.rdata = 0;
        end
      endcase
      return response;
    endfunction

  endclass

endpackage
