// Seeded-cone jets

module ym_jet_cluster
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type jets_t = ym_pkg::ym_jets_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pipe_clear_i,
    input  ym_bank_t      [            1:0] bank_i,
    input  logic                            jtab_req_i,
    input  logic                            jtab_write_i,
    input  logic                            jtab_bank_i,
    input  logic          [JetCalAddrW-1:0] jtab_addr_i,
    input  ym_jtab_word_t                   jtab_wdata_i,
    output ym_jtab_word_t                   jtab_rdata_o,
    input  cand_beat_t                      weight_beat_i,
    input  logic                            weight_token_valid_i,
    input  token_t                          weight_token_i,
    input  cand_beat_t                      cand_beat_i,
    input  logic                            cand_token_valid_i,
    input  token_t                          cand_token_i,
    output jets_t                           jets_o
);

  localparam int unsigned Entries = jet_slots(Cfg);
  localparam int unsigned JetIndexW = $clog2(NumJets);
  localparam int unsigned TauTagW = $clog2(NumTaus);
  localparam int unsigned StepW = $clog2(JetLoopCycles);
  localparam int unsigned BeatW = $clog2(CandBeats);
  localparam int unsigned LastJet = NumJets - 1;
  localparam int unsigned LastStep = JetLoopCycles - 1;
  localparam int unsigned LoopCycles = JetLoopCycles * NumJets;

  // Latencies of the seed tree, the distance stages, the sums, the calibration, the sort and the HT
  localparam int unsigned SeedLatency = 3;
  localparam int unsigned ConeLatency = 2;
  localparam int unsigned SumLatency = 4;
  localparam int unsigned CalLatency = 6;
  localparam int unsigned SortLayersPerStage = 2;
  localparam int unsigned SortLatency = 3;
  localparam int unsigned HtLatency = 4;

  // Sums start in the cycle after the last px and py write, counted from the loop start
  localparam int unsigned SumStart = OffCandOut + CandBeats - OffJetLoop;
  localparam int unsigned SumBeginJet = (SumStart - 1) / JetLoopCycles;
  localparam int unsigned SumBeginStep = (SumStart - 1) % JetLoopCycles;
  localparam int unsigned BackCycles = OffJets - OffJetLoop - SumStart;
  localparam int unsigned BackW = $clog2(BackCycles);
  localparam int unsigned LastIssueAge = LoopCycles - SumStart;
  localparam int unsigned OutLatency = OffJets - OffCandIn;
  localparam int unsigned CandDelay = OffCandOut - OffCandIn;

  localparam logic [JetCalPtW-1:0] JetPtMax = JetCalPtW'(2 ** JetPtW - 1);

  typedef struct packed {
    logic              found;
    logic [AngleW-1:0] eta;
    logic [AngleW-1:0] phi;
  } seed_rec_t;

  typedef struct packed {
    logic [JetExactPtW-1:0]        pt;
    logic signed [JetExactXyW-1:0] px;
    logic signed [JetExactXyW-1:0] py;
    logic [JetMembersW-1:0]        members;
    logic                          sat;
  } sum_rec_t;

  typedef struct packed {
    logic [JetMembersW-1:0] members;
    logic                   sat;
  } member_rec_t;

  // Larger calibrated pT first, then the jet formed first
  typedef struct packed {
    logic [JetCalPtW-1:0] pt;
    logic [JetIndexW-1:0] order;
  } sort_key_t;

  // Event and settings
  logic event_take;
  logic [SlotW-1:0] fill_slot_q;
  logic [JetDr2W-1:0] fill_cone_q;
  logic [JetExactPtW-1:0] fill_ht_pt_q;
  logic [AngleW-2:0] fill_ht_eta_q;
  logic [JetDr2W-1:0] fill_tau_signal_q;
  logic [PtW-1:0] fill_tau_pi0_q;
  logic [TauIsoRelW-1:0] fill_tau_iso_rel_q;
  logic fill_bank_q;
  logic fill_cal_enable_q;
  logic [JetCalShiftW-1:0] fill_cal_shift_q;

  // Capture
  logic pt_half;
  logic pt_last;
  logic pt_write;
  logic [BeatW-1:0] pt_beat;
  logic xy_write;
  logic xy_half;
  logic xy_last;
  logic [Entries-1:0][PtW-1:0] entry_pt;
  logic [Entries-1:0][AngleW-1:0] entry_eta;
  logic [Entries-1:0][AngleW-1:0] entry_phi;
  logic [Entries-1:0] entry_sat;
  logic [Entries-1:0] entry_seed;
  logic [Entries-1:0] entry_prong;
  logic [Entries-1:0] entry_photon;
  logic [Entries-1:0][PxW-1:0] entry_px;
  logic [Entries-1:0][PxW-1:0] entry_py;

  // Loop
  logic loop_q;
  logic [StepW-1:0] loop_step_q;
  logic [JetIndexW-1:0] loop_jet_q;
  logic read_half_q;
  logic [SlotW-1:0] loop_slot_q;
  logic [JetDr2W-1:0] loop_cone_q;
  logic [JetExactPtW-1:0] loop_ht_pt_q;
  logic [AngleW-2:0] loop_ht_eta_q;
  logic [JetDr2W-1:0] loop_tau_signal_q;
  logic [PtW-1:0] loop_tau_pi0_q;
  logic [TauIsoRelW-1:0] loop_tau_iso_rel_q;
  logic loop_bank_q;
  logic loop_cal_enable_q;
  logic [JetCalShiftW-1:0] loop_cal_shift_q;
  logic [Entries-1:0] claim_q;
  logic seed_start;
  logic seed_valid;
  logic seed_found;
  logic [CandSlotW-1:0] seed_slot;
  logic [PtW-1:0] seed_pt;
  logic [AngleW-1:0] seed_eta;
  logic [AngleW-1:0] seed_phi;
  logic member_valid;
  logic [JetIndexW-1:0] member_tag;
  logic [Entries-1:0] member;
  seed_rec_t jet_seed_q[NumJets];

  // Isolation
  logic iso_insert;
  logic [AngleW-1:0] iso_insert_eta;
  logic [AngleW-1:0] iso_insert_phi;
  logic iso_valid;
  logic iso_found;
  logic [CandSlotW-1:0] iso_slot;
  logic [JetDr2W-1:0] iso_cone;
  logic [JetDr2W-1:0] iso_inner;
  logic [JetIndexW-1:0] iso_tag;
  logic iso_sum_valid;
  logic [JetIndexW-1:0] iso_sum_tag;
  ym_iso_t [NumIso-1:0] iso_entries;
  ym_iso_t [NumIso-1:0] out_iso_q;

  // Taus
  logic tau_valid;
  logic tau_found;
  logic [JetDr2W-1:0] tau_signal;
  logic tau_photon;
  logic [TauTagW-1:0] tau_tag;
  logic tau_sum_valid;
  logic tau_sum_photon;
  logic [TauTagW-1:0] tau_sum_tag;
  ym_tau_t [NumTaus-1:0] tau_entries;
  ym_tau_t [NumTaus-1:0] out_tau_q;

  // Held masks and sums
  logic [NumJets-1:0] held_q;
  logic [Entries-1:0] held_mask_q[NumJets];
  logic sum_begin;
  logic sum_q;
  logic [JetIndexW-1:0] sum_jet_q;
  logic sum_issue;
  logic sum_valid;
  logic [JetIndexW-1:0] sum_tag;
  sum_rec_t sum_result;
  member_rec_t jet_member_q[NumJets];

  // Calibration
  logic cal_load;
  logic [JetIndexW-1:0] cal_load_tag;
  ym_jet_cal_t [NumJets-1:0] jet_cal;
  logic [NumJets-1:0][JetCalFactorW-1:0] jet_factor;

  // Sort and output
  logic back_q;
  logic [BackW-1:0] back_age_q;
  logic sort_start_q;
  sort_key_t [NumJets-1:0] sort_in;
  logic sort_valid;
  sort_key_t [NumJets-1:0] sorted;
  logic out_load;
  logic out_valid_q;
  logic [SlotW-1:0] out_slot_q;
  ym_jet_t [NumJets-1:0] out_jet_d;
  ym_jet_cal_t [NumJets-1:0] out_exact_d;
  ym_jet_t [NumJets-1:0] out_jet_q;
  ym_jet_cal_t [NumJets-1:0] out_exact_q;

  // HT
  logic [NumJets-1:0] ht_found;
  logic [NumJets-1:0][AngleW-1:0] ht_eta;
  logic ht_valid;
  ym_ht_sums_t ht_sums;

  // Take a weight token unless a clear discards it
  assign event_take = weight_token_valid_i && !pipe_clear_i;

  always_ff @(posedge clk_i) begin
    if (event_take) begin
      fill_slot_q <= weight_token_i.slot;
      fill_cone_q <= bank_i[weight_token_i.bank].jet_cone_dr2;
      fill_ht_pt_q <= bank_i[weight_token_i.bank].ht_jet_pt;
      fill_ht_eta_q <= bank_i[weight_token_i.bank].ht_jet_eta;
      fill_tau_signal_q <= bank_i[weight_token_i.bank].tau_signal_dr2;
      fill_tau_pi0_q <= bank_i[weight_token_i.bank].tau_pi0_pt;
      fill_tau_iso_rel_q <= bank_i[weight_token_i.bank].tau_iso_rel;
      fill_bank_q <= weight_token_i.bank;
      fill_cal_enable_q <= bank_i[weight_token_i.bank].jet_cal_enable;
      fill_cal_shift_q <= bank_i[weight_token_i.bank].jet_cal_shift;
    end
  end

  // Capture both streams into the event's half
  ym_jet_capture #(
      .Cfg        (Cfg),
      .cand_beat_t(cand_beat_t)
  ) u_capture (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .pt_start_i (weight_token_valid_i),
      .locked_i   (weight_token_i.locked),
      .seed_pt_i  (bank_i[weight_token_i.bank].jet_seed_pt),
      .pt_beat_i  (weight_beat_i),
      .pt_half_o  (pt_half),
      .pt_last_o  (pt_last),
      .pt_write_o (pt_write),
      .pt_beat_o  (pt_beat),
      .xy_token_i (cand_token_valid_i),
      .xy_beat_i  (cand_beat_i),
      .xy_write_o (xy_write),
      .xy_half_o  (xy_half),
      .xy_last_o  (xy_last),
      .read_half_i(read_half_q),
      .pt_o       (entry_pt),
      .eta_o      (entry_eta),
      .phi_o      (entry_phi),
      .sat_o      (entry_sat),
      .seed_o     (entry_seed),
      .prong_o    (entry_prong),
      .photon_o   (entry_photon),
      .px_o       (entry_px),
      .py_o       (entry_py)
  );

  // Find the isolation seeds, send their and the taus' requests between the jet seeds
  ym_jet_iso #(
      .Cfg        (Cfg),
      .cand_beat_t(cand_beat_t)
  ) u_iso (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .clear_i                 (pipe_clear_i),
      .take_i                  (event_take),
      .locked_i                (weight_token_i.locked),
      .bank_i                  (bank_i[weight_token_i.bank]),
      .tau_signal_dr2_i        (loop_tau_signal_q),
      .tau_pi0_pt_i            (loop_tau_pi0_q),
      .tau_iso_rel_i           (loop_tau_iso_rel_q),
      .write_i                 (pt_write),
      .beat_i                  (pt_beat),
      .cand_i                  (weight_beat_i),
      .loop_start_i            (pt_last),
      .insert_o                (iso_insert),
      .insert_eta_o            (iso_insert_eta),
      .insert_phi_o            (iso_insert_phi),
      .request_valid_o         (iso_valid),
      .request_found_o         (iso_found),
      .request_slot_o          (iso_slot),
      .request_cone_dr2_o      (iso_cone),
      .request_inner_dr2_o     (iso_inner),
      .request_tag_o           (iso_tag),
      .tau_request_valid_o     (tau_valid),
      .tau_request_found_o     (tau_found),
      .tau_request_signal_dr2_o(tau_signal),
      .tau_request_photon_o    (tau_photon),
      .tau_request_tag_o       (tau_tag),
      .sum_valid_i             (iso_sum_valid),
      .sum_tag_i               (iso_sum_tag),
      .sum_pt_i                (sum_result.pt),
      .iso_o                   (iso_entries),
      .tau_sum_valid_i         (tau_sum_valid),
      .tau_sum_photon_i        (tau_sum_photon),
      .tau_sum_tag_i           (tau_sum_tag),
      .sum_count_i             (sum_result.members),
      .sum_sat_i               (sum_result.sat),
      .tau_o                   (tau_entries)
  );

  // Run eight iterations from the cycle after the last pT, whatever the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q      <= 1'b0;
      loop_step_q <= '0;
      loop_jet_q  <= '0;
      read_half_q <= 1'b0;
    end else if (pipe_clear_i) begin
      loop_q      <= 1'b0;
      loop_step_q <= '0;
      loop_jet_q  <= '0;
      read_half_q <= 1'b0;
    end else if (pt_last) begin
      loop_q      <= 1'b1;
      loop_step_q <= '0;
      loop_jet_q  <= '0;
      read_half_q <= pt_half;
    end else if (loop_q) begin
      if (loop_step_q == StepW'(LastStep)) begin
        loop_q      <= loop_jet_q != JetIndexW'(LastJet);
        loop_step_q <= '0;
        loop_jet_q  <= loop_jet_q + 1'b1;
      end else begin
        loop_step_q <= loop_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pt_last) begin
      loop_slot_q <= fill_slot_q;
      loop_cone_q <= fill_cone_q;
      loop_ht_pt_q <= fill_ht_pt_q;
      loop_ht_eta_q <= fill_ht_eta_q;
      loop_tau_signal_q <= fill_tau_signal_q;
      loop_tau_pi0_q <= fill_tau_pi0_q;
      loop_tau_iso_rel_q <= fill_tau_iso_rel_q;
      loop_bank_q <= fill_bank_q;
      loop_cal_enable_q <= fill_cal_enable_q;
      loop_cal_shift_q <= fill_cal_shift_q;
    end
  end

  // Select the seed at the first step of each iteration
  assign seed_start = loop_q && loop_step_q == '0;

  ym_jet_seed #(
      .Cfg(Cfg)
  ) u_seed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (pipe_clear_i),
      .valid_i     (seed_start),
      .pt_i        (entry_pt),
      .eta_i       (entry_eta),
      .phi_i       (entry_phi),
      .seed_i      (entry_seed),
      .claim_i     (claim_q),
      .insert_i    (iso_insert),
      .insert_eta_i(iso_insert_eta),
      .insert_phi_i(iso_insert_phi),
      .valid_o     (seed_valid),
      .found_o     (seed_found),
      .slot_o      (seed_slot),
      .pt_o        (seed_pt),
      .eta_o       (seed_eta),
      .phi_o       (seed_phi)
  );

  always_ff @(posedge clk_i) begin
    if (seed_valid) begin
      jet_seed_q[loop_jet_q] <= '{
          found: seed_found,
          eta: seed_found ? seed_eta : '0,
          phi: seed_found ? seed_phi : '0
      };
    end
  end

  // Test every entry against the seed's cone and sum the held masks
  ym_jet_cone #(
      .Cfg (Cfg),
      .TagW(JetIndexW)
  ) u_cone (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (pipe_clear_i),
      .pt_i            (entry_pt),
      .eta_i           (entry_eta),
      .phi_i           (entry_phi),
      .sat_i           (entry_sat),
      .prong_i         (entry_prong),
      .photon_i        (entry_photon),
      .px_i            (entry_px),
      .py_i            (entry_py),
      .seed_valid_i    (seed_valid),
      .seed_found_i    (seed_found),
      .seed_slot_i     (seed_slot),
      .seed_eta_i      (seed_eta),
      .seed_phi_i      (seed_phi),
      .cone_dr2_i      (loop_cone_q),
      .seed_tag_i      (loop_jet_q),
      .iso_valid_i     (iso_valid),
      .iso_found_i     (iso_found),
      .iso_slot_i      (iso_slot),
      .iso_cone_dr2_i  (iso_cone),
      .iso_inner_dr2_i (iso_inner),
      .iso_tag_i       (iso_tag),
      .tau_valid_i     (tau_valid),
      .tau_found_i     (tau_found),
      .tau_signal_dr2_i(tau_signal),
      .tau_photon_i    (tau_photon),
      .tau_tag_i       (tau_tag),
      .exclude_i       (claim_q),
      .member_valid_o  (member_valid),
      .member_tag_o    (member_tag),
      .member_o        (member),
      .sum_valid_i     (sum_issue),
      .sum_tag_i       (sum_jet_q),
      .sum_mask_i      (held_mask_q[sum_jet_q]),
      .sum_valid_o     (sum_valid),
      .sum_tag_o       (sum_tag),
      .sum_pt_o        (sum_result.pt),
      .sum_px_o        (sum_result.px),
      .sum_py_o        (sum_result.py),
      .sum_members_o   (sum_result.members),
      .sum_sat_o       (sum_result.sat),
      .iso_sum_valid_o (iso_sum_valid),
      .iso_sum_tag_o   (iso_sum_tag),
      .tau_sum_valid_o (tau_sum_valid),
      .tau_sum_photon_o(tau_sum_photon),
      .tau_sum_tag_o   (tau_sum_tag)
  );

  // Claim the members and hold each jet's mask until its px and py exist
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
      held_q  <= '0;
    end else if (pipe_clear_i) begin
      claim_q <= '0;
      held_q  <= '0;
    end else if (pt_last) begin
      claim_q <= '0;
      held_q  <= '0;
    end else if (member_valid) begin
      claim_q <= claim_q | member;
      held_q[member_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (member_valid) begin
      held_mask_q[member_tag] <= member;
    end
  end

  // Sum the held masks in jet order, each once it is held
  assign sum_begin = loop_q && loop_jet_q == JetIndexW'(SumBeginJet) &&
      loop_step_q == StepW'(SumBeginStep);
  assign sum_issue = sum_q && held_q[sum_jet_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q     <= 1'b0;
      sum_jet_q <= '0;
    end else if (pipe_clear_i) begin
      sum_q     <= 1'b0;
      sum_jet_q <= '0;
    end else if (sum_begin) begin
      sum_q     <= 1'b1;
      sum_jet_q <= '0;
    end else if (sum_issue) begin
      sum_q     <= sum_jet_q != JetIndexW'(LastJet);
      sum_jet_q <= sum_jet_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid) begin
      jet_member_q[sum_tag] <= '{members: sum_result.members, sat: sum_result.sat};
    end
  end

  // Scale each jet by the factor of its bin, from the table of the event's own bank
  ym_jet_calib u_calib (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (pipe_clear_i),
      .enable_i    (loop_cal_enable_q),
      .shift_i     (loop_cal_shift_q),
      .bank_i      (loop_bank_q),
      .jtab_req_i  (jtab_req_i),
      .jtab_write_i(jtab_write_i),
      .jtab_bank_i (jtab_bank_i),
      .jtab_addr_i (jtab_addr_i),
      .jtab_wdata_i(jtab_wdata_i),
      .jtab_rdata_o(jtab_rdata_o),
      .sum_valid_i (sum_valid),
      .sum_tag_i   (sum_tag),
      .sum_i       ('{pt: sum_result.pt, px: sum_result.px, py: sum_result.py}),
      .found_i     (jet_seed_q[sum_tag].found),
      .eta_i       (jet_seed_q[sum_tag].eta),
      .load_o      (cal_load),
      .load_tag_o  (cal_load_tag),
      .cal_o       (jet_cal),
      .factor_o    (jet_factor)
  );

  // Count the cycles from the first sum to the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q       <= 1'b0;
      back_age_q   <= '0;
      sort_start_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (pipe_clear_i) begin
      back_q       <= 1'b0;
      back_age_q   <= '0;
      sort_start_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (sum_begin) begin
        back_q     <= 1'b1;
        back_age_q <= '0;
      end else if (back_q) begin
        back_q     <= !out_load;
        back_age_q <= back_age_q + 1'b1;
      end
      sort_start_q <= cal_load && cal_load_tag == JetIndexW'(LastJet);
      out_valid_q  <= out_load;
    end
  end

  // Sort the eight jets once the last one is calibrated
  always_comb begin
    for (int unsigned j = 0; j < NumJets; j++) begin
      sort_in[j] = '{pt: jet_cal[j].pt, order: ~JetIndexW'(j)};
    end
  end

  ym_bitonic_sorter #(
      .entry_t       (sort_key_t),
      .N             (NumJets),
      .LayersPerStage(SortLayersPerStage)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .in_valid_i (sort_start_q),
      .in_i       (sort_in),
      .out_valid_o(sort_valid),
      .out_o      (sorted)
  );

  // Sum the HT jets in formation order while the sort runs
  always_comb begin
    for (int unsigned j = 0; j < NumJets; j++) begin
      ht_found[j] = jet_seed_q[j].found;
      ht_eta[j]   = jet_seed_q[j].eta;
    end
  end

  ym_jet_ht u_ht (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (pipe_clear_i),
      .valid_i  (sort_start_q),
      .found_i  (ht_found),
      .eta_i    (ht_eta),
      .exact_i  (jet_cal),
      .min_pt_i (loop_ht_pt_q),
      .max_eta_i(loop_ht_eta_q),
      .valid_o  (ht_valid),
      .sums_o   (ht_sums)
  );

  // Gather each sorted jet, saturate its record pT and zero the jets never formed
  always_comb begin
    for (int unsigned i = 0; i < NumJets; i++) begin
      logic [JetIndexW-1:0] jet;
      jet            = ~sorted[i].order;
      out_jet_d[i]   = '0;
      out_exact_d[i] = '0;
      if (jet_seed_q[jet].found) begin
        out_jet_d[i].pt = (jet_cal[jet].pt > JetPtMax) ? '1 : JetPtW'(jet_cal[jet].pt);
        out_jet_d[i].eta = jet_seed_q[jet].eta;
        out_jet_d[i].phi = jet_seed_q[jet].phi;
        out_jet_d[i].members = jet_member_q[jet].members;
        out_jet_d[i].sat = jet_member_q[jet].sat;
        out_jet_d[i].pt_ovf = jet_cal[jet].pt > JetPtMax;
        out_jet_d[i].factor = jet_factor[jet];
        out_exact_d[i] = jet_cal[jet];
      end
    end
  end

  // Drive the jets at their fixed offset
  assign out_load = back_q && back_age_q == BackW'(BackCycles - 1);

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_slot_q  <= loop_slot_q;
      out_jet_q   <= out_jet_d;
      out_exact_q <= out_exact_d;
      out_iso_q   <= iso_entries;
      out_tau_q   <= tau_entries;
    end
  end

  // A clear in the cycle of the jets loses them with their event
  always_comb begin
    jets_o       = '0;
    jets_o.valid = out_valid_q && !pipe_clear_i;
    jets_o.slot  = out_slot_q;
    jets_o.jet   = out_jet_q;
    jets_o.exact = out_exact_q;
    jets_o.ht    = ht_sums;
    jets_o.iso   = out_iso_q;
    jets_o.tau   = out_tau_q;
  end

  // Fields the jets do not use
  logic unused_inputs;
  assign unused_inputs = ^{weight_token_i, cand_token_i, bank_i, seed_pt, xy_write, xy_half, xy_last};

  // Checks
  if (OffJetLoop != OffCandIn + CandBeats) begin : g_bad_loop_start
    $error("ym_jet_cluster: the loop must start in the cycle after the last pT");
  end

  if (SeedLatency + ConeLatency + 1 != JetLoopCycles) begin : g_bad_loop
    $error("ym_jet_cluster: seed select and cone test do not fill %0d cycles", JetLoopCycles);
  end

  if (SumStart == 0 || SumStart >= LoopCycles) begin : g_bad_sum_start
    $error("ym_jet_cluster: the sums must start inside the loop");
  end

  if (LastIssueAge + SumLatency + CalLatency + SortLatency > BackCycles - 1) begin : g_bad_schedule
    $error("ym_jet_cluster: the sort ends after the jets are due at %0d", OffJets);
  end

  if (LastIssueAge + SumLatency + CalLatency + HtLatency > BackCycles - 1) begin : g_bad_ht_schedule
    $error("ym_jet_cluster: the HT sums end after the jets are due at %0d", OffJets);
  end

