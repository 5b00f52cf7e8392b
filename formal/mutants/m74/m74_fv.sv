// Mutant M74 equivalence harness

module m74_fv
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    localparam int unsigned TagW = $clog2(NumJets),
    localparam int unsigned TauTagW = $clog2(NumTaus),
    localparam int unsigned Entries = jet_slots(Cfg),
    localparam int unsigned ConeLatency = 2,
    localparam int unsigned SumLatency = 4,
    localparam int unsigned TreeStages = 4
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             clear_i,
    input logic [  Entries-1:0][   PtW-1:0] pt_i,
    input logic [  Entries-1:0][AngleW-1:0] eta_i,
    input logic [  Entries-1:0][AngleW-1:0] phi_i,
    input logic [  Entries-1:0]             sat_i,
    input logic [  Entries-1:0]             prong_i,
    input logic [  Entries-1:0]             photon_i,
    input logic [  Entries-1:0][   PxW-1:0] px_i,
    input logic [  Entries-1:0][   PxW-1:0] py_i,
    input logic                             seed_valid_i,
    input logic                             seed_found_i,
    input logic [CandSlotW-1:0]             seed_slot_i,
    input logic [   AngleW-1:0]             seed_eta_i,
    input logic [   AngleW-1:0]             seed_phi_i,
    input logic [  JetDr2W-1:0]             cone_dr2_i,
    input logic [     TagW-1:0]             seed_tag_i,
    input logic                             iso_valid_i,
    input logic                             iso_found_i,
    input logic [CandSlotW-1:0]             iso_slot_i,
    input logic [  JetDr2W-1:0]             iso_cone_dr2_i,
    input logic [  JetDr2W-1:0]             iso_inner_dr2_i,
    input logic [     TagW-1:0]             iso_tag_i,
    input logic                             tau_valid_i,
    input logic                             tau_found_i,
    input logic [  JetDr2W-1:0]             tau_signal_dr2_i,
    input logic                             tau_photon_i,
    input logic [  TauTagW-1:0]             tau_tag_i,
    input logic [  Entries-1:0]             exclude_i,
    input logic                             sum_valid_i,
    input logic [     TagW-1:0]             sum_tag_i,
    input logic [  Entries-1:0]             sum_mask_i
);

  // Every output of one cone
  typedef struct packed {
    logic                          member_valid;
    logic [TagW-1:0]               member_tag;
    logic [Entries-1:0]            member;
    logic                          sum_valid;
    logic [TagW-1:0]               sum_tag;
    logic [JetExactPtW-1:0]        sum_pt;
    logic signed [JetExactXyW-1:0] sum_px;
    logic signed [JetExactXyW-1:0] sum_py;
    logic [JetMembersW-1:0]        sum_members;
    logic                          sum_sat;
    logic                          iso_sum_valid;
    logic [TagW-1:0]               iso_sum_tag;
    logic                          tau_sum_valid;
    logic                          tau_sum_photon;
    logic [TauTagW-1:0]            tau_sum_tag;
  } cone_out_t;

  // Request fields that the fault leaves alone
  function automatic logic [CandSlotW+2*JetDr2W+TagW:0] request_fields(
      input logic [CandSlotW+2*JetDr2W+TagW+1:0] request);
    return {request[CandSlotW+2*JetDr2W+TagW+1:TagW+1], request[TagW-1:0]};
  endfunction

  cone_out_t original;
  cone_out_t mutant;
  logic      init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Original cone
  ym_jet_cone #(
      .Cfg (Cfg),
      .TagW(TagW)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .pt_i            (pt_i),
      .eta_i           (eta_i),
      .phi_i           (phi_i),
      .sat_i           (sat_i),
      .prong_i         (prong_i),
      .photon_i        (photon_i),
      .px_i            (px_i),
      .py_i            (py_i),
      .seed_valid_i    (seed_valid_i),
      .seed_found_i    (seed_found_i),
      .seed_slot_i     (seed_slot_i),
      .seed_eta_i      (seed_eta_i),
      .seed_phi_i      (seed_phi_i),
      .cone_dr2_i      (cone_dr2_i),
      .seed_tag_i      (seed_tag_i),
      .iso_valid_i     (iso_valid_i),
      .iso_found_i     (iso_found_i),
      .iso_slot_i      (iso_slot_i),
      .iso_cone_dr2_i  (iso_cone_dr2_i),
      .iso_inner_dr2_i (iso_inner_dr2_i),
      .iso_tag_i       (iso_tag_i),
      .tau_valid_i     (tau_valid_i),
      .tau_found_i     (tau_found_i),
      .tau_signal_dr2_i(tau_signal_dr2_i),
      .tau_photon_i    (tau_photon_i),
      .tau_tag_i       (tau_tag_i),
      .exclude_i       (exclude_i),
      .member_valid_o  (original.member_valid),
      .member_tag_o    (original.member_tag),
      .member_o        (original.member),
      .sum_valid_i     (sum_valid_i),
      .sum_tag_i       (sum_tag_i),
      .sum_mask_i      (sum_mask_i),
      .sum_valid_o     (original.sum_valid),
      .sum_tag_o       (original.sum_tag),
      .sum_pt_o        (original.sum_pt),
      .sum_px_o        (original.sum_px),
      .sum_py_o        (original.sum_py),
      .sum_members_o   (original.sum_members),
      .sum_sat_o       (original.sum_sat),
      .iso_sum_valid_o (original.iso_sum_valid),
      .iso_sum_tag_o   (original.iso_sum_tag),
      .tau_sum_valid_o (original.tau_sum_valid),
      .tau_sum_photon_o(original.tau_sum_photon),
      .tau_sum_tag_o   (original.tau_sum_tag)
  );

  // Mutated cone, a copy of the module with the fault planted
  ym_jet_cone_m74 #(
      .Cfg (Cfg),
      .TagW(TagW)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .pt_i            (pt_i),
      .eta_i           (eta_i),
      .phi_i           (phi_i),
      .sat_i           (sat_i),
      .prong_i         (prong_i),
      .photon_i        (photon_i),
      .px_i            (px_i),
      .py_i            (py_i),
      .seed_valid_i    (seed_valid_i),
      .seed_found_i    (seed_found_i),
      .seed_slot_i     (seed_slot_i),
      .seed_eta_i      (seed_eta_i),
      .seed_phi_i      (seed_phi_i),
      .cone_dr2_i      (cone_dr2_i),
      .seed_tag_i      (seed_tag_i),
      .iso_valid_i     (iso_valid_i),
      .iso_found_i     (iso_found_i),
      .iso_slot_i      (iso_slot_i),
      .iso_cone_dr2_i  (iso_cone_dr2_i),
      .iso_inner_dr2_i (iso_inner_dr2_i),
      .iso_tag_i       (iso_tag_i),
      .tau_valid_i     (tau_valid_i),
      .tau_found_i     (tau_found_i),
      .tau_signal_dr2_i(tau_signal_dr2_i),
      .tau_photon_i    (tau_photon_i),
      .tau_tag_i       (tau_tag_i),
      .exclude_i       (exclude_i),
      .member_valid_o  (mutant.member_valid),
      .member_tag_o    (mutant.member_tag),
      .member_o        (mutant.member),
      .sum_valid_i     (sum_valid_i),
      .sum_tag_i       (sum_tag_i),
      .sum_mask_i      (sum_mask_i),
      .sum_valid_o     (mutant.sum_valid),
      .sum_tag_o       (mutant.sum_tag),
      .sum_pt_o        (mutant.sum_pt),
      .sum_px_o        (mutant.sum_px),
      .sum_py_o        (mutant.sum_py),
      .sum_members_o   (mutant.sum_members),
      .sum_sat_o       (mutant.sum_sat),
      .iso_sum_valid_o (mutant.iso_sum_valid),
      .iso_sum_tag_o   (mutant.iso_sum_tag),
      .tau_sum_valid_o (mutant.tau_sum_valid),
      .tau_sum_photon_o(mutant.tau_sum_photon),
      .tau_sum_tag_o   (mutant.tau_sum_tag)
  );

