// yurt-met chain testbench

module tb_chain;

  import ym_pkg::*;
  import ym_model_pkg::*;
  import ym_env_pkg::*;
  import ym_chain_pkg::*;

  localparam int unsigned SyncBase = 40;
  localparam longint CycleLimitPerEvent = 400;
  localparam int SlotTableSize = 64;
  localparam int CleanPvDz[NumMembers] = '{40, 0, 8, 20, 80, 160, 400, 1023};
  localparam int ElectronTracks = 4;

  // Tau settings of each member in chain_saturated, none at its reset value
  localparam int TauSignalRamp[NumMembers] = '{1, 100, 1024, 9000, 16384, 45000, 99999, 261121};
  localparam int TauPi0Ramp[NumMembers] = '{16383, 1, 16383, 8192, 1, 16383, 100, 1};
  localparam int TauIsoRelRamp[NumMembers] = '{0, 255, 128, 1, 200, 64, 255, 16};

  // Top-N stalls of each member in chain_topn_stall, from none to far past the long-run budget
  localparam int TopnStallRamp[NumMembers] = '{0, 100, 400, 600, 750, 850, 950, 990};

  typedef logic [TopnW-1:0] ym_topn_beat_t;

  // Vertex frame of one member in one slot
  typedef enum int {
    VertexSent,
    VertexSilent,
    VertexEmpty
  } ym_vertex_e;

  // Top-N list expected of one member in one slot of the saturated test
  typedef enum int {
    TopnAny,
    TopnFull,
    TopnNone
  } ym_topn_plan_e;

  logic                                     clk;
  logic                                     rst_ni;
  logic                                     slot_sync_i;
  logic           [NumLinks-1:0][WordW-1:0] link_tdata_i    [NumMembers];
  logic           [NumLinks-1:0]            link_tvalid_i   [NumMembers];
  logic           [NumLinks-1:0]            link_tready_o   [NumMembers];
  logic           [NumLinks-1:0]            link_tlast_i    [NumMembers];
  logic           [NumLinks-1:0]            link_tuser_i    [NumMembers];
  ym_cascade_t                              cascade_i       [NumMembers];
  ym_cascade_t                              cascade_o       [NumMembers];
  logic           [        11:0]            paddr_i         [NumMembers];
  logic                                     psel_i          [NumMembers];
  logic                                     penable_i       [NumMembers];
  logic                                     pwrite_i        [NumMembers];
  logic           [        31:0]            pwdata_i        [NumMembers];
  logic           [         3:0]            pstrb_i         [NumMembers];
  logic           [         2:0]            pprot_i         [NumMembers];
  logic           [        31:0]            prdata_o        [NumMembers];
  logic                                     pready_o        [NumMembers];
  logic                                     pslverr_o       [NumMembers];
  logic           [ RecordW-1:0]            rec_tdata_o     [NumMembers];
  logic                                     rec_tvalid_o    [NumMembers];
  logic                                     rec_tready_i    [NumMembers];
  logic                                     rec_tlast_o     [NumMembers];
  logic           [   TopnW-1:0]            topn_tdata_o    [NumMembers];
  logic                                     topn_tvalid_o   [NumMembers];
  logic                                     topn_tready_i   [NumMembers];
  logic                                     topn_tlast_o    [NumMembers];
  logic                                     irq_o           [NumMembers];

  // Faults planned on the hop into each member, indexed by the low bits of the event number
  ym_hop_action_e                           hop_action      [NumMembers] [SlotTableSize];
  bit             [        15:0]            hop_event       [NumMembers] [SlotTableSize];
  logic                                     hop_replay_valid[NumMembers];
  ym_cascade_t                              hop_replay_value[NumMembers];

  function automatic ym_cascade_t hop_value(ym_cascade_t upstream, ym_hop_action_e action,
                                            bit [15:0] planned, logic replay_valid,
                                            ym_cascade_t replay_value);
    ym_cascade_t value = upstream;
    if (replay_valid === 1'b1) return replay_value;
    if (upstream.valid !== 1'b1 || upstream.event_num !== planned) return upstream;
    case (action)
      HopDrop, HopDelay: value = '0;
      HopIncomplete: value.incomplete = 1'b1;
      default: ;
    endcase
    return value;
  endfunction

  // Eight members, each cascade output wired to the next member's input
  for (genvar member = 0; member < NumMembers; member++) begin : g_member
    ym_cascade_t member_in;
    ym_cascade_t member_out;

    ym_chain_member u_member (
        .clk          (clk),
        .rst_ni       (rst_ni),
        .slot_sync_i  (slot_sync_i),
        .link_tdata_i (link_tdata_i[member]),
        .link_tvalid_i(link_tvalid_i[member]),
        .link_tready_o(link_tready_o[member]),
        .link_tlast_i (link_tlast_i[member]),
        .link_tuser_i (link_tuser_i[member]),
        .cascade_i    (member_in),
        .cascade_o    (member_out),
        .paddr_i      (paddr_i[member]),
        .psel_i       (psel_i[member]),
        .penable_i    (penable_i[member]),
        .pwrite_i     (pwrite_i[member]),
        .pwdata_i     (pwdata_i[member]),
        .pstrb_i      (pstrb_i[member]),
        .pprot_i      (pprot_i[member]),
        .prdata_o     (prdata_o[member]),
        .pready_o     (pready_o[member]),
        .pslverr_o    (pslverr_o[member]),
        .rec_tdata_o  (rec_tdata_o[member]),
        .rec_tvalid_o (rec_tvalid_o[member]),
        .rec_tready_i (rec_tready_i[member]),
        .rec_tlast_o  (rec_tlast_o[member]),
        .topn_tdata_o (topn_tdata_o[member]),
        .topn_tvalid_o(topn_tvalid_o[member]),
        .topn_tready_i(topn_tready_i[member]),
        .topn_tlast_o (topn_tlast_o[member]),
        .irq_o        (irq_o[member])
    );

    // The hops use each member's own signals, since the arrays would form one loop through
    // the eight members in the simulator's view
    assign cascade_i[member] = member_in;
    assign cascade_o[member] = member_out;

    if (member == 0) begin : g_head
      assign member_in = '0;
    end else begin : g_hop
      ym_cascade_t upstream;
      assign upstream = g_member[member-1].member_out;
      assign member_in = hop_value(
          upstream,
          hop_action[member][upstream.event_num[5:0]],
          hop_event[member][upstream.event_num[5:0]],
          hop_replay_valid[member],
          hop_replay_value[member]
      );
    end
  end

  // Environment of each member
  ym_model              model               [NumMembers];
  ym_scoreboard         board               [NumMembers];
  ym_topn_board         topn_board          [NumMembers];
  ym_scoreboard         topn_errors         [NumMembers];
  ym_link_tx            tx                  [NumMembers] [NumLinks];
  ym_random             plan_random         [NumMembers];
  ym_random             stall_random        [NumMembers];
  ym_random             topn_random         [NumMembers];
  ym_cascade_hop        rtl_hop             [NumMembers];
  ym_cascade_hop        model_hop           [NumMembers];
  ym_chain_check        chain;
  ym_case_file          cases;
  ym_random             test_random;

  // Test settings
  string                test_name;
  string                case_dir;
  string                dump_path;
  int                   seed;
  int                   num_events;
  int                   member_latency      [NumMembers];
  int                   cascade_window;
  int                   stall_permille;
  int                   topn_stall_permille [NumMembers];
  bit            [ 5:0] sat_policy          [NumMembers];
  bit            [ 5:0] link_enable         [NumMembers];
  bit                   discard_expected    [NumMembers];
  bit                   saturated_traffic;
  bit                   sync_running;
  longint               cycle_limit;
  bit            [15:0] first_event;
  longint               first_start;
  longint               run_start;
  int                   bank_variant;
  int                   phi_step;
  bit                   reset_seen;
  longint               cycle;

  // Record port of each member, for the chain check and the latency
  ym_beat_t             chain_beats         [NumMembers] [       $];
  bit                   offer_noted         [NumMembers];
  longint               offer_cycle         [NumMembers];
  bit                   check_offer;
  int                   offers_checked;

  // Top-N port of each member
  ym_topn_beat_t        topn_beats          [NumMembers] [       $];
  bit                   topn_prev_valid     [NumMembers];
  bit                   topn_prev_ready     [NumMembers];
  bit                   topn_prev_last      [NumMembers];
  ym_topn_beat_t        topn_prev_data      [NumMembers];
  bit                   topn_offer_noted    [NumMembers];
  longint               topn_offer_cycle    [NumMembers];
  int                   topn_seen           [NumMembers];
  int                   topn_cut            [NumMembers];
  int                   topn_dropped        [NumMembers];
  int                   topn_empty          [NumMembers];
  int                   topn_entries        [NumMembers];
  int                   topn_offers_checked;
  ym_topn_plan_e        topn_plan           [NumMembers] [int];
  int                   topn_full_seen      [NumMembers];
  int                   topn_none_seen      [NumMembers];

  // Partial landings predicted from L and W
  bit                   check_arrival;
  longint               arrival_offset      [NumMembers];
  bit                   late_member         [NumMembers];
  int                   late_arrivals       [NumMembers];
  int                   planned_early;
  int                   planned_inside;
  int                   planned_late;

  int                   cover_count         [  NumCover];
  int                   errors;

  // APB master of each member
  ym_apb_request        apb_queue           [NumMembers] [       $];
  ym_apb_request        apb_current         [NumMembers];
  int                   apb_state           [NumMembers];

  initial begin
    clk = 0;
    #2;
    forever #1 clk = ~clk;
  end

  function automatic void error(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Model transfer due on a member's cascade output in the given cycle
  function automatic ym_casc_bits_t due_transfer(ym_model handle, longint when);
    foreach (handle.cascade_out[index]) begin
      if (handle.cascade_out[index].cycle == when) return handle.cascade_out[index].value;
      if (handle.cascade_out[index].cycle > when) break;
    end
    return '0;
  endfunction

  // Sample, check and drive, once per edge
  always @(posedge clk) begin
    ym_sample_t            sample;
    ym_apb_expect_t        expect_apb;
    ym_casc_bits_t         model_out      [NumMembers];
    ym_casc_bits_t         wired;
    ym_cascade_t           wired_transfer;
    ym_casc_bits_t         replay;
    bit                    valid;
    bit             [63:0] data;
    bit                    last;
    bit                    user;
    int                    board_errors;

    cycle++;
    for (int member = 0; member < NumMembers; member++) begin
      model_out[member] = due_transfer(model[member], cycle);
    end

    for (int member = 0; member < NumMembers; member++) begin
      sample.rst_n = rst_ni === 1'b1;
      sample.slot_sync = slot_sync_i === 1'b1;
      sample.tvalid = link_tvalid_i[member];
      sample.tlast = link_tlast_i[member];
      sample.tuser = link_tuser_i[member];
      sample.tdata = link_tdata_i[member];
      sample.psel = psel_i[member];
      sample.penable = penable_i[member];
      sample.pwrite = pwrite_i[member];
      sample.paddr = paddr_i[member];
      sample.pwdata = pwdata_i[member];
      sample.pstrb = pstrb_i[member];
      sample.rec_done = rec_tvalid_o[member] === 1'b1 && rec_tready_i[member] &&
          rec_tlast_o[member] === 1'b1;
      sample.topn_done = topn_tvalid_o[member] === 1'b1 && topn_tready_i[member] &&
          topn_tlast_o[member] === 1'b1;

      // The model chain runs on its own transfers, through the same hop faults
      sample.cascade = '0;
      if (member > 0) begin
        sample.cascade = model_hop[member].pass(cycle, model_out[member-1]);
        wired = rtl_hop[member].pass(cycle, cascade_o[member-1]);

        // Only a transfer is compared, since the fields are unknown between transfers
        wired_transfer = ym_cascade_t'(wired);
        if (!model[member].in_reset && (cascade_i[member].valid !== wired_transfer.valid ||
                                        (wired_transfer.valid && cascade_i[member] !== wired)))
          error($sformatf(
                "member %0d cascade_i %h, hop should give %h", member, cascade_i[member], wired));
      end
      expect_apb = model[member].step(sample);
      if (model[member].cycle != cycle) error($sformatf("member %0d model out of step", member));

      board_errors = board[member].errors + topn_errors[member].errors;
      if (model[member].in_reset) begin
        if (reset_seen && (link_tready_o[member] !== '0 || pready_o[member] !== 1'b0 ||
                           rec_tvalid_o[member] !== 1'b0 || cascade_o[member].valid !== 1'b0 ||
                           topn_tvalid_o[member] !== 1'b0 || irq_o[member] !== 1'b0))
          board[member].error("outputs not low in reset");
        board[member].restart();
        topn_board[member].restart();
        restart_topn(member);
      end else begin
        if (link_tready_o[member] !== '1) board[member].error("link_tready_o low out of reset");
        if (rec_tvalid_o[member] === 1'bx || cascade_o[member].valid === 1'bx ||
            topn_tvalid_o[member] === 1'bx)
          board[member].error("valid is unknown");
        if (expect_apb.wait_state) begin
          if (pready_o[member] !== 1'b0)
            board[member].error(
                "pready_o high in the first access cycle of a transfer begun in reset");
        end else if (pready_o[member] !== 1'b1) begin
          board[member].error(
              expect_apb.access ? "pready_o low in an access phase" : "pready_o low out of reset");
        end
        if (expect_apb.access && !expect_apb.wait_state) begin
          if (expect_apb.check_err && pslverr_o[member] !== expect_apb.err)
            board[member].error($sformatf(
                                "pslverr_o %b at 0x%03h, expected %b",
                                pslverr_o[member],
                                paddr_i[member],
                                expect_apb.err
                                ));
          if (expect_apb.check_rdata && !pwrite_i[member] && prdata_o[member] !== expect_apb.rdata)
            board[member].error($sformatf(
                                "prdata_o 0x%08h at 0x%03h, expected 0x%08h",
                                prdata_o[member],
                                paddr_i[member],
                                expect_apb.rdata
                                ));
        end
        board[member].record_port(rec_tvalid_o[member] === 1'b1, rec_tready_i[member],
                                  rec_tdata_o[member], rec_tlast_o[member] === 1'b1);
        board[member].cascade_port(cascade_o[member]);
        topn_board[member].port(topn_tvalid_o[member] === 1'b1, topn_tready_i[member],
                                topn_tdata_o[member], topn_tlast_o[member] === 1'b1);
        watch_records(member);
        watch_topn(member);
        if (member > 0) watch_arrival(member);
        if (cascade_o[member].valid === 1'b1) chain.add_transfer(member, cascade_o[member]);
      end
      if (board[member].errors + topn_errors[member].errors > board_errors)
        $display("tb_chain: member %0d reported the error above", member);
      for (int point = 0; point < NumCover; point++) begin
        if (model[member].cover_now[point]) cover_count[point]++;
      end
    end

    // Slot sync, shared by every member
    slot_sync_i <= sync_running && cycle + 1 >= SyncBase &&
        (cycle + 1 - SyncBase) % SlotCycles == 0;

    for (int member = 0; member < NumMembers; member++) begin
      // Link transmitters
      for (int link = 0; link < NumLinks; link++) begin
        tx[member][link].drive(cycle + 1, valid, data, last, user);
        link_tvalid_i[member][link] <= valid;
        link_tdata_i[member][link]  <= data;
        link_tlast_i[member][link]  <= last;
        link_tuser_i[member][link]  <= user;
      end

      // Delayed partials on the hop into the member
      hop_replay_valid[member] <= rtl_hop[member].replay_due(cycle + 1, replay);
      hop_replay_value[member] <= replay;

      // Record consumer
      rec_tready_i[member] <= stall_random[member].range(0, 999) >= stall_permille;
      topn_tready_i[member] <= topn_random[member].range(0, 999) >= topn_stall_permille[member];

      // APB master
      if (apb_state[member] == 2 && pready_o[member] === 1'b1) begin
        apb_current[member].rdata = prdata_o[member];
        apb_current[member].err = pslverr_o[member] === 1'b1;
        apb_current[member].done = 1;
        apb_state[member] = 0;
        psel_i[member] <= 1'b0;
        penable_i[member] <= 1'b0;
      end
      if (apb_state[member] == 1) begin
        penable_i[member] <= 1'b1;
        apb_state[member] = 2;
      end else if (apb_state[member] == 0 && apb_queue[member].size() > 0) begin
        apb_current[member] = apb_queue[member].pop_front();
        psel_i[member] <= 1'b1;
        penable_i[member] <= 1'b0;
        pwrite_i[member] <= apb_current[member].write;
        paddr_i[member] <= apb_current[member].addr;
        pwdata_i[member] <= apb_current[member].data;
        pstrb_i[member] <= apb_current[member].strb;
        apb_state[member] = 1;
      end
    end

    if (cycle > cycle_limit) begin
      $display("FAIL tb_chain %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "tb_chain: test hung");
    end
  end

  // Collect whole records for the chain check, and time their first offer
  function automatic void watch_records(int member);
    if (rec_tvalid_o[member] === 1'b1 && !offer_noted[member]) begin
      offer_noted[member] = 1;
      offer_cycle[member] = cycle;
    end
    if (rec_tvalid_o[member] !== 1'b1 || rec_tready_i[member] !== 1'b1) return;
    chain_beats[member].push_back(rec_tdata_o[member]);
    if (rec_tlast_o[member] !== 1'b1) return;
    chain.add_record(member, chain_beats[member]);
    topn_board[member].check_main(chain_beats[member]);
    if (check_offer) begin
      longint due = run_start + longint'(SlotCycles) * chain_beats[member][0][31:16] +
          member_latency[member];
      offers_checked++;
      if (offer_cycle[member] != due)
        error($sformatf(
              "member %0d record of slot %0d first offered at %0d, expected %0d (L = %0d)",
              member,
              chain_beats[member][0][31:16],
              offer_cycle[member],
              due,
              member_latency[member]
              ));
    end
    chain_beats[member].delete();
    offer_noted[member] = 0;
  endfunction

  function automatic void restart_topn(int member);
    topn_beats[member].delete();
    topn_prev_valid[member]  = 0;
    topn_prev_ready[member]  = 0;
    topn_prev_last[member]   = 0;
    topn_prev_data[member]   = '0;
    topn_offer_noted[member] = 0;
  endfunction

  // Check the top-N handshake, then dump each whole record beside the main records
  function automatic void watch_topn(int member);
    bit valid = topn_tvalid_o[member] === 1'b1;
    bit ready = topn_tready_i[member] === 1'b1;
    bit last = topn_tlast_o[member] === 1'b1;
    ym_topn_beat_t data = topn_tdata_o[member];

    // Hold the beat until accepted, and keep tvalid up between the beats of a record
    if (topn_prev_valid[member] && !topn_prev_ready[member] &&
        (!valid || data !== topn_prev_data[member] || last != topn_prev_last[member]))
      error($sformatf("member %0d top-N beat changed or withdrawn before it was accepted", member));
    if (topn_prev_valid[member] && topn_prev_ready[member] && !topn_prev_last[member] && !valid)
      error($sformatf("member %0d topn_tvalid_o dropped within a record", member));
    if (valid && $isunknown(data))
      error($sformatf("member %0d top-N beat %h has unknown bits", member, data));
    topn_prev_valid[member] = valid;
    topn_prev_ready[member] = ready;
    topn_prev_last[member]  = last;
    topn_prev_data[member]  = data;

    if (valid && !topn_offer_noted[member]) begin
      topn_offer_noted[member] = 1;
      topn_offer_cycle[member] = cycle;
    end
    if (!valid || !ready) return;
    topn_beats[member].push_back(data);
    if (!last) begin
      if (topn_beats[member].size() >= TopnBeats) begin
        error($sformatf(
              "member %0d top-N record of slot %0d runs past %0d beats",
              member,
              topn_beats[member][0][31:16],
              TopnBeats
              ));
        restart_topn(member);
      end
      return;
    end
    finish_topn(member);
  endfunction

  function automatic void finish_topn(int member);
    ym_topn_beat_t beats[$] = topn_beats[member];
    ym_topn_beat_t trailer = beats[$];
    int slot = beats[0][31:16];

    // Write the record with its member, so that the checker pairs it with the main record
    if (board[member].dump_fd != 0) begin
      $fwrite(board[member].dump_fd, "T %0d %0d %0d\n", slot, beats.size(), member);
      foreach (beats[index]) $fwrite(board[member].dump_fd, "%h\n", beats[index]);
    end

    topn_seen[member]++;
    if (trailer[32]) topn_cut[member]++;
    if (beats.size() > 1) begin
      if (beats[0][33]) topn_empty[member]++;
      topn_dropped[member] += beats[0][55:48];
      topn_entries[member] += beats[0][40:36];
    end
    if (saturated_traffic) check_saturated_topn(member, beats);

    // First offer at release time, L - 74 after the slot start, with the consumer always ready
    if (check_offer) begin
      longint due = run_start + longint'(SlotCycles) * slot + member_latency[member] - TopnLead;
      topn_offers_checked++;
      if (topn_offer_cycle[member] != due)
        error($sformatf(
              "member %0d top-N record of slot %0d first offered at %0d, expected %0d (L - %0d)",
              member,
              slot,
              topn_offer_cycle[member],
              due,
              TopnLead
              ));
    end
    restart_topn(member);
  endfunction

  // Saturated objects fill the list with full-scale candidates wherever a track link is kept
  function automatic void check_saturated_topn(int member, ym_topn_beat_t beats[$]);
    int run_slot = int'((run_start - first_start) / SlotCycles) + int'(beats[0][31:16]);
    int entries = beats[0][40:36];
    ym_topn_plan_e plan;
    if (!topn_plan[member].exists(run_slot)) begin
      error($sformatf("member %0d top-N record of slot %0d was not planned", member, run_slot));
      return;
    end
    plan = topn_plan[member][run_slot];
    if (plan == TopnAny) return;
    if (beats.size() != TopnBeats || beats[$][32] || beats[0][32] !== 1'b1 || beats[0][33]) begin
      error($sformatf(
            "member %0d top-N record of slot %0d: %0d beats, truncated %b, locked %b, empty %b",
            member,
            run_slot,
            beats.size(),
            beats[$][32],
            beats[0][32],
            beats[0][33]
            ));
      return;
    end
    if (plan == TopnNone) begin
      if (entries != 0)
        error($sformatf(
              "member %0d top-N record of slot %0d lists %0d entries, expected none",
              member,
              run_slot,
              entries
              ));
      else topn_none_seen[member]++;
      return;
    end
    if (entries != TopnEntries) begin
      error($sformatf(
            "member %0d top-N record of slot %0d lists %0d entries, expected %0d",
            member,
            run_slot,
            entries,
            TopnEntries
            ));
      return;
    end
    for (int entry = 1; entry <= TopnEntries; entry++) begin
      if (beats[entry][13:0] != PtSaturated || beats[entry][53] !== 1'b1) begin
        error($sformatf(
              "member %0d top-N record of slot %0d entry %0d has pt %0d and sat %b, expected %0d and 1",
              member,
              run_slot,
              entry - 1,
              beats[entry][13:0],
              beats[entry][53],
              PtSaturated
              ));
        return;
      end
    end
    topn_full_seen[member]++;
  endfunction

  // Time each partial on a member's cascade input against its predicted landing
  function automatic void watch_arrival(int member);
    int slot;
    longint offset;
    if (!check_arrival || cascade_i[member].valid !== 1'b1) return;
    slot   = int'(16'(cascade_i[member].event_num - first_event));
    offset = cycle - slot_start(slot);
    if (offset != arrival_offset[member])
      error($sformatf(
            "member %0d partial of slot %0d arrived %0d cycles after the slot start, expected %0d",
            member,
            slot,
            offset,
            arrival_offset[member]
            ));
    if (late_member[member]) late_arrivals[member]++;
  endfunction

  // Test thread helpers, run on the falling edge

  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic apb_access(int member, bit write, bit [11:0] addr, bit [31:0] data,
                            output bit [31:0] rdata, output bit err);
    ym_apb_request request = new();
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.strb  = write ? 4'hF : 4'h0;
    request.done  = 0;
    apb_queue[member].push_back(request);
    while (!request.done) @(negedge clk);
    rdata = request.rdata;
    err   = request.err;
  endtask

  task automatic apb_write(int member, bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit err;
    apb_access(member, 1, addr, data, rdata, err);
    if (err != expect_err)
      error($sformatf(
            "member %0d write 0x%08h to 0x%03h returned pslverr %b", member, data, addr, err));
  endtask

  task automatic apb_read(int member, bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb_access(member, 0, addr, 0, rdata, err);
  endtask

  function automatic bit [31:0] weight_word(int index, int variant);
    bit [31:0] word;
    for (int zone = 0; zone < 4; zone++) begin
      int value = (index * (zone + 3) + 37 * zone + 11 * variant + 5 * variant * zone) % 176;
      word[8*zone+:8] = 8'(value);
    end
    return word;
  endfunction

  // Banked settings: the cuts of the random traffic, or no cut and unit weights
  task automatic write_bank(int member);
    if (bank_variant == 0) begin
      apb_write(member, AddrTrkCut, {1'b0, 11'd1800, 1'b0, 3'd1, 2'b0, 14'd4});
      apb_write(member, AddrCluCut, {1'b0, 11'd1900, 1'b0, 3'd0, 2'b0, 14'd4});
      apb_write(member, AddrMuCut, {1'b0, 11'd1700, 1'b0, 3'd1, 2'b0, 14'd8});
      apb_write(member, AddrZ0Range, {6'b0, 10'd400, 6'b0, 10'(-400)});
      apb_write(member, AddrLinkDr2, 1024);
      apb_write(member, AddrEnergyMargin, 400);
      apb_write(member, AddrMuonDr2, 256);
      apb_write(member, AddrPvDz, chain.settings[member].pv_dz);
      apb_write(member, AddrConeDr2, 16384);
      apb_write(member, AddrMinDr2, 16);
      apb_write(member, AddrZoneEta01, {5'b0, 11'd1000, 5'b0, 11'd500});
      apb_write(member, AddrZoneEta2, 1500);
      apb_write(member, AddrLogOffset, 200);
    end
    if (test_name == "chain_clean") begin
      apb_write(member, 12'h13C, chain.settings[member].ht_jet_pt);
      apb_write(member, 12'h144, chain.settings[member].ht_jet_eta);
    end
    if (test_name == "chain_saturated") begin
      apb_write(member, 12'h164, chain.settings[member].tau_signal_dr2);
      apb_write(member, 12'h168, chain.settings[member].tau_pi0_pt);
      apb_write(member, 12'h16C, chain.settings[member].tau_iso_rel);
    end
    for (int index = 0; index < 256; index++) begin
      bit [31:0] word = bank_variant == 0 ? weight_word(index, member) : 32'h8080_8080;
      apb_write(member, 12'(AddrWtable + 4 * index), word);
    end
  endtask

  task automatic wait_pending_clear(int member);
    bit [31:0] rdata;
    do apb_read(member, AddrStatus, rdata); while (rdata[4]);
  endtask

  // Static settings and both banks of one member
  task automatic configure(int member);
    bit [31:0] rdata;
    apb_write(member, AddrLatency, member_latency[member]);
    apb_write(member, AddrChainPos, member);
    apb_write(member, AddrCascadeWindow, cascade_window);
    apb_write(member, AddrSatPolicy, sat_policy[member]);
    apb_write(member, AddrLinkEnable, link_enable[member]);
    apb_write(member, AddrDefaultZ0, 10'(-7));
    apb_write(member, AddrIrqStatus, 32'h3F);
    apb_read(member, AddrChainPos, rdata);
    apb_read(member, AddrCascadeWindow, rdata);
    write_bank(member);
    apb_write(member, AddrCommit, first_event);
    wait_pending_clear(member);
    write_bank(member);
  endtask

  task automatic configure_all();
    for (int member = 0; member < NumMembers; member++) begin
      fork
        automatic int index = member;
        configure(index);
      join_none
    end
    wait fork;
  endtask

  // Enable every member in the same slot and return the first slot start
  task automatic enable_all();
    longint sync;
    wait_cycle(cycle + 1);
    sync = SyncBase + SlotCycles * ((cycle - SyncBase) / SlotCycles + 1);
    wait_cycle(sync + 20);
    for (int member = 0; member < NumMembers; member++) begin
      fork
        automatic int index = member;
        apb_write(index, AddrCtrl, 1);
      join_none
    end
    wait fork;
    run_start = sync + SlotCycles;
    if (first_start == 0) first_start = run_start;
    $display("tb_chain: every member enabled, slots start at cycle %0d", run_start);
  endtask

  task automatic enable_member(int member);
    longint sync;
    wait_cycle(cycle + 1);
    sync = SyncBase + SlotCycles * ((cycle - SyncBase) / SlotCycles + 1);
    wait_cycle(sync + 20);
    apb_write(member, AddrCtrl, 1);
    $display("tb_chain: member %0d enabled again, slots start at cycle %0d", member,
             sync + SlotCycles);
  endtask

  function automatic longint slot_start(int slot);
    return first_start + longint'(SlotCycles) * slot;
  endfunction

  function automatic bit [15:0] event_of(int slot);
    return first_event + 16'(slot);
  endfunction

  // Objects at full scale, with tracks, clusters and muons far apart in eta, and most of them
  // pointing the same way so that the sums grow. Only the first tracks of link 1 sit among the
  // clusters when the objects point one way, so that they link to clusters of which about half
  // carry em and become electron seeds.
  function automatic void saturated_objects(int member, int slot, int link,
                                            ref bit [63:0] objects[$]);
    int count, direction, eta_center;
    ym_random draw = plan_random[member];
    objects.delete();
    count = link == LinkVtx ? 1 : model[member].link_cap(link);
    if (slot % 7 == 6 && link != LinkVtx) count = draw.range(0, count);
    direction  = (slot % 5) * 1024;
    eta_center = link < LinkClu0 ? -1200 : (link < LinkMu ? 1200 : 0);
    for (int index = 0; index < count; index++) begin
      bit [63:0] word = '0;
      int phi = slot % 5 == 4 ? draw.range(0, 4095) : direction + draw.range(-3, 3);
      bit among_clusters = link == LinkTrk1 && index < ElectronTracks && slot % 5 != 4;
      word[13:0]  = PtSaturated;
      word[25:14] = 12'((among_clusters ? 1200 : eta_center) + draw.range(-100, 100));
      word[37:26] = 12'(phi);
      word[47:38] = 10'(link == LinkVtx ? 0 : draw.range(-30, 30));
      word[48]    = 1'(draw.range(0, 1));
      word[51:49] = 3'(draw.range(0, 7));
      if (link == LinkClu0 || link == LinkClu1) word[52] = 1'(draw.range(0, 1));
      objects.push_back(word);
    end
  endfunction

  // Vertex frames of the vertex test in its first run, where only the planned ones lack a vertex
  function automatic ym_vertex_e vertex_plan(int slot, int member);
    if (test_name != "chain_vtx_missing" || slot >= num_events) return VertexSent;
    case (slot % 16)
      1, 9: if (member == 3) return VertexSilent;
      3: if (member == 0) return VertexSilent;
      5: if (member == 7) return VertexEmpty;
      6: if (member == 2 || member == 5) return VertexSilent;
      7: begin
        if (member == 6) return VertexEmpty;
        if (member == 1) return VertexSilent;
      end
      11: if (member == 0) return VertexEmpty;
      13: if (member == 1 || member == 4) return VertexSilent;
      14: if (member == 5) return VertexSilent;
      default: ;
    endcase
    return VertexSent;
  endfunction

  // Give the vertex test a vertex wherever none is planned missing
  function automatic void vertex_frame(int slot, int member, ref bit [63:0] objects[$],
                                       ref ym_frame_plan_t plan);
    ym_vertex_e vertex = vertex_plan(slot, member);
    if (test_name != "chain_vtx_missing") return;
    case (vertex)
      VertexSilent: begin
        plan.fault = FrameSilent;
        $display("tb_chain: slot %0d vertex link of member %0d silent", slot, member);
      end
      VertexEmpty: begin
        objects.delete();
        $display("tb_chain: slot %0d vertex frame of member %0d empty", slot, member);
      end
      default: if (objects.size() == 0) objects.push_back(64'(3) << 49);
    endcase
  endfunction

  // Give a saturated slot no top-N entry where every link drops saturated objects, and sixteen at
  // full scale where a track link keeps all of its 32
  function automatic ym_topn_plan_e saturated_plan(int member, int slot);
    if (sat_policy[member] == 6'h3F) return TopnNone;
    if (slot % 7 == 6) return TopnAny;
    if (!sat_policy[member][LinkTrk0] || !sat_policy[member][LinkTrk1]) return TopnFull;
    return TopnAny;
  endfunction

  // Queue the frames of one slot on every member's links
  task automatic send_slot(int slot);
    longint start = slot_start(slot);
    bit [63:0] objects[$];
    ym_frame_plan_t plan;
    plan_hops(slot);
    for (int member = 0; member < NumMembers; member++) begin
      int case_index = (slot + 11 * member) % cases.num_events;
      int phi_offset = 512 * member + ((slot + 11 * member) / cases.num_events) * phi_step;
      for (int link = 0; link < NumLinks; link++) begin
        plan.skew  = plan_random[member].range(0, 31);
        plan.fault = FrameNormal;
        plan.param = 0;
        plan.gap   = 0;
        if (saturated_traffic) saturated_objects(member, slot, link, objects);
        else cases.objects(case_index, link, phi_offset, objects);
        if (link == LinkVtx) begin
          if (saturated_traffic) topn_plan[member][slot] = saturated_plan(member, slot);
          vertex_frame(slot, member, objects, plan);
          chain.expect_vtx(
              event_of(slot), member,
              !link_enable[member][LinkVtx] || plan.fault == FrameSilent || objects.size() == 0);
        end
        tx[member][link].send_frame(3'(link), event_of(slot), objects, start + plan.skew, plan);
      end
    end
  endtask

  // Plan a fault on the hop into a member, in both chains
  function automatic void plan_hop(int slot, int member, ym_hop_action_e action, int delay);
    bit [15:0] number = event_of(slot);
    rtl_hop[member].plan(number, action, delay);
    model_hop[member].plan(number, action, delay);
    hop_action[member][number[5:0]] = action;
    hop_event[member][number[5:0]]  = number;
  endfunction

  // The partial never reaches the member, which closes its window without it
  function automatic void lose_partial(int slot, int member);
    $display("tb_chain: slot %0d partial into member %0d lost", slot, member);
    plan_hop(slot, member, HopDrop, 0);
    chain.expect_break(event_of(slot), member);
  endfunction

  // The partial arrives the given number of cycles after the member's window closes. A clean
  // chain brings it at C + 2k, and the window closes at C + W + 3k.
  function automatic void delay_partial(int slot, int member, int past_close);
    $display("tb_chain: slot %0d partial into member %0d at %0d cycles after the close", slot,
             member, past_close);
    plan_hop(slot, member, HopDelay, cascade_window + member + past_close);
    if (past_close > 0) begin
      chain.expect_break(event_of(slot), member);
      discard_expected[member] = 1;
    end
  endfunction

  function automatic void flag_partial(int slot, int member);
    $display("tb_chain: slot %0d partial into member %0d marked incomplete", slot, member);
    plan_hop(slot, member, HopIncomplete, 0);
    chain.expect_flag(event_of(slot), member);
  endfunction

  // One fault of any kind on the hop into any member
  function automatic void random_fault(int slot);
    int member = test_random.range(1, NumMembers - 1);
    case (test_random.range(
        0, 3
    ))
      0: lose_partial(slot, member);
      1: delay_partial(slot, member, test_random.range(0, 4));
      2: flag_partial(slot, member);
      default: delay_partial(slot, member, 0);
    endcase
  endfunction

  // Faults of each test, planned when the slot's frames are queued
  function automatic void plan_hops(int slot);
    // Restart the chain at every member whose partial comes after the close
    for (int member = 1; member < NumMembers; member++) begin
      if (late_member[member]) chain.expect_break(event_of(slot), member);
    end

    case (test_name)
      "chain_faults":
      case (slot)
        6: lose_partial(slot, 3);
        10: delay_partial(slot, 5, 3);
        14: flag_partial(slot, 2);
        18: lose_partial(slot, 1);
        22: lose_partial(slot, 7);
        26: delay_partial(slot, 1, 1);
        27: delay_partial(slot, 3, 0);
        44: delay_partial(slot, 7, 2);
        50: flag_partial(slot, 6);
        58: begin
          flag_partial(slot, 2);
          lose_partial(slot, 5);
        end
        default: if (slot >= 64 && slot < num_events - 4 && slot % 3 == 0) random_fault(slot);
      endcase
      "chain_vtx_missing":
      if (slot < num_events - 4)
        case (slot % 16)
          5: delay_partial(slot, 7, 0);
          9: delay_partial(slot, 5, 2);
          13: lose_partial(slot, 4);
          14: delay_partial(slot, 5, 1);
          default: ;
        endcase
      "chain_latency":
      case (slot % 3)
        0: delay_partial(slot, NumMembers - 1, 0);
        1: lose_partial(slot, NumMembers - 1);
        default: ;
      endcase
      default: ;
    endcase
  endfunction

  // Disable one member for several slots, then bring it back once it is idle
  task automatic pause_member(int member, int slot);
    bit [31:0] rdata;
    wait_cycle(slot_start(slot) + 10);
    apb_write(member, AddrCtrl, 0);
    $display("tb_chain: member %0d disabled in slot %0d", member, slot);
    do apb_read(member, AddrStatus, rdata); while (rdata[2] || rdata[0]);
    apb_write(member, AddrCascadeWindow, cascade_window);
    enable_member(member);
  endtask

  // Disable one member for a few slots and enable it again while it is still busy, so that its
  // timer and lock carry on
  task automatic skip_member(int member, int slot, int skipped);
    wait_cycle(slot_start(slot) + 10);
    apb_write(member, AddrCtrl, 0);
    wait_cycle(slot_start(slot + skipped) + 10);
    apb_write(member, AddrCtrl, 1);
    $display("tb_chain: member %0d skipped slots %0d to %0d", member, slot + 1, slot + skipped);
  endtask

  task automatic run_slots(int first, int count);
    for (int slot = first; slot < first + count; slot++) begin
      wait_cycle(slot_start(slot) - 24);
      send_slot(slot);
      if (test_name == "chain_faults" && slot == 30) begin
        discard_expected[4] = 1;
        fork
          automatic int paused = slot;
          pause_member(4, paused);
        join_none
      end
      if (test_name == "chain_faults" && slot == 52) begin
        discard_expected[2] = 1;
        fork
          automatic int skipped = slot;
          skip_member(2, skipped, 2);
        join_none
      end
      if ((slot - first) % 16 == 15) report_progress(slot);
    end

    // Disable every member in the last slot and refuse a static write while busy
    wait_cycle(slot_start(first + count - 1) + 10);
    for (int member = 0; member < NumMembers; member++) begin
      fork
        automatic int index = member;
        begin
          apb_write(index, AddrCtrl, 0);
          apb_write(index, AddrTimeout, 16, 1);
        end
      join_none
    end
    wait fork;
  endtask

  function automatic void report_progress(int slot);
    int records = 0;
    int board_errors = 0;
    for (int member = 0; member < NumMembers; member++) begin
      records += board[member].records_seen;
      board_errors += board[member].errors;
    end
    $display("tb_chain: slot %0d queued, %0d records checked, %0d errors at cycle %0d", slot,
             records, board_errors + errors + chain.errors, cycle);
  endfunction

  // Let every owed record leave, then compare a member's counters
  task automatic drain(int member);
    bit [31:0] rdata;
    longint limit = cycle + member_latency[member] + 8 * SlotCycles + 600;

    // Allow the last top-N records, which are never cut, to leave through a stalling consumer
    limit += longint'(NumTopnBuffers * TopnBeats * 4000 / (1000 - topn_stall_permille[member]));
    while ((model[member].records.size() > 0 || model[member].topn_records.size() > 0) &&
           cycle < limit)
      @(negedge clk);
    wait_cycle(cycle + 200);
    apb_read(member, AddrStatus, rdata);
    if (rdata[2] || rdata[0])
      board[member].error(
          $sformatf("member %0d STATUS 0x%0h after the last record, expected idle", member, rdata));
    check_counter(member, AddrSlotCount, int'(16'(model[member].slot)), "SLOT_COUNT");
    check_counter(member, 12'h064, 0, "WATCHDOG_COUNT");
    check_counter(member, 12'h054, model[member].sync_errors, "SYNC_ERRORS");
    check_counter(member, 12'h05C, board[member].cuts_since_reset, "RECORD_CUTS");
    check_counter(member, 12'h058, board[member].drops_since_reset, "RECORD_DROPS");
    check_counter(member, 12'h060, model[member].cascade_discards, "CASCADE_DISCARDS");
    check_counter(member, AddrTopnCuts, topn_board[member].cuts_since_reset, "TOPN_CUTS");
    check_counter(member, AddrTopnDrops, topn_board[member].drops_since_reset, "TOPN_DROPS");
    if (board[member].cuts_since_reset == 0 && board[member].drops_since_reset == 0) begin
      for (int link = 0; link < NumLinks; link++) begin
        longint total = 0;
        bit saturated = 0;
        for (int reason = 0; reason < NumReasons; reason++) begin
          if (reason == ReasonGarbage || reason == ReasonSilent) continue;
          apb_read(member, 12'(12'h400 + 64 * link + 4 * reason), rdata);
          total += rdata;
          if (rdata == 16'hFFFF) saturated = 1;
        end
        if (!saturated && total != board[member].dropped_sum[link])
          board[member].error($sformatf(
                              "member %0d link %0d DROPS counters add up to %0d, records dropped %0d",
                              member,
                              link,
                              total,
                              board[member].dropped_sum[link]
                              ));
      end
    end
  endtask

  task automatic drain_all();
    for (int member = 0; member < NumMembers; member++) begin
      fork
        automatic int index = member;
        drain(index);
      join_none
    end
    wait fork;
  endtask

  task automatic check_counter(int member, bit [11:0] addr, int expected, string name);
    bit [31:0] rdata;
    apb_read(member, addr, rdata);
    if (rdata != expected)
      board[member].error($sformatf(
                          "member %0d %s is %0d, expected %0d", member, name, rdata, expected));
  endtask

  // Discards are expected only where a partial was late or its member was stopped
  task automatic check_discards(int member, bit expected);
    bit [31:0] rdata;
    apb_read(member, 12'h060, rdata);
    $display("tb_chain: member %0d CASCADE_DISCARDS = %0d", member, rdata);

    // Expect every late partial discarded at the next event, except the last one, which stays
    // held while the timer is stopped
    if (late_arrivals[member] > 0 && rdata != late_arrivals[member] - 1)
      error($sformatf(
            "member %0d CASCADE_DISCARDS %0d after %0d late partials, expected %0d",
            member,
            rdata,
            late_arrivals[member],
            late_arrivals[member] - 1
            ));
    if ((rdata != 0) != expected)
      error($sformatf(
            "member %0d CASCADE_DISCARDS %0d where %0s expected",
            member,
            rdata,
            expected ? "some were" : "none was"
            ));
  endtask

  function automatic void set_latency(int value);
    foreach (member_latency[member]) member_latency[member] = value;
  endfunction

  function automatic string latency_text();
    string text = $sformatf("%0d", member_latency[0]);
    bit same = 1;
    foreach (member_latency[member]) if (member_latency[member] != member_latency[0]) same = 0;
    if (same) return text;
    for (int member = 1; member < NumMembers; member++) begin
      text = {text, $sformatf(", %0d", member_latency[member])};
    end
    return text;
  endfunction

  // Predict where each partial lands against the next member's window, from L and W alone.
  // A plan that lands a partial more than a slot from its window is refused, because the hold
  // register is settled at every event and the chain check would no longer hold.
  function automatic void plan_arrivals();
    longint forward = 0;
    for (int member = 0; member < NumMembers; member++) begin
      longint open = longint'(member_latency[member]) - longint'(PipeDepth) +
          longint'(OffLocalSums);
      longint close = open + longint'(cascade_window) + longint'(3 * member);
      longint arrival = forward;
      arrival_offset[member] = arrival;
      late_member[member] = 0;

      // Start from the head's local sums
      if (member == 0) begin
        forward = open + longint'(HopLatency);
        continue;
      end

      // Hold an early partial until the window opens, merge one inside it, close included, and
      // leave a late one out, to be discarded at the next event
      if (arrival < open) begin
        if (arrival < open - longint'(SlotCycles))
          error($sformatf("member %0d: partial planned more than a slot before its window", member
                ));
        planned_early++;
        forward = open + longint'(HopLatency);
        $display("tb_chain: member %0d at L = %0d takes its partial at open - %0d", member,
                 member_latency[member], open - arrival);
      end else if (arrival <= close) begin
        planned_inside++;
        forward = arrival + longint'(HopLatency);
        $display(
            "tb_chain: member %0d at L = %0d takes its partial at open + %0d, close at open + %0d",
            member, member_latency[member], arrival - open, close - open);
      end else begin
        if (arrival >= open + longint'(SlotCycles))
          error($sformatf("member %0d: partial planned more than a slot after its window", member));
        planned_late++;
        forward = close + longint'(HopLatency);
        late_member[member] = 1;
        discard_expected[member] = 1;
        $display("tb_chain: member %0d at L = %0d takes its partial at close + %0d, too late",
                 member, member_latency[member], arrival - close);
      end
    end
  endfunction

  task automatic set_defaults();
    num_events = 300;
    set_latency(LatencyDefault);
    cascade_window = CascadeWindowDefault;
    stall_permille = 100;
    foreach (topn_stall_permille[member]) topn_stall_permille[member] = 200;
    phi_step = 409;
    bank_variant = 0;
    saturated_traffic = 0;
    check_offer = 0;
    check_arrival = 0;
    case_dir = "dv/tests/cases";
    foreach (sat_policy[member]) begin
      sat_policy[member] = '0;
      link_enable[member] = '1;
      discard_expected[member] = 0;
    end
    case (test_name)
      "chain_clean": first_event = 16'hFFD0;
      "chain_saturated": begin
        num_events = 80;
        bank_variant = 1;
        saturated_traffic = 1;
      end
      "chain_faults": begin
        num_events = 128;
        cascade_window = 24;
      end
      "chain_latency": begin
        num_events = 60;
        set_latency(LatencyMin);
        cascade_window = CascadeWindowMax;
        stall_permille = 0;
        foreach (topn_stall_permille[member]) topn_stall_permille[member] = 0;
        check_offer = 1;
      end
      "chain_vtx_missing": num_events = 64;
      "chain_topn_stall": begin
        num_events = 64;
        topn_stall_permille = TopnStallRamp;
      end
      "chain_mixed_latency": begin
        num_events = 48;
        member_latency = '{352, 418, 398, 423, 425, 487, 508, 492};
        cascade_window = 16;
        stall_permille = 0;
        foreach (topn_stall_permille[member]) topn_stall_permille[member] = 0;
        check_offer   = 1;
        check_arrival = 1;
      end
      default: begin
        $display("FAIL tb_chain %s: unknown test", test_name);
        $fatal(1, "tb_chain: unknown test %s", test_name);
      end
    endcase
    void'($value$plusargs("events=%d", num_events));
    void'($value$plusargs("cases=%s", case_dir));
  endtask

  // Second run of a test after every member is idle, with new static settings
  task automatic second_run(int count);
    for (int member = 0; member < NumMembers; member++) begin
      fork
        automatic int index = member;
        begin
          apb_write(index, AddrLatency, member_latency[index]);
          apb_write(index, AddrCascadeWindow, cascade_window);
          apb_write(index, AddrSatPolicy, sat_policy[index]);
          apb_write(index, AddrLinkEnable, link_enable[index]);
        end
      join_none
    end
    wait fork;
    enable_all();
    plan_arrivals();
    run_slots(int'((run_start - first_start) / SlotCycles), count);
    drain_all();
  endtask

  // Test body
  initial begin
    int dump_fd;

    cycle = 0;
    errors = 0;
    offers_checked = 0;
    topn_offers_checked = 0;
    planned_early = 0;
    planned_inside = 0;
    planned_late = 0;
    rst_ni = 1;
    reset_seen = 0;
    sync_running = 0;
    slot_sync_i = 0;
    first_start = 0;
    for (int member = 0; member < NumMembers; member++) begin
      link_tvalid_i[member] = '0;
      link_tdata_i[member] = '0;
      link_tlast_i[member] = '0;
      link_tuser_i[member] = '0;
      psel_i[member] = 0;
      penable_i[member] = 0;
      pwrite_i[member] = 0;
      paddr_i[member] = '0;
      pwdata_i[member] = '0;
      pstrb_i[member] = '0;
      pprot_i[member] = '0;
      rec_tready_i[member] = 1;
      topn_tready_i[member] = 1;
      topn_seen[member] = 0;
      topn_cut[member] = 0;
      topn_dropped[member] = 0;
      topn_empty[member] = 0;
      topn_entries[member] = 0;
      topn_full_seen[member] = 0;
      topn_none_seen[member] = 0;
      restart_topn(member);
      apb_state[member] = 0;
      offer_noted[member] = 0;
      late_member[member] = 0;
      late_arrivals[member] = 0;
      hop_replay_valid[member] = 0;
      hop_replay_value[member] = '0;
      for (int index = 0; index < SlotTableSize; index++) begin
        hop_action[member][index] = HopPass;
        hop_event[member][index]  = '0;
      end
    end

    if ($bits(ym_casc_bits_t) != $bits(ym_cascade_t)) begin
      $display("FAIL tb_chain: model transfers have %0d bits, ym_cascade_t has %0d",
               $bits(ym_casc_bits_t), $bits(ym_cascade_t));
      $fatal(1, "tb_chain: cascade width");
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "chain_clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_random = new(longint'(seed));
    first_event = 16'(test_random.range(0, 65535));
    set_defaults();

    chain = new();
    cases = new();

    // Give every member its own HT settings and vertex window in the clean chain, from every
    // jet to a narrow cut and from a closed window to one that takes every track
    if (test_name == "chain_clean") begin
      foreach (chain.settings[member]) begin
        chain.settings[member].ht_jet_pt  = 60 * member;
        chain.settings[member].ht_jet_eta = HtJetEtaDefault - 200 * member;
        chain.settings[member].pv_dz      = CleanPvDz[member];
      end
    end

    // Give every member its own tau settings in the saturated chain
    if (test_name == "chain_saturated") begin
      foreach (chain.settings[member]) begin
        chain.settings[member].tau_signal_dr2 = TauSignalRamp[member];
        chain.settings[member].tau_pi0_pt     = TauPi0Ramp[member];
        chain.settings[member].tau_iso_rel    = TauIsoRelRamp[member];
      end
    end
    for (int member = 0; member < NumMembers; member++) begin
      model[member] = new();
      model[member].verbose = $test$plusargs("verbose");
      board[member] = new(model[member]);
      board[member].progress_every = 1 << 30;

      // Give the top-N scoreboard an error count of its own, with no dump, because the chain
      // writes each top-N record with its member
      topn_errors[member] = new(model[member]);
      topn_errors[member].progress_every = 1 << 30;
      topn_board[member] = new(model[member], topn_errors[member]);
      plan_random[member] = new(longint'(seed) * 1000 + member);
      stall_random[member] = new(longint'(seed) * 1000 + 500 + member);
      topn_random[member] = new(longint'(seed) * 1000 + 700 + member);
      rtl_hop[member] = new();
      model_hop[member] = new();
      for (int link = 0; link < NumLinks; link++) tx[member][link] = new(link);
    end
    if (!cases.load({case_dir, test_name == "chain_latency" ? "/full.txt" : "/random.txt"})) begin
      $display("FAIL tb_chain %s: cannot read the case file in %s", test_name, case_dir);
      $fatal(1, "tb_chain: no case file");
    end
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "tb_chain: cannot write %s", dump_path);
      for (int member = 0; member < NumMembers; member++) board[member].dump_fd = dump_fd;
    end
    cycle_limit = 40000 + 2 * CycleLimitPerEvent * num_events;
    $display(
        "tb_chain: test %s, %0d members, %0d events, L = %s, W = %0d, first event %0d, seed %0d",
        test_name, NumMembers, num_events, latency_text(), cascade_window, first_event, seed);

    // Fall before the first clock edge, since the flops may start from any value
    #1 rst_ni = 0;
    repeat (5) @(negedge clk);
    rst_ni = 1;
    reset_seen = 1;
    sync_running = 1;
    repeat (10) @(negedge clk);
    configure_all();
    $display("tb_chain: every member configured at cycle %0d", cycle);
    enable_all();
    plan_arrivals();
    run_slots(0, num_events);
    drain_all();

    // Saturated objects dropped by SAT_POLICY on some links of every member
    if (test_name == "chain_saturated") begin
      foreach (sat_policy[member]) begin
        sat_policy[member] = member % 2 == 0 ? 6'h3F : (member % 4 == 1 ? 6'h15 : 6'h2A);
      end
      $display("tb_chain: second run with SAT_POLICY 0x3F, 0x15 and 0x2A");
      second_run(40);
    end

    // Longest read-out delay with no window, the partial still landing on the close
    if (test_name == "chain_latency") begin
      set_latency(LatencyMax);
      cascade_window = 0;
      $display("tb_chain: second run with L = %s and W = %0d", latency_text(), cascade_window);
      second_run(40);
    end

    // Disable the vertex link of member 3, so that it and every member below it lack the vertex
    if (test_name == "chain_vtx_missing") begin
      link_enable[3] = 6'h1F;
      $display("tb_chain: second run with the vertex link of member 3 disabled");
      second_run(24);
    end

    // Put the members out of step, so that two partials arrive after the close
    if (test_name == "chain_mixed_latency") begin
      member_latency = '{384, 404, 406, 374, 373, 384, 370, 399};
      cascade_window = 8;
      $display("tb_chain: second run with L = %s and W = %0d", latency_text(), cascade_window);
      second_run(48);
    end

    // Chain sums, owed records and discards
    chain.check_all();
    for (int member = 0; member < NumMembers; member++) begin
      board[member].final_checks();
      topn_board[member].final_checks();
      check_discards(member, discard_expected[member]);
    end
    for (int member = 1; member < NumMembers; member++) begin
      if (rtl_hop[member].collisions > 0 || model_hop[member].collisions > 0)
        error($sformatf("a delayed partial met another transfer on the hop into member %0d", member
              ));
    end
    if (board[0].dump_fd != 0) $fclose(board[0].dump_fd);

    foreach (cover_count[point]) begin
      if (cover_count[point] > 0)
        $display("tb_chain: cover %s hit %0d times", CoverNames[point], cover_count[point]);
    end
    report_summary();
  end

  task automatic report_summary();
    int records = 0;
    int transfers = 0;
    int total_errors = errors + chain.errors;
    int altered = 0;
    bit ran = 1;
    for (int member = 0; member < NumMembers; member++) begin
      $display(
          "tb_chain: member %0d: %0d records, %0d cut, %0d dropped, %0d cascade transfers, %0d errors",
          member, board[member].records_seen, board[member].records_cut,
          board[member].records_dropped, board[member].cascade_seen, board[member].errors);
      records += board[member].records_seen;
      transfers += board[member].cascade_seen;
      total_errors += board[member].errors + topn_errors[member].errors;
      if (board[member].records_seen == 0 || board[member].cascade_seen == 0) ran = 0;
    end
    $display(
        "tb_chain: chain check: %0d records of %0d events, %0d whole chains, %0d incomplete records",
        chain.checked, chain.complete, chain.full_chain, chain.incomplete_seen);
    for (int member = 1; member < NumMembers; member++) altered += rtl_hop[member].altered;
    $display("tb_chain: %0d partials lost, delayed or marked on the hops", altered);
    $display("tb_chain: largest merged sum %0d, limit %0d", chain.largest, (1 << SumPtW) - 1);
    $display("tb_chain: %0d HT jets, %0d jets below HT_JET_PT, %0d beyond HT_JET_ETA",
             chain.ht_jets, chain.ht_below_pt, chain.ht_beyond_eta);
    $display(
        "tb_chain: largest merged HT %0d, %0d MHT angles, worst %.3f LSB from atan2, %0d MHT overflows",
        chain.largest_ht, chain.mht_seen, chain.worst_mht_angle, chain.mht_overflows);
    $display(
        "tb_chain: %0d vertex candidates, %0d claimed muons inside the vertex window, %0d outside",
        chain.vertex_candidates, chain.muons_inside, chain.muons_outside);
    $display(
        "tb_chain: largest merged track sum %0d, %0d track MET angles, worst %.3f LSB from atan2, %0d track MET overflows",
        chain.largest_trk, chain.trkmet_seen, chain.worst_trkmet_angle, chain.trkmet_overflows);
    $display(
        "tb_chain: %0d records with vtx_missing, %0d with chain_vtx_missing from up the chain, %0d left out an upstream vtx_missing, %0d restarted on their own",
        chain.vtx_own, chain.vtx_inherited, chain.vtx_cut_off, chain.vtx_own_restart);
    $display("tb_chain: %0d isolation entries, %0d electron, %0d photon, %0d tau",
             chain.iso_entries.sum(), chain.iso_kinds[IsoElectron], chain.iso_kinds[IsoPhoton],
             chain.iso_kinds[IsoTau]);
    for (int member = 0; member < NumMembers; member++) begin
      $display("tb_chain: member %0d: %0d isolation entries, %0d with ovf, %0d taus", member,
               chain.iso_entries[member], chain.iso_ovf[member], chain.taus[member]);
    end
    $display(
        "tb_chain: %0d taus, modes %0d, %0d, %0d and %0d, %0d isolated, %0d with an isolation sum above 65535",
        chain.taus.sum(), chain.tau_modes[TauOneProng], chain.tau_modes[TauOneProngPi0],
        chain.tau_modes[TauThreeProngs], chain.tau_modes[TauOtherProngs], chain.tau_isolated,
        chain.tau_iso_ovf);
    $display(
        "tb_chain: taus with pt_ovf %0d, photon pT %0d, photon_ovf %0d, over 7 prongs %0d, sat %0d, seeds in each other's cone %0d",
        chain.tau_pt_ovf, chain.tau_photons, chain.tau_photon_ovf, chain.tau_prongs_capped,
        chain.tau_sat, chain.tau_shared);

    // Every slot that got a main record got a top-N record
    for (int member = 0; member < NumMembers; member++) begin
      $display(
          "tb_chain: member %0d: %0d top-N records, %0d cut, %0d dropped, %0d empty, %0d entries",
          member, topn_seen[member], topn_cut[member], topn_dropped[member], topn_empty[member],
          topn_entries[member]);
      $display(
          "tb_chain: member %0d: %0d top-N records against the model, %0d entries, %0d cut, %0d dropped, %0d errors",
          member, topn_board[member].records_seen, topn_board[member].entries_seen,
          topn_board[member].records_cut, topn_board[member].records_dropped,
          topn_errors[member].errors);
      if (topn_seen[member] == 0 || topn_board[member].entries_seen == 0) ran = 0;
      if (topn_board[member].records_seen != topn_seen[member]) begin
        $display("ERROR member %0d: %0d top-N records on the port, %0d checked against the model",
                 member, topn_seen[member], topn_board[member].records_seen);
        total_errors++;
      end
      if (topn_seen[member] + topn_dropped[member] !=
          board[member].records_seen + board[member].records_dropped) begin
        $display("ERROR member %0d sent and dropped %0d top-N records for %0d main records",
                 member, topn_seen[member] + topn_dropped[member],
                 board[member].records_seen + board[member].records_dropped);
        total_errors++;
      end
    end

    // Require cuts and drops where the top-N consumer stalls past its budget, and none where it
    // never stalls, with every main record whole
    if (test_name == "chain_topn_stall") begin
      int cut = 0;
      int dropped = 0;
      for (int member = 0; member < NumMembers; member++) begin
        cut += topn_board[member].records_cut;
        dropped += topn_board[member].records_dropped;
        if (board[member].records_cut > 0 || board[member].records_dropped > 0) begin
          $display("ERROR member %0d cut or dropped a main record under top-N stalls", member);
          total_errors++;
        end
      end
      if (topn_board[0].records_cut > 0 || topn_board[0].records_dropped > 0) begin
        $display("ERROR member 0 cut or dropped a top-N record with its consumer always ready");
        total_errors++;
      end
      $display("tb_chain: %0d top-N records cut and %0d dropped under stalls", cut, dropped);
      if (cut == 0 || dropped == 0) ran = 0;
    end

    // Every member must list sixteen full-scale entries, and drop every entry when all links do
    if (test_name == "chain_saturated") begin
      for (int member = 0; member < NumMembers; member++) begin
        $display("tb_chain: member %0d: %0d top-N records of 16 saturated entries, %0d with none",
                 member, topn_full_seen[member], topn_none_seen[member]);
        if (topn_full_seen[member] == 0) ran = 0;
        if (sat_policy[member] == 6'h3F && topn_none_seen[member] == 0) ran = 0;
      end
    end

    // Saturated traffic must overflow the isolation sums of every member, with every kind seen,
    // and give every member taus
    if (test_name == "chain_saturated") begin
      foreach (chain.iso_ovf[member]) if (chain.iso_ovf[member] == 0) ran = 0;
      foreach (chain.taus[member]) if (chain.taus[member] == 0) ran = 0;
      if (chain.tau_pt_ovf == 0 || chain.tau_sat == 0) ran = 0;
      for (int kind = IsoElectron; kind <= IsoTau; kind++) if (chain.iso_kinds[kind] == 0) ran = 0;
    end
    if (test_name == "chain_vtx_missing" && (chain.vtx_own == 0 || chain.vtx_inherited == 0 ||
                                             chain.vtx_cut_off == 0 || chain.vtx_own_restart == 0))
      ran = 0;
    if (chain.ht_jets == 0 || chain.mht_seen == 0) ran = 0;
    if (chain.vertex_candidates == 0 || chain.trkmet_seen == 0) ran = 0;
    if (test_name == "chain_clean" && (chain.ht_below_pt == 0 || chain.ht_beyond_eta == 0)) ran = 0;
    if (check_offer) begin
      $display("tb_chain: %0d records first offered at exactly L", offers_checked);
      $display("tb_chain: %0d top-N records first offered at exactly L - %0d", topn_offers_checked,
               TopnLead);
      if (topn_offers_checked != topn_seen.sum()) ran = 0;
    end
    if (check_arrival) begin
      int late = 0;
      foreach (late_arrivals[member]) late += late_arrivals[member];
      $display("tb_chain: %0d hops planned early, %0d inside the window and %0d late",
               planned_early, planned_inside, planned_late);
      $display("tb_chain: %0d late partials seen", late);
      if (planned_early == 0 || planned_inside == 0 || planned_late == 0 || late == 0) ran = 0;
    end
    if (chain.full_chain == 0 || (check_offer && offers_checked != records)) ran = 0;
    $display("tb_chain: %0d records, %0d cascade transfers, %0d errors", records, transfers,
             total_errors);
    if (total_errors == 0 && ran) begin
      $display("PASS tb_chain %s", test_name);
      $finish;
    end else begin
      $display("FAIL tb_chain %s", test_name);
      $fatal(1, "tb_chain: %0d errors", total_errors);
    end
  endtask

endmodule