`ifndef SYNTHESIS
  localparam int unsigned AgeW = $clog2(OutLatency + 2);

  // Isolation request cycles after R from the schedule, counted here from the last pT
  localparam int unsigned OffIsoRequest = 188;
  localparam int unsigned IsoRequestSkip = 5;
  localparam int unsigned LastPtOffset = OffJetLoop - 1;

  function automatic int unsigned iso_request_delay(input int unsigned entry);
    return OffIsoRequest + entry + int'(entry >= IsoRequestSkip) - LastPtOffset;
  endfunction

  // Tau requests after R: all members of each tau, then its photons
  localparam int unsigned OffTauRequest = 197;
  localparam int unsigned OffTauPhotonRequest = 200;

  function automatic int unsigned tau_request_delay(input int unsigned tau, input bit photon);
    return (photon ? OffTauPhotonRequest : OffTauRequest) + tau - LastPtOffset;
  endfunction

  localparam int unsigned DelayMax = tau_request_delay(NumTaus - 1, 1'b1);

  function automatic logic [DelayMax:1] tau_request_mask();
    logic [DelayMax:1] mask;
    mask = '0;
    for (int unsigned t = 0; t < NumTaus; t++) begin
      mask[tau_request_delay(t, 1'b0)] = 1'b1;
      mask[tau_request_delay(t, 1'b1)] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [DelayMax:1] TauRequestAt = tau_request_mask();

  function automatic logic [DelayMax:1] iso_request_mask();
    logic [DelayMax:1] mask;
    mask = '0;
    for (int unsigned i = 0; i < NumIso; i++) mask[iso_request_delay(i)] = 1'b1;
    return mask;
  endfunction

  localparam logic [DelayMax:1] IsoRequestAt = iso_request_mask();

  logic [DelayMax:1] loop_started_q;

  logic orphan;
  logic [AgeW-1:0] clear_age;
  logic [AgeW-1:0] take_age;
  logic xy_done_q;
  logic sorted_q;
  logic summed_q;
  logic [OutLatency:1] taken_q;

  // Mark the streams of a discarded event and age the clear and the last weight token
  ym_clear_track #(
      .AgeW(AgeW)
  ) u_clear_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .start_i    (weight_token_valid_i),
      .take_i     (event_take),
      .orphan_o   (orphan),
      .clear_age_o(clear_age),
      .take_age_o (take_age)
  );

  // Note the last px and py write of the event in the loop, its sort and its HT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xy_done_q <= 1'b0;
      sorted_q  <= 1'b0;
      summed_q  <= 1'b0;
    end else if (pipe_clear_i) begin
      xy_done_q <= 1'b0;
      sorted_q  <= 1'b0;
      summed_q  <= 1'b0;
    end else begin
      if (pt_last) xy_done_q <= 1'b0;
      else if (xy_last && xy_half == read_half_q) xy_done_q <= 1'b1;
      if (out_load) sorted_q <= 1'b0;
      else if (sort_valid) sorted_q <= 1'b1;
      if (out_load) summed_q <= 1'b0;
      else if (ht_valid) summed_q <= 1'b1;
    end
  end

  // Age the loop starts that no clear has lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_started_q <= '0;
    end else if (pipe_clear_i) begin
      loop_started_q <= '0;
    end else begin
      loop_started_q <= DelayMax'({loop_started_q, pt_last});
    end
  end

  // Keep the weight tokens of the last OutLatency cycles that no clear has lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (pipe_clear_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= OutLatency'({taken_q, event_take});
    end
  end

  function automatic logic masks_disjoint(input logic [NumJets-1:0] held,
                                          input logic [Entries-1:0] masks[NumJets]);
    logic [Entries-1:0] seen;
    seen = '0;
    for (int unsigned j = 0; j < NumJets; j++) begin
      if (held[j]) begin
        if ((seen & masks[j]) != '0) return 1'b0;
        seen |= masks[j];
      end
    end
    return 1'b1;
  endfunction

  // A formed jet has a member even when its calibrated values are zero
  function automatic logic zero_after_missing(input ym_jet_t [NumJets-1:0] jet,
                                              input ym_jet_cal_t [NumJets-1:0] exact);
    logic missing;
    logic ok;
    missing = 1'b0;
    ok = 1'b1;
    for (int unsigned i = 0; i < NumJets; i++) begin
      ok &= jet[i].members != '0 || (jet[i] == '0 && exact[i] == '0);
      ok &= !missing || jet[i].members == '0;
      missing |= jet[i].members == '0;
    end
    return ok;
  endfunction

  // Record pT saturated from the calibrated pT, in descending order
  function automatic logic jets_in_order(input ym_jet_t [NumJets-1:0] jet,
                                         input ym_jet_cal_t [NumJets-1:0] exact);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < NumJets; i++) begin
      ok &= jet[i].pt_ovf == (exact[i].pt > JetPtMax);
      ok &= jet[i].pt == (jet[i].pt_ovf ? '1 : JetPtW'(exact[i].pt));
      ok &= jet[i].reserved == '0;
      ok &= i == 0 || exact[i].pt <= exact[i-1].pt;
    end
    return ok;
  endfunction

  // The HT sums take some of the jets at most
  function automatic logic ht_within_jets(input logic [HtSumPtW-1:0] ht_sum,
                                          input ym_jet_cal_t [NumJets-1:0] exact);
    logic [HtSumPtW-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < NumJets; i++) total += HtSumPtW'(exact[i].pt);
    return ht_sum <= total;
  endfunction

  // Cycle after the first sum in which each jet's calibrated values load
  function automatic int unsigned cal_load_age(input int unsigned jet);
    int unsigned issue;
    issue = SumStart;
    for (int unsigned j = 0; j <= jet; j++) begin
      if (j > 0) issue++;
      if (issue < JetLoopCycles * (j + 1)) issue = JetLoopCycles * (j + 1);
    end
    return issue - SumStart + SumLatency + CalLatency - 1;
  endfunction

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pipe_clear_i, weight_token_valid_i, cand_token_valid_i}
  ));

  a_token_with_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    weight_token_valid_i |-> weight_beat_i.valid && weight_beat_i.first);

  a_cand_token_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_token_valid_i && !orphan && !pipe_clear_i && clear_age > AgeW'(CandDelay) |->
      take_age == AgeW'(CandDelay) && cand_token_i.slot == fill_slot_q);

  a_loop_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_last |-> !loop_q && !sum_q);

  a_member_on_last_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    member_valid |-> loop_q && loop_step_q == StepW'(LastStep) && member_tag == loop_jet_q);

  a_seed_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_valid |-> loop_q && loop_step_q == StepW'(SeedLatency));

  a_claims_grow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_q && !pipe_clear_i |=> (claim_q & $past(
      claim_q
  )) == $past(
      claim_q
  ));

  a_claims_by_jets_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !member_valid && !pt_last && !pipe_clear_i |=> claim_q == $past(
      claim_q
  ) && held_q == $past(
      held_q
  ));

  a_member_unclaimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) member_valid |-> (member & claim_q) == '0);

  a_no_member_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_valid && loop_jet_q != '0 && !jet_seed_q[loop_jet_q-1'b1].found |-> !seed_found);

  a_masks_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_issue |-> masks_disjoint(
      held_q, held_mask_q
  ));

  a_sum_after_last_xy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_issue |-> xy_done_q && !(xy_write && xy_half == read_half_q));

  a_no_pt_write_while_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_take |-> !loop_q && !sum_q || pt_half == read_half_q);

  a_sorted_before_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_load |-> sorted_q);

  a_ht_before_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_load |-> summed_q);

  a_no_ht_without_jets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jets_o.valid && jets_o.jet[0] == '0 |-> jets_o.ht == '0);

  a_jets_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jets_o.valid == (taken_q[OutLatency] && !pipe_clear_i));

  a_missing_jets_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_o.valid |-> zero_after_missing(
      jets_o.jet, jets_o.exact
  ));

  a_jets_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_o.valid |-> jets_in_order(
      jets_o.jet, jets_o.exact
  ));

  a_ht_within_jets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_o.valid |-> ht_within_jets(
      jets_o.ht.sum, jets_o.exact
  ));

  for (genvar j = 0; j < NumJets; j++) begin : g_cal_load
    localparam int unsigned LoadAge = cal_load_age(j);

    a_cal_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      back_q && back_age_q == BackW'(LoadAge) |-> cal_load && cal_load_tag == JetIndexW'(j));
  end

  a_cal_only_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cal_load |-> back_q && back_age_q == BackW'(cal_load_age(
      cal_load_tag
  )));

  a_cal_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (loop_q || back_q) && !pt_last && !pipe_clear_i |=> $stable(
      {loop_bank_q, loop_cal_enable_q, loop_cal_shift_q}
  ));

  for (genvar i = 0; i < NumIso; i++) begin : g_iso_request
    localparam int unsigned Delay = iso_request_delay(i);

    a_iso_request_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_started_q[Delay] |-> iso_valid && iso_tag == JetIndexW'(i));
  end

  a_iso_request_only_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iso_valid |-> (loop_started_q & IsoRequestAt) != '0);

  for (genvar t = 0; t < NumTaus; t++) begin : g_tau_request
    localparam int unsigned Delay = tau_request_delay(t, 1'b0);
    localparam int unsigned PhotonDelay = tau_request_delay(t, 1'b1);

    a_tau_request_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_started_q[Delay] |-> tau_valid && !tau_photon && tau_tag == TauTagW'(t) &&
        tau_signal == loop_tau_signal_q);

    a_tau_photon_request_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_started_q[PhotonDelay] |-> tau_valid && tau_photon && tau_tag == TauTagW'(t) &&
        tau_signal == loop_tau_signal_q);

    // A tau without a seed is all zero, and one with a seed names the isolation entry's slot and sum
    a_missing_tau_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_o.valid && jets_o.iso[IsoFirstTau+t].kind == IsoNone |-> jets_o.tau[t] == '0);

    a_tau_seed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_o.valid && jets_o.iso[IsoFirstTau+t].kind == IsoTau |->
        jets_o.tau[t].slot == jets_o.iso[IsoFirstTau+t].slot &&
        jets_o.tau[t].iso == jets_o.iso[IsoFirstTau+t].sum && jets_o.tau[t].reserved == '0);
  end

  a_tau_request_only_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_valid |-> (loop_started_q & TauRequestAt) != '0);

  a_tau_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (loop_q || back_q) && !pt_last && !pipe_clear_i |=> $stable(
      {loop_tau_signal_q, loop_tau_pi0_q, loop_tau_iso_rel_q}
  ));

  a_iso_insert_only_between_seeds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iso_insert |-> loop_q && loop_step_q != StepW'(SeedLatency - 1));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_clear_i |=> !loop_q && loop_step_q == '0 && loop_jet_q == '0 && !read_half_q &&
      claim_q == '0 && held_q == '0 && !sum_q && sum_jet_q == '0 && !back_q &&
      back_age_q == '0 && !sort_start_q && !out_valid_q && !seed_valid && !member_valid &&
      !sum_valid && !cal_load);
`endif

endmodule
