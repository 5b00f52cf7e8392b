// yurt-met top-level testbench

module tb_top #(
    parameter ym_pkg::ym_cfg_t Cfg = ym_pkg::YmCfgFull
);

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

  // Longest stall burst of a record that keeps it whole
  localparam int BurstBudget = StallBudget - RecordBeats;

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
      .irq_o        (irq_o)
  );

  // Environment
  ym_model                 model;
  ym_scoreboard            board;
  ym_link_tx               tx                   [   NumLinks];
  ym_cascade_src           upstream;
  ym_case_file             cases;

  // Test settings
  string                   test_name;
  string                   case_dir;
  string                   dump_path;
  int                      num_events;
  int                      latency;
  int                      chain_pos;
  int                      cascade_window;
  int                      stall_permille;
  int                      relock;
  int                      timeout_cycles;
  int                      sat_policy;
  bit                      sync_running;
  longint                  cycle_limit;
  longint                  stall_from;
  longint                  stall_until;
  bit               [15:0] first_event;
  longint                  first_start;
  int                      phi_step;
  bit                      banks_ready;
  longint                  debug_cycles = 0;
  longint                  extra_sync = -1;
  bit               [17:0] link_id_map;
  bit               [ 5:0] link_enable_map;
  bit                      reset_seen;

  // Token upsets and the interrupt line
  ym_merge_t               merge_forced;
  ym_met_t                 met_forced;
  ym_jets_t                jets_forced;
  longint                  jet_upset_cycle = -1;
  bit                      irq_last;
  longint                  asserts_resume;

  // Slots whose events are named by the commits at the read-out edge
  int                      edge_on_time;
  int                      edge_late;

  // Cover points of the current cycle
  ym_cover_t               cover_hit;
  int                      cover_count          [   NumCover];
  jet_cover_t              jet_cover_now;
  jet_cover_t              jet_cover_hit;
  jet_cover_t              jet_cover_held = '0;
  int                      jet_cover_count      [NumJetCover];

  // Record beats as accepted, and the headers of the records checked so far
  ym_beat_t                record_beats         [          $];
  bit               [63:0] checked_header       [int];
  int                      prev_seed_pt;
  int                      prev_cone_dr2;
  int                      prev_ht_pt;
  int                      prev_ht_eta;

  // Local ht.sum and jet beats of each checked record
  longint                  record_ht            [int];
  ym_beat_t                checked_jets         [int];

  // HT settings of the bank variants, and the switches whose records are checked afterwards
  int                      ht_variant;
  int                      ht_pt_of             [int];
  int                      ht_eta_of            [int];
  int                      ht_switch_target     [          $];
  int                      ht_switch_before     [          $];
  int                      ht_switch_after      [          $];
  bit                      ht_switch_late       [          $];

  // PV_DZ of the bank variants, the PV_DZ switches, and |dz| * 2 + vertex of the charged
  // candidates and claimed muons of each checked record
  int                      pv_of                [int];
  int                      pv_variant;
  int                      pv_switch_target     [          $];
  int                      pv_switch_before     [          $];
  int                      pv_switch_after      [          $];
  bit                      pv_switch_late       [          $];
  int                      vertex_dz            [int]         [$];

  // Isolation settings of the bank variants, the isolation switches, and the beats of each
  // checked record of an isolation test
  ym_iso_settings_t        iso_of               [int];
  int                      iso_variant;
  int                      iso_switch_target    [          $];
  int                      iso_switch_before    [          $];
  int                      iso_switch_after     [          $];
  bit                      iso_switch_late      [          $];
  ym_beat_t                iso_records          [int]         [$];
  int                      iso_clear_slots      [          $];

  // Outcome of each planned stall burst: 0 whole, 1 cut, 2 dropped
  int                      budget_expect        [int];

  // Consumer stall bursts per record slot, counted while a beat waits
  int                      stall_plan           [int];
  int                      stall_left;
  bit                      record_open;

  // APB master state
  apb_req_t                apb_queue            [          $];
  int                      apb_state;
  int                      apb_issued;
  int                      apb_done;
  bit               [31:0] apb_rdata            [int];
  bit                      apb_err              [int];
  longint                  apb_cycle            [int];
  longint                  apb_setup            [int];
  bit               [31:0] apb_state_word       [int];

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
          cascade_o.valid !== 1'b0 || irq_o !== 1'b0))
        board.error("outputs not low in reset");
      if (!rst_ni) reset_seen = 1;
      board.restart();
      record_beats.delete();
    end else begin
      if (link_tready_o !== '1) board.error("link_tready_o low out of reset");
      if (rec_tvalid_o === 1'bx || cascade_o.valid === 1'bx) board.error("valid is unknown");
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
    cover_hit <= model.cover_now;
    for (int point = 0; point < NumCover; point++) if (model.cover_now[point]) cover_count[point]++;
    for (int point = 0; point < NumJetCover; point++)
    if (jet_cover_now[point]) jet_cover_count[point]++;

    // Hold jet hits while the unit assertions rest. Verilator's $assertoff stops the bench's
    // own cover properties too, whatever scope it names, so a hit then would go uncounted.
    jet_cover_held |= jet_cover_now;
    if (now >= asserts_resume) begin
      jet_cover_hit <= jet_cover_held;
      jet_cover_held = '0;
    end else begin
      jet_cover_hit <= '0;
    end
    jet_cover_now = '0;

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
          break;
        end
      end
    end
    board.record_port(valid, ready, data, last);
    if (!done) return;
    check_budget_outcome(record_beats);
    if (iso_test() && found && board.errors == errors_before)
      iso_records[int'(record_beats[0][31:16])] = record_beats;

    if (found && board.errors == errors_before) begin
      checked_header[int'(record_beats[0][31:16])] = record_beats[0][63:0];
      if (record_beats.size() == RecordBeats) keep_vertex_dz(record_beats);
      if (record_beats.size() == RecordBeats && !record_beats[BeatHeader][33] &&
          record_beats[BeatHeader][32]) begin
        if (jets_lost) jet_cover_now[JetCovTokenLost] = 1;
        else check_record_jets(record_beats, seed_pt, cone_dr2);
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

  // |dz| and the vertex bit of every charged candidate and claimed muon of a record
  function automatic void keep_vertex_dz(ym_beat_t beats[$]);
    int slot16 = int'(beats[BeatHeader][31:16]);
    int vtx_z0 = sext(longint'(beats[BeatHeader][73:64]), 10);
    vertex_dz[slot16].delete();
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = cand_of_slot(beats, slot);
      if (cand[1:0] != CandCharged && !(cand[1:0] == CandMuon && cand[101])) continue;
      vertex_dz[slot16].push_back(2 * abs_int(sext(longint'(cand[49:40]), 10) - vtx_z0
                                  ) + int'(cand[116]));
    end
  endfunction

  // Seed to candidate distance, with the seam wrap and the clamp noted
  function automatic int jet_distance(int eta_seed, int phi_seed, int eta, int phi,
                                      output bit wrapped, output bit clamped);
    int deta = eta - eta_seed;
    int dphi = phi - phi_seed;
    wrapped = dphi > 2047 || dphi < -2048;
    if (dphi > 2047) dphi -= 4096;
    if (dphi < -2048) dphi += 4096;
    if (deta < 0) deta = -deta;
    if (dphi < 0) dphi = -dphi;
    clamped = deta > int'(JetDeltaClamp) || dphi > int'(JetDeltaClamp);
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Cluster the record's candidate slots, note the jet cases, and compare with its jet beats
  function automatic void check_record_jets(ym_beat_t beats[$], int seed_pt, int cone_dr2);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots], kind[NumCandSlots];
    bit sat[NumCandSlots], claimed[NumCandSlots];
    int jet_pt[$], jet_seed[$], jet_members[$], order[$];
    bit jet_sat[$];
    bit [15:0] slot16 = beats[BeatHeader][31:16];

    // Slot fields
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = beats[1+slot/2][128*(slot%2)+:128];
      pt[slot] = int'(cand[15:2]);
      eta[slot] = int'($signed(cand[27:16]));
      phi[slot] = int'(cand[39:28]);
      kind[slot] = int'(cand[1:0]);
      sat[slot] = cand[99];
      claimed[slot] = 0;
    end

    // Form the jets hardest seed first
    for (int count = 0; count < NumJets; count++) begin
      int seed = -1;
      int tied = -1;
      int total, members;
      bit any_sat;
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] < seed_pt) continue;
        if (seed < 0 || pt[slot] > pt[seed]) begin
          seed = slot;
          tied = -1;
        end else if (pt[slot] == pt[seed] && tied < 0) begin
          tied = slot;
        end
      end
      if (seed < 0) break;
      if (tied >= 0) jet_cover_now[JetCovSeedTie] = 1;
      if (tied >= 0 && seed % 2 == 0 && tied % 2 == 1) jet_cover_now[JetCovSeedTieChargedFirst] = 1;
      if (tied >= 0 && seed % 2 == 1 && tied % 2 == 0) jet_cover_now[JetCovSeedTieUpperFirst] = 1;
      if (pt[seed] == seed_pt) jet_cover_now[JetCovSeedThreshold] = 1;
      claimed[seed] = 1;
      total = pt[seed];
      members = 1;
      any_sat = sat[seed];
      if (kind[seed] == CandNeutral) jet_cover_now[JetCovNeutralMember] = 1;
      if (kind[seed] == CandMuon) jet_cover_now[JetCovMuonMember] = 1;

      // Members inside the cone
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        bit wrapped, clamped;
        int distance;
        if (claimed[slot]) continue;
        distance = jet_distance(eta[seed], phi[seed], eta[slot], phi[slot], wrapped, clamped);
        if (pt[slot] == 0) begin
          if (distance < cone_dr2 && kind[slot] != CandEmpty) jet_cover_now[JetCovZeroPtInCone] = 1;
          continue;
        end
        if (distance == cone_dr2 - 1) jet_cover_now[JetCovConeInside] = 1;
        if (distance == cone_dr2) jet_cover_now[JetCovConeOutside] = 1;
        if (clamped && cone_dr2 == int'(JetConeMax)) jet_cover_now[JetCovConeClamp] = 1;
        if (distance >= cone_dr2) continue;
        claimed[slot] = 1;
        total += pt[slot];
        members++;
        any_sat |= sat[slot];
        if (wrapped) jet_cover_now[JetCovSeam] = 1;
        if (kind[slot] == CandNeutral) jet_cover_now[JetCovNeutralMember] = 1;
        if (kind[slot] == CandMuon) jet_cover_now[JetCovMuonMember] = 1;
      end
      if (total > 65535) jet_cover_now[JetCovPtOverflow] = 1;
      if (any_sat) jet_cover_now[JetCovSatMember] = 1;
      jet_pt.push_back(total);
      jet_seed.push_back(seed);
      jet_members.push_back(members);
      jet_sat.push_back(any_sat);
    end
    if (jet_pt.size() == NumJets) begin
      jet_cover_now[JetCovEight] = 1;
      for (int slot = 0; slot < NumCandSlots; slot++)
      if (!claimed[slot] && pt[slot] >= seed_pt) jet_cover_now[JetCovMoreSeeds] = 1;
    end

    // Record order: descending exact pT, ties to the jet formed first
    foreach (jet_pt[index]) begin
      int position = order.size();
      for (int other = 0; other < order.size(); other++) begin
        if (jet_pt[index] > jet_pt[order[other]]) begin
          position = other;
          break;
        end
      end
      if (position < order.size()) jet_cover_now[JetCovSortReordered] = 1;
      foreach (order[other])
      if (jet_pt[order[other]] == jet_pt[index]) jet_cover_now[JetCovPtTie] = 1;
      order.insert(position, index);
    end

    // Jet beats
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] seen = beats[BeatJets+index/JetsPerBeat][JetW*(index%JetsPerBeat)+:JetW];
      bit [JetW-1:0] expected = '0;
      if (index < order.size()) begin
        int jet = order[index];
        expected[15:0] = jet_pt[jet] > 65535 ? 16'hFFFF : 16'(jet_pt[jet]);
        expected[27:16] = 12'(eta[jet_seed[jet]]);
        expected[39:28] = 12'(phi[jet_seed[jet]]);
        expected[46:40] = 7'(jet_members[jet]);
        expected[47] = jet_sat[jet];
        expected[48] = jet_pt[jet] > 65535;
      end
      if (seen != expected)
        board.error($sformatf(
                    "slot %0d jet %0d is %h, the seeded-cone jets of its candidates give %h",
                    slot16,
                    index,
                    seen,
                    expected
                    ));
    end
  endfunction

  // HT of the jets in two jet beats, or -1 where a clamped jet pT hides it
  function automatic longint beats_ht(ym_beat_t first, ym_beat_t second, int ht_pt, int ht_eta);
    longint total = 0;
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] jet = index < JetsPerBeat ? first[JetW*index+:JetW] :
          second[JetW*(index-JetsPerBeat)+:JetW];
      if (jet[46:40] == 0) continue;
      if (jet[48]) return -1;
      if (int'(jet[15:0]) >= ht_pt && abs_int(int'($signed(jet[27:16]))) <= ht_eta)
        total += jet[15:0];
    end
    return total;
  endfunction

  // Local HT from the record's own jet beats, with the HT cases noted
  function automatic void check_record_ht(ym_beat_t beats[$], int ht_pt, int ht_eta);
    bit [15:0] slot16 = beats[BeatHeader][31:16];
    longint total = 0;
    longint seen = longint'(beats[BeatEventSums][127:104]);
    int jets = 0;
    int taken = 0;
    bit overflow = 0;
    for (int index = 0; index < NumJets; index++) begin
      bit [JetW-1:0] jet = beats[BeatJets+index/JetsPerBeat][JetW*(index%JetsPerBeat)+:JetW];
      int pt = int'(jet[15:0]);
      int eta = abs_int(int'($signed(jet[27:16])));
      if (jet[46:40] == 0) continue;
      jets++;
      overflow |= jet[48];
      if (pt == ht_pt && eta <= ht_eta) jet_cover_now[JetCovHtPtEqual] = 1;
      if (pt == ht_pt - 1 && eta <= ht_eta) jet_cover_now[JetCovHtPtBelow] = 1;
      if (eta == ht_eta && pt >= ht_pt) jet_cover_now[JetCovHtEtaEqual] = 1;
      if (eta == ht_eta + 1 && pt >= ht_pt) jet_cover_now[JetCovHtEtaAbove] = 1;
      if (pt < ht_pt || eta > ht_eta) continue;
      taken++;
      total += pt;
    end
    if (jets >= 2 && taken == jets) jet_cover_now[JetCovHtEveryJet] = 1;
    if (jets >= 2 && taken == 0) jet_cover_now[JetCovHtNoJet] = 1;
    record_ht[int'(slot16)] = seen;
    for (int beat = 0; beat < JetBeats; beat++)
    checked_jets[JetBeats*int'(slot16)+beat] = beats[BeatJets+beat];

    // A jet of pT above 65535 is sent clamped, so its HT cannot be formed from the beats
    if (!overflow && seen != total)
      board.error($sformatf(
                  "slot %0d local HT %0d, its jet beats give %0d with HT_JET_PT %0d HT_JET_ETA %0d",
                  slot16,
                  seen,
                  total,
                  ht_pt,
                  ht_eta
                  ));
  endfunction

  // Cover points, set by the model and the scoreboard one cycle earlier

  // Corner cases of the requirements
  c_seam_dr2 :
  cover property (@(posedge clk) cover_hit[CovSeamDr2]);
  c_seam_quadrant :
  cover property (@(posedge clk) cover_hit[CovSeamQuadrant]);
  c_lost_trailer_merge :
  cover property (@(posedge clk) cover_hit[CovLostTrailerMerge]);
  c_silent_resume_mid_frame :
  cover property (@(posedge clk) cover_hit[CovSilentResumeMidFrame]);
  c_saturated_event :
  cover property (@(posedge clk) cover_hit[CovSaturatedEvent]);
  c_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovSaturatedChainSum]);
  c_commit_in_named_slot :
  cover property (@(posedge clk) cover_hit[CovCommitInNamedSlot]);
  c_commit_late :
  cover property (@(posedge clk) cover_hit[CovCommitLate]);

  // Frame faults and drop reasons
  c_drop_crc :
  cover property (@(posedge clk) cover_hit[CovDropCrc]);
  c_drop_short :
  cover property (@(posedge clk) cover_hit[CovDropShort]);
  c_drop_long :
  cover property (@(posedge clk) cover_hit[CovDropLong]);
  c_drop_timeout :
  cover property (@(posedge clk) cover_hit[CovDropTimeout]);
  c_drop_overcap :
  cover property (@(posedge clk) cover_hit[CovDropOvercap]);
  c_drop_skipped :
  cover property (@(posedge clk) cover_hit[CovDropSkipped]);
  c_drop_stale :
  cover property (@(posedge clk) cover_hit[CovDropStale]);
  c_drop_duplicate :
  cover property (@(posedge clk) cover_hit[CovDropDuplicate]);
  c_drop_window :
  cover property (@(posedge clk) cover_hit[CovDropWindow]);
  c_drop_incomplete :
  cover property (@(posedge clk) cover_hit[CovDropIncomplete]);
  c_drop_range :
  cover property (@(posedge clk) cover_hit[CovDropRange]);
  c_drop_cut :
  cover property (@(posedge clk) cover_hit[CovDropCut]);
  c_drop_saturated :
  cover property (@(posedge clk) cover_hit[CovDropSaturated]);
  c_drop_cap :
  cover property (@(posedge clk) cover_hit[CovDropCap]);
  c_drop_garbage :
  cover property (@(posedge clk) cover_hit[CovDropGarbage]);
  c_drop_silent :
  cover property (@(posedge clk) cover_hit[CovDropSilent]);

  // Records cut and dropped
  c_record_cut :
  cover property (@(posedge clk) cover_hit[CovRecordCut]);
  c_record_drop :
  cover property (@(posedge clk) cover_hit[CovRecordDrop]);

  // Design review cases
  c_dr01_linker_overlap :
  cover property (@(posedge clk) cover_hit[CovDr01LinkerOverlap]);
  c_dr02_cand_buf_overlap :
  cover property (@(posedge clk) cover_hit[CovDr02CandBufOverlap]);
  c_dr03_zero_pu_sum :
  cover property (@(posedge clk) cover_hit[CovDr03ZeroPuSum]);
  c_dr04_claimed_track :
  cover property (@(posedge clk) cover_hit[CovDr04ClaimedTrack]);
  c_dr05_sums_after_next_met :
  cover property (@(posedge clk) cover_hit[CovDr05SumsAfterNextMet]);
  c_dr08_faulty_partial_in_chain :
  cover property (@(posedge clk) cover_hit[CovDr08FaultyPartialInChain]);
  c_dr09_sync_off_phase :
  cover property (@(posedge clk) cover_hit[CovDr09SyncOffPhase]);
  c_dr10_disable_mid_slot :
  cover property (@(posedge clk) cover_hit[CovDr10DisableMidSlot]);
  c_dr11_bank_write_pending :
  cover property (@(posedge clk) cover_hit[CovDr11BankWritePending]);
  c_dr12_overcap_past_readout :
  cover property (@(posedge clk) cover_hit[CovDr12OvercapPastReadout]);
  c_dr13_muon_beats :
  cover property (@(posedge clk) cover_hit[CovDr13MuonBeats]);
  c_dr14_weight_clamp :
  cover property (@(posedge clk) cover_hit[CovDr14WeightClamp]);
  c_r2_1_relock :
  cover property (@(posedge clk) cover_hit[CovR21Relock]);
  c_r2_2_watchdog_recovery :
  cover property (@(posedge clk) cover_hit[CovR22WatchdogRecovery]);
  c_r2_3_static_write_busy :
  cover property (@(posedge clk) cover_hit[CovR23StaticWriteBusy]);
  c_r2_4_commit_unread_event :
  cover property (@(posedge clk) cover_hit[CovR24CommitUnreadEvent]);
  c_r2_5_late_objects :
  cover property (@(posedge clk) cover_hit[CovR25LateObjects]);

  // HT sums through the chain, and the stall budget
  c_ht_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovHtSaturatedChainSum]);
  c_ht_saturated_apart :
  cover property (@(posedge clk) cover_hit[CovHtSaturatedApart]);
  c_mht_ovf :
  cover property (@(posedge clk) cover_hit[CovMhtOverflow]);
  c_stall_at_budget :
  cover property (@(posedge clk) cover_hit[CovStallAtBudget]);
  c_trailer_at_check :
  cover property (@(posedge clk) cover_hit[CovTrailerAtCheck]);

  // Vertex bit and track sums
  c_muon_claimed_vertex :
  cover property (@(posedge clk) cover_hit[CovMuonClaimedVertex]);
  c_muon_claimed_off_vertex :
  cover property (@(posedge clk) cover_hit[CovMuonClaimedOffVertex]);
  c_trk_saturated_upstream :
  cover property (@(posedge clk) cover_hit[CovTrkSaturatedUpstream]);
  c_trk_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovTrkSaturatedChainSum]);
  c_trkmet_ovf :
  cover property (@(posedge clk) cover_hit[CovTrkMetOverflow]);

  // Isolation seeds, sums and the em bit
  c_iso_electron :
  cover property (@(posedge clk) cover_hit[CovIsoElectron]);
  c_iso_photon :
  cover property (@(posedge clk) cover_hit[CovIsoPhoton]);
  c_iso_tau :
  cover property (@(posedge clk) cover_hit[CovIsoTau]);
  c_iso_ovf :
  cover property (@(posedge clk) cover_hit[CovIsoOverflow]);
  c_iso_quota_electron :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaElectron]);
  c_iso_quota_photon :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaPhoton]);
  c_iso_quota_tau :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaTau]);
  c_iso_seed_threshold :
  cover property (@(posedge clk) cover_hit[CovIsoSeedThreshold]);
  c_iso_inner_edge :
  cover property (@(posedge clk) cover_hit[CovIsoInnerEdge]);
  c_iso_cone_edge :
  cover property (@(posedge clk) cover_hit[CovIsoConeEdge]);
  c_iso_seam :
  cover property (@(posedge clk) cover_hit[CovIsoSeam]);
  c_iso_inner_past_cone :
  cover property (@(posedge clk) cover_hit[CovIsoInnerPastCone]);
  c_em_charged :
  cover property (@(posedge clk) cover_hit[CovEmCharged]);
  c_em_neutral :
  cover property (@(posedge clk) cover_hit[CovEmNeutral]);

  // Jets
  c_jet_eight :
  cover property (@(posedge clk) jet_cover_hit[JetCovEight]);
  c_jet_more_seeds :
  cover property (@(posedge clk) jet_cover_hit[JetCovMoreSeeds]);
  c_jet_seed_tie :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTie]);
  c_jet_seed_tie_charged_first :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTieChargedFirst]);
  c_jet_seed_tie_upper_first :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTieUpperFirst]);
  c_jet_pt_tie :
  cover property (@(posedge clk) jet_cover_hit[JetCovPtTie]);
  c_jet_sort_reordered :
  cover property (@(posedge clk) jet_cover_hit[JetCovSortReordered]);
  c_jet_cone_inside :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeInside]);
  c_jet_cone_outside :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeOutside]);
  c_jet_cone_clamp :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeClamp]);
  c_jet_seam :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeam]);
  c_jet_seed_threshold :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedThreshold]);
  c_jet_zero_pt_in_cone :
  cover property (@(posedge clk) jet_cover_hit[JetCovZeroPtInCone]);
  c_jet_neutral_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovNeutralMember]);
  c_jet_muon_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovMuonMember]);
  c_jet_pt_overflow :
  cover property (@(posedge clk) jet_cover_hit[JetCovPtOverflow]);
  c_jet_sat_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovSatMember]);
  c_jet_settings_switch :
  cover property (@(posedge clk) jet_cover_hit[JetCovSettingsSwitch]);
  c_jet_range_refused :
  cover property (@(posedge clk) jet_cover_hit[JetCovRangeRefused]);
  c_jet_commit_at_readout :
  cover property (@(posedge clk) jet_cover_hit[JetCovCommitAtReadout]);
  c_jet_token_lost :
  cover property (@(posedge clk) jet_cover_hit[JetCovTokenLost]);
  c_jet_token_spurious :
  cover property (@(posedge clk) jet_cover_hit[JetCovTokenSpurious]);

  // HT jets
  c_ht_jet_pt_equal :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtPtEqual]);
  c_ht_jet_pt_below :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtPtBelow]);
  c_ht_jet_eta_equal :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEtaEqual]);
  c_ht_jet_eta_above :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEtaAbove]);
  c_ht_every_jet :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEveryJet]);
  c_ht_no_jet :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtNoJet]);
  c_ht_settings_switch :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtSettingsSwitch]);
  c_ht_range_taken :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtRangeTaken]);

  // Test thread helpers, run on the falling edge

  task automatic wait_cycle(longint target);
    while (model.cycle < target) @(negedge clk);
  endtask

  // Queue a transfer without waiting, so several can run back to back
  function automatic int apb_post(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                  longint setup_cycle);
    apb_req_t request;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.setup_cycle = setup_cycle;
    apb_queue.push_back(request);
    apb_issued++;
    return apb_issued - 1;
  endfunction

  // Collect a transfer, with the model's own view of the register at its setup phase
  task automatic apb_collect(int ticket, output bit [31:0] rdata, output bit err,
                             output longint done_cycle, output bit [31:0] model_word,
                             output longint setup);
    while (apb_done <= ticket) @(negedge clk);
    rdata = apb_rdata[ticket];
    err = apb_err[ticket];
    done_cycle = apb_cycle[ticket];
    model_word = apb_state_word[ticket];
    setup = apb_setup[ticket];
    apb_rdata.delete(ticket);
    apb_err.delete(ticket);
    apb_cycle.delete(ticket);
    apb_state_word.delete(ticket);
    apb_setup.delete(ticket);
  endtask

  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                            longint setup_cycle, output bit [31:0] rdata, output bit err,
                            output longint done_cycle);
    bit [31:0] model_word;
    longint setup;
    int ticket = apb_post(write, addr, data, strb, setup_cycle);
    apb_collect(ticket, rdata, err, done_cycle, model_word, setup);
  endtask

  // Read a register whose value the model gives only at the setup phase
  task automatic apb_read_model(bit [11:0] addr, output bit [31:0] rdata,
                                output bit [31:0] model_word, output longint setup);
    bit err;
    longint done_cycle;
    int ticket = apb_post(0, addr, 0, 4'h0, 0);
    apb_collect(ticket, rdata, err, done_cycle, model_word, setup);
  endtask

  task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    apb_access(1, addr, data, 4'hF, 0, rdata, err, done_cycle);
    if (err != expect_err)
      board.error($sformatf("write 0x%08h to 0x%03h returned pslverr %b", data, addr, err));
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    longint done_cycle;
    apb_access(0, addr, 0, 4'h0, 0, rdata, err, done_cycle);
  endtask

  // Weight table entry of the tests
  function automatic bit [31:0] weight_word(int index, int variant);
    bit [31:0] word;
    for (int zone = 0; zone < 4; zone++) begin
      int value = (index * (zone + 3) + 37 * zone + 11 * variant) % 176;
      word[8*zone+:8] = 8'(value);
    end
    return word;
  endfunction

  // Jet settings of a bank variant. The ties events of gen_events.py are built for those of
  // jets_ties.
  function automatic void jet_settings(int variant, output int seed_pt, output int cone_dr2);
    seed_pt  = JetSeedPtDefault;
    cone_dr2 = JetConeDefault;
    if (test_name == "jets_ties") begin
      seed_pt  = 50;
      cone_dr2 = 10001;
    end else if (test_name != "jets_seam" && test_name != "jets_saturated" && !ht_test()) begin
      case (variant)
        0: ;
        1: begin
          seed_pt  = test_name == "jets_settings" ? 120 : 40;
          cone_dr2 = test_name == "jets_settings" ? 10001 : 40000;
        end
        2: begin
          seed_pt  = 1;
          cone_dr2 = JetConeMax;
        end
        default: begin
          seed_pt  = 150;
          cone_dr2 = 10001;
        end
      endcase
    end
  endfunction

  function automatic bit ht_test();
    return test_name.substr(0, 5) == "ht_mht";
  endfunction

  // HT settings of a bank variant. Variant 0 keeps the reset values except in ht_mht_edges,
  // whose events are built around HtEdgePt and HtEdgeEta.
  function automatic void ht_settings(int variant, output int pt_min, output int eta_max);
    pt_min  = HtJetPtDefault;
    eta_max = HtJetEtaDefault;
    if (ht_pt_of.exists(variant)) begin
      pt_min  = ht_pt_of[variant];
      eta_max = ht_eta_of[variant];
    end else if (test_name == "ht_mht_edges") begin
      case (variant)
        0: begin
          pt_min  = HtEdgePt;
          eta_max = HtEdgeEta;
        end
        1: begin
          pt_min  = 0;
          eta_max = HtEtaMax;
        end
        2: begin
          pt_min  = HtPtMax;
          eta_max = HtEtaMax;
        end
        default: begin
          pt_min  = 0;
          eta_max = 0;
        end
      endcase
    end else if (test_name == "ht_mht_switch") begin
      case (variant % 3)
        0: ;
        1: begin
          pt_min  = 0;
          eta_max = HtEtaMax;
        end
        default: begin
          pt_min  = HtPtMax;
          eta_max = HtEtaMax;
        end
      endcase
    end
  endfunction

  // Draw random HT settings for a new bank variant
  function automatic void draw_ht_settings(int variant);
    int roll = $urandom_range(99, 0);
    ht_pt_of[variant] = roll < 50 ? $urandom_range(400, 0) : roll < 70 ? $urandom_range(3000, 0) :
        roll < 85 ? 0 : roll < 93 ? $urandom_range(HtPtMax, 0) : HtPtMax;
    roll = $urandom_range(99, 0);
    ht_eta_of[variant] = roll < 50 ? $urandom_range(HtEtaMax, 0) :
        roll < 75 ? $urandom_range(800, 0) : HtEtaMax;
  endfunction

  function automatic bit trkmet_test();
    return test_name.substr(0, 6) == "trkmet_";
  endfunction

  // PV_DZ of a bank variant. The track tests keep the edge of their case files in variant 0.
  function automatic int pv_setting(int variant);
    if (pv_of.exists(variant)) return pv_of[variant];
    if (variant == 0 || trkmet_test()) return PvDzEdge;
    return 25;
  endfunction

  // Draw a random PV_DZ for a new bank variant
  function automatic void draw_pv_setting(int variant);
    int roll = $urandom_range(99, 0);
    pv_of[variant] = roll < 50 ? $urandom_range(120, 0) :
        roll < 70 ? $urandom_range(PvDzMax, 0) : roll < 80 ? 0 : roll < 90 ? PvDzMax : PvDzEdge + 1;
  endfunction

  // Banked settings of the tests
  task automatic write_bank(int variant);
    bit [31:0] cut_trk, cut_clu, cut_mu;
    int seed_pt, cone_dr2;
    int ht_pt, ht_eta;
    cut_trk = variant == 0 ? {1'b0, 11'd1800, 1'b0, 3'd1, 2'b0, 14'd4} :
        {1'b0, 11'd1500, 1'b0, 3'd2, 2'b0, 14'd10};
    cut_clu = variant == 0 ? {1'b0, 11'd1900, 1'b0, 3'd0, 2'b0, 14'd4} :
        {1'b0, 11'd1700, 1'b0, 3'd1, 2'b0, 14'd20};
    cut_mu = {1'b0, 11'd1700, 1'b0, 3'd1, 2'b0, 14'd8};

    // Open the |eta| cuts to 2047 for the seeds at the eta limits
    if (test_name == "iso_seam") begin
      cut_trk[30:20] = 11'd2047;
      cut_clu[30:20] = 11'd2047;
      cut_mu[30:20]  = 11'd2047;
    end
    apb_write(AddrTrkCut, cut_trk);
    apb_write(AddrCluCut, cut_clu);
    apb_write(AddrMuCut, cut_mu);
    apb_write(AddrZ0Range,
              variant == 0 ? {6'b0, 10'd400, 6'b0, 10'(-400)} : {6'b0, 10'd300, 6'b0, 10'(-350)});
    apb_write(AddrLinkDr2, variant == 0 ? 1024 : 600);
    apb_write(AddrEnergyMargin, variant == 0 ? 400 : 100);
    apb_write(AddrMuonDr2, 256);
    apb_write(AddrPvDz, pv_setting(variant));
    apb_write(AddrConeDr2, variant == 0 ? 16384 : 9000);
    apb_write(AddrMinDr2, variant == 0 ? 16 : 0);
    apb_write(AddrZoneEta01, {5'b0, 11'd1000, 5'b0, 11'd500});
    apb_write(AddrZoneEta2, 1500);
    apb_write(AddrLogOffset, variant == 0 ? 200 : 180);
    jet_settings(variant, seed_pt, cone_dr2);
    apb_write(AddrJetSeedPt, seed_pt);
    apb_write(AddrJetConeDr2, cone_dr2);
    ht_settings(variant, ht_pt, ht_eta);
    apb_write(AddrHtJetPt, ht_pt);
    apb_write(AddrHtJetEta, ht_eta);
    write_iso(iso_settings(variant));
    for (int index = 0; index < 256; index++)
      apb_write(12'(AddrWtable + 4 * index), weight_word(index, variant));
  endtask

  // Read back every banked register and a few table words
  task automatic read_bank();
    bit [31:0] rdata;
    for (int index = 0; index < NumBankRegs; index++)
      apb_read(12'(AddrBankFirst + 4 * index), rdata);
    for (int index = 0; index < 256; index += 37) apb_read(12'(AddrWtable + 4 * index), rdata);
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_ni = 0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1;
  endtask

  // Static settings, range checks and the first bank
  task automatic configure();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    apb_read(AddrId, rdata);
    apb_write(AddrLatency, LatencyMin - 1, 1);
    apb_write(AddrLatency, LatencyMax + 1, 1);
    apb_write(AddrRelock, 0, 1);
    apb_write(AddrCascadeWindow, CascadeWindowMax + 1, 1);
    apb_write(12'h044, 32'h1234, 1);
    apb_read(12'h044, rdata);

    // Refuse writes to read-only registers, read write-only ones as zero
    apb_write(AddrId, 32'h0, 1);
    apb_write(AddrStatus, 32'h1F, 1);
    apb_write(AddrSlotCount, 32'h5, 1);
    apb_write(12'h404, 32'h1, 1);
    apb_read(AddrCommit, rdata);
    apb_read(AddrCounterClear, rdata);
    apb_read(12'(AddrId + 2), rdata);

    // Check the range after the byte lanes are merged: 0x101 is below the minimum
    apb_access(1, AddrLatency, 32'h0000_0001, 4'b0001, 0, rdata, err, done_cycle);
    if (!err) board.error("LATENCY written with 0x101 after the byte merge");
    apb_write(AddrLatency, latency);
    apb_write(AddrLinkEnable, link_enable_map);
    apb_write(AddrLinkId, link_id_map);
    apb_write(AddrChainPos, chain_pos);
    apb_write(AddrCascadeWindow, cascade_window);
    apb_write(AddrRelock, relock);
    apb_write(AddrTimeout, timeout_cycles);
    apb_write(AddrSatPolicy, sat_policy);
    apb_write(AddrDefaultZ0, 10'(NoVertexZ0[0]));

    // Write one byte lane only, then restore
    apb_access(1, AddrDefaultZ0, 32'h0000_0105, 4'b0010, 0, rdata, err, done_cycle);
    apb_read(AddrDefaultZ0, rdata);
    apb_write(AddrDefaultZ0, 10'(NoVertexZ0[0]));
    apb_write(AddrIrqStatus, 32'h3F);
    apb_write(AddrIrqMask, 6'h3F);
    apb_read(AddrId, rdata);
    apb_read(AddrLatency, rdata);
    apb_read(AddrLinkId, rdata);
    apb_read(AddrLinkEnable, rdata);
    write_bank(0);
    read_bank();
    apb_write(AddrCommit, first_event);
  endtask

  // Enable and find the first slot start
  task automatic enable_block();
    bit [31:0] rdata;
    bit err;
    longint done_cycle, sync;
    wait_cycle(model.cycle + 1);
    sync = SyncBase + SlotCycles * ((model.cycle - SyncBase) / SlotCycles + 1);
    wait_cycle(sync + 20);
    apb_access(1, AddrCtrl, 1, 4'hF, 0, rdata, err, done_cycle);
    first_start = SyncBase + SlotCycles * ((done_cycle + SlotCycles - SyncBase) / SlotCycles);
  endtask

  function automatic longint slot_start(int slot);
    return first_start + longint'(SlotCycles) * slot;
  endfunction

  function automatic bit [15:0] event_of(int slot);
    return first_event + 16'(slot);
  endfunction

  // Frame plan of one link in one slot
  function automatic ym_frame_plan_t plan_for(int slot, int link);
    ym_frame_plan_t plan;
    int roll = $urandom_range(99, 0);
    plan.skew  = $urandom_range(31, 0);
    plan.fault = FrameNormal;
    plan.param = 0;
    plan.gap   = 0;
    if (test_name == "fault_silent" && slot < 3) plan.fault = FrameSilent;
    if (slot < 3 && test_name != "fault_lock_majority") return plan;
    case (test_name)
      "fault_crc":
      if (roll < 15) begin
        plan.fault = FrameCrc;
        plan.param = $urandom_range(31, 0);
      end else if (roll < 25) begin
        plan.fault = FrameGarbage;
        plan.param = $urandom_range(3, 1);
      end
      "fault_short":
      if (roll < 12) begin
        plan.fault = FrameShort;
        plan.param = $urandom_range(20, 0);
      end else if (roll < 20) begin
        plan.fault = FrameTimeout;
        plan.param = $urandom_range(20, 0);
      end else if (roll < 24 && link != LinkVtx && slot < num_events - 8) begin
        // A slow frame outlasts its read-out, so none is sent near the end, where its late
        // objects would reach no record
        plan.fault = FrameSlow;
        plan.param = 6;
      end
      "fault_lost_trailer":
      if (roll < 21) begin
        plan.fault = FrameLostTrailer;
        plan.param = roll % 3;
        if (plan.param == 2) while (plan.skew > 8) plan.skew -= 8;
      end
      "fault_silent": begin
        if (link == 2 && slot >= 10 && slot < 14) plan.fault = FrameSilent;
        if (link == 2 && slot == 14) begin
          plan.fault = FrameResumeMid;
          plan.param = 3;
        end
        if (link == 0 && slot % 7 == 3) begin
          plan.fault = FrameWindow;
          plan.skew  = $urandom_range(50, 32);
        end
        if (link != 2 && roll < 5) plan.fault = FrameSilent;
      end
      "fault_skew": plan.skew = (slot + 7 * link) % 32;
      "fault_duplicate":
      if (roll < 12) begin
        plan.fault = FrameDuplicate;
        plan.skew  = $urandom_range(6, 0);
      end else if (roll < 18) begin
        plan.fault = FrameEventOffset;
        plan.param = roll < 15 ? $urandom_range(5, 1) : -$urandom_range(5, 1);
      end
      "trkmet_no_vertex":
      if (link == LinkVtx && roll < 30) begin
        plan.fault = FrameSilent;
      end else if (link == LinkVtx && roll < 45) begin
        plan.fault = FrameCrc;
        plan.param = $urandom_range(31, 0);
      end else if (link == LinkVtx && roll < 60) begin
        plan.fault = FrameShort;
      end
      "fault_lock_majority": begin
        if (link == 3) begin
          plan.fault = FrameEventOffset;
          plan.param = -1;
        end
        if (slot >= 20 && slot < 40 && link < 3) begin
          plan.fault = FrameEventOffset;
          plan.param = 1000;
        end
      end
      "fault_overcap":
      if (roll < 12) begin
        plan.fault = FrameOvercap;
        plan.param = $urandom_range(3, 1);

        // Some over-cap frames outlast their read-out. They delay the link's next frames
        // for several slots, so none is sent near the end, where a late object would
        // reach no record and the counters would not add up. The frames of the reduced
        // build are short, so they take the longest gap that does not time out.
        if (roll < 3 && slot < num_events - 16)
          plan.gap = Cfg == YmCfgFull ? 6 : timeout_cycles - 1;
      end
      default: ;
    endcase
    if (test_name == "fault_lock_majority" && link == 3) plan.skew = 0;
    return plan;
  endfunction

  // Queue the frames and the partial of one slot
  task automatic send_slot(int slot);
    longint start = slot_start(slot);
    bit [63:0] objects[$];
    ym_frame_plan_t plan;
    int case_index = slot % cases.num_events;
    int phi_offset = (slot / cases.num_events) * phi_step;
    for (int link = 0; link < NumLinks; link++) begin
      plan = plan_for(slot, link);
      if (test_name == "empty") objects.delete();
      else cases.objects(case_index, link, phi_offset, objects);
      if (plan.fault == FrameDuplicate) while (objects.size() > 8) void'(objects.pop_back());

      // A good vertex frame with no object also leaves the event on DEFAULT_Z0
      if (test_name == "trkmet_no_vertex" && link == LinkVtx && plan.fault == FrameNormal &&
          slot >= 3 && slot % 4 == 1)
        objects.delete();
      if (plan.fault == FrameOvercap) begin
        while (objects.size() < model.link_cap(link))
            objects.push_back(objects.size() > 0 ? objects[0] : 64'h1_0001);
      end
      tx[link].send_frame(link_id_map[3*link+:3], event_of(slot), objects, start + plan.skew, plan);
    end
    if (chain_pos > 0) send_partial(slot);
  endtask

  // Upstream partial of one slot
  task automatic send_partial(int slot);
    longint complete = slot_start(slot) + (latency - PipeDepth) + OffLocalSums;
    longint close = complete + cascade_window + 3 * chain_pos;
    ym_cascade_t value = '0;
    int mode = 0;
    value.valid = 1;
    value.event_num = event_of(slot);
    value.sums.px = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.py = SumXyW'(int'($urandom_range(60000, 0)) - 30000);
    value.sums.sum = SumPtW'($urandom_range(200000, 0));
    value.ht.px = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.py = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.ht.sum = SumPtW'($urandom_range(value.sums.sum, 0));
    value.trk.px = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.py = SumXyW'(int'($urandom_range(40000, 0)) - 20000);
    value.trk.sum = SumPtW'($urandom_range(value.sums.sum, 0));
    value.incomplete = $urandom_range(19, 0) == 0;
    value.saturated = $urandom_range(19, 0) == 0;
    value.vtx_missing = $urandom_range(4, 0) == 0;
    if (test_name == "cascade_chain") begin
      mode = $urandom_range(6, 0);
      $display("tb_top: slot %0d partial mode %0d, window %0d to %0d", slot, mode, complete, close);
    end

    // Push a few merged sums of either set past their range. HT jets are candidates, so the HT
    // sum of a partial never passes its candidate sum.
    if ($urandom_range(19, 0) == 0) value.sums.px = SumXyW'(25'h0FF_FFF0);
    if ($urandom_range(19, 0) == 0) value.sums.py = SumXyW'(25'h100_0010);
    if ($urandom_range(19, 0) == 0) value.sums.sum = SumPtW'(24'hFF_FFF0);
    if ($urandom_range(19, 0) == 0) value.ht.px = SumXyW'(25'h100_0004);
    if ($urandom_range(19, 0) == 0) value.ht.py = SumXyW'(25'h0FF_FFFC);
    if ($urandom_range(19, 0) == 0) begin
      value.sums.sum = SumPtW'(24'hFF_FFF8);
      value.ht.sum   = SumPtW'(24'hFF_FFF8);
    end

    // An upstream HT sum that saturated stays at its limit
    if ($urandom_range(19, 0) == 0) begin
      value.sums.sum = '1;
      value.ht.sum = '1;
      value.saturated = 1;
      value.ht_saturated = 1;
    end

    // Track sums near full scale, so the track MET saturates, and a track sum that saturated up
    // the chain. The track sums are part of the candidate sums, so those saturate with them.
    if ($urandom_range(trkmet_test() ? 3 : 19, 0) == 0) begin
      value.trk.px = SumXyW'(int'($urandom_range(1 << 23, 0)) - (1 << 22));
      value.trk.py = SumXyW'(int'($urandom_range(1 << 23, 0)) - (1 << 22));
    end
    if ($urandom_range(19, 0) == 0) value.trk.px = SumXyW'(25'h0FF_FFF8);
    if ($urandom_range(19, 0) == 0) value.trk.py = SumXyW'(25'h100_0008);
    if ($urandom_range(19, 0) == 0) begin
      value.sums.sum = '1;
      value.trk.sum = '1;
      value.saturated = 1;
      value.trk_saturated = 1;
    end

    // A partial that arrives at the next event's C, where it is held or discarded, and an early
    // one for the event after it
    if (test_name == "latency_max" && slot % 8 == 5) mode = 7;
    if (test_name == "latency_max" && slot % 8 == 6) mode = 1;

    // Keep the MET of a record released at a clear four cycles or more away from the clear.
    // The slots whose sum tree or MET token is removed take their partial at the close, where
    // the token's cycle does not depend on the merge, and the MET clear comes a slot later.
    if (test_name == "iso_watchdog" || (test_name.len() > 9 && test_name.substr(
            0, 8
        ) == "watchdog_")) begin
      mode = $urandom_range(1, 0) ? 8 : 9;
      if (test_name == "watchdog_lost_token" && (slot == 6 + 8 * StageMerge ||
                                                 slot == 6 + 8 * StageMet))
        mode = 6;
      if (test_name == "watchdog_backpressure" && slot == 43) mode = 6;
      // The sums of slot 94 are due after the clear that its spurious MET token causes
      if (test_name == "watchdog_extra_every" && slot == 94) mode = 6;
    end
    case (mode)
      7: upstream.push(complete + SlotCycles, value);
      1: upstream.push(complete - $urandom_range(25, 1), value);
      2: upstream.push(close + $urandom_range(8, 1), value);
      3: begin
        value.event_num = value.event_num + 16'd1;
        upstream.push(complete + $urandom_range(cascade_window, 0), value);
      end
      4: begin
        upstream.push(complete - $urandom_range(25, 10), value);
        value.sums.px = value.sums.px + 1;
        value.ht.py   = value.ht.py - 1;
        upstream.push(complete - $urandom_range(8, 1), value);
      end
      5: begin
        upstream.push(complete + $urandom_range(5, 0), value);
        upstream.push(close - $urandom_range(3, 0), value);
      end
      6: upstream.push(close, value);
      8: upstream.push(complete + $urandom_range(16, 0), value);
      9: upstream.push(close - $urandom_range(2, 0), value);
      default: upstream.push(complete + $urandom_range(cascade_window + 3 * chain_pos, 0), value);
    endcase
  endtask

  // Run slots from first to first + count - 1, with the disable in the last
  task automatic run_slots(int first, int count, bit disable_at_end);
    for (int slot = first; slot < first + count; slot++) begin
      wait_cycle(slot_start(slot) - 24);
      send_slot(slot);
      if (slot == first + 1 && model.first_start != first_start)
        board.error($sformatf("timer started at %0d, expected %0d", model.first_start, first_start
                    ));
      fork
        slot_actions(slot);
      join_none
    end
    if (disable_at_end) begin
      wait_cycle(slot_start(first + count - 1) + 10);
      apb_write(AddrCtrl, 0);

      // Refuse a static write until the last record has left
      apb_write(AddrTimeout, timeout_cycles, 1);
    end
  endtask

  // Settings changes and stalls tied to slots
  task automatic slot_actions(int slot);
    if (slot % 16 == 8) begin
      wait_cycle(slot_start(slot) + 40);
      service_irq();
    end
    case (test_name)
      "commit_slot": begin
        if (slot == 4) commit_sequence();
      end
      "jets_random": begin
        if (slot == 30) switch_jet_bank(2);
        if (slot == 70) switch_jet_bank(3);
      end
      "jets_settings": if (slot == 4) jet_settings_sequence();
      "ht_mht_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_ht_bank(slot / 12 + 1, slot % 36 == 30);
      "ht_mht_edges": begin
        if (slot == 4) ht_range_probes();
        if (slot > 0 && slot % 15 == 0 && slot < num_events - 10) switch_ht_bank(slot / 15, 0);
      end
      "ht_mht_switch": begin
        if (slot == 4) switch_ht_bank(1, 0);
        if (slot == 20) switch_ht_bank(2, 1);
        if (slot == 36) switch_ht_bank(3, 0);
        if (slot == 50) switch_ht_bank(4, 1);
      end
      "trkmet_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_pv_bank(slot / 12 + 1, slot % 36 == 30);
      "trkmet_pv_switch": begin
        if (slot == 4) switch_pv_bank(1, 0);
        if (slot == 20) switch_pv_bank(2, 1);
        if (slot == 36) switch_pv_bank(3, 0);
        if (slot == 50) switch_pv_bank(4, 1);
      end
      "backpressure_budget":
      if (slot == 2) begin
        // A burst of the whole budget, then the long-run budget on top of it for eight slots
        stall_plan[10] = BurstBudget;
        for (int record = 11; record <= 18; record++) stall_plan[record] = SlotCycles - RecordBeats;
        for (int record = 10; record <= 18; record++) budget_expect[record] = 0;

        // One cycle past: the trailer is on the bus at the check. Two past is the first burst
        // that cuts. Then a burst long enough to cut one record and drop the next.
        stall_plan[30] = BurstBudget + 1;
        stall_plan[42] = BurstBudget + 2;
        stall_plan[54] = StallBudget + SlotCycles + 2;
        budget_expect[30] = 0;
        budget_expect[42] = 1;
        budget_expect[54] = 1;
        budget_expect[55] = 2;
        $display("tb_top: bursts of %0d stall cycles keep a record whole, %0d cut it", BurstBudget,
                 BurstBudget + 2);
      end
      "iso_random":
      if (slot >= 6 && slot % 12 == 6 && slot < num_events - 12)
        switch_iso_bank(slot / 12 + 1, slot % 36 == 30);
      "iso_edges": begin
        if (slot == 4) iso_range_probes();
        if (slot == 20) switch_iso_bank(1, 0);
        if (slot == 40) switch_iso_bank(2, 1);
      end
      "iso_switch": begin
        if (slot == 4) switch_iso_bank(1, 0);
        if (slot == 20) switch_iso_bank(2, 1);
        if (slot == 36) switch_iso_bank(3, 0);
        if (slot == 50) switch_iso_bank(4, 1);
      end
      "iso_watchdog": if (slot == 2) iso_watchdog_sequence();
      "fault_silent": if (slot == 20) extra_sync = slot_start(20) + 20;
      "watchdog_lost_token", "watchdog_extra_token", "watchdog_repeat", "watchdog_switch":
      if (slot == 2) watchdog_sequence();
      "watchdog_extra_every": if (slot == 2) watchdog_sequence();
      "backpressure_cut", "watchdog_backpressure": begin
        if (slot == 2 && test_name == "watchdog_backpressure") watchdog_sequence();
        if (slot == 20) begin
          stall_from  = slot_start(18) + latency + 20;
          stall_until = stall_from + 420;
        end
        if (slot == 45) begin
          stall_from  = slot_start(43) + latency + 10;
          stall_until = stall_from + 100;
        end
      end
      default: ;
    endcase
  endtask

  // Read and clear the interrupt status, as a handler would
  task automatic service_irq();
    bit [31:0] rdata;
    apb_read(AddrIrqStatus, rdata);
    if (rdata[NumIrq-1:0] != 0) apb_write(AddrIrqStatus, rdata);
  endtask

  // Force one token net for one cycle, to remove its token or to add one
  task automatic upset(ym_stage_e stage, longint at, bit spurious);
    if (!model.add_upset(stage, at, spurious)) begin
      board.error(
          $sformatf(
          "%s token at %0d cannot be %s", StageNames[stage], at, spurious ? "added" : "removed"));
      return;
    end
    $display("tb_top: %s %s token at cycle %0d", spurious ? "adding a" : "removing the",
             StageNames[stage], at);
    wait_cycle(at - 1);
    if (model.cycle != at - 1) begin
      board.error($sformatf("upset at %0d is too late", at));
      return;
    end

    // The units' own checks assume every token arrives, so they rest until the pipeline is new
    if (stage != StageRelease) begin
      $assertoff(0, u_dut);
      if (at + 2 * PipeDepth > asserts_resume) asserts_resume = at + 2 * PipeDepth;
    end
    if (spurious) force_token(stage, 1'b1);
    else force_token(stage, 1'b0);
    if (stage == StageJet) jet_upset_cycle = at;
    if (stage == StageJet && spurious) jet_cover_now[JetCovTokenSpurious] = 1;

    // Release before the drivers update, since a forced flop would otherwise skip its next value
    @(posedge clk);
    #0;
    if (model.cycle != at)
      board.error($sformatf("token forced in cycle %0d, not %0d", model.cycle, at));
`ifdef YM_NETLIST
    board.error("a netlist has no token nets to force");
`else
    case (stage)
      StageAlign:  release u_dut.align_token_valid;
      StageUnpack: release u_dut.unpack_token_valid;
      StageStore:  release u_dut.store_token_valid;
      StageLink:   release u_dut.link_token_valid;
      StageWeight: release u_dut.weight_token_valid;
      StageCand:   release u_dut.cand_token_valid;
      StageJet:    release u_dut.jets;
      StageMerge:  release u_dut.merge;
      StageMet:    release u_dut.met;
      default:     release u_dut.release_full;
    endcase
`endif
  endtask

  // Structs keep their present value apart from the valid bit
  task automatic force_token(ym_stage_e stage, bit value);
`ifndef YM_NETLIST
    case (stage)
      StageAlign:
      if (value) force u_dut.align_token_valid = 1'b1;
      else force u_dut.align_token_valid = 1'b0;
      StageUnpack:
      if (value) force u_dut.unpack_token_valid = 1'b1;
      else force u_dut.unpack_token_valid = 1'b0;
      StageStore:
      if (value) force u_dut.store_token_valid = 1'b1;
      else force u_dut.store_token_valid = 1'b0;
      StageLink:
      if (value) force u_dut.link_token_valid = 1'b1;
      else force u_dut.link_token_valid = 1'b0;
      StageWeight:
      if (value) force u_dut.weight_token_valid = 1'b1;
      else force u_dut.weight_token_valid = 1'b0;
      StageCand:
      if (value) force u_dut.cand_token_valid = 1'b1;
      else force u_dut.cand_token_valid = 1'b0;
      StageJet: begin
        jets_forced = u_dut.jets;
        jets_forced.valid = value;
        force u_dut.jets = jets_forced;
      end
      StageMerge: begin
        merge_forced = u_dut.merge;
        merge_forced.valid = value;
        force u_dut.merge = merge_forced;
      end
      StageMet: begin
        met_forced = u_dut.met;
        met_forced.valid = value;
        force u_dut.met = met_forced;
      end
      default:
      if (value) force u_dut.release_full = 1'b1;
      else force u_dut.release_full = 1'b0;
    endcase
`endif
  endtask

  // Remove one stage's token of the event of a slot
  task automatic remove_token(int slot, ym_stage_e stage);
    longint at = -1;
    longint limit = slot_start(slot) + latency + 2 * SlotCycles;
    wait_cycle(slot_start(slot) + latency - PipeDepth);
    while (at < 0 && model.cycle < limit) begin
      at = model.token_of_slot(slot, stage);
      if (at < 0) @(negedge clk);
    end
    $display("tb_top: slot %0d loses its %s token", slot, StageNames[stage]);
    upset(stage, at, 0);
  endtask

  // Add a spurious token of one stage between the tokens of a slot's event, or one cycle after
  // the release of its record
  task automatic add_token(int slot, ym_stage_e stage, bit after_release = 0);
    longint readout = slot_start(slot) + (latency - PipeDepth);
    longint close = readout + OffLocalSums + cascade_window + 3 * chain_pos;
    longint at;
    case (stage)
      StageMerge: at = close + MergeLatency + 8;
      StageMet: at = readout + OffLocalSums + 6;
      default: at = readout + StageOffset[stage] + 16;
    endcase
    if (after_release) at = slot_start(slot) + latency + 1;
    wait_cycle(readout + 1);
    if (after_release)
      $display(
          "tb_top: slot %0d gets a spurious %s token after its release", slot, StageNames[stage]
      );
    else $display("tb_top: slot %0d gets a spurious %s token", slot, StageNames[stage]);
    upset(stage, at, 1);
  endtask

  // After a clear: its count, and the interrupt status read and cleared
  task automatic after_clear();
    while (model.miss_pending) @(negedge clk);
    wait_cycle(model.cycle + 8);
    check_model_counter(AddrWatchdogCount, "WATCHDOG_COUNT");
    service_irq();
  endtask

  // Compare the STALE counters of every link with the model
  task automatic check_stale();
    bit [31:0] rdata;
    for (int link = 0; link < NumLinks; link++) begin
      apb_read(12'(12'h400 + 64 * link + 4 * ReasonStale), rdata);
      $display("tb_top: link %0d DROPS STALE = %0d", link, rdata);
      if (rdata < model.stale_drops[link] ||
          rdata > model.stale_drops[link] + model.stale_open[link])
        board.error($sformatf(
                    "link %0d DROPS STALE is %0d after the clear at %0d, expected %0d to %0d",
                    link,
                    rdata,
                    model.clear_cycles[$],
                    model.stale_drops[link],
                    model.stale_drops[link] + model.stale_open[link]
                    ));
    end
  endtask

  // Misses of the watchdog tests
  task automatic watchdog_sequence();
    case (test_name)
      "watchdog_lost_token": begin
        for (int stage = 0; stage < NumStages; stage++) begin
          remove_token(6 + 8 * stage, ym_stage_e'(stage));
          after_clear();
        end
      end
      "watchdog_extra_token": begin
        // Unmask only the watchdog, so irq_o follows its bit alone
        apb_write(AddrIrqMask, 32'(1) << IrqWatchdog);
        upset(StageRelease, slot_start(10) + 30, 1);
        after_clear();

        // A miss in the last cycle of a slot is cleared in the next one
        upset(StageRelease, slot_start(30) + SlotCycles - 1, 1);
        after_clear();
        apb_write(AddrIrqMask, 6'h3F);
      end
      "watchdog_extra_every": begin
        for (int stage = 0; stage < NumStages; stage++) begin
          add_token(6 + 8 * stage, ym_stage_e'(stage));
          after_clear();
          check_stale();
        end

        // Hit the record released two cycles before the clear while it is being sent, and
        // while it waits for sums that the clear will drop
        add_token(86, StageCand, 1);
        after_clear();
        check_stale();
        add_token(94, StageMet, 1);
        after_clear();
        check_stale();
      end
      "watchdog_repeat": begin
        remove_token(12, StageAlign);
        remove_token(13, StageAlign);
        after_clear();

        // A missing token in the cycle of the clear is not checked. Take the link token of the
        // first slot whose link step falls in the slot before the release of slot 28, so the
        // clear comes at that release.
        remove_token(28 + (PipeDepth - StageOffset[StageLink] - 1) / SlotCycles, StageLink);
        remove_token(28, StageRelease);
        if (model.clear_cycles[$] != slot_start(28) + latency)
          board.error($sformatf(
                      "clear at %0d, expected it at the release of slot 28 (%0d)",
                      model.clear_cycles[$],
                      slot_start(
                          28
                      ) + latency
                      ));
        after_clear();
      end
      "watchdog_switch": switch_sequence();
      "watchdog_backpressure": begin
        remove_token(23, StageAlign);
        after_clear();
        remove_token(43, StageMet);
        after_clear();
      end
      default: ;
    endcase
  endtask

  // Switching events lost to a clear, named in time and late
  task automatic switch_sequence();
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    int target;
    wait (banks_ready);
    wait_pending_clear();
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written in its own slot", event_of(target));
    remove_token(target, StageWeight);
    after_clear();

    // The switch stays pending until the empty record of the switching event is released
    apb_write(AddrTrkCut, 0, 1);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (!rdata[4] || !expected[4])
      board.error($sformatf("STATUS 0x%0h before the switching event's release", rdata));
    wait_cycle(slot_start(target) + latency + 8);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[4] || expected[4] || rdata[3] != expected[3])
      board.error(
          $sformatf(
          "STATUS 0x%0h after the switching event's release, bank %0d expected", rdata, expected[3]
          ));

    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written after its read-out", event_of(target));
    remove_token(target + 1, StageAlign);
    after_clear();
    wait_pending_clear();
  endtask

  // Commits landing in the named slot and after its read-out
  task automatic commit_sequence();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    int target;
    wait (banks_ready);
    wait_pending_clear();
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    apb_write(AddrTrkCut, 0, 1);
    apb_access(0, AddrWtable, 0, 4'h0, 0, rdata, err, done_cycle);
    if (!err) board.error("weight table read while a switch is pending returned no error");
    $display("tb_top: commit for event %0d written in its own slot", event_of(target));
    wait_pending_clear();
    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written after its read-out", event_of(target));

    // Name an event that is never read out, so the switch completes when the block stops
    wait_pending_clear();
    target = current_slot() + 20000;
    apb_write(AddrCommit, event_of(target));
    apb_write(12'(AddrWtable + 4), 0, 1);
    $display("tb_top: commit for event %0d, which is never read out", event_of(target));
  endtask

  // Switch to another pair of jet settings at a later event
  task automatic switch_jet_bank(int variant);
    int target;
    int seed_pt, cone_dr2;
    wait (banks_ready);
    wait_pending_clear();
    write_bank(variant);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    jet_settings(variant, seed_pt, cone_dr2);
    $display("tb_top: event %0d takes JET_SEED_PT %0d and JET_CONE_DR2 %0d", event_of(target),
             seed_pt, cone_dr2);
  endtask

  // Switch the HT settings alone at a later event, committed in its slot or after its read-out.
  // The other banked settings are those of variant 0 in both banks.
  task automatic switch_ht_bank(int variant, bit late);
    int target, pt_min, eta_max;
    wait (banks_ready);
    wait_pending_clear();
    if (test_name == "ht_mht_random") draw_ht_settings(variant);
    ht_settings(variant, pt_min, eta_max);
    apb_write(AddrHtJetPt, pt_min);
    apb_write(AddrHtJetEta, eta_max);
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    ht_switch_target.push_back(target);
    ht_switch_before.push_back(ht_variant);
    ht_switch_after.push_back(variant);
    ht_switch_late.push_back(late);
    ht_variant = variant;
    $display("tb_top: event %0d %s HT_JET_PT %0d and HT_JET_ETA %0d", event_of(target),
             late ? "is named too late for" : "takes", pt_min, eta_max);
  endtask

  // HT settings take every value: the limits, and bits above the fields, which are dropped
  task automatic ht_range_probes();
    bit [31:0] rdata;
    bit err;
    bit taken = 1;
    int pt_min, eta_max;
    longint done_cycle;
    bit [11:0] addr[6] = '{
        AddrHtJetPt,
        AddrHtJetPt,
        AddrHtJetPt,
        AddrHtJetEta,
        AddrHtJetEta,
        AddrHtJetEta
    };
    bit [31:0] value[6] = '{0, HtPtMax, 32'hFFFF_FFFF, 0, HtEtaMax, 32'hFFFF_F800};
    wait (banks_ready);
    wait_pending_clear();
    foreach (addr[index]) begin
      apb_access(1, addr[index], value[index], 4'hF, 0, rdata, err, done_cycle);
      if (err) begin
        board.error($sformatf("write of 0x%0h to 0x%03h was refused", value[index], addr[index]));
        taken = 0;
      end
      apb_read(addr[index], rdata);
    end
    if (taken) jet_cover_now[JetCovHtRangeTaken] = 1;

    // Restore the staging copy of variant 0
    ht_settings(0, pt_min, eta_max);
    apb_write(AddrHtJetPt, pt_min);
    apb_write(AddrHtJetEta, eta_max);
    $display("tb_top: HT setting range probes done at cycle %0d", model.cycle);
  endtask

  // Records around each HT switch: bank, late flag and local HT from the bench's own settings
  function automatic void check_ht_switches();
    foreach (ht_switch_target[index]) begin
      int first = ht_switch_late[index] ? ht_switch_target[index] + 1 : ht_switch_target[index];
      for (int slot = first - 2; slot <= first + 1; slot++) begin
        int variant = slot < first ? ht_switch_before[index] : ht_switch_after[index];
        int pt_min, eta_max;
        longint expected;
        if (!checked_header.exists(slot) || !record_ht.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the HT switch check", slot));
          continue;
        end
        ht_settings(variant, pt_min, eta_max);
        expected =
            beats_ht(checked_jets[JetBeats*slot], checked_jets[JetBeats*slot+1], pt_min, eta_max);
        if (expected >= 0 && expected != record_ht[slot])
          board.error($sformatf(
                      "slot %0d local HT %0d, expected %0d with HT_JET_PT %0d HT_JET_ETA %0d",
                      slot,
                      record_ht[slot],
                      expected,
                      pt_min,
                      eta_max
                      ));
        if (slot == first && checked_header[slot][35] != ht_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after an HT commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      ht_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the HT switch", slot));
      end
      $display("tb_top: HT switch for slot %0d checked from slot %0d", ht_switch_target[index],
               first);
    end
  endfunction

  // Switch PV_DZ alone at a later event, committed in its slot or after its read-out. The other
  // banked settings are those of variant 0 in both banks.
  task automatic switch_pv_bank(int variant, bit late);
    int target;
    wait (banks_ready);
    wait_pending_clear();
    if (test_name == "trkmet_random") draw_pv_setting(variant);
    if (test_name == "trkmet_pv_switch") pv_of[variant] = pv_switch_value(variant);
    apb_write(AddrPvDz, pv_setting(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    pv_switch_target.push_back(target);
    pv_switch_before.push_back(pv_variant);
    pv_switch_after.push_back(variant);
    pv_switch_late.push_back(late);
    pv_variant = variant;
    $display("tb_top: event %0d %s PV_DZ %0d", event_of(target),
             late ? "is named too late for" : "takes", pv_setting(variant));
  endtask

  // Each step moves the window across the tracks at the edge of the case file: one count
  // wider, two narrower, closed, then wide open
  function automatic int pv_switch_value(int variant);
    case (variant)
      1: return PvDzEdge + 1;
      2: return PvDzEdge - 1;
      3: return 0;
      default: return PvDzMax;
    endcase
  endfunction

  // Vertex bits of a checked record against a PV_DZ: the number of wrong bits, and in changed
  // the number of candidates that another PV_DZ would set differently
  function automatic int vertex_errors(int slot, int pv_dz, int other_dz, output int changed);
    int errors = 0;
    int values[$] = vertex_dz[slot];
    changed = 0;
    foreach (values[index]) begin
      int dz = values[index] / 2;
      bit vertex = values[index] % 2 == 1;
      if (vertex != (dz <= pv_dz)) errors++;
      if ((dz <= pv_dz) != (dz <= other_dz)) changed++;
    end
    return errors;
  endfunction

  // Records around each PV_DZ switch: bank, late flag and vertex bits from the bench's settings
  function automatic void check_pv_switches();
    foreach (pv_switch_target[index]) begin
      int first = pv_switch_late[index] ? pv_switch_target[index] + 1 : pv_switch_target[index];
      int pv_old = pv_setting(pv_switch_before[index]);
      int pv_new = pv_setting(pv_switch_after[index]);
      int visible = 0;
      for (int slot = first - 2; slot <= first + 1; slot++) begin
        int pv_dz = slot < first ? pv_old : pv_new;
        int other = slot < first ? pv_new : pv_old;
        int changed, errors;
        if (!checked_header.exists(slot) || !vertex_dz.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the PV_DZ switch check", slot));
          continue;
        end
        errors = vertex_errors(slot, pv_dz, other, changed);
        visible += changed;
        if (errors > 0)
          board.error(
              $sformatf(
              "slot %0d has %0d vertex bits that do not follow PV_DZ %0d", slot, errors, pv_dz));
        if (slot == first && checked_header[slot][35] != pv_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after a PV_DZ commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      pv_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the PV_DZ switch", slot));
      end
      if (test_name == "trkmet_pv_switch" && visible == 0)
        board.error($sformatf(
                    "no candidate around slot %0d tells PV_DZ %0d from %0d", first, pv_old, pv_new
                    ));
      $display("tb_top: PV_DZ switch from %0d to %0d checked from slot %0d, %0d candidates differ",
               pv_old, pv_new, first, visible);
    end
  endfunction

  function automatic bit iso_test();
    return test_name.substr(0, 3) == "iso_";
  endfunction

  // Isolation settings of a bank variant. Tests other than the isolation tests keep the reset
  // values in every variant.
  function automatic ym_iso_settings_t iso_settings(int variant);
    ym_iso_settings_t settings = IsoSettingsReset;
    if (iso_of.exists(variant)) return iso_of[variant];
    if (test_name == "iso_edges") begin
      settings = '{
          e_pt: IsoEdgeEPt,
          g_pt: IsoEdgeGPt,
          tau_pt: IsoEdgeTauPt,
          eg_cone: IsoEdgeEgCone,
          eg_inner: IsoEdgeEgInner,
          tau_cone: IsoEdgeTauCone,
          tau_inner: IsoEdgeTauInner
      };
      case (variant)
        0: ;
        1: begin
          settings.eg_inner  = 0;
          settings.tau_inner = settings.tau_cone;
        end
        default: begin
          settings.e_pt      = 1;
          settings.g_pt      = 1;
          settings.tau_pt    = 1;
          settings.eg_inner  = settings.eg_cone + 100;
          settings.tau_inner = 0;
          settings.tau_cone  = JetConeMax;
        end
      endcase
    end else if (test_name == "iso_switch") begin
      case (variant % 4)
        0: ;
        1:
        settings = '{
            e_pt: 20,
            g_pt: 20,
            tau_pt: 30,
            eg_cone: 65536,
            eg_inner: 0,
            tau_cone: 160000,
            tau_inner: 100
        };
        2:
        settings = '{
            e_pt: 150,
            g_pt: 150,
            tau_pt: 250,
            eg_cone: 2500,
            eg_inner: 400,
            tau_cone: 10000,
            tau_inner: 2500
        };
        default:
        settings = '{
            e_pt: 40,
            g_pt: 40,
            tau_pt: 60,
            eg_cone: 36864,
            eg_inner: 40000,
            tau_cone: 1,
            tau_inner: 0
        };
      endcase
    end
    return settings;
  endfunction

  // Random legal settings: mostly low thresholds and cones of a few hundred counts, with the
  // limits and an inner bound at or past the cone now and then
  function automatic int draw_iso_threshold();
    int roll = $urandom_range(99, 0);
    if (roll < 60) return $urandom_range(120, 1);
    if (roll < 85) return $urandom_range(400, 1);
    if (roll < 95) return $urandom_range(16383, 1);
    return roll < 97 ? 1 : 16383;
  endfunction

  function automatic int draw_iso_cone();
    int roll = $urandom_range(99, 0);
    if (roll < 50) return $urandom_range(80000, 1);
    if (roll < 75) return $urandom_range(JetConeMax, 1);
    if (roll < 85) return JetConeMax;
    if (roll < 95) return $urandom_range(5000, 1);
    return 1;
  endfunction

  function automatic int draw_iso_inner(int cone);
    int roll = $urandom_range(99, 0);
    if (roll < 50) return $urandom_range(cone - 1, 0);
    if (roll < 70) return 0;
    if (roll < 85) return $urandom_range(2000, 0);
    if (roll < 95) return cone;
    return $urandom_range(JetConeMax, cone);
  endfunction

  function automatic void draw_iso_settings(int variant);
    ym_iso_settings_t settings;
    settings.e_pt = draw_iso_threshold();
    settings.g_pt = draw_iso_threshold();
    settings.tau_pt = draw_iso_threshold();
    settings.eg_cone = draw_iso_cone();
    settings.eg_inner = draw_iso_inner(settings.eg_cone);
    settings.tau_cone = draw_iso_cone();
    settings.tau_inner = draw_iso_inner(settings.tau_cone);
    iso_of[variant] = settings;
  endfunction

  function automatic string iso_text(ym_iso_settings_t settings);
    return $sformatf(
        "ISO_E_PT %0d ISO_G_PT %0d ISO_TAU_PT %0d EG cone %0d inner %0d, tau cone %0d inner %0d",
        settings.e_pt,
        settings.g_pt,
        settings.tau_pt,
        settings.eg_cone,
        settings.eg_inner,
        settings.tau_cone,
        settings.tau_inner
    );
  endfunction

  task automatic write_iso(ym_iso_settings_t settings);
    apb_write(AddrIsoEPt, settings.e_pt);
    apb_write(AddrIsoGPt, settings.g_pt);
    apb_write(AddrIsoTauPt, settings.tau_pt);
    apb_write(AddrIsoEgConeDr2, settings.eg_cone);
    apb_write(AddrIsoEgInnerDr2, settings.eg_inner);
    apb_write(AddrIsoTauConeDr2, settings.tau_cone);
    apb_write(AddrIsoTauInnerDr2, settings.tau_inner);
  endtask

  // Switch the isolation settings alone at a later event, committed in its slot or after its
  // read-out. The other banked settings are those of variant 0 in both banks.
  task automatic switch_iso_bank(int variant, bit late);
    int target;
    wait (banks_ready);
    wait_pending_clear();
    if (test_name == "iso_random") draw_iso_settings(variant);
    write_iso(iso_settings(variant));
    target = current_slot() + 3;
    if (late) wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    else wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    iso_switch_target.push_back(target);
    iso_switch_before.push_back(iso_variant);
    iso_switch_after.push_back(variant);
    iso_switch_late.push_back(late);
    iso_variant = variant;
    $display("tb_top: event %0d %s %s", event_of(target), late ? "is named too late for" : "takes",
             iso_text(iso_settings(variant)));
  endtask

  // Records around each isolation switch: bank, late flag and the isolation beat formed from the
  // record's own candidates with the bench's settings of the old and the new variant
  function automatic void check_iso_switches();
    foreach (iso_switch_target[index]) begin
      int first = iso_switch_late[index] ? iso_switch_target[index] + 1 : iso_switch_target[index];
      int visible = 0;
      for (int slot = first - 2; slot <= first + 1; slot++) begin
        int variant = slot < first ? iso_switch_before[index] : iso_switch_after[index];
        int other = slot < first ? iso_switch_after[index] : iso_switch_before[index];
        ym_iso_cases_t cases;
        ym_beat_t expected, alternative;
        if (!checked_header.exists(slot) || !iso_records.exists(slot)) begin
          board.error($sformatf("no correct record of slot %0d for the isolation switch check", slot
                      ));
          continue;
        end
        expected = iso_beat(iso_records[slot], iso_settings(variant), cases);
        alternative = iso_beat(iso_records[slot], iso_settings(other), cases);
        if (expected != alternative) visible++;
        if (iso_records[slot][BeatIso] != expected)
          board.error($sformatf(
                      "slot %0d isolation beat %h, expected %h with %s",
                      slot,
                      iso_records[slot][BeatIso],
                      expected,
                      iso_text(
                          iso_settings(variant)
                      )
                      ));
        if (slot == first && checked_header[slot][35] != iso_switch_late[index])
          board.error($sformatf(
                      "slot %0d late_commit %0d after an isolation commit for slot %0d",
                      slot,
                      checked_header[slot][35],
                      iso_switch_target[index]
                      ));
        if (slot == first && checked_header[slot][34] == checked_header[slot-1][34])
          board.error($sformatf("slot %0d did not take the isolation switch", slot));
      end
      if (test_name == "iso_switch" && visible == 0)
        board.error($sformatf("no record around slot %0d tells the isolation settings apart", first
                    ));
      $display("tb_top: isolation switch for slot %0d checked from slot %0d, %0d records differ",
               iso_switch_target[index], first, visible);
    end
  endfunction

  // Isolation settings outside their ranges, at their limits, with reserved bits and after a
  // byte merge
  task automatic iso_range_probes();
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    bit [11:0] addr[7] = '{
        AddrIsoEPt,
        AddrIsoGPt,
        AddrIsoTauPt,
        AddrIsoEgConeDr2,
        AddrIsoEgConeDr2,
        AddrIsoTauConeDr2,
        AddrIsoTauInnerDr2
    };
    bit [31:0] value[7] = '{0, 32'h0000_4000, 0, 0, JetConeMax + 1, 0, JetConeMax + 1};
    wait (banks_ready);
    wait_pending_clear();

    // Refuse each value outside the range
    foreach (addr[index]) begin
      apb_access(1, addr[index], value[index], 4'hF, 0, rdata, err, done_cycle);
      if (!err)
        board.error($sformatf("write of 0x%0h to 0x%03h was taken", value[index], addr[index]));
      apb_read(addr[index], rdata);
    end

    // Take the limits, and the inner bounds at 0
    apb_write(AddrIsoEPt, 16383);
    apb_write(AddrIsoGPt, 1);
    apb_write(AddrIsoEgConeDr2, JetConeMax);
    apb_write(AddrIsoEgInnerDr2, 0);
    apb_write(AddrIsoTauInnerDr2, JetConeMax);

    // Reserved bits around an in-range field are ignored, and the field alone reads back
    apb_write(AddrIsoTauConeDr2, 32'hFFFC_0000 | 32'd1000);
    apb_read(AddrIsoTauConeDr2, rdata);
    if (rdata != 1000) board.error($sformatf("ISO_TAU_CONE_DR2 reads 0x%0h, expected 1000", rdata));
    apb_write(AddrIsoTauPt, 32'hFFFF_C000 | 32'(IsoEdgeTauPt));

    // Check the range after the byte merge: 0xFFFF with 3 in byte 2 is above 261121
    apb_write(AddrIsoEgConeDr2, 32'hFFFF);
    apb_access(1, AddrIsoEgConeDr2, 32'h0003_0000, 4'b0100, 0, rdata, err, done_cycle);
    if (!err) board.error("ISO_EG_CONE_DR2 took 0x3FFFF after the byte merge");
    apb_access(1, AddrIsoEgInnerDr2, 32'h0000_0100, 4'b0010, 0, rdata, err, done_cycle);
    for (int index = 0; index < 7; index++) apb_read(12'(AddrIsoEPt + 4 * index), rdata);

    // Restore the staging copy of the current variant
    write_iso(iso_settings(iso_variant));
    $display("tb_top: isolation setting range probes done at cycle %0d", model.cycle);
  endtask

  // Watchdog clears that land while the jet loop of an event runs and its isolation requests
  // are under way. The link token of the next slot is removed, and the clear comes at the
  // phase 0 after it.
  task automatic iso_watchdog_sequence();
    int lost[2] = '{10, 30};
    foreach (lost[index]) begin
      longint readout = slot_start(lost[index]) + (latency - PipeDepth);
      remove_token(lost[index] + 1, StageLink);
      after_clear();
      $display("tb_top: clear at %0d, %0d cycles after the read-out of slot %0d",
               model.clear_cycles[$], model.clear_cycles[$] - readout, lost[index]);
      if (model.clear_cycles[$] != readout + IsoClearOffset)
        board.error($sformatf(
                    "clear at %0d, expected %0d cycles after the read-out of slot %0d",
                    model.clear_cycles[$],
                    IsoClearOffset,
                    lost[index]
                    ));
      iso_clear_slots.push_back(lost[index]);
    end
  endtask

  // The event caught in its jet loop leaves an empty record, and the first event read out after
  // the clear leaves a whole record with isolation entries
  function automatic void check_iso_clears();
    if (iso_clear_slots.size() == 0) board.error("no clear in iso_watchdog");
    foreach (iso_clear_slots[index]) begin
      int lost = iso_clear_slots[index];
      int clean = lost + 3;
      int entries = 0;
      if (!checked_header.exists(lost) || !checked_header[lost][33])
        board.error($sformatf("record of slot %0d, lost in its jet loop, is not empty", lost));
      if (!checked_header.exists(
              clean
          ) || checked_header[clean][33] || !iso_records.exists(
              clean
          )) begin
        board.error($sformatf("no correct whole record of slot %0d after the clear", clean));
        continue;
      end
      for (int entry = 0; entry < NumIso; entry++)
      if (iso_records[clean][BeatIso][32*entry+24+:2] != 0) entries++;
      if (entries == 0)
        board.error($sformatf("record of slot %0d after the clear has no isolation entry", clean));
      $display("tb_top: slot %0d empty after the clear, slot %0d whole with %0d isolation entries",
               lost, clean, entries);
    end
  endfunction

  // Cases the events of a case file are built for must all reach the block
  function automatic void check_iso_case(ym_cover_e point);
    if (cover_count[point] == 0)
      board.error($sformatf("cover point %s was never hit", CoverNames[point]));
  endfunction

  // Planned outcome of a record's stall burst against its trailer
  function automatic void check_budget_outcome(ym_beat_t beats[$]);
    int slot = int'(beats[0][31:16]);
    bit truncated = beats[$][32];
    if (!budget_expect.exists(slot)) return;
    if (budget_expect[slot] == 2 || truncated != (budget_expect[slot] == 1))
      board.error($sformatf(
                  "record of slot %0d %s, expected it %s",
                  slot,
                  truncated ? "cut" : "whole",
                  budget_expect[slot] == 2 ? "dropped" : budget_expect[slot] == 1 ? "cut" : "whole"
                  ));
    else
      $display(
          "tb_top: record of slot %0d %s after its stall burst, with %0d beats",
          slot,
          truncated ? "cut" : "whole",
          beats.size()
      );
    budget_expect.delete(slot);
  endfunction

  // Runs of trkmet_no_vertex, one per DEFAULT_Z0 but the last, which the main run takes
  task automatic default_z0_runs();
    longint limit;
    for (int run = 0; run < NoVertexRuns - 1; run++) begin
      $display("tb_top: run %0d with DEFAULT_Z0 %0d", run, NoVertexZ0[run]);
      run_slots(0, NoVertexSlots, 1);
      limit = slot_start(NoVertexSlots) + latency + 8 * SlotCycles;
      while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
      wait_cycle(model.cycle + 4);
      apb_write(AddrDefaultZ0, 10'(NoVertexZ0[run+1]));
      restart_block(NoVertexSlots);
    end
    $display("tb_top: last run with DEFAULT_Z0 %0d", NoVertexZ0[NoVertexRuns-1]);
  endtask

  // Jet settings outside their ranges, at their limits and after a byte merge
  task automatic jet_range_probes();
    bit [31:0] rdata;
    bit err;
    bit refused = 1;
    longint done_cycle;
    ym_iso_settings_t settings;
    bit [11:0] addr[4] = '{AddrJetSeedPt, AddrJetSeedPt, AddrJetConeDr2, AddrJetConeDr2};
    bit [31:0] value[4] = '{0, 16384, 0, 261122};

    // Refuse each value outside the range
    foreach (addr[index]) begin
      apb_access(1, addr[index], value[index], 4'hF, 0, rdata, err, done_cycle);
      if (!err) begin
        board.error($sformatf("write of %0d to 0x%03h was taken", value[index], addr[index]));
        refused = 0;
      end
    end
    apb_read(AddrJetSeedPt, rdata);
    apb_read(AddrJetConeDr2, rdata);
    if (refused) jet_cover_now[JetCovRangeRefused] = 1;

    // Take both limits
    apb_write(AddrJetSeedPt, 16383);
    apb_write(AddrJetSeedPt, 1);
    apb_write(AddrJetConeDr2, JetConeMax);
    apb_write(AddrJetConeDr2, 1);
    apb_read(AddrJetSeedPt, rdata);

    // Check the range after the byte merge: 0xFFFF with 3 in byte 2 is above 261121
    apb_write(AddrJetConeDr2, 32'hFFFF);
    apb_access(1, AddrJetConeDr2, 32'h0003_0000, 4'b0100, 0, rdata, err, done_cycle);
    if (!err) board.error("JET_CONE_DR2 took 0x3FFFF after the byte merge");
    apb_access(1, AddrJetConeDr2, 32'h0002_0000, 4'b0100, 0, rdata, err, done_cycle);
    apb_read(AddrJetConeDr2, rdata);

    // Take a cone bound at its limit with every reserved bit set, then restore it
    apb_write(AddrIsoTauConeDr2, 32'hFFFC_0000 | 32'(JetConeMax));
    apb_read(AddrIsoTauConeDr2, rdata);
    if (rdata != JetConeMax)
      board.error($sformatf("ISO_TAU_CONE_DR2 reads 0x%0h after a write with reserved bits", rdata
                  ));
    settings = iso_settings(0);
    apb_write(AddrIsoTauConeDr2, settings.tau_cone);
    $display("tb_top: jet setting range probes done at cycle %0d", model.cycle);
  endtask

  // Commit for the event of a slot with its access phase in the given cycle
  task automatic commit_at(int target, longint access);
    bit [31:0] rdata;
    bit err;
    longint done_cycle;
    longint readout = slot_start(target) + longint'(latency) - longint'(PipeDepth);
    wait_cycle(access - 4);
    apb_access(1, AddrCommit, 32'(event_of(target)), 4'hF, access - 1, rdata, err, done_cycle);
    if (err || done_cycle != access)
      board.error($sformatf(
                  "commit for slot %0d taken at %0d with pslverr %b, planned at %0d",
                  target,
                  done_cycle,
                  err,
                  access
                  ));
    $display("tb_top: commit for event %0d at cycle %0d, %0d cycles from its read-out", event_of(
             target), done_cycle, int'(done_cycle - readout));
  endtask

  // Jet settings switched by commits before, after and at the edge of the named read-out
  task automatic jet_settings_sequence();
    int target;
    longint readout;
    wait (banks_ready);
    wait_pending_clear();
    jet_range_probes();

    // In the named slot before its read-out, then after the read-out
    write_bank(1);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + 5);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written in its own slot", event_of(target));
    wait_pending_clear();
    write_bank(0);
    target = current_slot() + 3;
    wait_cycle(slot_start(target) + (latency - PipeDepth) + 6);
    apb_write(AddrCommit, event_of(target));
    $display("tb_top: commit for event %0d written after its read-out", event_of(target));

    // Access phase in the cycle before the read-out starts, which is in time
    wait_pending_clear();
    write_bank(2);
    edge_on_time = current_slot() + 3;
    readout = slot_start(edge_on_time) + (latency - PipeDepth);
    commit_at(edge_on_time, readout - 1);

    // Access phase in the read-out's first cycle, which is late
    wait_pending_clear();
    write_bank(1);
    edge_late = current_slot() + 3;
    readout   = slot_start(edge_late) + (latency - PipeDepth);
    commit_at(edge_late, readout);
    wait_pending_clear();
    jet_range_probes();
  endtask

  // Banks of the records named by the edge commits, from the headers that the scoreboard passed
  function automatic void check_commit_edges();
    int slots[5] = '{edge_on_time - 1, edge_on_time, edge_late - 1, edge_late, edge_late + 1};
    bit on_time, late;
    if (edge_on_time < 0 || edge_late < 0) begin
      board.error("the commits at the read-out edge did not run");
      return;
    end
    foreach (slots[index]) begin
      if (!checked_header.exists(slots[index])) begin
        board.error($sformatf(
                    "no correct record of slot %0d for the commit edge check", slots[index]));
        return;
      end
    end

    // Bank bit 34, late_commit bit 35
    on_time = checked_header[edge_on_time][34] != checked_header[edge_on_time-1][34] &&
        !checked_header[edge_on_time][35];
    late = checked_header[edge_late][34] == checked_header[edge_late-1][34] &&
        checked_header[edge_late+1][34] != checked_header[edge_late][34] &&
        checked_header[edge_late+1][35];
    if (!on_time)
      board.error($sformatf(
                  "event of slot %0d did not take the commit written the cycle before its read-out",
                  edge_on_time
                  ));
    if (!late)
      board.error($sformatf(
                  "commit written in the read-out cycle of slot %0d did not pass late to the next",
                  edge_late
                  ));
    if (on_time && late) jet_cover_now[JetCovCommitAtReadout] = 1;
    $display("tb_top: commit at the read-out edge, in time for slot %0d %0d, late for slot %0d %0d",
             edge_on_time, on_time, edge_late, late);
  endfunction

  // Static writes around the cycle STATUS.busy clears, one offset per disable
  task automatic busy_edge_sweep();
    bit [31:0] rdata;
    bit err;
    bit expect_err;
    bit [7:0] held;
    bit [7:0] value;
    longint predicted, trailer, write_cycle, status_setup, limit;
    bit [31:0] status;
    bit [31:0] status_model;
    int offset;
    bit covered[int];
    held = 8'(timeout_cycles);
    for (int round = 0; round <= 2 * BusyEdgeReach; round++) begin
      offset = round - BusyEdgeReach;
      if (!model.enable) restart_block();
      run_slots(0, BusyEdgeSlots, 1);

      // Place the access phase at the offset from the expected last trailer
      predicted = slot_start(BusyEdgeSlots - 1) + latency + RecordBeats - 1;
      value = held == 8'(timeout_cycles) ? 8'(timeout_cycles + 4) : 8'(timeout_cycles);
      apb_access(1, AddrTimeout, 32'(value), 4'hF, predicted + offset - 1, rdata, err, write_cycle);
      apb_read(AddrTimeout, rdata);
      apb_read_model(AddrStatus, status, status_model, status_setup);

      // Find the real last trailer once every record of the round has left
      limit = predicted + 8 * SlotCycles;
      while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
      wait_cycle(model.cycle + 4);
      if (model.records.size() > 0 || model.busy()) begin
        board.error($sformatf("round %0d still owes records at cycle %0d", round, model.cycle));
        return;
      end
      trailer = board.last_done;
      covered[int'(write_cycle-trailer)] = 1;
      $display("tb_top: round %0d, last trailer at %0d (predicted %0d), write %0d cycles after it",
               round, trailer, predicted, write_cycle - trailer);

      // Check the write, its read-back and STATUS.busy against the trailer cycle
      expect_err = write_cycle < trailer + 2;
      if (err != expect_err)
        board.error($sformatf(
                    "TIMEOUT write %0d cycles after the last trailer returned pslverr %b",
                    write_cycle - trailer,
                    err
                    ));
      if (!err) held = value;
      if (rdata != 32'(held))
        board.error($sformatf(
                    "TIMEOUT reads %0d after a write %0d cycles after the last trailer, expected %0d",
                    rdata,
                    write_cycle - trailer,
                    held
                    ));

      // A read shows STATUS as it stood in its setup phase
      if (status[2] != (status_setup < trailer + 2) || status_model[2] != status[2])
        board.error($sformatf(
                    "STATUS.busy %b with the setup phase %0d cycles after the last trailer",
                    status[2],
                    status_setup - trailer
                    ));
    end

    // Require a write in every cycle of the sweep
    for (int gap = -BusyEdgeReach; gap <= BusyEdgeReach; gap++)
      if (!covered.exists(gap))
        board.error($sformatf("no static write %0d cycles after the last trailer", gap));
  endtask

  // Start the next run, whose events continue the numbers
  task automatic restart_block(int slots = BusyEdgeSlots);
    first_event = event_of(slots);
    enable_block();
    $display("tb_top: enabled again, first slot starts at cycle %0d", first_start);
  endtask

  // Commits around the cycle STATUS.busy clears, each followed by a banked write and a STATUS read
  task automatic commit_edge_sweep();
    bit [31:0] rdata, status, status_model, bank_status, bank_model;
    bit commit_err, write_err, read_err, expect_err, bank_before;
    bit expect_pending, expect_flipped;
    longint predicted, trailer, commit_cycle, write_cycle, done_cycle, status_setup, setup, limit;
    longint settle;
    int commit_ticket, write_ticket, status_ticket, offset;
    bit covered[int];

    // Fill the staging bank while the block is idle, since the weight table is not reset
    write_bank(1);
    for (int round = 0; round <= 2 * BusyEdgeReach; round++) begin
      offset = round - BusyEdgeReach;
      restart_block();
      apb_read_model(AddrStatus, bank_status, bank_model, setup);
      if (bank_status[4] || bank_status[3] != bank_model[3])
        board.error($sformatf("STATUS 0x%0h before commit round %0d", bank_status, round));
      bank_before = bank_status[3];
      run_slots(0, BusyEdgeSlots, 1);

      // Queue the commit at the offset and the two transfers right behind it
      predicted = slot_start(BusyEdgeSlots - 1) + latency + RecordBeats - 1;
      commit_ticket = apb_post(1, AddrCommit, 32'(event_of(BusyEdgeSlots) + 16'd20000), 4'hF,
                               predicted + offset - 1);
      write_ticket = apb_post(1, AddrLogOffset, 32'(round + 1), 4'hF, 0);
      status_ticket = apb_post(0, AddrStatus, 0, 4'h0, 0);
      apb_collect(commit_ticket, rdata, commit_err, commit_cycle, status_model, setup);
      apb_collect(write_ticket, rdata, write_err, write_cycle, status_model, setup);
      apb_collect(status_ticket, status, read_err, done_cycle, status_model, status_setup);

      // Find the real last trailer once every record of the round has left
      limit = predicted + 8 * SlotCycles;
      while ((model.records.size() > 0 || model.busy()) && model.cycle < limit) @(negedge clk);
      wait_cycle(model.cycle + 4);
      if (model.records.size() > 0 || model.busy()) begin
        board.error($sformatf("commit round %0d still owes records at cycle %0d", round, model.cycle
                    ));
        return;
      end
      trailer = board.last_done;
      covered[int'(commit_cycle-trailer)] = 1;
      $display("tb_top: commit round %0d, last trailer at %0d, commit %0d cycles after it", round,
               trailer, commit_cycle - trailer);
      $display("tb_top: LOG_OFFSET write at %0d pslverr %b, STATUS 0x%0h read from %0d",
               write_cycle, write_err, status, status_setup);

      // Find the cycle the switch completes in, the first after the commit in which STATUS.busy
      // reads clear. The switch still reads pending in it, and the bank is switched from the next.
      settle = commit_cycle + 1 >= trailer + 2 ? commit_cycle + 1 : trailer + 2;
      if (commit_err)
        board.error(
            $sformatf(
            "COMMIT %0d cycles after the last trailer returned pslverr", commit_cycle - trailer));
      expect_err = settle >= write_cycle - 1;
      if (write_err != expect_err)
        board.error($sformatf(
                    "LOG_OFFSET write after a commit %0d cycles after the last trailer returned pslverr %b",
                    commit_cycle - trailer,
                    write_err
                    ));
      expect_pending = status_setup > commit_cycle && status_setup <= settle;
      expect_flipped = status_setup > settle;
      if (status[4] != expect_pending || status[4] != status_model[4] ||
          status[3] != (bank_before ^ expect_flipped) || status[3] != status_model[3] ||
          status[2] != (status_setup < trailer + 2) || status[2] != status_model[2])
        board.error($sformatf(
                    "STATUS 0x%0h read %0d cycles after a commit %0d cycles after the trailer, model 0x%0h",
                    status,
                    status_setup - commit_cycle,
                    commit_cycle - trailer,
                    status_model
                    ));

      // Check the settled bank and the staging copy of the banked register
      apb_read_model(AddrStatus, status, status_model, setup);
      if (status[4] || status[3] == bank_before || status[3] != status_model[3])
        board.error(
            $sformatf(
            "STATUS 0x%0h after commit round %0d, bank %0d expected", status, round, !bank_before));
      apb_read(AddrLogOffset, rdata);

      // Restore the staging copy, so a disputed write does not spread into later records
      apb_write(AddrLogOffset, 180);
    end

    // Require a commit in every cycle of the sweep
    for (int gap = -BusyEdgeReach; gap <= BusyEdgeReach; gap++)
      if (!covered.exists(gap))
        board.error($sformatf("no commit %0d cycles after the last trailer", gap));
  endtask

  function automatic int current_slot();
    return int'((model.cycle - first_start) / SlotCycles);
  endfunction

  task automatic wait_pending_clear();
    bit [31:0] rdata;
    do apb_read(AddrStatus, rdata); while (rdata[4]);
  endtask

  // Second bank after the first switch has finished
  task automatic finish_banks();
    banks_ready = 0;
    wait_pending_clear();
    write_bank(0);
    banks_ready = 1;
  endtask

  // Let every owed record leave, then compare the counters
  task automatic drain();
    bit [31:0] rdata;
    bit [31:0] expected;
    longint setup;
    longint limit = model.cycle + latency + 8 * SlotCycles + 600;
    while (model.records.size() > 0 && model.cycle < limit) @(negedge clk);
    wait_cycle(model.cycle + 200);
    apb_read_model(AddrStatus, rdata, expected, setup);
    if (rdata[2] || rdata[0] || expected[2])
      board.error($sformatf(
                  "STATUS 0x%0h after the last record, expected not running or busy", rdata));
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

  task automatic set_defaults();
    num_events = 200;
    latency = LatencyDefault;
    chain_pos = 2;
    cascade_window = 20;
    stall_permille = 100;
    relock = 4;
    timeout_cycles = 16;
    sat_policy = 0;
    stall_from = 0;
    stall_until = 0;
    phi_step = 409;
    link_id_map = 18'h2C688;
    link_enable_map = 6'h3F;
    case_dir = "dv/tests/cases";
    case (test_name)
      "clean_full": ;
      "clean_random", "random_init", "reset_mid", "fault_crc", "fault_short",
          "fault_lost_trailer", "fault_silent", "fault_skew", "fault_duplicate",
          "fault_lock_majority", "fault_overcap", "cascade_chain", "commit_slot",
          "watchdog_extra_token", "watchdog_repeat", "watchdog_switch":
      num_events = 80;
      "watchdog_lost_token": num_events = 88;
      "watchdog_extra_every": num_events = 104;
      "regs_busy_edge": begin
        num_events = 20;
        stall_permille = 0;
      end
      "empty": begin
        num_events = 40;
        chain_pos  = 0;
      end
      "latency_min": begin
        num_events = 80;
        latency = LatencyMin;
        chain_pos = 0;
      end
      "latency_max": begin
        num_events = 80;
        latency = LatencyMax;
        chain_pos = 7;
        cascade_window = CascadeWindowMax;
      end
      "seam": num_events = 36;
      "jets_random", "jets_settings", "ht_mht_random": num_events = 120;
      "ht_mht_edges", "ht_mht_switch": num_events = 60;
      "trkmet_random": num_events = 120;
      "trkmet_pileup", "trkmet_pv_switch": num_events = 60;
      "trkmet_no_vertex": num_events = 30;
      "iso_random": num_events = 120;
      "iso_edges", "iso_switch": num_events = 60;
      "iso_seam": begin
        num_events = 48;
        phi_step   = 0;
      end
      "iso_watchdog": begin
        num_events = 60;
        latency = PipeDepth + IsoClearDelay;
      end
      "backpressure_budget": begin
        num_events = 70;
        stall_permille = 0;
      end
      "jets_ties": num_events = 48;
      "jets_saturated": num_events = 60;
      "jets_seam": begin
        num_events = 60;
        phi_step   = 0;
      end
      "fault_saturated": begin
        num_events = 60;
        sat_policy = 6'b010101;
      end
      "backpressure_cut", "watchdog_backpressure": begin
        num_events = 70;
        stall_permille = 30;
      end
      "throughput": begin
        num_events = 10000;
        stall_permille = 50;
      end
      default: begin
        $display("FAIL tb_top %s: unknown test", test_name);
        $fatal(1, "tb_top: unknown test %s", test_name);
      end
    endcase
    if (test_name == "fault_lock_majority") relock = 3;
    if (test_name == "cascade_chain") chain_pos = 3;

    // Read-outs start two cycles before phase 0, so a clear abandons one in progress and the
    // next normal record comes P + 62 cycles after the clear
    if (test_name == "watchdog_extra_token") latency = PipeDepth + 190;
    if (test_name == "watchdog_extra_every") latency = PipeDepth + 190;

    // A disabled cluster link, and ids other than the link numbers
    if (test_name == "fault_crc") link_enable_map = 6'h3B;
    if (test_name == "fault_duplicate") link_id_map = {3'd1, 3'd6, 3'd0, 3'd7, 3'd2, 3'd5};
    void'($value$plusargs("events=%d", num_events));
    void'($value$plusargs("cases=%s", case_dir));
  endtask

  function automatic string case_file();
    string prefix = Cfg == YmCfgFull ? "/" : "/reduced_";
    case (test_name)
      "clean_full", "latency_min", "latency_max", "fault_overcap", "throughput",
          "fault_skew", "backpressure_cut", "watchdog_backpressure", "backpressure_budget":
      return {case_dir, prefix, "full.txt"};
      "ht_mht_random", "ht_mht_switch": return {case_dir, prefix, "jets.txt"};
      "ht_mht_edges": return {case_dir, prefix, "ht_edges.txt"};
      "trkmet_pileup", "trkmet_pv_switch": return {case_dir, prefix, "trkmet_pileup.txt"};
      "trkmet_no_vertex": return {case_dir, prefix, "trkmet_no_vertex.txt"};
      "seam": return {case_dir, prefix, "seam.txt"};
      "jets_random", "jets_settings": return {case_dir, prefix, "jets.txt"};
      "jets_seam": return {case_dir, prefix, "jets_seam.txt"};
      "jets_ties": return {case_dir, prefix, "jets_ties.txt"};
      "jets_saturated": return {case_dir, prefix, "jets_saturated.txt"};
      "fault_saturated": return {case_dir, prefix, "saturated.txt"};
      "iso_random", "iso_switch", "iso_watchdog": return {case_dir, prefix, "iso.txt"};
      "iso_edges": return {case_dir, prefix, "iso_edges.txt"};
      "iso_seam": return {case_dir, prefix, "iso_seam.txt"};
      default: return {case_dir, prefix, "random.txt"};
    endcase
  endfunction

  // Frames of the case file must fit the link caps of the build
  function automatic bit cases_fit();
    bit [63:0] objects[$];
    for (int event_index = 0; event_index < cases.num_events; event_index++) begin
      for (int link = 0; link < NumLinks; link++) begin
        cases.objects(event_index, link, 0, objects);
        if (objects.size() > model.link_cap(link)) begin
          $display("tb_top: case file event %0d has %0d objects on link %0d, above its cap %0d",
                   event_index, objects.size(), link, model.link_cap(link));
          return 0;
        end
      end
    end
    return 1;
  endfunction

  task automatic start_run();
    configure();
    $display("tb_top: configured at cycle %0d", model.cycle);
    enable_block();
    $display("tb_top: enabled, first slot starts at cycle %0d", first_start);
  endtask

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
    cycle_limit = 20000 + CycleLimitPerEvent * num_events;
    if (test_name == "regs_busy_edge") cycle_limit += 2 * (2 * BusyEdgeReach + 1) * 1200;
    if (test_name == "trkmet_no_vertex")
      cycle_limit += (NoVertexRuns - 1) * (CycleLimitPerEvent * NoVertexSlots + 2000);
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
    if (test_name == "trkmet_no_vertex") default_z0_runs();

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
    if (test_name == "iso_edges")
      for (int point = CovIsoElectron; point <= CovIsoInnerPastCone; point++)
      if (point != CovIsoSeam) check_iso_case(ym_cover_e'(point));
    if (test_name == "iso_seam") begin
      check_iso_case(CovIsoSeam);
      check_iso_case(CovIsoInnerEdge);
      check_iso_case(CovIsoConeEdge);
    end
    if (test_name == "backpressure_budget" && stall_plan.size() > 0)
      board.error($sformatf("%0d planned stall bursts never started", stall_plan.size()));
    foreach (budget_expect[slot]) begin
      if (budget_expect[slot] == 2 && board.records_dropped > 0)
        $display("tb_top: record of slot %0d dropped after the burst before it", slot);
      else board.error($sformatf("record of slot %0d never came to its planned outcome", slot));
    end
    repeat (2) @(negedge clk);
    board.final_checks();
    if (board.dump_fd != 0) $fclose(board.dump_fd);

    // Cover points this test reached
    foreach (cover_count[point])
    if (cover_count[point] > 0)
      $display("tb_top: cover %s hit %0d times", CoverNames[point], cover_count[point]);
    foreach (jet_cover_count[point])
    if (jet_cover_count[point] > 0)
      $display("tb_top: cover %s hit %0d times", JetCoverNames[point], jet_cover_count[point]);

    $display("tb_top: %0d interrupt bits and line samples checked, %0d watchdog clears",
             board.irq_checked, model.watchdog_count);
    $display("tb_top: %0d isolation entries checked", board.iso_seen);
    $display("tb_top: %0d records, %0d cut, %0d dropped, %0d cascade transfers, %0d errors",
             board.records_seen, board.records_cut, board.records_dropped, board.cascade_seen,
             board.errors);
    if (board.errors == 0 && board.records_seen > 0) begin
      $display("PASS tb_top %s", test_name);
      $finish;
    end else begin
      $display("FAIL tb_top %s", test_name);
      $fatal(1, "tb_top: %0d errors", board.errors);
    end
  end

endmodule