`ifdef FORMAL
  // Hold reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Start both cones from one register state. Reset clears the valid flags, and the
  // registers without reset start at any value, the same in both.
  always_comb begin
    if (init_q) begin
      assume (u_original.cone_seed_q[0] == u_mutant.cone_seed_q[0]);
      assume (u_original.cone_seed_q[1] == u_mutant.cone_seed_q[1]);
      assume (u_original.iso_mask_q == u_mutant.iso_mask_q);
      assume (u_original.iso_mask_tag_q == u_mutant.iso_mask_tag_q);
      assume (u_original.tau_pt_mask_q == u_mutant.tau_pt_mask_q);
      assume (u_original.tau_count_mask_q == u_mutant.tau_count_mask_q);
      assume (u_original.tau_mask_photon_q == u_mutant.tau_mask_photon_q);
      assume (u_original.tau_mask_tag_q == u_mutant.tau_mask_tag_q);
      for (int unsigned s = 0; s < SumLatency; s++) begin
        assume (u_original.iso_sum_tag_q[s] == u_mutant.iso_sum_tag_q[s]);
        assume (u_original.tau_sum_photon_q[s] == u_mutant.tau_sum_photon_q[s]);
        assume (u_original.tau_sum_tag_q[s] == u_mutant.tau_sum_tag_q[s]);
        assume (u_original.sum_tag_q[s] == u_mutant.sum_tag_q[s]);
        assume (u_original.sum_sat_q[s] == u_mutant.sum_sat_q[s]);
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry_init
    always_comb begin
      if (init_q) begin
        assume (u_original.g_entry[e].deta_q == u_mutant.g_entry[e].deta_q);
        assume (u_original.g_entry[e].dphi_q == u_mutant.g_entry[e].dphi_q);
        assume (u_original.g_entry[e].deta2_q == u_mutant.g_entry[e].deta2_q);
        assume (u_original.g_entry[e].dphi2_q == u_mutant.g_entry[e].dphi2_q);
        assume (u_original.g_entry[e].tau_pt_kind_q == u_mutant.g_entry[e].tau_pt_kind_q);
        assume (u_original.g_entry[e].tau_count_kind_q == u_mutant.g_entry[e].tau_count_kind_q);
      end
    end
  end

  for (genvar s = 0; s < TreeStages; s++) begin : g_tree_init
    always_comb begin
      if (init_q) begin
        assume (u_original.u_pt_tree.g_stage[s].sum_q == u_mutant.u_pt_tree.g_stage[s].sum_q);
        assume (u_original.u_px_tree.g_stage[s].sum_q == u_mutant.u_px_tree.g_stage[s].sum_q);
        assume (u_original.u_py_tree.g_stage[s].sum_q == u_mutant.u_py_tree.g_stage[s].sum_q);
        assume (u_original.u_count_tree.g_stage[s].sum_q == u_mutant.u_count_tree.g_stage[s].sum_q);
      end
    end
  end

`ifdef COVER
  // Reach a tau sum with members after the fault has marked a jet request as a photon request
  logic fault_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (u_original.cone_seed_q[0].photon != u_mutant.cone_seed_q[0].photon) begin
      fault_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      cover (fault_seen_q && original.tau_sum_valid && original.sum_members != '0);
    end
  end
`endif

  // Compare every output in every cycle, whatever the requests
  always_comb begin
    assert (mutant == original);
  end

  // Tie the registers that the fault reaches, for the induction. The photon flag of
  // a request and the tau kinds agree whenever a tau request holds them.
  always_comb begin
    assert (u_original.cone_valid_q == u_mutant.cone_valid_q);
    assert (u_original.iso_valid_q == u_mutant.iso_valid_q);
    assert (u_original.tau_valid_q == u_mutant.tau_valid_q);
    assert (u_original.tau_mask_valid_q == u_mutant.tau_mask_valid_q);
    assert (u_original.tau_sum_valid_q == u_mutant.tau_sum_valid_q);
    assert (u_original.iso_mask_valid_q == u_mutant.iso_mask_valid_q);
    assert (u_original.iso_sum_valid_q == u_mutant.iso_sum_valid_q);
    assert (u_original.sum_valid_q == u_mutant.sum_valid_q);
    for (int unsigned s = 0; s < ConeLatency; s++) begin
      assert (request_fields(u_original.cone_seed_q[s]) == request_fields(u_mutant.cone_seed_q[s]));
      if (u_original.tau_valid_q[s]) begin
        assert (u_original.cone_seed_q[s].photon == u_mutant.cone_seed_q[s].photon);
      end
    end
    assert (u_original.tau_pt_mask_q == u_mutant.tau_pt_mask_q);
    assert (u_original.tau_count_mask_q == u_mutant.tau_count_mask_q);
    assert (u_original.tau_mask_photon_q == u_mutant.tau_mask_photon_q);
    for (int unsigned s = 0; s < SumLatency; s++) begin
      assert (u_original.tau_sum_photon_q[s] == u_mutant.tau_sum_photon_q[s]);
      assert (u_original.sum_sat_q[s] == u_mutant.sum_sat_q[s]);
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry_tie
    always_comb begin
      if (u_original.tau_valid_q[ConeLatency-1]) begin
        assert (u_original.g_entry[e].tau_pt_kind_q == u_mutant.g_entry[e].tau_pt_kind_q);
        assert (u_original.g_entry[e].tau_count_kind_q == u_mutant.g_entry[e].tau_count_kind_q);
      end
    end
  end

  for (genvar s = 0; s < TreeStages; s++) begin : g_tree_tie
    always_comb begin
      assert (u_original.u_pt_tree.g_stage[s].sum_q == u_mutant.u_pt_tree.g_stage[s].sum_q);
      assert (u_original.u_count_tree.g_stage[s].sum_q == u_mutant.u_count_tree.g_stage[s].sum_q);
    end
  end
`endif

endmodule
