// yurt-met shared definitions

package ym_pkg;

  // Sizes
  typedef struct packed {
    int unsigned trk_cap;
    int unsigned clu_cap;
    int unsigned mu_cap;
    int unsigned trk_link_cap;
    int unsigned clu_link_cap;
    int unsigned mu_link_cap;
    int unsigned trk_sort;
    int unsigned clu_sort;
    int unsigned mu_sort;
    int unsigned topn;
  } ym_cfg_t;

  localparam ym_cfg_t YmCfgFull = '{
      trk_cap: 48,
      clu_cap: 40,
      mu_cap: 8,
      trk_link_cap: 32,
      clu_link_cap: 32,
      mu_link_cap: 16,
      trk_sort: 64,
      clu_sort: 64,
      mu_sort: 16,
      topn: 16
  };

  // Reduced sizes for the layout build
  localparam ym_cfg_t YmCfgReduced = '{
      trk_cap: 8,
      clu_cap: 8,
      mu_cap: 2,
      trk_link_cap: 8,
      clu_link_cap: 8,
      mu_link_cap: 4,
      trk_sort: 16,
      clu_sort: 16,
      mu_sort: 4,
      topn: 16
  };

  // Links
  localparam int unsigned NumLinks = 6;
  localparam int unsigned LinkTrk0 = 0;
  localparam int unsigned LinkTrk1 = 1;
  localparam int unsigned LinkClu0 = 2;
  localparam int unsigned LinkClu1 = 3;
  localparam int unsigned LinkMu = 4;
  localparam int unsigned LinkVtx = 5;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned MaxLinkCap = 32;
  localparam int unsigned VtxLinkCap = 1;

  // Frame words
  localparam logic [15:0] HeaderMarker = 16'hB5E7;
  localparam int unsigned WordW = 64;
  localparam int unsigned CountW = 12;
  localparam int unsigned EventW = 16;
  localparam int unsigned SlotW = 16;

  // Internal fixed point
  localparam int unsigned PtW = 14;
  localparam int unsigned AngleW = 12;
  localparam int unsigned Z0W = 10;
  localparam int unsigned QualW = 3;
  localparam int unsigned WeightW = 8;
  localparam int unsigned WeightOne = 128;
  localparam int unsigned PxW = 16;
  localparam int unsigned Dr2W = 17;
  localparam int unsigned DeltaClamp = 255;
  localparam logic [PtW-1:0] PtSaturated = '1;

  // Sums wide enough for eight chained instances
  localparam int unsigned SumXyW = 25;
  localparam int unsigned SumPtW = 24;
  localparam int unsigned MetW = 16;

  // Record
  localparam int unsigned RecordW = 256;
  localparam int unsigned RecordBeats = 57;
  localparam int unsigned CandBeats = 48;
  localparam int unsigned CandW = 128;
  localparam int unsigned BeatHeader = 0;
  localparam int unsigned BeatSums = 49;
  localparam int unsigned BeatStatus = 50;
  localparam int unsigned BeatJets = 51;
  localparam int unsigned JetBeats = 2;
  localparam int unsigned BeatEventSums = 53;
  localparam int unsigned BeatIso = 54;
  localparam int unsigned BeatTau = 55;
  localparam int unsigned BeatTrailer = 56;
  localparam logic [7:0] RecordVersion = 8'h17;
  localparam int unsigned NumRecordSlots = 4;

  // Jets
  localparam int unsigned NumJets = 8;
  localparam int unsigned JetsPerBeat = 4;
  localparam int unsigned JetW = 64;
  localparam int unsigned JetPtW = 16;
  localparam int unsigned JetExactPtW = 21;
  localparam int unsigned JetExactXyW = 23;
  localparam int unsigned JetMembersW = 7;
  localparam int unsigned JetDeltaClamp = 511;
  localparam int unsigned JetDr2W = 18;
  localparam int unsigned JetConeMax = JetDeltaClamp * JetDeltaClamp;
  localparam int unsigned JetSeedPtDefault = 20;
  localparam int unsigned JetConeDefault = 65536;
  localparam int unsigned HtJetPtDefault = 120;
  localparam int unsigned HtJetEtaDefault = 2047;

  // Jet energy calibration
  localparam int unsigned JetCalFactorW = 12;
  localparam int unsigned JetCalOne = 1024;
  localparam int unsigned JetCalFracW = 10;
  localparam int unsigned JetCalEtaBins = 16;
  localparam int unsigned JetCalPtBins = 32;
  localparam int unsigned JetCalEtaShift = 7;
  localparam int unsigned JetCalShiftW = 4;
  localparam int unsigned JetCalShiftDefault = 5;
  localparam int unsigned JetCalWords = 256;
  localparam int unsigned JetCalAddrW = 8;
  localparam int unsigned JetCalPtW = 23;
  localparam int unsigned JetCalXyW = 24;

  // HT and MHT sums, wide enough for eight instances at the largest factor
  localparam int unsigned HtSumPtW = 26;
  localparam int unsigned HtSumXyW = 27;

  // Isolation: three electron, three photon and two tau seeds per event
  localparam int unsigned NumIsoE = 3;
  localparam int unsigned NumIsoG = 3;
  localparam int unsigned NumIsoTau = 2;
  localparam int unsigned NumIso = NumIsoE + NumIsoG + NumIsoTau;
  localparam int unsigned IsoFirstG = NumIsoE;
  localparam int unsigned IsoFirstTau = NumIsoE + NumIsoG;
  localparam int unsigned IsoSumW = 16;
  localparam int unsigned IsoEPtDefault = 40;
  localparam int unsigned IsoGPtDefault = 40;
  localparam int unsigned IsoTauPtDefault = 60;
  localparam int unsigned IsoEgConeDefault = 36864;
  localparam int unsigned IsoEgInnerDefault = 64;
  localparam int unsigned IsoTauConeDefault = 65536;
  localparam int unsigned IsoTauInnerDefault = 4096;

  // Hadronic taus, two per event from the isolation's tau seeds
  localparam int unsigned NumTaus = 2;
  localparam int unsigned TauW = 128;
  localparam int unsigned TauProngsW = 3;
  localparam int unsigned TauIsoRelW = 8;
  localparam int unsigned TauIsoRelOne = 128;
  localparam int unsigned TauSignalDefault = 4096;
  localparam int unsigned TauPi0PtDefault = 10;
  localparam int unsigned TauIsoRelDefault = 32;

  // Top-N output: a header, one beat per entry and a trailer of 64 bits
  localparam int unsigned TopnW = 64;
  localparam int unsigned TopnEntriesW = 5;
  localparam int unsigned NumTopnBuffers = 2;

  // Schedule
  localparam int unsigned SlotCycles = 64;
  localparam int unsigned WindowCycles = 32;
  localparam int unsigned PipeDepth = 284;
  localparam int unsigned LatencyDefault = 384;
  localparam int unsigned LatencyMin = PipeDepth + 68;
  localparam int unsigned LatencyMax = PipeDepth + 224;
  localparam int unsigned LatencyW = 9;
  localparam int unsigned HopLatency = 2;
  localparam int unsigned CascadeWindowDefault = 32;
  localparam int unsigned CascadeWindowMax = 35;

  // Offsets of each stream after the read-out start R
  localparam int unsigned OffAlignOut = 2;
  localparam int unsigned OffUnpackOut = 4;
  localparam int unsigned OffClusterLoad = 48;
  localparam int unsigned OffTrackStream = 68;
  localparam int unsigned OffTrackResult = 76;
  localparam int unsigned OffNeutral = 124;
  localparam int unsigned OffCandIn = 136;
  localparam int unsigned OffCandOut = 160;
  localparam int unsigned OffCandSums = 212;
  localparam int unsigned OffLocalSums = 250;
  localparam int unsigned OffJetLoop = 184;
  localparam int unsigned JetLoopCycles = 6;
  localparam int unsigned OffJets = 248;
  localparam int unsigned OffTopnRelease = 210;
  localparam int unsigned OffUnpackToken = 36;
  localparam int unsigned MergeLatency = 2;
  localparam int unsigned VectorLatency = 22;
  localparam int unsigned MetVectors = 3;
  localparam int unsigned MetMagLatency = VectorLatency + MetVectors - 1;
  localparam int unsigned MetLatency = MergeLatency + MetMagLatency;
  localparam int unsigned RxLatency = 2;

  // Drop report ports into the counters: aligner, decode, collection caps
  localparam int unsigned NumAlignDrops = 2 * NumLinks;
  localparam int unsigned NumUnpackDrops = 5;
  localparam int unsigned NumStoreDrops = 5;
  localparam int unsigned NumDropPorts = NumAlignDrops + NumUnpackDrops + NumStoreDrops;

  // Frame faults, one bit each in the status beat
  typedef struct packed {
    logic incomplete;
    logic silent;
    logic rejected;
    logic overcap;
    logic timeout;
    logic long_frame;
    logic short_frame;
    logic crc;
  } ym_fault_t;

  // Drop reasons, one counter per link and reason
  typedef enum logic [3:0] {
    ReasonCrc        = 4'd0,
    ReasonShort      = 4'd1,
    ReasonLong       = 4'd2,
    ReasonTimeout    = 4'd3,
    ReasonOvercap    = 4'd4,
    ReasonSkipped    = 4'd5,
    ReasonStale      = 4'd6,
    ReasonDuplicate  = 4'd7,
    ReasonWindow     = 4'd8,
    ReasonIncomplete = 4'd9,
    ReasonRange      = 4'd10,
    ReasonCut        = 4'd11,
    ReasonSaturated  = 4'd12,
    ReasonCap        = 4'd13,
    ReasonGarbage    = 4'd14,
    ReasonSilent     = 4'd15
  } ym_reason_e;

  localparam int unsigned NumReasons = 16;

  typedef struct packed {
    logic              valid;
    logic [2:0]        link;
    ym_reason_e        reason;
    logic [CountW-1:0] count;
  } ym_drop_t;

  // Link receiver to aligner
  typedef struct packed {
    logic              hdr;
    logic [EventW-1:0] event_num;
    logic [CountW-1:0] count;
    logic              obj;
    logic [CountW-1:0] obj_index;
    logic [WordW-1:0]  obj_data;
    logic              done;
    ym_fault_t         fault;
    logic              garbage;
  } ym_rx_t;

  // Raw word from the aligner's read-out
  typedef struct packed {
    logic             valid;
    logic [4:0]       index;
    logic [WordW-1:0] data;
  } ym_raw_lane_t;

  // Per-link status carried by the event token
  localparam int unsigned StatusCountW = 12;

  typedef struct packed {
    logic [StatusCountW-1:0] dropped;
    logic [StatusCountW-1:0] received;
    ym_fault_t               fault;
  } ym_link_status_t;

  // Add to a status count, holding it at its largest value
  function automatic logic [StatusCountW-1:0] add_status_count(
      input logic [StatusCountW-1:0] count, input logic [StatusCountW-1:0] increment);
    logic [StatusCountW:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[StatusCountW] ? '1 : sum[StatusCountW-1:0];
  endfunction

  typedef struct packed {
    logic [EventW-1:0]              event_num;
    logic [SlotW-1:0]               slot;
    logic                           locked;
    logic                           bank;
    logic                           late_commit;
    logic                           vtx_missing;
    logic signed [Z0W-1:0]          vtx_z0;
    ym_link_status_t [NumLinks-1:0] link;
  } ym_token_t;

  // Decoded object
  typedef struct packed {
    logic [PtW-1:0]           pt;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic [QualW-1:0]         quality;
    logic                     sat;
    logic                     em;
    logic [2:0]               link;
    logic [4:0]               index;
  } ym_obj_t;

  typedef struct packed {
    logic    valid;
    ym_obj_t obj;
  } ym_obj_lane_t;

  // Linker result for one track
  typedef struct packed {
    logic       valid;
    ym_obj_t    obj;
    logic [5:0] rank;
    logic       linked;
    logic [5:0] cluster;
    logic       em;
    logic       claimed;
    logic [2:0] muon;
  } ym_trk_res_t;

  // Neutral and muon bundle at the last track
  typedef struct packed {
    logic           valid;
    ym_obj_t        obj;
    logic [PtW-1:0] residual;
    logic           absorbed;
  } ym_neutral_t;

  typedef struct packed {
    logic    valid;
    ym_obj_t obj;
    logic    claimed;
    ym_obj_t track;
  } ym_muon_t;

  // Candidate, exactly as placed in a record half-beat
  typedef enum logic [1:0] {
    CandEmpty   = 2'd0,
    CandCharged = 2'd1,
    CandNeutral = 2'd2,
    CandMuon    = 2'd3
  } ym_ctype_e;

  typedef struct packed {
    logic [9:0]               reserved;
    logic                     em;
    logic                     vertex;
    logic [PtW-1:0]           pt_raw;
    logic                     claimed;
    logic                     absorbed;
    logic                     sat;
    logic [4:0]               index;
    logic [2:0]               link;
    logic signed [PxW-1:0]    py;
    logic signed [PxW-1:0]    px;
    logic [WeightW-1:0]       weight;
    logic                     charge;
    logic signed [Z0W-1:0]    z0;
    logic [AngleW-1:0]        phi;
    logic signed [AngleW-1:0] eta;
    logic [PtW-1:0]           pt;
    ym_ctype_e                ctype;
  } ym_cand_t;

  // Two candidates per beat
  typedef struct packed {
    logic       valid;
    logic       first;
    logic [5:0] beat;
    ym_cand_t   upper;
    ym_cand_t   lower;
  } ym_cand_beat_t;

  // Candidate slot numbers: 2k for charged slot k, 2k + 1 for the upper half of beat k
  localparam int unsigned NumCandSlots = 2 * CandBeats;
  localparam int unsigned CandSlotW = $clog2(NumCandSlots);
  localparam int unsigned CandMuonBeat = 40;

  // Jet of a record beat
  typedef struct packed {
    logic [2:0]               reserved;
    logic [JetCalFactorW-1:0] factor;
    logic                     pt_ovf;
    logic                     sat;
    logic [JetMembersW-1:0]   members;
    logic [AngleW-1:0]        phi;
    logic signed [AngleW-1:0] eta;
    logic [JetPtW-1:0]        pt;
  } ym_jet_t;

  // Exact jet momentum before calibration, from the member sums
  typedef struct packed {
    logic [JetExactPtW-1:0]        pt;
    logic signed [JetExactXyW-1:0] px;
    logic signed [JetExactXyW-1:0] py;
  } ym_jet_exact_t;

  // Calibrated jet momentum, exact at full width, kept inside for the HT and MHT
  typedef struct packed {
    logic [JetCalPtW-1:0]        pt;
    logic signed [JetCalXyW-1:0] px;
    logic signed [JetCalXyW-1:0] py;
  } ym_jet_cal_t;

  // One calibration table word: the factors of two pT bins, the odd bin on top
  typedef logic [2*JetCalFactorW-1:0] ym_jtab_word_t;

  // Isolation entry of a record beat; kind 0 is a missing seed
  typedef enum logic [1:0] {
    IsoNone     = 2'd0,
    IsoElectron = 2'd1,
    IsoPhoton   = 2'd2,
    IsoTau      = 2'd3
  } ym_iso_kind_e;

  typedef struct packed {
    logic [5:0]           reserved;
    ym_iso_kind_e         kind;
    logic [CandSlotW-1:0] slot;
    logic                 ovf;
    logic [IsoSumW-1:0]   sum;
  } ym_iso_t;

  // Hadronic tau of a record beat; prongs 0 is a missing seed
  typedef enum logic [1:0] {
    TauOneProng    = 2'd0,
    TauOneProngPi0 = 2'd1,
    TauThreeProngs = 2'd2,
    TauOtherProngs = 2'd3
  } ym_tau_mode_e;

  typedef struct packed {
    logic [39:0]              reserved;
    logic [IsoSumW-1:0]       iso;
    logic [AngleW-1:0]        phi;
    logic signed [AngleW-1:0] eta;
    logic [CandSlotW-1:0]     slot;
    logic                     photon_ovf;
    logic [JetPtW-1:0]        photon_pt;
    logic                     sat;
    logic                     isolated;
    ym_tau_mode_e             mode;
    logic [TauProngsW-1:0]    prongs;
    logic                     pt_ovf;
    logic [JetPtW-1:0]        pt;
  } ym_tau_t;

  // Sums: px, py and the scalar sum
  typedef struct packed {
    logic signed [SumXyW-1:0] px;
    logic signed [SumXyW-1:0] py;
    logic [SumPtW-1:0]        sum;
  } ym_sums_t;

  // HT and MHT sums, never saturated inside the block
  typedef struct packed {
    logic signed [HtSumXyW-1:0] px;
    logic signed [HtSumXyW-1:0] py;
    logic [HtSumPtW-1:0]        sum;
  } ym_ht_sums_t;

  // Finished jets of one event, in record order, with the event's HT sums
  typedef struct packed {
    logic                      valid;
    logic [SlotW-1:0]          slot;
    ym_jet_t [NumJets-1:0]     jet;
    ym_jet_cal_t [NumJets-1:0] exact;
    ym_ht_sums_t               ht;
    ym_iso_t [NumIso-1:0]      iso;
    ym_tau_t [NumTaus-1:0]     tau;
  } ym_jets_t;

  // One transfer per event: candidate, HT and track sums
  typedef struct packed {
    logic              valid;
    logic [EventW-1:0] event_num;
    ym_sums_t          sums;
    ym_ht_sums_t       ht;
    ym_sums_t          trk;
    logic              incomplete;
    logic              saturated;
    logic              trk_saturated;
    logic              vtx_missing;
  } ym_cascade_t;

  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    ym_sums_t         local_sums;
    ym_sums_t         merged;
    ym_ht_sums_t      local_ht;
    ym_ht_sums_t      merged_ht;
    ym_sums_t         local_trk;
    ym_sums_t         merged_trk;
    logic             merged_partial;
    logic             incomplete;
    logic             saturated;
    logic             trk_saturated;
    logic             vtx_missing;
    logic             head;
  } ym_merge_t;

  // Top-N entry, header and trailer beats
  typedef struct packed {
    logic [2:0]               reserved;
    logic [CandSlotW-1:0]     slot;
    logic                     sat;
    logic                     em;
    logic                     vertex;
    ym_ctype_e                ctype;
    logic                     charge;
    logic signed [Z0W-1:0]    z0;
    logic [AngleW-1:0]        phi;
    logic signed [AngleW-1:0] eta;
    logic [PtW-1:0]           pt;
  } ym_topn_entry_t;

  typedef struct packed {
    logic [7:0]              version;
    logic [7:0]              dropped_records;
    logic [6:0]              reserved;
    logic [TopnEntriesW-1:0] entries;
    logic                    prev_truncated;
    logic                    bank;
    logic                    empty;
    logic                    locked;
    logic [SlotW-1:0]        slot;
    logic [EventW-1:0]       event_num;
  } ym_topn_hdr_t;

  typedef struct packed {
    logic [25:0]             reserved;
    logic [TopnEntriesW-1:0] beats_sent;
    logic                    truncated;
    logic [31:0]             crc;
  } ym_topn_trailer_t;

  // Magnitude and angle of one vector
  typedef struct packed {
    logic [MetW-1:0]   mag;
    logic [AngleW-1:0] angle;
    logic              mag_ovf;
  } ym_polar_t;

  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    ym_sums_t         local_sums;
    ym_sums_t         merged;
    ym_ht_sums_t      local_ht;
    ym_ht_sums_t      merged_ht;
    ym_sums_t         local_trk;
    ym_sums_t         merged_trk;
    logic             merged_partial;
    logic             incomplete;
    logic             saturated;
    logic             trk_saturated;
    logic             vtx_missing;
    logic             head;
    ym_polar_t        met;
    ym_polar_t        mht;
    ym_polar_t        trkmet;
  } ym_met_t;

  // Record beats
  typedef struct packed {
    logic [181:0]          reserved;
    logic signed [Z0W-1:0] vtx_z0;
    logic [7:0]            version;
    logic [4:0]            reserved_hi;
    logic [2:0]            chain_pos;
    logic [7:0]            dropped_records;
    logic [1:0]            reserved_lo;
    logic                  sync_error;
    logic                  vtx_missing;
    logic                  late_commit;
    logic                  bank;
    logic                  empty;
    logic                  locked;
    logic [SlotW-1:0]      slot;
    logic [EventW-1:0]     event_num;
  } ym_hdr_beat_t;

  typedef struct packed {
    logic [72:0]       reserved;
    logic              chain_vtx_missing;
    logic              sums_lost;
    logic              head;
    logic              incomplete;
    logic              merged_partial;
    logic              saturated;
    logic              mag_ovf;
    logic [AngleW-1:0] angle;
    logic [MetW-1:0]   mag;
    ym_sums_t          merged;
    ym_sums_t          local_sums;
  } ym_sums_beat_t;

  typedef struct packed {
    logic [61:0]                    reserved;
    logic                           prev_truncated;
    logic                           vtx_missing;
    ym_link_status_t [NumLinks-1:0] link;
  } ym_status_beat_t;

  typedef struct packed {
    logic [SumPtW-1:0] local_trk;
    logic              trk_saturated;
    logic              trkmet_ovf;
    logic [AngleW-1:0] trkmet_angle;
    logic [MetW-1:0]   trkmet_mag;
    ym_sums_t          merged_trk;
    logic [SumPtW-1:0] local_ht;
    logic              ht_saturated;
    logic              mht_ovf;
    logic [AngleW-1:0] mht_angle;
    logic [MetW-1:0]   mht_mag;
    ym_sums_t          merged_ht;
  } ym_event_sums_beat_t;

  typedef ym_iso_t [NumIso-1:0] ym_iso_beat_t;

  typedef struct packed {
    logic [216:0] reserved;
    logic [5:0]   beats_sent;
    logic         truncated;
    logic [31:0]  crc;
  } ym_trailer_beat_t;

  // Event tokens seen by the watchdog, one cycle wide each
  typedef struct packed {
    logic align;
    logic unpack;
    logic store;
    logic link;
    logic weight;
    logic cand;
    logic jet;
    logic met;
    logic release_full;
    logic release_topn;
  } ym_watch_t;

  // Objects of lost events, per link, added to the next event read out
  typedef logic [NumLinks-1:0][CountW-1:0] ym_carry_t;

  // Slot schedule from the control unit
  typedef struct packed {
    logic             running;
    logic             slot_start;
    logic [5:0]       phase;
    logic [SlotW-1:0] slot;
    logic             accept;
    logic             readout;
    logic [SlotW-1:0] readout_slot;
    logic             emit;
    logic [SlotW-1:0] emit_slot;
    logic             topn_emit;
    logic [SlotW-1:0] topn_emit_slot;
  } ym_sched_t;

  // Static settings, written only while disabled
  typedef struct packed {
    logic [LatencyW-1:0]      latency;
    logic [NumLinks-1:0]      link_enable;
    logic [NumLinks-1:0][2:0] link_id;
    logic [2:0]               chain_pos;
    logic [7:0]               relock;
    logic [7:0]               timeout;
    logic [NumLinks-1:0]      sat_drop;
    logic [5:0]               cascade_window;
    logic signed [Z0W-1:0]    default_z0;
  } ym_static_t;

  // Banked settings, switched at a named event
  typedef struct packed {
    logic [PtW-1:0]    pt_min;
    logic [QualW-1:0]  qual_min;
    logic [AngleW-2:0] eta_max;
  } ym_cut_t;

  typedef struct packed {
    ym_cut_t                 trk;
    ym_cut_t                 clu;
    ym_cut_t                 mu;
    logic signed [Z0W-1:0]   z0_min;
    logic signed [Z0W-1:0]   z0_max;
    logic [Dr2W-1:0]         link_dr2;
    logic [PtW-1:0]          energy_margin;
    logic [Dr2W-1:0]         muon_dr2;
    logic [Z0W-1:0]          pv_dz;
    logic [Dr2W-1:0]         cone_dr2;
    logic [Dr2W-1:0]         min_dr2;
    logic [2:0][AngleW-2:0]  zone_eta;
    logic [9:0]              log_offset;
    logic [PtW-1:0]          jet_seed_pt;
    logic                    jet_cal_enable;
    logic [JetCalShiftW-1:0] jet_cal_shift;
    logic [JetDr2W-1:0]      jet_cone_dr2;
    logic [JetExactPtW-1:0]  ht_jet_pt;
    logic [AngleW-2:0]       ht_jet_eta;
    logic [PtW-1:0]          iso_e_pt;
    logic [PtW-1:0]          iso_g_pt;
    logic [PtW-1:0]          iso_tau_pt;
    logic [JetDr2W-1:0]      iso_eg_cone_dr2;
    logic [JetDr2W-1:0]      iso_eg_inner_dr2;
    logic [JetDr2W-1:0]      iso_tau_cone_dr2;
    logic [JetDr2W-1:0]      iso_tau_inner_dr2;
    logic [JetDr2W-1:0]      tau_signal_dr2;
    logic [PtW-1:0]          tau_pi0_pt;
    logic [TauIsoRelW-1:0]   tau_iso_rel;
  } ym_bank_t;

  // Neutral weight table word, one byte per eta zone
  typedef logic [4*WeightW-1:0] ym_wtab_word_t;

  // CORDIC angle constants: atan(2^-i) in turns scaled by 2^22
  localparam int unsigned CordicStages = 16;
  localparam int unsigned CordicAngleW = 22;
  localparam logic [CordicAngleW-1:0] CordicAtan[CordicStages] = '{
      22'd524288,
      22'd309505,
      22'd163534,
      22'd83012,
      22'd41667,
      22'd20854,
      22'd10430,
      22'd5215,
      22'd2608,
      22'd1304,
      22'd652,
      22'd326,
      22'd163,
      22'd81,
      22'd41,
      22'd20
  };
  localparam logic [15:0] CordicGain = 16'd39797;

  // Beats of a top-N record
  function automatic int unsigned topn_beats(input ym_cfg_t cfg);
    return cfg.topn + 2;
  endfunction

  // Number of candidate slots that a configuration can fill
  function automatic int unsigned jet_slots(input ym_cfg_t cfg);
    return cfg.trk_cap + cfg.clu_cap + cfg.mu_cap;
  endfunction

  // A candidate slot that the configuration can fill
  function automatic logic jet_slot_filled(input ym_cfg_t cfg, input int unsigned slot);
    int unsigned beat;
    beat = slot / 2;
    if (slot % 2 == 0) return beat < cfg.trk_cap;
    if (beat < CandMuonBeat) return beat < cfg.clu_cap;
    return beat - CandMuonBeat < cfg.mu_cap;
  endfunction

  // Candidate slot of capture entry e, the entries taken in slot order
  function automatic int unsigned jet_slot_of(input ym_cfg_t cfg, input int unsigned entry);
    int unsigned seen;
    seen = 0;
    for (int unsigned slot = 0; slot < NumCandSlots; slot++) begin
      if (jet_slot_filled(cfg, slot)) begin
        if (seen == entry) return slot;
        seen++;
      end
    end
    return NumCandSlots;
  endfunction

  // Compare in a tree of greater and equal pairs, so the depth grows with the
  // log of the width. Left to synthesis, a compare ripples through the key.
  // Narrower keys are zero-extended, and their constant top bits fold away.
  localparam int unsigned CompareW = 32;

  typedef struct packed {
    logic greater;
    logic equal;
  } ym_order_t;

  function automatic ym_order_t compare_tree(input logic [CompareW-1:0] a,
                                             input logic [CompareW-1:0] b);
    logic [CompareW-1:0] greater;
    logic [CompareW-1:0] equal;
    int unsigned width;
    greater = a & ~b;
    equal   = ~(a ^ b);
    width   = CompareW;
    for (int unsigned level = 0; level < $clog2(CompareW); level++) begin
      for (int unsigned i = 0; i < width / 2; i++) begin
        greater[i] = greater[2*i+1] | (equal[2*i+1] & greater[2*i]);
        equal[i]   = equal[2*i+1] & equal[2*i];
      end
      width = width / 2;
    end
    return '{greater: greater[0], equal: equal[0]};
  endfunction

  // Test pT a >= b through the compare tree
  function automatic logic pt_at_least(input logic [PtW-1:0] a, input logic [PtW-1:0] b);
    ym_order_t order;
    order = compare_tree(CompareW'(a), CompareW'(b));
    return order.greater | order.equal;
  endfunction

  // APB word with the strobed bytes taken from the new word
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrobeW = ApbDataW / 8;

  function automatic logic [ApbDataW-1:0] merge_bytes(input logic [ApbDataW-1:0] old_word,
                                                      input logic [ApbDataW-1:0] new_word,
                                                      input logic [ApbStrobeW-1:0] strobe);
    logic [ApbDataW-1:0] merged;
    for (int unsigned b = 0; b < ApbStrobeW; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  // Checks between units
  function automatic logic [EventW-1:0] next_event(input logic [EventW-1:0] event_num);
    return event_num + 1'b1;
  endfunction

  // Event a is at or after event b, modulo 2^16
  function automatic logic event_at_or_after(input logic [EventW-1:0] a,
                                             input logic [EventW-1:0] b);
    logic [EventW-1:0] diff;
    diff = a - b;
    return !diff[EventW-1];
  endfunction

endpackage
