// Isolation proof harness

module jet_iso_fv
  import ym_pkg::*;
#(
    parameter int unsigned TauGoal = 0
) (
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

  // Eight entries, in candidate slots 0 to 6 and 81
  localparam ym_cfg_t JetCfg = '{
      trk_cap: 4,
      clu_cap: 3,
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
  localparam int unsigned TagW = $clog2(NumIso);
  localparam int unsigned TauTagW = $clog2(NumTaus);
  localparam int unsigned AgeW = 7;
  localparam int unsigned LastBeat = CandBeats - 1;
  localparam int unsigned LoopCycles = JetLoopCycles * NumJets;

  // Slot ages run from 1 in the first loop cycle (R + 184) to 64 in the jets' load cycle
  localparam int unsigned SlotAgeW = 7;
  localparam int unsigned LastSlotAge = OffJets - OffJetLoop;
  localparam int unsigned FillGap = SlotCycles - CandBeats + 1;

  // Request cycles of the schedule table, after R
  localparam int unsigned OffIsoRequest = 188;
  localparam int unsigned IsoRequestSkip = 5;

  // Jet sums start after the last px and py, and the jets load at the last slot age
  localparam int unsigned SumStart = OffCandOut + CandBeats - OffJetLoop;
  localparam int unsigned LastIssue = NumJets - 1;

  // Electrons, photons and taus
  localparam int unsigned NumKinds = 3;
  localparam int unsigned CountW = 2;
  localparam int unsigned Quota[NumKinds] = '{NumIsoE, NumIsoG, NumIsoTau};
  localparam int unsigned FirstEntry[NumKinds] = '{0, IsoFirstG, IsoFirstTau};
  localparam ym_iso_kind_e KindCode[NumKinds] = '{IsoElectron, IsoPhoton, IsoTau};
  localparam int unsigned NoKind = NumKinds;

  // Tau requests after R: each tau's all-member request, then its photon request
  localparam int unsigned NumTauRequests = 2 * NumTaus;
  localparam int unsigned TauLoad[NumTauRequests] = '{196, 197, 199, 200};
  localparam int unsigned TauEntry[NumTauRequests] = '{
      IsoFirstTau,
      IsoFirstTau + 1,
      IsoFirstTau,
      IsoFirstTau + 1
  };
  localparam bit TauPhotonOnly[NumTauRequests] = '{1'b0, 1'b0, 1'b1, 1'b1};

  // Stages after the seed register load: distance terms, squares and masks, then the trees
  localparam int unsigned TermStage = 2;
  localparam int unsigned MaskStage = 3;
  localparam int unsigned TreeStage = 4;

  // The seed set holds an event from its fill to the last tau load
  localparam int unsigned SetHoldEnd = 200;

  function automatic logic [CandBeats-1:0] filled_beats(input bit upper);
    for (int unsigned k = 0; k < CandBeats; k++) begin
      filled_beats[k] = jet_slot_filled(JetCfg, 2 * k + int'(upper));
    end
  endfunction

  localparam logic [CandBeats-1:0] LowerFilled = filled_beats(1'b0);
  localparam logic [CandBeats-1:0] UpperFilled = filled_beats(1'b1);

  function automatic logic [Entries-1:0][CandSlotW-1:0] entry_slots();
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_slots[e] = CandSlotW'(jet_slot_of(JetCfg, e));
    end
  endfunction

  localparam logic [Entries-1:0][CandSlotW-1:0] EntrySlot = entry_slots();

  // Slot age of a cycle given after R
  function automatic int unsigned age_of(input int unsigned offset);
    return offset - OffJetLoop + 1;
  endfunction

  // Tau request at a stage after its load, or none
  function automatic int tau_request_at(input int age, input int unsigned stage);
    for (int unsigned r = 0; r < NumTauRequests; r++) begin
      if (age == int'(age_of(TauLoad[r]) + stage)) return r;
    end
    return -1;
  endfunction

  function automatic int unsigned tau_loads_before(input int age);
    int unsigned count;
    count = 0;
    for (int unsigned r = 0; r < NumTauRequests; r++) begin
      if (int'(age_of(TauLoad[r])) < age) count++;
    end
    return count;
  endfunction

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

  // Slot age of request i in the distance stage
  function automatic int unsigned request_age(input int unsigned entry);
    return OffIsoRequest + entry + int'(entry >= IsoRequestSkip) - OffJetLoop + 1;
  endfunction

  function automatic logic request_at(input int age);
    for (int unsigned i = 0; i < NumIso; i++) begin
      if (age == int'(request_age(i))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Requests whose seed was read before the given slot age
  function automatic int unsigned requests_before(input int age);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < NumIso; i++) begin
      if (int'(request_age(i)) - 1 < age) count++;
    end
    return count;
  endfunction

  // Slot age at which jet j's sum is issued, once the sums run and the jet is held
  function automatic int unsigned issue_age(input int unsigned jet);
    int unsigned first;
    int unsigned held;
    first = SumStart + 1 + jet;
    held  = JetLoopCycles * jet + JetLoopCycles + 1;
    return (first > held) ? first : held;
  endfunction

  function automatic logic issue_at(input int age);
    for (int unsigned j = 0; j < NumJets; j++) begin
      if (age == int'(issue_age(j))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned issues_before(input int age);
    int unsigned count;
    count = 0;
    for (int unsigned j = 0; j < NumJets; j++) begin
      if (int'(issue_age(j)) < age) count++;
    end
    return count;
  endfunction

  // Kind of a candidate by the isolation table, NoKind for none
  function automatic int unsigned kind_of(input ym_cand_t cand, input logic [PtW-1:0] e_pt,
                                          input logic [PtW-1:0] g_pt, input logic [PtW-1:0] tau_pt);
    if (cand.ctype == CandCharged && cand.vertex && cand.em && cand.pt >= e_pt) return 0;
    if (cand.ctype == CandNeutral && cand.em && cand.pt >= g_pt) return 1;
    if (cand.ctype == CandCharged && cand.vertex && !cand.em && cand.pt >= tau_pt) return 2;
    return NoKind;
  endfunction

  function automatic int unsigned kind_of_entry(input int unsigned entry);
    if (entry < IsoFirstG) return 0;
    if (entry < IsoFirstTau) return 1;
    return 2;
  endfunction

  typedef struct packed {
    logic                  locked;
    logic [PtW-1:0]        e_pt;
    logic [PtW-1:0]        g_pt;
    logic [PtW-1:0]        tau_pt;
    logic [JetDr2W-1:0]    eg_cone;
    logic [JetDr2W-1:0]    eg_inner;
    logic [JetDr2W-1:0]    tau_cone;
    logic [JetDr2W-1:0]    tau_inner;
    logic [JetDr2W-1:0]    tau_signal;
    logic [PtW-1:0]        tau_pi0_pt;
    logic [TauIsoRelW-1:0] tau_iso_rel;
  } settings_t;

  typedef struct packed {
    logic                 found;
    logic [CandSlotW-1:0] slot;
    logic [AngleW-1:0]    eta;
    logic [AngleW-1:0]    phi;
  } tau_seed_t;

  typedef struct packed {
    logic                 found;
    logic [CandSlotW-1:0] slot;
    logic [AngleW-1:0]    eta;
    logic [AngleW-1:0]    phi;
  } seed_t;

  typedef struct packed {
    ym_iso_kind_e         kind;
    logic [CandSlotW-1:0] slot;
  } entry_t;

  ym_jets_t                              jets;

  logic                                  init_q = 1'b1;
  logic                                  event_take;
  logic                                  cand_take;
  logic                                  quiet_q;
  logic                                  cand_quiet_q;
  logic      [     AgeW-1:0]             since_token_q;
  logic      [     AgeW-1:0]             since_cand_q;
  logic      [          5:0]             fill_q;
  logic                                  fill_write;
  logic      [          5:0]             fill_beat;
  logic                                  loop_start;
  logic      [ SlotAgeW-1:0]             age_q;
  int                                    age;
  logic                                  loop_run;
  logic      [JetIndexW-1:0]             loop_jet;
  logic      [    StepW-1:0]             loop_step;
  logic                                  out_due_q;

  settings_t                             settings;
  settings_t                             settings_q;
  settings_t                             loop_settings_q;
  logic      [ NumKinds-1:0][CountW-1:0] count_d;
  logic      [ NumKinds-1:0][CountW-1:0] count_q;
  seed_t     [   NumIso-1:0]             seed_d;
  seed_t     [   NumIso-1:0]             seed_q;
  entry_t    [   NumIso-1:0]             entry_ref;
  entry_t    [   NumIso-1:0]             done_q;
  logic      [   NumIso-1:0]             request_due;
  logic      [   NumIso-1:0]             insert_due;

  logic                                  prev_member_valid_q;
  logic      [  Entries-1:0]             prev_claim_q;
  logic      [  NumJets-1:0]             prev_held_q;
  logic                                  prev_pt_last_q;
  logic                                  prev_clear_q;

  logic      [  Entries-1:0]             prong_d;
  logic      [  Entries-1:0]             photon_d;
  logic      [  Entries-1:0]             fill_prong_q;
  logic      [  Entries-1:0]             fill_photon_q;
  logic      [  Entries-1:0]             loop_prong_q;
  logic      [  Entries-1:0]             loop_photon_q;
  int                                    tau_load;
  int                                    tau_term;
  int                                    tau_mask;
  int                                    tau_tree;
  int                                    tau_mask_index;
  tau_seed_t                             tau_seed_q          [NumTauRequests];
  logic      [  Entries-1:0]             tau_any_ref;
  logic      [  Entries-1:0]             tau_prong_ref;
  logic      [  Entries-1:0]             tau_photon_ref;
  logic      [  Entries-1:0]             ref_pt_mask_q;
  logic      [  Entries-1:0]             ref_count_mask_q;
  logic      [  Entries-1:0]             fill_prong_store;
  logic      [  Entries-1:0]             fill_photon_store;

  logic                                  cover_past_quota;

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

  // Follow the fill, then the slot ages from the loop start to the jets
  assign fill_write = event_take || (fill_q != '0 && !pipe_clear_i);
  assign fill_beat  = event_take ? '0 : fill_q;
  assign loop_start = fill_q == 6'(LastBeat) && !pipe_clear_i;
  assign age        = int'(age_q);
  assign loop_run   = age_q != '0 && age_q <= SlotAgeW'(LoopCycles);
  assign loop_jet   = JetIndexW'((age_q - 1'b1) / SlotAgeW'(JetLoopCycles));
  assign loop_step  = StepW'((age_q - 1'b1) % SlotAgeW'(JetLoopCycles));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pipe_clear_i) begin
      fill_q    <= '0;
      age_q     <= '0;
      out_due_q <= 1'b0;
    end else begin
      if (event_take) begin
        fill_q <= 6'd1;
      end else if (fill_q != '0) begin
        fill_q <= (fill_q == 6'(LastBeat)) ? '0 : fill_q + 1'b1;
      end
      if (loop_start) begin
        age_q <= SlotAgeW'(1);
      end else if (age_q != '0) begin
        age_q <= (age_q == SlotAgeW'(LastSlotAge)) ? '0 : age_q + 1'b1;
      end
      out_due_q <= age_q == SlotAgeW'(LastSlotAge);
    end
  end

  // Take the lock and the isolation settings at the weight token
  always_comb begin
    settings = settings_q;
    if (event_take) begin
      settings = '{
          locked: weight_token_i.locked,
          e_pt: bank_i[weight_token_i.bank].iso_e_pt,
          g_pt: bank_i[weight_token_i.bank].iso_g_pt,
          tau_pt: bank_i[weight_token_i.bank].iso_tau_pt,
          eg_cone: bank_i[weight_token_i.bank].iso_eg_cone_dr2,
          eg_inner: bank_i[weight_token_i.bank].iso_eg_inner_dr2,
          tau_cone: bank_i[weight_token_i.bank].iso_tau_cone_dr2,
          tau_inner: bank_i[weight_token_i.bank].iso_tau_inner_dr2,
          tau_signal: bank_i[weight_token_i.bank].tau_signal_dr2,
          tau_pi0_pt: bank_i[weight_token_i.bank].tau_pi0_pt,
          tau_iso_rel: bank_i[weight_token_i.bank].tau_iso_rel
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_take) begin
      settings_q <= settings;
    end
    if (loop_start) begin
      loop_settings_q <= settings_q;
    end
  end

  // Reference seed set: the slots in order, lower half first, each kept while its kind has room
  always_comb begin
    count_d = event_take ? '0 : count_q;
    seed_d  = event_take ? '0 : seed_q;
    if (fill_write && settings.locked) begin
      for (int unsigned half = 0; half < 2; half++) begin
        ym_cand_t    cand;
        int unsigned kind;
        int unsigned entry;
        cand = (half == 1) ? weight_beat_i.upper : weight_beat_i.lower;
        kind = kind_of(cand, settings.e_pt, settings.g_pt, settings.tau_pt);
        if (kind != NoKind && count_d[kind] < CountW'(Quota[kind])) begin
          entry = FirstEntry[kind] + int'(count_d[kind]);
          seed_d[entry] = '{
              found: 1'b1,
              slot: {fill_beat, half == 1},
              eta: cand.eta,
              phi: cand.phi
          };
          count_d[kind] = count_d[kind] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pipe_clear_i) begin
      count_q <= '0;
      seed_q  <= '0;
    end else if (fill_write) begin
      count_q <= count_d;
      seed_q  <= seed_d;
    end
  end

  // Expected entries, kept from the last request to the jets
  always_comb begin
    for (int unsigned i = 0; i < NumIso; i++) begin
      entry_ref[i] = '{
          kind: seed_q[i].found ? KindCode[kind_of_entry(i)] : IsoNone,
          slot: seed_q[i].found ? seed_q[i].slot : '0
      };
      request_due[i] = age == int'(request_age(i));
      insert_due[i] = age == int'(request_age(i)) - 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (age == int'(request_age(NumIso - 1))) begin
      done_q <= entry_ref;
    end
  end

  // Tau member kinds of each entry from the weighted beats, copied for the loop at its start
  always_comb begin
    prong_d  = fill_prong_q;
    photon_d = fill_photon_q;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (fill_write && fill_beat == 6'(EntrySlot[e] / 2)) begin
        ym_cand_t cand;
        cand = EntrySlot[e][0] ? weight_beat_i.upper : weight_beat_i.lower;
        prong_d[e] = cand.ctype == CandCharged && cand.vertex;
        photon_d[e] = cand.ctype == CandNeutral && cand.em;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fill_prong_q  <= prong_d;
    fill_photon_q <= photon_d;
    if (loop_start) begin
      loop_prong_q  <= prong_d;
      loop_photon_q <= photon_d;
    end
  end

  // Follow each tau request from its load through its stages
  assign tau_load = tau_request_at(age, 0);
  assign tau_term = tau_request_at(age, TermStage);
  assign tau_mask = tau_request_at(age, MaskStage);
  assign tau_tree = tau_request_at(age, TreeStage);
  assign tau_mask_index = (tau_mask >= 0) ? tau_mask : 0;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumTauRequests; r++) begin
      if (tau_load == int'(r)) begin
        tau_seed_q[r] <= '{
            found: seed_q[TauEntry[r]].found,
            slot: seed_q[TauEntry[r]].slot,
            eta: seed_q[TauEntry[r]].eta,
            phi: seed_q[TauEntry[r]].phi
        };
      end
    end
  end

  // Tau members: pT above 0 and inside the signal cone, of the request's kinds
  for (genvar e = 0; e < Entries; e++) begin : g_tau_ref
    logic [19:0] dr2;
    logic        in_signal;

    assign dr2 = 20'(u_jet.u_cone.g_entry[e].deta2_q) + 20'(u_jet.u_cone.g_entry[e].dphi2_q);
    assign in_signal = tau_mask >= 0 && tau_seed_q[tau_mask_index].found && u_jet.entry_pt[e] != '0 &&
        dr2 < 20'(loop_settings_q.tau_signal);
    assign tau_prong_ref[e] = in_signal && loop_prong_q[e];
    assign tau_photon_ref[e] = in_signal && loop_photon_q[e];
    assign tau_any_ref[e] = tau_prong_ref[e] || tau_photon_ref[e];
  end

  always_ff @(posedge clk_i) begin
    if (tau_mask >= 0) begin
      ref_pt_mask_q    <= TauPhotonOnly[tau_mask_index] ? tau_photon_ref : tau_any_ref;
      ref_count_mask_q <= TauPhotonOnly[tau_mask_index] ? tau_photon_ref : tau_prong_ref;
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Record layout: a lower half is a charged slot, an upper half a neutral or muon
  // slot, and a slot the configuration never fills is empty
  always_comb begin
    if (fill_write) begin
      assume (weight_beat_i.lower.ctype != CandNeutral);
      assume (weight_beat_i.upper.ctype != CandCharged);
      if (!LowerFilled[fill_beat]) begin
        assume (weight_beat_i.lower.ctype == CandEmpty);
      end
      if (!UpperFilled[fill_beat]) begin
        assume (weight_beat_i.upper.ctype == CandEmpty);
      end
    end
  end

`ifdef COVER
  // Shorten the cover search: no clear, and zero in every field the isolation
  // seeds and sums do not read
  function automatic logic unread_zero(input ym_cand_t cand);
    return {
      cand.reserved,
      cand.pt_raw,
      cand.claimed,
      cand.absorbed,
      cand.sat,
      cand.index,
      cand.link,
      cand.py,
      cand.px,
      cand.weight,
      cand.charge,
      cand.z0
    } == '0;
  endfunction

  always_comb begin
    assume (!pipe_clear_i);
    assume (unread_zero(weight_beat_i.lower) && unread_zero(weight_beat_i.upper));
    assume (cand_beat_i.lower == '0 && cand_beat_i.upper == '0);
  end
`endif

  // Seeds: each request carries the reference seed of its entry, and every entry
  // at the jets its kind and slot
  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned i = 0; i < NumIso; i++) begin
        if (insert_due[i]) begin
          assert (u_jet.iso_insert);
          assert (u_jet.iso_insert_eta == (seed_q[i].found ? seed_q[i].eta : '0));
          assert (u_jet.iso_insert_phi == (seed_q[i].found ? seed_q[i].phi : '0));
        end
        if (request_due[i]) begin
          assert (u_jet.iso_found == seed_q[i].found);
          assert (u_jet.iso_slot == entry_ref[i].slot);
          if (kind_of_entry(i) == 2) begin
            assert (u_jet.iso_cone == loop_settings_q.tau_cone);
            assert (u_jet.iso_inner == loop_settings_q.tau_inner);
          end else begin
            assert (u_jet.iso_cone == loop_settings_q.eg_cone);
            assert (u_jet.iso_inner == loop_settings_q.eg_inner);
          end
        end
        if (jets.valid) begin
          assert (jets.iso[i].kind == done_q[i].kind);
          assert (jets.iso[i].slot == done_q[i].slot);
        end
      end
    end
  end

  // Schedule: request i in its cycle of the table, with its own tag, and no other request
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_jet.iso_valid == (request_due != '0));
      for (int unsigned i = 0; i < NumIso; i++) begin
        if (request_due[i]) begin
          assert (u_jet.iso_tag == JetIndexW'(i));
        end
      end
    end
  end

  // One request per stage: the seed register, both distance stages and every pT tree stage
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (!(u_jet.iso_insert && u_jet.u_seed.g_level[3].level_valid));
      assert (!(u_jet.seed_valid && u_jet.iso_valid));
      assert (!(u_jet.seed_valid && u_jet.u_cone.tau_valid_i));
      assert (!(u_jet.iso_valid && u_jet.u_cone.tau_valid_i));
      assert ((u_jet.u_cone.cone_valid_q & u_jet.u_cone.iso_valid_q) == '0);
      assert ((u_jet.u_cone.cone_valid_q & u_jet.u_cone.tau_valid_q) == '0);
      assert ((u_jet.u_cone.iso_valid_q & u_jet.u_cone.tau_valid_q) == '0);
      assert ((u_jet.u_cone.sum_load & u_jet.u_cone.iso_load) == '0);
    end
  end

  // No isolation mask in a member mask, a claim, a held mask, or the px, py and count trees
  always_comb begin
    if (rst_ni && !init_q) begin
      if (u_jet.u_cone.iso_valid_q[1]) begin
        assert (!u_jet.member_valid);
        assert (u_jet.member == '0);
      end
      assert (u_jet.u_cone.u_px_tree.load_i == u_jet.u_cone.sum_load);
      assert (u_jet.u_cone.u_py_tree.load_i == u_jet.u_cone.sum_load);
      assert (u_jet.u_cone.u_count_tree.load_i == (u_jet.u_cone.sum_load | u_jet.u_cone.tau_load));
      assert (!(u_jet.sum_issue && u_jet.u_cone.iso_mask_valid_q));
    end
  end

  always_ff @(posedge clk_i) begin
    prev_member_valid_q <= u_jet.member_valid && u_jet.u_cone.cone_valid_q[1] &&
        !u_jet.u_cone.iso_valid_q[1];
    prev_claim_q <= u_jet.claim_q;
    prev_held_q <= u_jet.held_q;
    prev_pt_last_q <= u_jet.pt_last;
    prev_clear_q <= pipe_clear_i || !rst_ni;
  end

  always_comb begin
    if (rst_ni && !init_q && !prev_clear_q && !prev_pt_last_q && !prev_member_valid_q) begin
      assert (u_jet.claim_q == prev_claim_q);
      assert (u_jet.held_q == prev_held_q);
    end
  end

  // Seed set reads: the isolation and tau loads alone, each with the seed of its entry
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_jet.iso_insert == (insert_due != '0 || tau_load >= 0));
      for (int unsigned r = 0; r < NumTauRequests; r++) begin
        if (tau_load == int'(r) && seed_q[TauEntry[r]].found) begin
          assert (u_jet.iso_insert_eta == seed_q[TauEntry[r]].eta);
          assert (u_jet.iso_insert_phi == seed_q[TauEntry[r]].phi);
        end
      end
    end
  end

  // Tau requests: each stage in its cycle, with the found flag of its entry, its kind and
  // the loop's signal cone
  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned r = 0; r < NumTauRequests; r++) begin
        if (tau_request_at(age, 1) == int'(r)) begin
          assert (u_jet.tau_tag == TauTagW'(r % NumTaus));
          if (tau_seed_q[r].found) begin
            assert (u_jet.seed_eta == tau_seed_q[r].eta);
            assert (u_jet.seed_phi == tau_seed_q[r].phi);
          end
        end
      end
      assert (u_jet.u_cone.tau_valid_i == (tau_request_at(age, 1) >= 0));
      for (int unsigned s = 0; s < 2; s++) begin
        assert (u_jet.u_cone.tau_valid_q[s] == (tau_request_at(age, TermStage + s) >= 0));
      end
      assert (u_jet.u_cone.tau_mask_valid_q == (tau_tree >= 0));
      for (int unsigned s = 0; s < 4; s++) begin
        assert (u_jet.u_cone.tau_sum_valid_q[s] == (tau_request_at(age, TreeStage + 1 + s) >= 0));
      end
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned r = 0; r < NumTauRequests; r++) begin
          if (tau_request_at(age, TermStage + s) == int'(r)) begin
            assert (u_jet.u_cone.cone_seed_q[s].found == tau_seed_q[r].found);
            assert (u_jet.u_cone.cone_seed_q[s].photon == TauPhotonOnly[r]);
            assert (u_jet.u_cone.cone_seed_q[s].cone_dr2 == loop_settings_q.tau_signal);
          end
        end
      end
    end
  end

  // Tau distance terms against the seed of the isolation entry
  for (genvar e = 0; e < Entries; e++) begin : g_tau_terms
    always_comb begin
      if (rst_ni && !init_q) begin
        for (int unsigned r = 0; r < NumTauRequests; r++) begin
          if (tau_term == int'(r) && tau_seed_q[r].found) begin
            assert (u_jet.u_cone.g_entry[e].deta_q == ref_eta_term(
                u_jet.entry_eta[e], tau_seed_q[r].eta
            ));
            assert (u_jet.u_cone.g_entry[e].dphi_q == ref_phi_term(
                u_jet.entry_phi[e], tau_seed_q[r].phi
            ));
          end
        end
      end
    end
  end

  // Tau masks against the reference, into the pT and count trees alone
  always_comb begin
    if (rst_ni && !init_q) begin
      if (tau_tree >= 0) begin
        assert (u_jet.u_cone.u_pt_tree.load_i[0]);
        assert (u_jet.u_cone.u_pt_tree.mask_i == ref_pt_mask_q);
        assert (u_jet.u_cone.u_count_tree.load_i[0]);
        assert (u_jet.u_cone.u_count_tree.mask_i == ref_count_mask_q);
      end
      if (u_jet.u_cone.tau_valid_q[1]) begin
        assert (!u_jet.member_valid);
        assert (u_jet.member == '0);
      end
      assert ((u_jet.u_cone.tau_load & u_jet.u_cone.sum_load) == '0);
      assert ((u_jet.u_cone.tau_load & u_jet.u_cone.iso_load) == '0);
      assert (u_jet.u_cone.u_pt_tree.load_i ==
          (u_jet.u_cone.sum_load | u_jet.u_cone.iso_load | u_jet.u_cone.tau_load));
    end
  end

  // Taus at the jets: all zero without a seed, else with the seed's slot, eta and phi
  always_comb begin
    if (rst_ni && !init_q && jets.valid) begin
      for (int unsigned t = 0; t < NumTaus; t++) begin
        if (tau_seed_q[t].found) begin
          assert (jets.tau[t].slot == tau_seed_q[t].slot);
          assert (jets.tau[t].eta == tau_seed_q[t].eta);
          assert (jets.tau[t].phi == tau_seed_q[t].phi);
        end else begin
          assert (jets.tau[t] == '0);
        end
      end
    end
  end

  assign cover_past_quota = u_jet.u_iso.hit[2] && u_jet.u_iso.seen_base[2] == 2'(NumIsoTau);

`ifdef COVER_TAU
  // Reach a tau with two prongs and a photon, a photon request with a member, and
  // the last seed set read of a tau seed beside the next event's weight token.
  // They lie past the other goals, and each has a task of its own (TauGoal 1 to
  // 3), because one search for all three takes several times longer. TauGoal 0
  // keeps all three.
  if (TauGoal > 3) begin : g_bad_goal
    $error("jet_iso_fv: no tau cover goal %0d", TauGoal);
  end

  if (TauGoal == 0 || TauGoal == 1) begin : g_cover_prongs
    always_comb begin
      if (rst_ni && !init_q) begin
        cover (tau_mask == 0 && (tau_prong_ref & (tau_prong_ref - 1'b1)) != '0 &&
            tau_photon_ref != '0);
      end
    end
  end

  if (TauGoal == 0 || TauGoal == 2) begin : g_cover_photon
    always_comb begin
      if (rst_ni && !init_q) begin
        cover (tau_mask == 2 && tau_photon_ref != '0);
      end
    end
  end

  if (TauGoal == 0 || TauGoal == 3) begin : g_cover_read
    always_comb begin
      if (rst_ni && !init_q) begin
        cover (tau_load == NumTauRequests - 1 && seed_q[TauEntry[NumTauRequests-1]].found &&
            event_take);
      end
    end
  end
`else
  // Reach seeds of every kind in the seed set, full photon and tau quotas, a tau
  // past its quota, and a request whose sum is not 0. The seed set covers come
  // in the fill, so that the deep steps search for the sum alone.
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (u_jet.u_iso.set_valid_q[0]);
      cover (u_jet.u_iso.set_valid_q[IsoFirstG]);
      cover (u_jet.u_iso.set_valid_q[IsoFirstTau]);
      cover (u_jet.u_iso.set_valid_q[IsoFirstTau-1]);
      cover (u_jet.u_iso.set_valid_q[NumIso-1]);
      cover (cover_past_quota);
      cover (u_jet.iso_sum_valid && u_jet.sum_result.pt != '0);
    end
  end
`endif

  // Fill, loop and sum schedule, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (fill_q <= 6'(LastBeat));
      assert (u_jet.u_capture.pt_run_q == (fill_q != '0));
      if (fill_q != '0) begin
        assert (u_jet.u_capture.pt_beat_q == fill_q);
        assert (since_token_q == AgeW'(fill_q));
        assert (!quiet_q);
      end
      assert (age_q <= SlotAgeW'(LastSlotAge));
      if (age_q != '0 && fill_q != '0) begin
        assert (age_q >= SlotAgeW'(fill_q) + SlotAgeW'(FillGap));
      end
      if (age_q != '0 && fill_q == '0) begin
        assert (since_token_q == AgeW'(age_q) + AgeW'(LastBeat));
      end
      assert (u_jet.loop_q == loop_run);
      assert (u_jet.loop_step_q == (loop_run ? loop_step : '0));
      assert (u_jet.loop_jet_q == (loop_run ? loop_jet : '0));
      assert (u_jet.u_seed.g_level[0].g_stage.valid_q == (loop_run && loop_step == 1));
      assert (u_jet.u_seed.g_level[1].g_stage.valid_q == (loop_run && loop_step == 2));
      assert (u_jet.u_seed.g_level[3].g_stage.valid_q == (loop_run && loop_step == 3));
      assert (u_jet.u_cone.cone_valid_q[0] == (loop_run && loop_step == 4));
      assert (u_jet.u_cone.cone_valid_q[1] == (loop_run && loop_step == 5));
      for (int unsigned j = 0; j < NumJets; j++) begin
        if (loop_run) begin
          assert (u_jet.held_q[j] == (j < loop_jet));
        end
      end
      if (!loop_run) begin
        assert (u_jet.held_q == '0 || u_jet.held_q == '1);
      end
      if (age_q > SlotAgeW'(LoopCycles)) begin
        assert (u_jet.held_q == '1);
      end
      assert (u_jet.sum_q == (age >= int'(issue_age(0)) && age <= int'(issue_age(LastIssue))));
      if (u_jet.sum_q) begin
        assert (u_jet.sum_jet_q == JetIndexW'(issues_before(age)));
      end
      for (int unsigned s = 0; s < 4; s++) begin
        assert (u_jet.u_cone.sum_valid_q[s] == issue_at(age - 1 - int'(s)));
      end
      assert (out_due_q == u_jet.out_valid_q);
      assert (u_jet.back_q == (age > int'(SumStart) && age <= int'(LastSlotAge)));
      if (u_jet.back_q) begin
        assert (u_jet.back_age_q == 6'(age - int'(SumStart) - 1));
      end
    end
  end

  // Prong and photon flags of the half in its fill and of the half in the loop
  for (genvar e = 0; e < Entries; e++) begin : g_kind_store
    assign fill_prong_store[e]  = u_jet.u_capture.g_entry[e].prong_q[u_jet.u_capture.pt_half_q];
    assign fill_photon_store[e] = u_jet.u_capture.g_entry[e].photon_q[u_jet.u_capture.pt_half_q];

    always_comb begin
      if (rst_ni && !init_q && fill_q > 6'(EntrySlot[e] / 2)) begin
        assert (fill_prong_store[e] == fill_prong_q[e]);
        assert (fill_photon_store[e] == fill_photon_q[e]);
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q && age_q != '0) begin
      assert (u_jet.entry_prong == loop_prong_q);
      assert (u_jet.entry_photon == loop_photon_q);
      assert ((u_jet.u_capture.pt_half_q != u_jet.read_half_q) == (fill_q != '0));
    end
  end

  // Tau settings: the event's own from the weight token, and in the loop until its jets
  always_comb begin
    if (rst_ni && !init_q) begin
      if (fill_q != '0) begin
        assert (u_jet.fill_tau_signal_q == settings_q.tau_signal);
        assert (u_jet.fill_tau_pi0_q == settings_q.tau_pi0_pt);
        assert (u_jet.fill_tau_iso_rel_q == settings_q.tau_iso_rel);
      end
      if (age_q != '0) begin
        assert (u_jet.loop_tau_signal_q == loop_settings_q.tau_signal);
        assert (u_jet.loop_tau_pi0_q == loop_settings_q.tau_pi0_pt);
        assert (u_jet.loop_tau_iso_rel_q == loop_settings_q.tau_iso_rel);
      end
    end
  end

  // Tau sequence, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (u_jet.u_iso.tau_run_q == (age >= 1 && age <= int'(age_of(SetHoldEnd))));
      if (u_jet.u_iso.tau_run_q) begin
        assert (u_jet.u_iso.tau_age_q == 5'(age - 1));
        assert (u_jet.u_iso.tau_entry_q == 2'(tau_loads_before(age)));
      end
      assert (u_jet.u_iso.tau_request_valid_q == (tau_request_at(age, 1) >= 0));
      for (int unsigned r = 0; r < NumTauRequests; r++) begin
        if (tau_request_at(age, 1) == int'(r)) begin
          assert (u_jet.u_iso.tau_request_found_q == tau_seed_q[r].found);
          assert (u_jet.u_iso.tau_request_photon_q == TauPhotonOnly[r]);
          assert (u_jet.u_iso.tau_request_signal_q == loop_settings_q.tau_signal);
        end
      end
    end
  end

  // Tau seeds from their first request to the jets, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned t = 0; t < NumTaus; t++) begin
        if (age > int'(age_of(TauLoad[t]))) begin
          assert (u_jet.u_iso.tau_found_q[t] == tau_seed_q[t].found);
          if (tau_seed_q[t].found) begin
            assert (u_jet.u_iso.tau_seed_q[t] ==
                {tau_seed_q[t].slot, tau_seed_q[t].eta, tau_seed_q[t].phi});
          end
        end
        if (u_jet.out_valid_q) begin
          if (tau_seed_q[t].found) begin
            assert (u_jet.out_tau_q[t].slot == tau_seed_q[t].slot);
            assert (u_jet.out_tau_q[t].eta == tau_seed_q[t].eta);
            assert (u_jet.out_tau_q[t].phi == tau_seed_q[t].phi);
          end else begin
            assert (u_jet.out_tau_q[t] == '0);
          end
        end
      end
    end
  end

  // Seed set, requests and results, for the induction
  always_comb begin
    if (rst_ni && !init_q) begin
      if (fill_q != '0) begin
        assert (u_jet.u_iso.gate_q.locked == settings_q.locked);
        assert (u_jet.u_iso.gate_q.e_pt == settings_q.e_pt);
        assert (u_jet.u_iso.gate_q.g_pt == settings_q.g_pt);
        assert (u_jet.u_iso.gate_q.tau_pt == settings_q.tau_pt);
        assert (u_jet.u_iso.fill_bounds_q.eg_cone == settings_q.eg_cone);
        assert (u_jet.u_iso.fill_bounds_q.eg_inner == settings_q.eg_inner);
        assert (u_jet.u_iso.fill_bounds_q.tau_cone == settings_q.tau_cone);
        assert (u_jet.u_iso.fill_bounds_q.tau_inner == settings_q.tau_inner);
      end
      if (loop_run) begin
        assert (u_jet.u_iso.loop_bounds_q.eg_cone == loop_settings_q.eg_cone);
        assert (u_jet.u_iso.loop_bounds_q.eg_inner == loop_settings_q.eg_inner);
        assert (u_jet.u_iso.loop_bounds_q.tau_cone == loop_settings_q.tau_cone);
        assert (u_jet.u_iso.loop_bounds_q.tau_inner == loop_settings_q.tau_inner);
      end
      for (int unsigned k = 0; k < NumKinds; k++) begin
        assert (u_jet.u_iso.seen_q[k] == count_q[k]);
      end
      for (int unsigned i = 0; i < NumIso; i++) begin
        assert (u_jet.u_iso.set_valid_q[i] == seed_q[i].found);
        if (seed_q[i].found) begin
          assert (u_jet.u_iso.set_q[i] == {seed_q[i].slot, seed_q[i].eta, seed_q[i].phi});
        end
      end
      assert (u_jet.u_iso.run_q == (age >= 1 && age < int'(request_age(NumIso - 1))));
      if (u_jet.u_iso.run_q) begin
        assert (u_jet.u_iso.age_q == 4'(age - 1));
        assert (u_jet.u_iso.entry_q == TagW'(requests_before(age)));
      end
      assert (u_jet.u_iso.request_valid_q == request_at(age));
      for (int unsigned s = 0; s < 2; s++) begin
        assert (u_jet.u_cone.iso_valid_q[s] == request_at(age - 1 - int'(s)));
      end
      assert (u_jet.u_cone.iso_mask_valid_q == request_at(age - 3));
      for (int unsigned s = 0; s < 4; s++) begin
        assert (u_jet.u_cone.iso_sum_valid_q[s] == request_at(age - 4 - int'(s)));
      end
      for (int unsigned i = 0; i < NumIso; i++) begin
        if (age >= int'(request_age(i)) && age <= int'(request_age(NumIso - 1))) begin
          assert (u_jet.u_iso.result_kind_q[i] == entry_ref[i].kind);
          assert (u_jet.u_iso.result_slot_q[i] == entry_ref[i].slot);
        end
      end
      if (age > int'(request_age(NumIso - 1))) begin
        for (int unsigned i = 0; i < NumIso; i++) begin
          assert (u_jet.u_iso.result_kind_q[i] == done_q[i].kind);
          assert (u_jet.u_iso.result_slot_q[i] == done_q[i].slot);
        end
      end
      if (u_jet.out_valid_q) begin
        for (int unsigned i = 0; i < NumIso; i++) begin
          assert (u_jet.out_iso_q[i].kind == done_q[i].kind);
          assert (u_jet.out_iso_q[i].slot == done_q[i].slot);
        end
      end
    end
  end
`endif

  // Outputs the checks do not use
  logic unused_jets;
  assign unused_jets = ^jets;

endmodule
