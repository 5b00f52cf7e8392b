// Jet clustering proof harness

module jet_cluster_fv
  import ym_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                pipe_clear_i,
    input ym_bank_t      [1:0] bank_i,
    input ym_cand_beat_t       weight_beat_i,
    input logic                weight_token_valid_i,
    input ym_token_t           weight_token_i,
    input ym_cand_beat_t       cand_beat_i,
    input logic                cand_token_valid_i,
    input ym_token_t           cand_token_i
);

  // Four entries, in candidate slots 0, 1, 2 and 81
  localparam ym_cfg_t JetCfg = '{
      trk_cap: 2,
      clu_cap: 1,
      mu_cap: 1,
      trk_link_cap: 8,
      clu_link_cap: 8,
      mu_link_cap: 4,
      trk_sort: 16,
      clu_sort: 16,
      mu_sort: 4,
      topn: 16
  };

  localparam int unsigned Entries = jet_slots(JetCfg);
  localparam int unsigned JetIndexW = $clog2(NumJets);
  localparam int unsigned StepW = $clog2(JetLoopCycles);
  localparam int unsigned AgeW = 7;
  localparam int unsigned LastBeat = CandBeats - 1;
  localparam int unsigned LoopCycles = JetLoopCycles * NumJets;
  localparam int unsigned SeedStep = 3;
  localparam int unsigned MemberStep = JetLoopCycles - 1;

  // Loop cycles that the loop of one event is ahead of the next event's fill
  localparam int unsigned FillGap = SlotCycles - CandBeats + 1;

  localparam int unsigned EntryW = $clog2(Entries);

  typedef logic [Entries-1:0] mask_t;

  function automatic logic [Entries-1:0][CandSlotW-1:0] entry_slots();
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_slots[e] = CandSlotW'(jet_slot_of(JetCfg, e));
    end
  endfunction

  localparam logic [Entries-1:0][CandSlotW-1:0] EntrySlot = entry_slots();

  // Entry of a candidate slot, as a one-hot mask
  function automatic mask_t entry_hit(input logic [CandSlotW-1:0] slot);
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_hit[e] = slot == EntrySlot[e];
    end
  endfunction

  function automatic logic one_entry(input mask_t mask);
    return mask != '0 && (mask & (mask - 1'b1)) == '0;
  endfunction

  // A seed node of pT 0 loses, any other must be an unclaimed entry
  function automatic logic node_unclaimed(input logic [PtW-1:0] pt,
                                          input logic [CandSlotW-1:0] slot, input mask_t claim);
    return pt == '0 || (one_entry(entry_hit(slot)) && (entry_hit(slot) & claim) == '0);
  endfunction

  ym_jets_t                 jets;

  // Reference seed: threshold and lock of the event in the loop
  logic     [      PtW-1:0] fill_seed_pt_q;
  logic                     fill_locked_q;
  logic     [      PtW-1:0] loop_seed_pt_q;
  logic                     loop_locked_q;
  mask_t                    ref_candidate;
  logic                     ref_found;
  logic     [   EntryW-1:0] ref_best;
  logic     [  JetDr2W-1:0] fill_cone_q;
  logic     [  JetDr2W-1:0] loop_cone_q;
  mask_t                    ref_member;
  logic                     ref_seed_found_q;
  logic     [   EntryW-1:0] ref_seed_q;

  logic                     init_q = 1'b1;
  logic                     event_take;
  logic                     cand_take;
  logic                     quiet_q;
  logic                     cand_quiet_q;
  logic     [     AgeW-1:0] since_token_q;
  logic     [     AgeW-1:0] since_cand_q;
  logic     [    SlotW-1:0] event_slot_q;
  logic     [          5:0] fill_q;
  logic                     loop_start;
  logic     [          5:0] loop_age_q;
  logic                     loop_run;
  logic     [JetIndexW-1:0] loop_jet;
  logic     [    StepW-1:0] loop_step;
  logic     [  NumJets-1:0] seed_found_q;
  mask_t    [  NumJets-1:0] seed_mask_q;
  mask_t                    held_union;
  logic                     jets_overlap;
  logic     [  NumJets-1:0] seed_kept;
  logic                     seed_outside;

  ym_jet_cluster #(
      .Cfg(JetCfg)
  ) u_jet (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pipe_clear_i        (pipe_clear_i),
      .bank_i              (bank_i),
      .jtab_req_i          (1'b0),
      .jtab_write_i        (1'b0),
      .jtab_bank_i         (1'b0),
      .jtab_addr_i         ('0),
      .jtab_wdata_i        ('0),
      .jtab_rdata_o        (),
      .weight_beat_i       (weight_beat_i),
      .weight_token_valid_i(weight_token_valid_i),
      .weight_token_i      (weight_token_i),
      .cand_beat_i         (cand_beat_i),
      .cand_token_valid_i  (cand_token_valid_i),
      .cand_token_i        (cand_token_i),
      .jets_o              (jets)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Count cycles since each token, and bind the streams to them
  jet_streams_fv #(
      .AgeW(AgeW)
  ) u_streams (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pipe_clear_i        (pipe_clear_i),
      .weight_beat_i       (weight_beat_i),
      .weight_token_valid_i(weight_token_valid_i),
      .cand_beat_i         (cand_beat_i),
      .cand_token_valid_i  (cand_token_valid_i),
      .event_take_o        (event_take),
      .cand_take_o         (cand_take),
      .quiet_o             (quiet_q),
      .cand_quiet_o        (cand_quiet_q),
      .since_token_o       (since_token_q),
      .since_cand_o        (since_cand_q)
  );

  // Keep the slot of the event's token
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_slot_q <= '0;
    end else if (weight_token_valid_i) begin
      event_slot_q <= weight_token_i.slot;
    end
  end

  // Follow the fill of the taken event, then its loop of eight six-cycle iterations
  assign loop_start = fill_q == 6'(LastBeat) && !pipe_clear_i;
  assign loop_run   = loop_age_q != '0;
  assign loop_jet   = JetIndexW'((loop_age_q - 6'd1) / 6'(JetLoopCycles));
  assign loop_step  = StepW'((loop_age_q - 6'd1) % 6'(JetLoopCycles));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pipe_clear_i) begin
      fill_q     <= '0;
      loop_age_q <= '0;
    end else begin
      if (event_take) begin
        fill_q <= 6'd1;
      end else if (fill_q != '0) begin
        fill_q <= (fill_q == 6'(LastBeat)) ? '0 : fill_q + 1'b1;
      end
      if (loop_start) begin
        loop_age_q <= 6'd1;
      end else if (loop_run) begin
        loop_age_q <= (loop_age_q == 6'(LoopCycles)) ? '0 : loop_age_q + 1'b1;
      end
    end
  end

  // Distance terms of the Jets section: the difference, phi taken modulo 4096, as a
  // magnitude clamped to 511
  function automatic logic [8:0] ref_eta_term(input logic [AngleW-1:0] eta_c,
                                              input logic [AngleW-1:0] eta_s);
    logic signed [AngleW:0] deta;
    deta = $signed({eta_c[AngleW-1], eta_c}) - $signed({eta_s[AngleW-1], eta_s});
    if (deta > $signed((AngleW + 1)'(JetDeltaClamp))) return 9'(JetDeltaClamp);
    if (deta < -$signed((AngleW + 1)'(JetDeltaClamp))) return 9'(JetDeltaClamp);
    return (deta < 0) ? 9'(-deta) : 9'(deta);
  endfunction

  function automatic logic [8:0] ref_phi_term(input logic [AngleW-1:0] phi_c,
                                              input logic [AngleW-1:0] phi_s);
    logic signed [AngleW-1:0] dphi;
    dphi = $signed(phi_c - phi_s);
    if (dphi > $signed(AngleW'(JetDeltaClamp))) return 9'(JetDeltaClamp);
    if (dphi < -$signed(AngleW'(JetDeltaClamp))) return 9'(JetDeltaClamp);
    return (dphi < 0) ? 9'(-dphi) : 9'(dphi);
  endfunction

  // Take the seed threshold and lock at the token, for the loop after the fill
  always_ff @(posedge clk_i) begin
    if (event_take) begin
      fill_seed_pt_q <= bank_i[weight_token_i.bank].jet_seed_pt;
      fill_locked_q  <= weight_token_i.locked;
      fill_cone_q    <= bank_i[weight_token_i.bank].jet_cone_dr2;
    end
    if (loop_start) begin
      loop_seed_pt_q <= fill_seed_pt_q;
      loop_locked_q  <= fill_locked_q;
      loop_cone_q    <= fill_cone_q;
    end
  end

  // Seed: the unclaimed entry of highest pT at or above the threshold, the lower slot on a tie
  always_comb begin
    ref_found = 1'b0;
    ref_best  = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ref_candidate[e] = loop_locked_q && !u_jet.claim_q[e] && u_jet.entry_pt[e] != '0 &&
          u_jet.entry_pt[e] >= loop_seed_pt_q;
      if (ref_candidate[e] && (!ref_found || u_jet.entry_pt[e] > u_jet.entry_pt[ref_best])) begin
        ref_found = 1'b1;
        ref_best  = EntryW'(e);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pipe_clear_i || loop_start) begin
      ref_seed_found_q <= 1'b0;
      ref_seed_q       <= '0;
    end else if (loop_run && loop_step == StepW'(SeedStep)) begin
      ref_seed_found_q <= ref_found;
      ref_seed_q       <= ref_best;
    end
  end

  // Note each jet's seed as the seed select delivers it
  always_ff @(posedge clk_i) begin
    if (loop_run && loop_step == StepW'(SeedStep)) begin
      seed_found_q[loop_jet] <= u_jet.seed_found;
      seed_mask_q[loop_jet]  <= u_jet.seed_found ? entry_hit(u_jet.seed_slot) : '0;
    end
  end

  // Find a slot held by two jets, and a jet without its own seed
  always_comb begin
    held_union   = '0;
    jets_overlap = 1'b0;
    seed_outside = 1'b0;
    for (int unsigned j = 0; j < NumJets; j++) begin
      seed_kept[j] = one_entry(seed_mask_q[j]) && (u_jet.held_mask_q[j] & seed_mask_q[j]) != '0;
      if (u_jet.held_q[j]) begin
        if ((held_union & u_jet.held_mask_q[j]) != '0) begin
          jets_overlap = 1'b1;
        end
        held_union |= u_jet.held_mask_q[j];
        if (seed_found_q[j] && !seed_kept[j]) begin
          seed_outside = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  mask_t cone_claimed;

  // Hold reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Bind the rotation's token to the slot of the event
  always_comb begin
    if (cand_token_valid_i) begin
      assume (cand_token_i.slot == event_slot_q);
    end
  end

  // No slot in two jets, and every jet holds its own seed
  always_comb begin
    if (rst_ni) begin
      assert (!jets_overlap);
      assert (!seed_outside);
    end
  end

  // Cone test: the distance terms of each entry to the seed, then the member rule on
  // their squares
  for (genvar e = 0; e < Entries; e++) begin : g_cone
    logic [ 8:0] eta_term;
    logic [ 8:0] phi_term;
    logic [19:0] dr2;

    assign eta_term = ref_eta_term(u_jet.entry_eta[e], u_jet.entry_eta[ref_seed_q]);
    assign phi_term = ref_phi_term(u_jet.entry_phi[e], u_jet.entry_phi[ref_seed_q]);
    assign dr2 = 20'(u_jet.u_cone.g_entry[e].deta2_q) + 20'(u_jet.u_cone.g_entry[e].dphi2_q);
    assign ref_member[e] = ref_seed_found_q && (ref_seed_q == EntryW'(e) ||
        (!u_jet.claim_q[e] && u_jet.entry_pt[e] != '0 && dr2 < 20'(loop_cone_q)));

    always_comb begin
      if (rst_ni && !init_q && loop_run && loop_step == StepW'(SeedStep + 1) && ref_seed_found_q)
      begin
        assert (u_jet.u_cone.g_entry[e].deta_q == eta_term);
        assert (u_jet.u_cone.g_entry[e].dphi_q == phi_term);
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q && u_jet.member_valid) begin
      assert (u_jet.member == ref_member);
    end
  end

  // Seed choice against the reference
  always_comb begin
    if (rst_ni && !init_q) begin
      if (loop_run && loop_step == StepW'(SeedStep)) begin
        assert (u_jet.seed_found == ref_found);
        if (ref_found) begin
          assert (u_jet.seed_slot == EntrySlot[ref_best]);
          assert (u_jet.seed_pt == u_jet.entry_pt[ref_best]);
          assert (u_jet.seed_eta == u_jet.entry_eta[ref_best]);
          assert (u_jet.seed_phi == u_jet.entry_phi[ref_best]);
        end
      end
    end
  end

  // Reach a slot of the first jet inside the second jet's cone, and a clear in the loop
  for (genvar e = 0; e < Entries; e++) begin : g_reach
    assign cone_claimed[e] = u_jet.claim_q[e] && u_jet.u_cone.g_entry[e].in_cone &&
        u_jet.entry_pt[e] != '0;
  end

  always_comb begin
    if (rst_ni && loop_run && loop_jet == 1 && loop_step == StepW'(MemberStep)) begin
      cover (seed_found_q[1] && cone_claimed != '0);
    end
    if (rst_ni) begin
      cover (loop_run && u_jet.held_q[0] && pipe_clear_i);
    end
  end

  // Schedule of the fill and the loop, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (fill_q <= 6'(LastBeat));
      assert (u_jet.u_capture.pt_run_q == (fill_q != '0));
      if (fill_q != '0) begin
        assert (u_jet.u_capture.pt_beat_q == fill_q);
        assert (since_token_q == AgeW'(fill_q));
        assert (!quiet_q);
      end
      assert (u_jet.loop_q == loop_run);
      assert (u_jet.loop_step_q == (loop_run ? loop_step : '0));
      assert (u_jet.loop_jet_q == (loop_run ? loop_jet : '0));
      if (loop_run && fill_q != '0) begin
        assert (loop_age_q >= fill_q + 6'(FillGap));
      end
      if (loop_run && fill_q == '0) begin
        assert (since_token_q == AgeW'(loop_age_q) + AgeW'(LastBeat));
      end
      assert (loop_age_q <= 6'(LoopCycles));
    end
  end

  // Seed select and cone stages, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_jet.u_seed.g_level[0].g_stage.valid_q == (loop_run && loop_step == 1));
      assert (u_jet.u_seed.g_level[1].g_stage.valid_q == (loop_run && loop_step == 2));
      assert (u_jet.u_seed.g_level[3].g_stage.valid_q == (loop_run && loop_step == 3));
      assert (u_jet.u_cone.cone_valid_q[0] == (loop_run && loop_step == 4));
      assert (u_jet.u_cone.cone_valid_q[1] == (loop_run && loop_step == 5));
      assert (!u_jet.u_seed.g_level[0].g_stage.valid_q || node_unclaimed(
          u_jet.u_seed.g_level[0].g_stage.data_q[0].pt,
          u_jet.u_seed.g_level[0].g_stage.data_q[0].slot,
          u_jet.claim_q
      ));
      assert (!u_jet.u_seed.g_level[1].g_stage.valid_q || node_unclaimed(
          u_jet.u_seed.g_level[1].g_stage.data_q[0].pt,
          u_jet.u_seed.g_level[1].g_stage.data_q[0].slot,
          u_jet.claim_q
      ));
      assert (!u_jet.u_seed.g_level[3].g_stage.valid_q || node_unclaimed(
          u_jet.u_seed.g_level[3].g_stage.data_q[0].pt,
          u_jet.u_seed.g_level[3].g_stage.data_q[0].slot,
          u_jet.claim_q
      ));
      for (int unsigned s = 0; s < 2; s++) begin
        if (u_jet.u_cone.cone_valid_q[s]) begin
          assert (u_jet.u_cone.cone_seed_q[s].tag == loop_jet);
          assert (u_jet.u_cone.cone_seed_q[s].found == seed_found_q[loop_jet]);
          if (seed_found_q[loop_jet]) begin
            assert (entry_hit(u_jet.u_cone.cone_seed_q[s].slot) == seed_mask_q[loop_jet]);
            assert (one_entry(seed_mask_q[loop_jet]));
            assert ((seed_mask_q[loop_jet] & u_jet.claim_q) == '0);
          end
        end
      end
    end
  end

  // Seed flags of the half in its fill, for the induction
  for (genvar e = 0; e < Entries; e++) begin : g_fill_seed
    logic           fill_seed;
    logic [PtW-1:0] fill_pt;

    assign fill_seed = u_jet.u_capture.g_entry[e].seed_q[u_jet.u_capture.pt_half_q];
    assign fill_pt   = u_jet.u_capture.g_entry[e].pt_q[u_jet.u_capture.pt_half_q];

    always_comb begin
      if (rst_ni && !init_q && fill_q > 6'(EntrySlot[e] / 2)) begin
        assert (fill_seed == (fill_locked_q && fill_pt != '0 && fill_pt >= fill_seed_pt_q));
      end
    end
  end

  // Seed flags, halves and the reference seed, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (loop_run) begin
          assert (u_jet.entry_seed[e] == (loop_locked_q && u_jet.entry_pt[e] != '0 &&
              u_jet.entry_pt[e] >= loop_seed_pt_q));
        end
      end
      if (loop_run) begin
        assert ((u_jet.u_capture.pt_half_q != u_jet.read_half_q) == (fill_q != '0));
      end
      if (loop_run) begin
        assert (u_jet.loop_cone_q == loop_cone_q);
      end
      if (fill_q != '0) begin
        assert (u_jet.fill_cone_q == fill_cone_q);
        assert (u_jet.u_capture.seed_pt_q == fill_seed_pt_q);
        assert (u_jet.u_capture.locked_q == fill_locked_q);
      end
      if (loop_run && loop_step > StepW'(SeedStep)) begin
        assert (ref_seed_found_q == seed_found_q[loop_jet]);
        if (ref_seed_found_q) begin
          assert (seed_mask_q[loop_jet] == mask_t'(1) << ref_seed_q);
        end
      end
    end
  end

  // Held jets and claims, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned j = 0; j < NumJets; j++) begin
        if (loop_run) begin
          assert (u_jet.held_q[j] == (j < loop_jet));
        end
      end
      if (!loop_run) begin
        assert (u_jet.held_q == '0 || u_jet.held_q == '1);
      end
      assert (u_jet.claim_q == held_union);
    end
  end
`else
  // Same checks in concurrent form for simulation
  for (genvar i = 0; i < NumJets; i++) begin : g_jet
    for (genvar j = i + 1; j < NumJets; j++) begin : g_other
      a_jets_disjoint :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_jet.held_q[i] && u_jet.held_q[j] |->
          (u_jet.held_mask_q[i] & u_jet.held_mask_q[j]) == '0);
    end

    a_seed_in_own_jet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_jet.held_q[i] && seed_found_q[i] |-> seed_kept[i]);
  end
`endif

  // Outputs the checks do not use
  logic unused_jets;
  assign unused_jets = ^jets;

endmodule
