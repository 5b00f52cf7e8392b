// yurt-met top-level testbench

module tb_top #(
    parameter ym_pkg::ym_cfg_t Cfg = ym_pkg::YmCfgFull
);

  // Finer precision for reset pulses shorter than a clock cycle
  timeunit 1ns; timeprecision 100ps;

  import ym_pkg::*;
  import ym_model_iso_pkg::*;
  import ym_model_pkg::*;
  import ym_env_pkg::*;

  localparam int unsigned SyncBase = 40;
  localparam longint CycleLimitPerEvent = 400;
  localparam int BusyEdgeReach = 6;
  localparam int BusyEdgeSlots = 6;

  // HT settings that the events of ht_edges.txt are built around
  localparam int HtEdgePt = 300;
  localparam int HtEdgeEta = 1000;
  localparam int HtPtMax = (1 << JetExactPtW) - 1;
  localparam int HtEtaMax = (1 << (AngleW - 1)) - 1;

  // Vertex window that the track cases of gen_events.py are built around, and the DEFAULT_Z0
  // of each run of trkmet_no_vertex
  localparam int PvDzEdge = 40;
  localparam int PvDzMax = (1 << Z0W) - 1;
  localparam int NoVertexRuns = 4;
  localparam int NoVertexSlots = 20;
  localparam int NoVertexZ0[NoVertexRuns] = '{-7, 150, -250, 330};

  // Isolation settings that the events of iso_edges.txt are built around
  localparam int IsoEdgeEPt = 100;
  localparam int IsoEdgeGPt = 80;
  localparam int IsoEdgeTauPt = 150;
  localparam int IsoEdgeEgCone = 2500;
  localparam int IsoEdgeEgInner = 100;
  localparam int IsoEdgeTauCone = 10000;
  localparam int IsoEdgeTauInner = 400;

  // Latency of iso_watchdog, whose clears fall 190 cycles after a read-out, inside the jet loop
  // and between the isolation requests of that event
  localparam int IsoClearDelay = 130;
  localparam int IsoClearOffset = 190;

  // Latency of topn_watchdog, at which a top-N record is released at the phase 0 of a clear, and
  // of topn_watchdog_late, at which one is released in the cycle after its list was written and
  // the clear came
  localparam int TopnClearLatency = TopnLead + 5 * SlotCycles;
  localparam int TopnLateClearLatency = TopnClearLatency + 1;

  // Longest stall burst of a record that keeps it whole
  localparam int BurstBudget = StallBudget - RecordBeats;

  // Random stalls of a run of this many slots or more stay at or below LongRunStallPermille,
  // since at 57 beats a 10% rate reaches the burst budget in runs of thousands of slots
  localparam int LongRunSlots = 1000;
  localparam int LongRunStallPermille = 80;

  // Tau settings: their limits and reset values, those that the events of tau_edges.txt are
  // built around, and the tau of tau_switch.txt that must stay isolated across a switch
  localparam int TauSignalReset = 4096;
  localparam int TauPi0Reset = 10;
  localparam int TauIsoRelReset = 32;
  localparam int TauPi0Max = 16383;
  localparam int TauIsoRelMax = 255;
  localparam int TauEdgeSignal = 2501;
  localparam int TauEdgePi0 = 40;
  localparam int TauEdgeRel = 128;
  localparam int TauHeldPt = 400;
  localparam int TauHeldIso = 100;

  // Clear of tau_watchdog in the jet loop of an event, after its tau requests
  localparam int TauLoopClearOffset = 220;

  // Calibration tests: the events of jcal_switch and jcal_apb, the cycles after a switching
  // read-out and around its release that jcal_switch reads the table in, the seed etas that the
  // events of jcal_edges are built around, the slots a switch needs before the end of a run, the
  // slots between the switches of jcal_edges, and the cycles after a read-out from the first jet
  // sum to the last HT add, between which jcal_watchdog must clear
  localparam int JcalSwitchEvents = 120;
  localparam int JcalApbEvents = 270;
  localparam int JcalReadSpan = 180;
  localparam int JcalReleaseReach = 8;
  localparam int JcalEdgeEta[8] = '{127, 128, -127, -128, 1919, 1920, 2047, -2047};
  localparam int JcalSwitchSlots = 24;
  localparam int JcalEdgeSpan = 22;
  localparam int JcalFirstSum = 212;
  localparam int JcalLastAdd = OffJets - 1;

  // Case files of the tau tests, made by dv/top/gen_tau_events.py
  localparam string TauCaseDir = "dv/top/cases";

  // Jet cases of the test plan, set from checked records and from the stimulus
  typedef enum int {
    JetCovEight,
    JetCovMoreSeeds,
    JetCovSeedTie,
    JetCovSeedTieChargedFirst,
    JetCovSeedTieUpperFirst,
    JetCovPtTie,
    JetCovSortReordered,
    JetCovConeInside,
    JetCovConeOutside,
    JetCovConeClamp,
    JetCovSeam,
    JetCovSeedThreshold,
    JetCovZeroPtInCone,
    JetCovNeutralMember,
    JetCovMuonMember,
    JetCovPtOverflow,
    JetCovSatMember,
    JetCovSettingsSwitch,
    JetCovRangeRefused,
    JetCovCommitAtReadout,
    JetCovTokenLost,
    JetCovTokenSpurious,
    JetCovHtPtEqual,
    JetCovHtPtBelow,
    JetCovHtEtaEqual,
    JetCovHtEtaAbove,
    JetCovHtEveryJet,
    JetCovHtNoJet,
    JetCovHtSettingsSwitch,
    JetCovHtRangeTaken,
    NumJetCover
  } jet_cover_e;

  typedef bit [NumJetCover-1:0] jet_cover_t;

  // Tau cases of the test plan, set from checked records
  typedef enum int {
    TauCovIsoEqual,
    TauCovIsoRelZero,
    TauCovIsoRelOne,
    TauCovIsoRelMax,
    TauCovNoSeed,
    TauCovTwoProngs,
    TauCovFourProngs,
    TauCovPtOverflow,
    TauCovPhotonOverflow,
    TauCovSatMember,
    TauCovSignalInside,
    TauCovSignalOutside,
    TauCovSignalMin,
    TauCovSignalMax,
    TauCovPi0Equal,
    TauCovPi0Below,
    TauCovSeam,
    TauCovSettingsHeld,
    TauCovJetsLost,
    NumTauCover
  } tau_cover_e;

  typedef bit [NumTauCover-1:0] tau_cover_t;

  localparam string TauCoverNames[NumTauCover] = '{
      "c_tau_iso_equal",
      "c_tau_iso_rel_zero",
      "c_tau_iso_rel_one",
      "c_tau_iso_rel_max",
      "c_tau_no_seed",
      "c_tau_two_prongs",
      "c_tau_four_prongs",
      "c_tau_pt_overflow",
      "c_tau_photon_overflow",
      "c_tau_sat_member",
      "c_tau_signal_inside",
      "c_tau_signal_outside",
      "c_tau_signal_min",
      "c_tau_signal_max",
      "c_tau_pi0_equal",
      "c_tau_pi0_below",
      "c_tau_seam",
      "c_tau_settings_held",
      "c_tau_jets_lost"
  };

  localparam string JetCoverNames[NumJetCover] = '{
      "c_jet_eight",
      "c_jet_more_seeds",
      "c_jet_seed_tie",
      "c_jet_seed_tie_charged_first",
      "c_jet_seed_tie_upper_first",
      "c_jet_pt_tie",
      "c_jet_sort_reordered",
      "c_jet_cone_inside",
      "c_jet_cone_outside",
      "c_jet_cone_clamp",
      "c_jet_seam",
      "c_jet_seed_threshold",
      "c_jet_zero_pt_in_cone",
      "c_jet_neutral_member",
      "c_jet_muon_member",
      "c_jet_pt_overflow",
      "c_jet_sat_member",
      "c_jet_settings_switch",
      "c_jet_range_refused",
      "c_jet_commit_at_readout",
      "c_jet_token_lost",
      "c_jet_token_spurious",
      "c_ht_jet_pt_equal",
      "c_ht_jet_pt_below",
      "c_ht_jet_eta_equal",
      "c_ht_jet_eta_above",
      "c_ht_every_jet",
      "c_ht_no_jet",
      "c_ht_settings_switch",
      "c_ht_range_taken"
  };

  // APB request
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    longint    setup_cycle;
  } apb_req_t;

  logic                                  clk;
  logic                                  rst_ni;
  logic                                  slot_sync_i;
  logic        [NumLinks-1:0][WordW-1:0] link_tdata_i;
  logic        [NumLinks-1:0]            link_tvalid_i;
  logic        [NumLinks-1:0]            link_tready_o;
  logic        [NumLinks-1:0]            link_tlast_i;
  logic        [NumLinks-1:0]            link_tuser_i;
  ym_cascade_t                           cascade_i;
  ym_cascade_t                           cascade_o;
  logic        [        11:0]            paddr_i;
  logic                                  psel_i;
  logic                                  penable_i;
  logic                                  pwrite_i;
  logic        [        31:0]            pwdata_i;
  logic        [         3:0]            pstrb_i;
  logic        [         2:0]            pprot_i;
  logic        [        31:0]            prdata_o;
  logic                                  pready_o;
  logic                                  pslverr_o;
  logic        [ RecordW-1:0]            rec_tdata_o;
  logic                                  rec_tvalid_o;
  logic                                  rec_tready_i;
  logic                                  rec_tlast_o;
  logic        [   TopnW-1:0]            topn_tdata_o;
  logic                                  topn_tvalid_o;
  logic                                  topn_tready_i;
  logic                                  topn_tlast_o;
  logic                                  irq_o;

  ym_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .slot_sync_i  (slot_sync_i),
      .link_tdata_i (link_tdata_i),
      .link_tvalid_i(link_tvalid_i),
      .link_tready_o(link_tready_o),
      .link_tlast_i (link_tlast_i),
      .link_tuser_i (link_tuser_i),
      .cascade_i    (cascade_i),
      .cascade_o    (cascade_o),
      .paddr_i      (paddr_i),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .rec_tdata_o  (rec_tdata_o),
      .rec_tvalid_o (rec_tvalid_o),
      .rec_tready_i (rec_tready_i),
      .rec_tlast_o  (rec_tlast_o),
      .topn_tdata_o (topn_tdata_o),
      .topn_tvalid_o(topn_tvalid_o),
      .topn_tready_i(topn_tready_i),
      .topn_tlast_o (topn_tlast_o),
      .irq_o        (irq_o)
  );

  // Environment
  ym_model model;
  ym_scoreboard board;
  ym_topn_board topn_board;
  ym_ready_gen topn_ready;
  ym_link_tx tx[NumLinks];
  ym_cascade_src upstream;
  ym_case_file cases;

  // Test settings
  string test_name;
  string case_dir;
  string dump_path;
  int num_events;
  int latency;
  int chain_pos;
  int cascade_window;
  int stall_permille;
  int relock;
  int timeout_cycles;
  int sat_policy;
  bit sync_running;
  longint cycle_limit;
  longint stall_from;
  longint stall_until;
  bit [15:0] first_event;
  longint first_start;
  int phi_step;
  bit banks_ready;
  longint debug_cycles = 0;
  longint extra_sync = -1;
  bit [17:0] link_id_map;
  bit [5:0] link_enable_map;
  bit reset_seen;
  bit reset_marked;
  bit reset_pulsed = 0;

  // Token upsets and the interrupt line
  ym_merge_t merge_forced;
  ym_met_t met_forced;
  ym_jets_t jets_forced;
  longint jet_upset_cycle = -1;
  int topn_tokens_checked = 0;
  bit irq_last;
  longint asserts_resume;

  // Slots whose events are named by the commits at the read-out edge
  int edge_on_time;
  int edge_late;

  // Cover points of the current cycle
  ym_cover_t cover_hit;
  int cover_count[NumCover];
  jet_cover_t jet_cover_now;
  jet_cover_t jet_cover_hit;
  jet_cover_t jet_cover_held = '0;
  ym_cover_t cover_held = '0;
  int jet_cover_count[NumJetCover];
  tau_cover_t tau_cover_now;
  tau_cover_t tau_cover_hit;
  tau_cover_t tau_cover_held = '0;
  int tau_cover_count[NumTauCover];

  // Record beats as accepted, and the headers of the records checked so far
  ym_beat_t record_beats[$];
  bit [63:0] checked_header[int];
  bit checked_prev_cut[int];
  int prev_seed_pt;
  int prev_cone_dr2;
  int prev_ht_pt;
  int prev_ht_eta;

  // Local ht.sum and jet beats of each checked record
  longint record_ht[int];
  ym_beat_t checked_jets[int];

  // HT settings of the bank variants, and the switches whose records are checked afterwards
  int ht_variant;
  int ht_pt_of[int];
  int ht_eta_of[int];
  int ht_switch_target[$];
  int ht_switch_before[$];
  int ht_switch_after[$];
  bit ht_switch_late[$];

  // PV_DZ of the bank variants, the PV_DZ switches, and |dz| * 2 + vertex of the charged
  // candidates and claimed muons of each checked record
  int pv_of[int];
  int pv_variant;
  int pv_switch_target[$];
  int pv_switch_before[$];
  int pv_switch_after[$];
  bit pv_switch_late[$];
  int vertex_dz[int][$];

  // Isolation settings of the bank variants, the isolation switches, and the beats of each
  // checked record of an isolation test
  ym_iso_settings_t iso_of[int];
  int iso_variant;
  int iso_switch_target[$];
  int iso_switch_before[$];
  int iso_switch_after[$];
  bit iso_switch_late[$];
  ym_beat_t iso_records[int][$];
  int iso_clear_slots[$];

  // Tau settings of the bank variants, the tau switches, the beats of each checked record of a
  // tau test, and the slots of tau_watchdog lost in the jet loop or kept at a clear
  ym_tau_settings_t tau_of[int];
  int tau_variant;
  int tau_switch_target[$];
  int tau_switch_before[$];
  int tau_switch_after[$];
  bit tau_switch_late[$];
  ym_beat_t tau_records[int][$];
  int tau_clear_slots[$];
  int tau_kept_slots[$];

  // Calibration settings of the bank variants, the calibration switches, the beats of each
  // checked record of a calibration test, the clears of jcal_watchdog, and the calibration cases
  // the testbench found in the checked records
  ym_jcal_setting jcal_of[int];
  int jcal_variant;
  int jcal_switch_target[$];
  int jcal_switch_before[$];
  int jcal_switch_after[$];
  bit jcal_switch_late[$];
  ym_beat_t jcal_records[int][$];
  int jcal_clear_slots[$];
  int jcal_seen[string];

  // Outcome of each planned stall burst: 0 whole, 1 cut, 2 dropped
  int budget_expect[int];

  // Consumer stall bursts per record slot, counted while a beat waits
  int stall_plan[int];
  int stall_left;
  bit record_open;

  // Top-N consumer: its own random stalls, a stall window and bursts per top-N record
  int topn_seed;
  int topn_stall_permille;
  longint topn_stall_from;
  longint topn_stall_until;
  int topn_stall_plan[int];
  int topn_stall_left;
  bit topn_open;

  // Planned outcome of each top-N stall burst, and the clears of topn_watchdog with the slot of
  // the top-N record on the bus at each
  int topn_budget_expect[int];
  longint topn_clears[$];
  int topn_clear_bus[$];
  ym_cover_e topn_watchdog_cover[$] = '{
      CovTopnClearOnBus,
      CovTopnReleaseAtClear,
      CovTopnStandsMainEmpty,
      CovTopnEmpty
  };

  // APB master state
  apb_req_t apb_queue[$];
  int apb_state;
  int apb_issued;
  int apb_done;
  bit [31:0] apb_rdata[int];
  bit apb_err[int];
  longint apb_cycle[int];
  longint apb_setup[int];
  bit [31:0] apb_state_word[int];

  // Clock, with its first edge after the reset has fallen
  initial begin
    clk = 0;
    #2;
    forever #1 clk = ~clk;
  end

  // Sample, check and drive, once per edge
  always @(posedge clk) begin
    ym_sample_t            sample;
    ym_apb_expect_t        expect_apb;
    longint                now;
    bit                    valid;
    bit             [63:0] data;
    bit                    last;
    bit                    user;

    sample.rst_n = rst_ni === 1'b1;
    sample.slot_sync = slot_sync_i === 1'b1;
    sample.tvalid = link_tvalid_i;
    sample.tlast = link_tlast_i;
    sample.tuser = link_tuser_i;
    sample.tdata = link_tdata_i;
    sample.cascade = cascade_i;
    sample.psel = psel_i;
    sample.penable = penable_i;
    sample.pwrite = pwrite_i;
    sample.paddr = paddr_i;
    sample.pwdata = pwdata_i;
    sample.pstrb = pstrb_i;
    sample.rec_done = rec_tvalid_o === 1'b1 && rec_tready_i && rec_tlast_o === 1'b1;
    sample.topn_done = topn_tvalid_o === 1'b1 && topn_tready_i && topn_tlast_o === 1'b1;
    // A reset pulse between two edges is never sampled, so the model is told of it
    if (reset_pulsed) model.reset_history = '0;
    reset_pulsed = 0;
    expect_apb = model.step(sample);
    now = model.cycle;
    if (debug_cycles > now)
      $display(
          "tb_top: cycle %0d rst %b enable %0d running %0d phase %0d apb %b%b tready %b pready %b",
          now,
          rst_ni,
          model.enable,
          model.running,
          model.phase,
          psel_i,
          penable_i,
          link_tready_o,
          pready_o
      );

    // Check from the second edge in reset, since the first resets a random start state
    if (model.in_reset) begin
      if (reset_seen && (link_tready_o !== '0 || pready_o !== 1'b0 || rec_tvalid_o !== 1'b0 ||
          topn_tvalid_o !== 1'b0 || cascade_o.valid !== 1'b0 || irq_o !== 1'b0))
        board.error("outputs not low in reset");
      if (!rst_ni) reset_seen = 1;
      board.restart();
      topn_board.restart();
      record_beats.delete();

      // Mark the reset in the dump, because the record check must know which records it lost
      if (!reset_marked && board.dump_fd != 0) $fwrite(board.dump_fd, "X\n");
      reset_marked = 1;
    end else begin
      reset_marked = 0;
      if (link_tready_o !== '1) board.error("link_tready_o low out of reset");
      if (rec_tvalid_o === 1'bx || topn_tvalid_o === 1'bx || cascade_o.valid === 1'bx)
        board.error("valid is unknown");
      if (expect_apb.wait_state) begin
        if (pready_o !== 1'b0)
          board.error("pready_o high in the first access cycle of a transfer begun in reset");
      end else if (pready_o !== 1'b1) begin
        board.error(
            expect_apb.access ? "pready_o low in an access phase" : "pready_o low out of reset");
      end
      if (expect_apb.access && !expect_apb.wait_state) begin
        if (expect_apb.check_err && pslverr_o !== expect_apb.err)
          board.error($sformatf(
                      "pslverr_o %b at 0x%03h, expected %b", pslverr_o, paddr_i, expect_apb.err));
        if (expect_apb.check_rdata && !pwrite_i && prdata_o !== expect_apb.rdata)
          board.error(
              $sformatf(
              "prdata_o 0x%08h at 0x%03h, expected 0x%08h", prdata_o, paddr_i, expect_apb.rdata));
      end
      record_accept(rec_tvalid_o === 1'b1, rec_tready_i, rec_tdata_o, rec_tlast_o === 1'b1);
      topn_board.port(topn_tvalid_o === 1'b1, topn_tready_i, topn_tdata_o, topn_tlast_o === 1'b1);
      if (model.clear_now() && topn_tvalid_o === 1'b1) model.cover_now[CovTopnClearOnBus] = 1;
      if (rec_tvalid_o === 1'b1 && !rec_tready_i && topn_tvalid_o === 1'b1 && !topn_tready_i)
        model.cover_now[CovTopnBothStalled] = 1;
      board.cascade_port(cascade_o);
`ifndef YM_NETLIST
      check_tokens();
`endif

      // Interrupt line on every change and every slot, IRQ_STATUS on every read
      if (irq_o !== irq_last || now % SlotCycles == 0)
        board.irq_sample(0, 32'(irq_o === 1'b1), now);
      irq_last = irq_o === 1'b1;
      if (expect_apb.access && !expect_apb.wait_state && !pwrite_i &&
          {paddr_i[11:2], 2'b00} == AddrIrqStatus)
        board.irq_sample(1, prdata_o, expect_apb.setup_cycle);
    end
    for (int point = 0; point < NumCover; point++) if (model.cover_now[point]) cover_count[point]++;
    for (int point = 0; point < NumJetCover; point++)
    if (jet_cover_now[point]) jet_cover_count[point]++;
    for (int point = 0; point < NumTauCover; point++)
    if (tau_cover_now[point]) tau_cover_count[point]++;

    // Hold the hits while the unit assertions rest. Verilator's $assertoff stops the bench's
    // own cover properties too, whatever scope it names, so a hit then would go uncounted.
    cover_held |= model.cover_now;
    jet_cover_held |= jet_cover_now;
    tau_cover_held |= tau_cover_now;
    if (now >= asserts_resume) begin
      cover_hit <= cover_held;
      jet_cover_hit <= jet_cover_held;
      tau_cover_hit <= tau_cover_held;
      cover_held = '0;
      jet_cover_held = '0;
      tau_cover_held = '0;
    end else begin
      cover_hit <= '0;
      jet_cover_hit <= '0;
      tau_cover_hit <= '0;
    end
    jet_cover_now = '0;
    tau_cover_now = '0;

    // Slot sync source
    slot_sync_i <= sync_running && (now + 1 == extra_sync ||
                                    (now + 1 >= SyncBase && (now + 1 - SyncBase) % SlotCycles == 0));

    // Link transmitters
    for (int link = 0; link < NumLinks; link++) begin
      tx[link].drive(now + 1, valid, data, last, user);
      link_tvalid_i[link] <= valid;
      link_tdata_i[link]  <= data;
      link_tlast_i[link]  <= last;
      link_tuser_i[link]  <= user;
    end

    // Upstream neighbour
    cascade_i <= upstream.drive(now + 1);

    // Record consumer, with the planned burst of a record from its first offer on
    if (model.in_reset) begin
      record_open = 0;
      stall_left  = 0;
    end else begin
      if (rec_tvalid_o === 1'b1 && rec_tready_i === 1'b0 && stall_left > 0) stall_left--;
      if (rec_tvalid_o === 1'b1 && !record_open) begin
        record_open = 1;
        if (stall_plan.exists(int'(rec_tdata_o[31:16]))) begin
          stall_left = stall_plan[int'(rec_tdata_o[31:16])];
          stall_plan.delete(int'(rec_tdata_o[31:16]));
          $display("tb_top: record of slot %0d offered at %0d, stalling it %0d cycles",
                   rec_tdata_o[31:16], now, stall_left);
        end
      end
      if (rec_tvalid_o === 1'b1 && rec_tready_i === 1'b1 && rec_tlast_o === 1'b1) record_open = 0;
    end
    if (stall_left > 0) rec_tready_i <= 1'b0;
    else if (now + 1 >= stall_from && now + 1 < stall_until) rec_tready_i <= 1'b0;
    else rec_tready_i <= $urandom_range(999, 0) >= stall_permille;

    // Top-N consumer, with the planned burst of a top-N record from its first offer on
    if (model.in_reset) begin
      topn_open = 0;
      topn_stall_left = 0;
    end else begin
      if (topn_tvalid_o === 1'b1 && topn_tready_i === 1'b0 && topn_stall_left > 0)
        topn_stall_left--;
      if (topn_tvalid_o === 1'b1 && !topn_open) begin
        topn_open = 1;
        if (topn_stall_plan.exists(int'(topn_tdata_o[31:16]))) begin
          topn_stall_left = topn_stall_plan[int'(topn_tdata_o[31:16])];
          topn_stall_plan.delete(int'(topn_tdata_o[31:16]));
          $display("tb_top: top-N record of slot %0d offered at %0d, stalling it %0d cycles",
                   topn_tdata_o[31:16], now, topn_stall_left);
        end
      end
      if (topn_tvalid_o === 1'b1 && topn_tready_i === 1'b1 && topn_tlast_o === 1'b1) topn_open = 0;
    end
    if (topn_stall_left > 0) topn_tready_i <= 1'b0;
    else if (now + 1 >= topn_stall_from && now + 1 < topn_stall_until) topn_tready_i <= 1'b0;
    else topn_tready_i <= topn_ready.permille() >= topn_stall_permille;

    // APB master
    if (apb_state == 2 && pready_o === 1'b1) begin
      apb_rdata[apb_done] = prdata_o;
      apb_err[apb_done] = pslverr_o;
      apb_cycle[apb_done] = now;
      apb_setup[apb_done] = expect_apb.setup_cycle;
      apb_state_word[apb_done] = expect_apb.state;
      apb_done++;
      apb_state = 0;
      psel_i <= 1'b0;
      penable_i <= 1'b0;
    end
    if (apb_state == 1) begin
      penable_i <= 1'b1;
      apb_state = 2;
    end else if (apb_state == 0 && apb_queue.size() > 0 &&
                 now + 1 >= apb_queue[0].setup_cycle) begin
      apb_req_t request;
      request = apb_queue.pop_front();
      psel_i <= 1'b1;
      penable_i <= 1'b0;
      pwrite_i <= request.write;
      paddr_i <= request.addr;
      pwdata_i <= request.data;
      pstrb_i <= request.strb;
      apb_state = 1;
    end

    if (now == asserts_resume) begin
      $display("tb_top: unit assertions back on at cycle %0d", now);
      $asserton(0, u_dut);
    end

    if (now > cycle_limit) begin
      $display("FAIL tb_top %s: watchdog at cycle %0d", test_name, now);
      $fatal(1, "tb_top: test hung");
    end
  end

  // Token nets of the watchdog against the model's schedule
  function automatic ym_stages_t seen_tokens();
    ym_stages_t seen;
`ifdef YM_NETLIST
    seen = '0;
`else
    seen[StageAlign]   = u_dut.align_token_valid === 1'b1;
    seen[StageUnpack]  = u_dut.unpack_token_valid === 1'b1;
    seen[StageStore]   = u_dut.store_token_valid === 1'b1;
    seen[StageLink]    = u_dut.link_token_valid === 1'b1;
    seen[StageWeight]  = u_dut.weight_token_valid === 1'b1;
    seen[StageCand]    = u_dut.cand_token_valid === 1'b1;
    seen[StageJet]     = u_dut.jets.valid === 1'b1;
    seen[StageMerge]   = u_dut.merge.valid === 1'b1;
    seen[StageMet]     = u_dut.met.valid === 1'b1;
    seen[StageRelease] = u_dut.release_full === 1'b1;
    seen[StageTopn]    = u_dut.release_topn === 1'b1;
`endif
    return seen;
  endfunction

`ifndef YM_NETLIST
  function automatic void check_tokens();
    ym_stages_t care;
    ym_stages_t seen = seen_tokens();
    ym_stages_t due = model.tokens_due(seen, 16'(u_dut.merge.slot), care);
    for (int stage = 0; stage < NumStages; stage++) begin
      if (care[stage] && seen[stage] != due[stage])
        board.error($sformatf(
                    "%s token %s, expected %s",
                    StageNames[stage],
                    seen[stage] ? "seen" : "missing",
                    due[stage] ? "one" : "none"
                    ));
    end

    // Count the top-N release tokens compared, for the summary
    if (care[StageTopn] && due[StageTopn]) topn_tokens_checked++;

    // The jet unit's output against the model's jets, unless the test forced it
    if (care[StageJet] && due[StageJet] && seen[StageJet] && model.cycle != jet_upset_cycle)
      board.check_jets(u_dut.jets);
  endfunction
`endif

  // Record port, then the jets of each whole record that the scoreboard found correct
  function automatic void record_accept(bit valid, bit ready, ym_beat_t data, bit last);
    int errors_before = board.errors;
    bit done = valid && ready && last;
    bit found = 0;
    bit jets_lost = 0;
    int seed_pt, cone_dr2, ht_pt, ht_eta;
    ym_jcal_setting calibration;
    if (valid && ready) record_beats.push_back(data);

    // Take the record's jet settings before the scoreboard retires it
    if (done) begin
      for (int index = 0; index < model.records.size() && index < 8; index++) begin
        if (16'(model.records[index].slot) == record_beats[0][31:16]) begin
          found = 1;
          seed_pt = model.records[index].jet_seed_pt;
          cone_dr2 = model.records[index].jet_cone_dr2;
          jets_lost = model.records[index].jets_lost;
          ht_pt = model.records[index].ht_jet_pt;
          ht_eta = model.records[index].ht_jet_eta;
          calibration =
              new(model.records[index].jet_cal_enable, model.records[index].jet_cal_shift);
          calibration.words = model.records[index].jet_cal_table;
          break;
        end
      end
    end
    board.record_port(valid, ready, data, last);
    if (!done) return;
    check_budget_outcome(record_beats);
    if (iso_test() && found && board.errors == errors_before)
      iso_records[int'(record_beats[0][31:16])] = record_beats;
    if (tau_test() && found && board.errors == errors_before)
      tau_records[int'(record_beats[0][31:16])] = record_beats;
    if (jcal_test() && found && board.errors == errors_before)
      jcal_records[int'(record_beats[0][31:16])] = record_beats;

    if (found && board.errors == errors_before) begin
      topn_board.check_main(record_beats);
      checked_header[int'(record_beats[0][31:16])] = record_beats[0][63:0];
      if (record_beats.size() > BeatStatus)
        checked_prev_cut[int'(record_beats[0][31:16])] = record_beats[BeatStatus][193];
      if (record_beats.size() == RecordBeats) keep_vertex_dz(record_beats);
      if (record_beats.size() == RecordBeats && !record_beats[BeatHeader][33] &&
          record_beats[BeatHeader][32]) begin
        if (jets_lost) begin
          jet_cover_now[JetCovTokenLost] = 1;
        end else begin
          check_record_jets(record_beats, seed_pt, cone_dr2, calibration);
          check_record_taus(record_beats);
          if (test_name == "jcal_off" && !record_beats[BeatSums][181])
            check_uncalibrated(record_beats, seed_pt, cone_dr2, ht_pt, ht_eta, calibration);
        end
        if (prev_seed_pt >= 0 && seed_pt != prev_seed_pt && cone_dr2 != prev_cone_dr2)
          jet_cover_now[JetCovSettingsSwitch] = 1;
        prev_seed_pt  = seed_pt;
        prev_cone_dr2 = cone_dr2;
        if (!jets_lost && !record_beats[BeatSums][181])
          check_record_ht(record_beats, ht_pt, ht_eta);
        if (prev_ht_pt >= 0 && (ht_pt != prev_ht_pt || ht_eta != prev_ht_eta))
          jet_cover_now[JetCovHtSettingsSwitch] = 1;
        prev_ht_pt  = ht_pt;
        prev_ht_eta = ht_eta;
      end
    end
    record_beats.delete();
  endfunction

  `include "dv/top/tb_top_checks.svh"
  `include "dv/top/tb_top_cover.svh"

  // Let every owed record leave, then compare the counters
  task automatic drain();
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    longint limit = model.cycle + latency + 8 * SlotCycles + 600;
    while ((model.records.size() > 0 || model.topn_records.size() > 0) && model.cycle < limit)
      @(negedge clk);
    wait_cycle(model.cycle + 200);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[2] || rdata[1] || rdata[0] || expected[2])
      board.error($sformatf(
                  "STATUS 0x%0h after the last record, expected not running, locked or busy", rdata
                  ));
    if (rdata[4] || expected[4] || rdata[3] != expected[3])
      board.error($sformatf(
                  "STATUS 0x%0h after the last record, expected bank %0d active and no switch",
                  rdata,
                  expected[3]
                  ));
    check_model_counter(AddrSlotCount, "SLOT_COUNT");
    check_model_counter(AddrWatchdogCount, "WATCHDOG_COUNT");
    check_model_counter(AddrSyncErrors, "SYNC_ERRORS");
    check_counter(AddrRecordCuts, board.cuts_since_reset, "RECORD_CUTS");
    check_counter(AddrRecordDrops, board.drops_since_reset, "RECORD_DROPS");
    check_counter(AddrTopnCuts, topn_board.cuts_since_reset, "TOPN_CUTS");
    check_counter(AddrTopnDrops, topn_board.drops_since_reset, "TOPN_DROPS");
    check_model_counter(AddrCascadeDiscards, "CASCADE_DISCARDS");
    if (board.cuts_since_reset == 0 && board.drops_since_reset == 0) begin
      for (int link = 0; link < NumLinks; link++) begin
        longint total = 0;
        bit saturated = 0;
        for (int reason = 0; reason < NumReasons; reason++) begin
          if (reason == ReasonGarbage || reason == ReasonSilent) continue;
          apb_read(12'(12'h400 + 64 * link + 4 * reason), rdata);
          total += rdata;
          if (rdata == 16'hFFFF) saturated = 1;
        end
        // A saturated counter no longer adds up
        if (!saturated && total != board.dropped_sum[link])
          board.error($sformatf(
                      "link %0d DROPS counters add up to %0d, records dropped %0d",
                      link,
                      total,
                      board.dropped_sum[link]
                      ));
      end
    end

    // Counters against the model's records, including those cut, dropped or emptied
    for (int link = 0; link < NumLinks; link++) begin
      longint total = 0;
      bit saturated = 0;
      for (int reason = 0; reason < NumReasons; reason++) begin
        if (reason == ReasonGarbage || reason == ReasonSilent) continue;
        apb_read(12'(12'h400 + 64 * link + 4 * reason), rdata);
        total += rdata;
        if (rdata == 16'hFFFF) saturated = 1;
        // Drops that a spurious token may have skipped are counted as STALE instead
        if (reason == ReasonStale && rdata != 16'hFFFF && (rdata < model.stale_drops[link] ||
            rdata > model.stale_drops[link] + model.stale_open[link]))
          board.error($sformatf(
                      "link %0d DROPS STALE is %0d, expected %0d to %0d",
                      link,
                      rdata,
                      model.stale_drops[link],
                      model.stale_drops[link] + model.stale_open[link]
                      ));
      end
      if (!saturated && total != model.dropped_total[link])
        board.error($sformatf(
                    "link %0d DROPS counters add up to %0d, model records dropped %0d",
                    link,
                    total,
                    model.dropped_total[link]
                    ));
    end
    $display("tb_top: STALE drops per link %0d %0d %0d %0d %0d %0d", model.stale_drops[0],
             model.stale_drops[1], model.stale_drops[2], model.stale_drops[3],
             model.stale_drops[4], model.stale_drops[5]);

    // Interrupt status at the end, checked with the other samples
    apb_read(AddrIrqStatus, rdata);
  endtask

  task automatic check_counter(bit [11:0] addr, int expected, string name);
    bit [31:0] rdata;
    apb_read(addr, rdata);
    $display("tb_top: %s = %0d", name, rdata);
    if (rdata != expected) board.error($sformatf("%s is %0d, expected %0d", name, rdata, expected));
  endtask

  task automatic check_model_counter(bit [11:0] addr, string name);
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    apb_read_model(addr, rdata, expected, setup);
    $display("tb_top: %s = %0d", name, rdata);
    if (rdata != expected)
      board.error($sformatf("%s is %0d, expected %0d at %0d", name, rdata, expected, setup));
  endtask

  `include "dv/top/tb_top_stimulus.svh"
  `include "dv/top/tb_top_settings.svh"
  `include "dv/top/tb_top_watchdog_tests.svh"
  `include "dv/top/tb_top_jets_tests.svh"
  `include "dv/top/tb_top_trkmet_tests.svh"
  `include "dv/top/tb_top_iso_tests.svh"
  `include "dv/top/tb_top_tau_tests.svh"
  `include "dv/top/tb_top_backpressure_tests.svh"
  `include "dv/top/tb_top_regs_tests.svh"
  `include "dv/top/tb_top_status_tests.svh"
  `include "dv/top/tb_top_topn_tests.svh"
  `include "dv/top/tb_top_jcal_tests.svh"
  `include "dv/top/tb_top_race_tests.svh"
  `include "dv/top/tb_top_handover_tests.svh"

  // Test body
  initial begin
    bit [31:0] rdata;
    bit err;
    longint done_cycle;

    rst_ni = 1;
    reset_seen = 0;
    sync_running = 0;
    slot_sync_i = 0;
    link_tvalid_i = '0;
    link_tdata_i = '0;
    link_tlast_i = '0;
    link_tuser_i = '0;
    cascade_i = '0;
    psel_i = 0;
    penable_i = 0;
    pwrite_i = 0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    rec_tready_i = 1;
    topn_tready_i = 1;
    topn_stall_left = 0;
    topn_open = 0;
    apb_state = 0;
    apb_issued = 0;
    apb_done = 0;
    prev_seed_pt = -1;
    prev_cone_dr2 = -1;
    prev_ht_pt = -1;
    prev_ht_eta = -1;
    ht_variant = 0;
    pv_variant = 0;
    iso_variant = 0;
    tau_variant = 0;
    jcal_variant = 0;
    stall_left = 0;
    record_open = 0;
    edge_on_time = -1;
    edge_late = -1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "clean_full";
    void'($value$plusargs("debug=%d", debug_cycles));
    set_defaults();
    model = new(Cfg);
    model.verbose = $test$plusargs("verbose");
    board = new(model);
    topn_board = new(model, board);
    if (!$value$plusargs("topn_seed=%d", topn_seed)) topn_seed = 1;
    topn_ready = new(topn_seed);
    upstream = new();
    upstream.verbose = $test$plusargs("verbose");
    cases = new();
    for (int link = 0; link < NumLinks; link++) tx[link] = new(link);
    if (!cases.load(case_file())) begin
      $display("FAIL tb_top %s: cannot read %s", test_name, case_file());
      $fatal(1, "tb_top: no case file");
    end
    if (!cases_fit()) begin
      $display("FAIL tb_top %s: %s does not fit the link caps", test_name, case_file());
      $fatal(1, "tb_top: case file over the link caps");
    end
    if ($value$plusargs("dump=%s", dump_path)) begin
      board.dump_fd = $fopen(dump_path, "w");
      if (board.dump_fd == 0) $fatal(1, "tb_top: cannot write %s", dump_path);
    end
    first_event = 16'($urandom_range(65535, 0));
    if (test_name == "clean_random") first_event = 16'hFFC0;
    if (test_name == "iso_random") begin
      draw_iso_settings(0);
      $display("tb_top: first bank takes %s", iso_text(iso_of[0]));
    end
    if (test_name == "tau_random") begin
      draw_tau_settings(0);
      $display("tb_top: first bank takes %s", tau_text(tau_of[0]));
    end
    if (jcal_writes()) $display("tb_top: first bank takes %s", jcal_settings(0).text());
    cycle_limit = 20000 + CycleLimitPerEvent * num_events;
    if (test_name == "regs_busy_edge") cycle_limit += 2 * (2 * BusyEdgeReach + 1) * 1200;
    if (test_name == "status_stop") cycle_limit += StopRounds * 1500 + StopFirstSlots * SlotCycles;
    if (test_name == "trkmet_no_vertex")
      cycle_limit += (NoVertexRuns - 1) * (CycleLimitPerEvent * NoVertexSlots + 2000);
    if (test_name == "link_disable_owed") cycle_limit += 6 * (CycleLimitPerEvent * 10 + 2000);
    if (test_name == "cascade_pos_write") cycle_limit += 7 * (CycleLimitPerEvent * 4 + 2000);
    if (test_name == "reset_short_pulse") cycle_limit += PulseRounds * 4000;
    $display("tb_top: test %s, %0d events, L = %0d, chain position %0d, first event %0d",
             test_name, num_events, latency, chain_pos, first_event);
    $display("tb_top: caps of %0d tracks, %0d clusters and %0d muons, link caps %0d, %0d and %0d",
             Cfg.trk_cap, Cfg.clu_cap, Cfg.mu_cap, Cfg.trk_link_cap, Cfg.clu_link_cap,
             Cfg.mu_link_cap);

    // Fall before the first clock edge, since the flops may start from any value
    #1 rst_ni = 0;
    repeat (5) @(negedge clk);
    rst_ni = 1;
    sync_running = 1;
    repeat (10) @(negedge clk);
    start_run();

    if (test_name == "reset_mid") begin
      fork
        run_slots(0, 30, 0);
        finish_banks();
      join
      wait_cycle(slot_start(30) + 37);
      $display("tb_top: reset in mid-traffic at cycle %0d", model.cycle);
      for (int link = 0; link < NumLinks; link++) tx[link].flush();
      reset_block(3);

      // Put the setup phase in the last cycle of reset, so the transfer gets one wait state
      apb_access(1, AddrIrqMask, 32'h15, 4'hF, model.cycle + 2, rdata, err, done_cycle);
      apb_read(AddrIrqMask, rdata);
      first_event = first_event + 16'd1000;
      start_run();
    end

    if (test_name == "regs_busy_edge") begin
      busy_edge_sweep();
      commit_edge_sweep();
      restart_block();
    end
    if (test_name == "status_stop") begin
      status_stop_sweep();
      restart_block(StopSlots);
    end
    if (test_name == "commit_timer_start") commit_start_sweep();
    if (test_name == "sync_before_start") sync_race_sweep();
    if (test_name == "counter_clear_edge") clear_edge_sweep();
    if (test_name == "trkmet_no_vertex") default_z0_runs();
    if (test_name == "link_disable_owed") begin
      link_disable_sequence();
      restart_block(OwedSlots);
    end
    if (test_name == "cascade_pos_write") begin
      chain_pos_sequence();
      restart_block(HandoverSlots);
    end
    if (test_name == "reset_short_pulse") short_pulse_sweep();

    fork
      run_slots(0, num_events, 1);
      finish_banks();
    join
    drain();
    if (test_name == "jets_settings") check_commit_edges();
    if (ht_test()) check_ht_switches();
    if (trkmet_test()) check_pv_switches();
    if (iso_test()) check_iso_switches();
    if (test_name == "iso_watchdog") check_iso_clears();
    if (tau_test()) check_tau_switches();
    if (test_name == "tau_watchdog") check_tau_clears();
    if (jcal_test()) check_jcal_switches();
    if (test_name == "jcal_watchdog") check_jcal_clears();
    if (test_name == "iso_edges")
      for (int point = CovIsoElectron; point <= CovIsoInnerPastCone; point++)
      if (point != CovIsoSeam) check_iso_case(ym_cover_e'(point));
    if (test_name == "iso_seam") begin
      check_iso_case(CovIsoSeam);
      check_iso_case(CovIsoInnerEdge);
      check_iso_case(CovIsoConeEdge);
    end
    if (test_name == "topn_backpressure") check_topn_outcomes();
    if (test_name == "stall_check_late") check_late_outcomes();
    if (test_name == "topn_watchdog" || test_name == "topn_watchdog_late") check_topn_clears();
    if (test_name == "topn_check_late") check_topn_late_outcomes();
    if (test_name == "watchdog_topn_token") check_topn_token_clears();
    if (test_name == "latency_min" || test_name == "latency_max" || test_name == "topn_random")
      check_topn_latency();
    if (topn_test()) check_topn_cases();
    if (topn_stall_plan.size() > 0)
      board.error($sformatf("%0d planned top-N stall bursts never started", topn_stall_plan.size()
                  ));
    if (test_name == "backpressure_budget" && stall_plan.size() > 0)
      board.error($sformatf("%0d planned stall bursts never started", stall_plan.size()));
    foreach (budget_expect[slot]) begin
      if (budget_expect[slot] == 2 && board.records_dropped > 0)
        $display("tb_top: record of slot %0d dropped after the burst before it", slot);
      else board.error($sformatf("record of slot %0d never came to its planned outcome", slot));
    end
    repeat (2) @(negedge clk);

    // Tau cases of each tau test, counted once the last checks above have set them
    if (test_name == "tau_edges") begin
      tau_cover_e edge_points[$];
      for (int point = 0; point < NumTauCover; point++)
      if (point != TauCovSeam && point != TauCovSettingsHeld && point != TauCovJetsLost)
        edge_points.push_back(tau_cover_e'(point));
      check_tau_cases(edge_points);
    end
    if (test_name == "tau_edges")
      check_model_tau_cases('{CovTauOneProng, CovTauOneProngPi0, CovTauThreeProngs,
                            CovTauOtherProngs, CovTauIsolated, CovTauNotIsolated, CovTauShared,
                            CovTauBoth, CovTauSaturated, CovTauProngsSaturated,
                            CovTauNearNeutralHadron, CovTauNearMuon, CovTauNearOffVertex});
    if (test_name == "tau_seam") begin
      check_tau_cases('{TauCovSeam});
      check_model_tau_cases('{CovTauBoth});
    end
    if (test_name == "tau_switch") check_tau_cases('{TauCovSettingsHeld});
    if (test_name == "tau_watchdog") check_tau_cases('{TauCovJetsLost});
    if (test_name == "tau_random")
      check_model_tau_cases('{CovTauOneProng, CovTauThreeProngs, CovTauIsolated, CovTauNotIsolated,
                            CovTauBoth});
    if (test_name == "jcal_edges") check_jcal_edges();
    if (jcal_writes()) report_jcal();
    board.final_checks();
    topn_board.final_checks();
    if (test_name == "throughput" && topn_board.records_seen != num_events)
      board.error($sformatf(
                  "%0d top-N records checked of %0d events", topn_board.records_seen, num_events));
    if (board.dump_fd != 0) $fclose(board.dump_fd);

    // Cover points this test reached
    foreach (cover_count[point])
    if (cover_count[point] > 0)
      $display("tb_top: cover %s hit %0d times", CoverNames[point], cover_count[point]);
    foreach (jet_cover_count[point])
    if (jet_cover_count[point] > 0)
      $display("tb_top: cover %s hit %0d times", JetCoverNames[point], jet_cover_count[point]);
    foreach (tau_cover_count[point])
    if (tau_cover_count[point] > 0)
      $display("tb_top: cover %s hit %0d times", TauCoverNames[point], tau_cover_count[point]);

    $display("tb_top: %0d interrupt bits and line samples checked, %0d watchdog clears",
             board.irq_checked, model.watchdog_count);
    $display("tb_top: %0d isolation entries checked", board.iso_seen);
    $display("tb_top: %0d taus checked", board.tau_seen);
`ifndef YM_NETLIST
    $display("tb_top: %0d top-N release tokens checked in their cycle", topn_tokens_checked);
    if (topn_tokens_checked == 0 && topn_board.records_seen > topn_board.records_empty)
      board.error("no top-N release token was checked");
`endif
    $display("tb_top: %0d top-N records checked, %0d entries, %0d empty, %0d cut, %0d dropped",
             topn_board.records_seen, topn_board.entries_seen, topn_board.records_empty,
             topn_board.records_cut, topn_board.records_dropped);
    $display("tb_top: top-N latency %0d to %0d on %0d records offered on an idle bus",
             topn_board.latency_min, topn_board.latency_max, topn_board.latency_count);
    $display("tb_top: %0d records, %0d cut, %0d dropped, %0d cascade transfers, %0d errors",
             board.records_seen, board.records_cut, board.records_dropped, board.cascade_seen,
             board.errors);
    if (board.errors == 0 && board.records_seen > 0 && topn_board.records_seen > 0) begin
      $display("PASS tb_top %s", test_name);
      $finish;
    end else begin
      $display("FAIL tb_top %s", test_name);
      $fatal(1, "tb_top: %0d errors", board.errors);
    end
  end

endmodule
