// Jet cone distances and member sums

module ym_jet_cone
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter int unsigned TagW = 3,
    localparam int unsigned TauTagW = $clog2(NumTaus),
    localparam int unsigned Entries = jet_slots(Cfg),
    localparam int unsigned ConeLatency = 2,
    localparam int unsigned SumLatency = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Entries
    input logic [Entries-1:0][   PtW-1:0] pt_i,
    input logic [Entries-1:0][AngleW-1:0] eta_i,
    input logic [Entries-1:0][AngleW-1:0] phi_i,
    input logic [Entries-1:0]             sat_i,
    input logic [Entries-1:0]             prong_i,
    input logic [Entries-1:0]             photon_i,
    input logic [Entries-1:0][   PxW-1:0] px_i,
    input logic [Entries-1:0][   PxW-1:0] py_i,

    // Seeds, one per cycle
    input logic                 seed_valid_i,
    input logic                 seed_found_i,
    input logic [CandSlotW-1:0] seed_slot_i,
    input logic [   AngleW-1:0] seed_eta_i,
    input logic [   AngleW-1:0] seed_phi_i,
    input logic [  JetDr2W-1:0] cone_dr2_i,
    input logic [     TagW-1:0] seed_tag_i,

    // Isolation requests in cycles without a seed, their eta and phi on the seed ports
    input logic                 iso_valid_i,
    input logic                 iso_found_i,
    input logic [CandSlotW-1:0] iso_slot_i,
    input logic [  JetDr2W-1:0] iso_cone_dr2_i,
    input logic [  JetDr2W-1:0] iso_inner_dr2_i,
    input logic [     TagW-1:0] iso_tag_i,

    // Tau requests in cycles without a seed or an isolation request, the same way
    input logic               tau_valid_i,
    input logic               tau_found_i,
    input logic [JetDr2W-1:0] tau_signal_dr2_i,
    input logic               tau_photon_i,
    input logic [TauTagW-1:0] tau_tag_i,

    // Members, ConeLatency cycles after the seed, against the slots excluded then
    input  logic [Entries-1:0] exclude_i,
    output logic               member_valid_o,
    output logic [   TagW-1:0] member_tag_o,
    output logic [Entries-1:0] member_o,

    // Sums of a member mask, SumLatency cycles after it
    input  logic                          sum_valid_i,
    input  logic        [       TagW-1:0] sum_tag_i,
    input  logic        [    Entries-1:0] sum_mask_i,
    output logic                          sum_valid_o,
    output logic        [       TagW-1:0] sum_tag_o,
    output logic        [JetExactPtW-1:0] sum_pt_o,
    output logic signed [JetExactXyW-1:0] sum_px_o,
    output logic signed [JetExactXyW-1:0] sum_py_o,
    output logic        [JetMembersW-1:0] sum_members_o,
    output logic                          sum_sat_o,

    // Isolation sums on sum_pt_o, ConeLatency + 1 + SumLatency cycles after the request
    output logic            iso_sum_valid_o,
    output logic [TagW-1:0] iso_sum_tag_o,

    // Tau sums on sum_pt_o, sum_members_o and sum_sat_o, as late as the isolation sums
    output logic               tau_sum_valid_o,
    output logic               tau_sum_photon_o,
    output logic [TauTagW-1:0] tau_sum_tag_o
);

  localparam int unsigned DeltaW = $clog2(JetDeltaClamp + 1);
  localparam int unsigned EtaDiffW = AngleW + 1;
  localparam int unsigned SquareW = 2 * DeltaW;
  localparam int unsigned ConeW = SquareW + 1;
  localparam logic [DeltaW-1:0] DeltaMax = DeltaW'(JetDeltaClamp);

  // Request fields beside the distance stages
  typedef struct packed {
    logic                 found;
    logic [CandSlotW-1:0] slot;
    logic [JetDr2W-1:0]   cone_dr2;
    logic [JetDr2W-1:0]   inner_dr2;
    logic                 photon;
    logic [TagW-1:0]      tag;
  } seed_t;

  logic request;
  seed_t request_seed;
  logic [ConeLatency-1:0] cone_valid_q;
  logic [ConeLatency-1:0] iso_valid_q;
  logic [ConeLatency-1:0] tau_valid_q;
  logic [ConeLatency-1:0] stage_valid;
  seed_t cone_seed_q[ConeLatency];
  logic [Entries-1:0] iso_member;
  logic iso_mask_valid_q;
  logic [Entries-1:0] iso_mask_q;
  logic [TagW-1:0] iso_mask_tag_q;
  logic [SumLatency-1:0] iso_sum_valid_q;
  logic [TagW-1:0] iso_sum_tag_q[SumLatency];
  logic [SumLatency-1:0] iso_load;
  logic [SumLatency-1:0] pt_load;
  logic [Entries-1:0] pt_mask;

  logic [Entries-1:0] tau_pt_member;
  logic [Entries-1:0] tau_count_member;
  logic tau_mask_valid_q;
  logic [Entries-1:0] tau_pt_mask_q;
  logic [Entries-1:0] tau_count_mask_q;
  logic tau_mask_photon_q;
  logic [TauTagW-1:0] tau_mask_tag_q;
  logic [SumLatency-1:0] tau_sum_valid_q;
  logic [SumLatency-1:0] tau_sum_photon_q;
  logic [TauTagW-1:0] tau_sum_tag_q[SumLatency];
  logic [SumLatency-1:0] tau_load;

  logic [SumLatency-1:0] sum_valid_q;
  logic [TagW-1:0] sum_tag_q[SumLatency];
  logic [SumLatency-1:0] sum_sat_q;
  logic [SumLatency-1:0] sum_load;
  logic [SumLatency-1:0] count_load;
  logic [Entries-1:0] count_mask;
  logic [Entries-1:0] member_sat;
  logic [Entries-1:0] one;

  // Pick the jet seed, the isolation request or the tau request, in that order
  assign request = seed_valid_i || iso_valid_i || tau_valid_i;

  always_comb begin
    if (seed_valid_i) begin
      request_seed = '{
          found: seed_found_i,
          slot: seed_slot_i,
          cone_dr2: cone_dr2_i,
          inner_dr2: '0,
          photon: 1'b0,
          tag: seed_tag_i
      };
    end else if (iso_valid_i) begin
      request_seed = '{
          found: iso_found_i,
          slot: iso_slot_i,
          cone_dr2: iso_cone_dr2_i,
          inner_dr2: iso_inner_dr2_i,
          photon: 1'b0,
          tag: iso_tag_i
      };
    end else begin
      request_seed = '{
          found: tau_found_i,
          slot: '0,
          cone_dr2: tau_signal_dr2_i,
          inner_dr2: '0,
          photon: tau_photon_i,
          tag: TagW'(tau_tag_i)
      };
    end
  end

  // Carry the request through the distance stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cone_valid_q <= '0;
      iso_valid_q  <= '0;
      tau_valid_q  <= '0;
    end else if (clear_i) begin
      cone_valid_q <= '0;
      iso_valid_q  <= '0;
      tau_valid_q  <= '0;
    end else begin
      cone_valid_q <= ConeLatency'({cone_valid_q, seed_valid_i});
      iso_valid_q  <= ConeLatency'({iso_valid_q, iso_valid_i && !seed_valid_i});
      tau_valid_q  <= ConeLatency'({tau_valid_q, tau_valid_i && !seed_valid_i && !iso_valid_i});
    end
  end

  assign stage_valid = cone_valid_q | iso_valid_q | tau_valid_q;

  always_ff @(posedge clk_i) begin
    if (request) begin
      cone_seed_q[0] <= request_seed;
    end
    for (int unsigned s = 1; s < ConeLatency; s++) begin
      if (stage_valid[s-1]) cone_seed_q[s] <= cone_seed_q[s-1];
    end
  end

  // One distance unit per entry
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    localparam logic [CandSlotW-1:0] Slot = CandSlotW'(jet_slot_of(Cfg, e));

    logic signed [EtaDiffW-1:0] deta;
    logic signed [EtaDiffW-1:0] deta_neg;
    logic [EtaDiffW-1:0] deta_abs;
    logic [AngleW-1:0] dphi;
    logic [AngleW-1:0] dphi_neg;
    logic [AngleW-1:0] dphi_abs;
    logic [DeltaW-1:0] deta_q;
    logic [DeltaW-1:0] dphi_q;
    logic [SquareW-1:0] deta2_q;
    logic [SquareW-1:0] dphi2_q;
    logic [ConeW-1:0] dr2;
    logic in_cone;
    logic past_inner;
    logic tau_pt_kind_q;
    logic tau_count_kind_q;
    logic tau_base;

    // Subtract both ways and keep the positive one, clamped
    assign deta = EtaDiffW'($signed(eta_i[e])) - EtaDiffW'($signed(seed_eta_i));
    assign deta_neg = EtaDiffW'($signed(seed_eta_i)) - EtaDiffW'($signed(eta_i[e]));
    assign deta_abs = deta[EtaDiffW-1] ? deta_neg : deta;
    assign dphi = phi_i[e] - seed_phi_i;
    assign dphi_neg = seed_phi_i - phi_i[e];
    assign dphi_abs = dphi[AngleW-1] ? dphi_neg : dphi;

    always_ff @(posedge clk_i) begin
      if (request) begin
        deta_q <= (deta_abs > EtaDiffW'(JetDeltaClamp)) ? DeltaMax : DeltaW'(deta_abs);
        dphi_q <= (dphi_abs > AngleW'(JetDeltaClamp)) ? DeltaMax : DeltaW'(dphi_abs);
      end
    end

    // Square each difference
    always_ff @(posedge clk_i) begin
      if (stage_valid[0]) begin
        deta2_q <= deta_q * deta_q;
        dphi2_q <= dphi_q * dphi_q;
      end
    end

    // Pick the tau kinds a stage early, so the member test only adds one gate. An
    // all request sums prongs and photons and counts prongs, a photon request
    // sums and counts photons.
    always_ff @(posedge clk_i) begin
      if (stage_valid[0]) begin
        tau_pt_kind_q    <= photon_i[e] || (!cone_seed_q[0].photon && prong_i[e]);
        tau_count_kind_q <= cone_seed_q[0].photon ? photon_i[e] : prong_i[e];
      end
    end

    // Add and test against the cone; the seed is always a member
    assign dr2 = ConeW'(deta2_q) + ConeW'(dphi2_q);
    assign in_cone = dr2 < ConeW'(cone_seed_q[ConeLatency-1].cone_dr2);
    assign past_inner = dr2 >= ConeW'(cone_seed_q[ConeLatency-1].inner_dr2);

    assign member_o[e] = cone_valid_q[ConeLatency-1] && cone_seed_q[ConeLatency-1].found &&
        ((!exclude_i[e] && pt_i[e] != '0 && in_cone) || cone_seed_q[ConeLatency-1].slot == Slot);

    // Test the isolation ring, which leaves out the seed and ignores the claims
    assign iso_member[e] = iso_valid_q[ConeLatency-1] && cone_seed_q[ConeLatency-1].found &&
        pt_i[e] != '0 && cone_seed_q[ConeLatency-1].slot != Slot && in_cone && past_inner;

    // Test the tau signal cone, which takes the seed as a prong and ignores the claims
    assign tau_base = tau_valid_q[ConeLatency-1] && cone_seed_q[ConeLatency-1].found &&
        pt_i[e] != '0 && in_cone;
    assign tau_pt_member[e] = tau_base && tau_pt_kind_q;
    assign tau_count_member[e] = tau_base && tau_count_kind_q;
  end

  assign member_valid_o = cone_valid_q[ConeLatency-1];
  assign member_tag_o   = cone_seed_q[ConeLatency-1].tag;

  // Register the isolation mask, since the member test fills its stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_mask_valid_q <= 1'b0;
      iso_sum_valid_q  <= '0;
    end else if (clear_i) begin
      iso_mask_valid_q <= 1'b0;
      iso_sum_valid_q  <= '0;
    end else begin
      iso_mask_valid_q <= iso_valid_q[ConeLatency-1];
      iso_sum_valid_q  <= SumLatency'({iso_sum_valid_q, iso_mask_valid_q});
    end
  end

  always_ff @(posedge clk_i) begin
    if (iso_valid_q[ConeLatency-1]) begin
      iso_mask_q     <= iso_member;
      iso_mask_tag_q <= cone_seed_q[ConeLatency-1].tag;
    end
    if (iso_mask_valid_q) begin
      iso_sum_tag_q[0] <= iso_mask_tag_q;
    end
    for (int unsigned s = 1; s < SumLatency; s++) begin
      if (iso_sum_valid_q[s-1]) iso_sum_tag_q[s] <= iso_sum_tag_q[s-1];
    end
  end

  // Register the tau masks and carry their tags beside the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_mask_valid_q <= 1'b0;
      tau_sum_valid_q  <= '0;
    end else if (clear_i) begin
      tau_mask_valid_q <= 1'b0;
      tau_sum_valid_q  <= '0;
    end else begin
      tau_mask_valid_q <= tau_valid_q[ConeLatency-1];
      tau_sum_valid_q  <= SumLatency'({tau_sum_valid_q, tau_mask_valid_q});
    end
  end

  always_ff @(posedge clk_i) begin
    if (tau_valid_q[ConeLatency-1]) begin
      tau_pt_mask_q     <= tau_pt_member;
      tau_count_mask_q  <= tau_count_member;
      tau_mask_photon_q <= cone_seed_q[ConeLatency-1].photon;
      tau_mask_tag_q    <= TauTagW'(cone_seed_q[ConeLatency-1].tag);
    end
    if (tau_mask_valid_q) begin
      tau_sum_photon_q[0] <= tau_mask_photon_q;
      tau_sum_tag_q[0]    <= tau_mask_tag_q;
    end
    for (int unsigned s = 1; s < SumLatency; s++) begin
      if (tau_sum_valid_q[s-1]) begin
        tau_sum_photon_q[s] <= tau_sum_photon_q[s-1];
        tau_sum_tag_q[s]    <= tau_sum_tag_q[s-1];
      end
    end
  end

  // Carry the tag and sat beside the sums
  assign sum_load   = SumLatency'({sum_valid_q, sum_valid_i});
  assign tau_load   = SumLatency'({tau_sum_valid_q, tau_mask_valid_q});
  assign count_load = sum_load | tau_load;
  assign count_mask = tau_mask_valid_q ? tau_count_mask_q : sum_mask_i;
  assign member_sat = count_mask & sat_i;
  assign one        = '1;

  // Share the pT tree with the isolation and tau masks, which come before the first jet sum
  assign iso_load   = SumLatency'({iso_sum_valid_q, iso_mask_valid_q});
  assign pt_load    = sum_load | iso_load | tau_load;

  always_comb begin
    if (iso_mask_valid_q) pt_mask = iso_mask_q;
    else if (tau_mask_valid_q) pt_mask = tau_pt_mask_q;
    else pt_mask = sum_mask_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= '0;
    end else if (clear_i) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= SumLatency'({sum_valid_q, sum_valid_i});
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      sum_tag_q[0] <= sum_tag_i;
    end
    if (count_load[0]) begin
      sum_sat_q[0] <= member_sat != '0;
    end
    for (int unsigned s = 1; s < SumLatency; s++) begin
      if (sum_valid_q[s-1]) begin
        sum_tag_q[s] <= sum_tag_q[s-1];
      end
      if (count_load[s]) begin
        sum_sat_q[s] <= sum_sat_q[s-1];
      end
    end
  end

  // Sum the members' pT, px, py and count
  ym_jet_add_tree #(
      .Inputs(Entries),
      .InW   (PtW),
      .OutW  (JetExactPtW),
      .Signed(1'b0)
  ) u_pt_tree (
      .clk_i  (clk_i),
      .load_i (pt_load),
      .mask_i (pt_mask),
      .value_i(pt_i),
      .sum_o  (sum_pt_o)
  );

  ym_jet_add_tree #(
      .Inputs(Entries),
      .InW   (PxW),
      .OutW  (JetExactXyW),
      .Signed(1'b1)
  ) u_px_tree (
      .clk_i  (clk_i),
      .load_i (sum_load),
      .mask_i (sum_mask_i),
      .value_i(px_i),
      .sum_o  (sum_px_o)
  );

  ym_jet_add_tree #(
      .Inputs(Entries),
      .InW   (PxW),
      .OutW  (JetExactXyW),
      .Signed(1'b1)
  ) u_py_tree (
      .clk_i  (clk_i),
      .load_i (sum_load),
      .mask_i (sum_mask_i),
      .value_i(py_i),
      .sum_o  (sum_py_o)
  );

  ym_jet_add_tree #(
      .Inputs(Entries),
      .InW   (1),
      .OutW  (JetMembersW),
      .Signed(1'b0)
  ) u_count_tree (
      .clk_i  (clk_i),
      .load_i (count_load),
      .mask_i (count_mask),
      .value_i(one),
      .sum_o  (sum_members_o)
  );

  assign sum_valid_o = sum_valid_q[SumLatency-1];
  assign sum_tag_o = sum_tag_q[SumLatency-1];
  assign sum_sat_o = sum_sat_q[SumLatency-1];

  assign iso_sum_valid_o = iso_sum_valid_q[SumLatency-1];
  assign iso_sum_tag_o = iso_sum_tag_q[SumLatency-1];

  assign tau_sum_valid_o = tau_sum_valid_q[SumLatency-1];
  assign tau_sum_photon_o = tau_sum_photon_q[SumLatency-1];
  assign tau_sum_tag_o = tau_sum_tag_q[SumLatency-1];

  // Checks
  if (JetConeMax >= 2 ** JetDr2W || JetDr2W > ConeW) begin : g_bad_cone
    $error("ym_jet_cone: a cone bound of %0d bits does not fit the test", JetDr2W);
  end

  if (Entries >= 2 ** JetMembersW) begin : g_bad_count
    $error("ym_jet_cone: %0d entries overflow the member count", Entries);
  end

`ifndef SYNTHESIS
  logic [Entries-1:0] seed_hit;
  logic [Entries-1:0] seed_ref;
  logic [Entries-1:0] cone_ref;
  logic [Entries-1:0] tau_ref;
  logic [Entries-1:0] tau_pt_ref;
  logic [Entries-1:0] tau_count_ref;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      seed_hit[e] = cone_seed_q[ConeLatency-1].slot == CandSlotW'(jet_slot_of(Cfg, e));
    end
  end

  // Add the pT of a mask for the check
  function automatic logic [JetExactPtW-1:0] masked_pt(input logic [Entries-1:0] mask,
                                                       input logic [Entries-1:0][PtW-1:0] pt);
    logic [JetExactPtW-1:0] total;
    total = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (mask[e]) total += JetExactPtW'(pt[e]);
    end
    return total;
  endfunction

  // Distance by the rules of the Jets section, in plain integers for the check
  function automatic int ref_dr2(input logic [AngleW-1:0] eta_c, input logic [AngleW-1:0] eta_s,
                                 input logic [AngleW-1:0] phi_c, input logic [AngleW-1:0] phi_s);
    int deta;
    int dphi;
    logic [AngleW-1:0] phi_diff;
    deta = int'($signed(eta_c)) - int'($signed(eta_s));
    phi_diff = phi_c - phi_s;
    dphi = int'($signed(phi_diff));
    if (deta < 0) deta = -deta;
    if (dphi < 0) dphi = -dphi;
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Seed and cone entries of the seed now on the ports
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      seed_ref[e] = seed_found_i && seed_slot_i == CandSlotW'(jet_slot_of(Cfg, e));
      cone_ref[e] = seed_found_i && pt_i[e] != '0 &&
          ref_dr2(eta_i[e], seed_eta_i, phi_i[e], seed_phi_i) < int'(cone_dr2_i);
      tau_ref[e] = tau_found_i && pt_i[e] != '0 &&
          ref_dr2(eta_i[e], seed_eta_i, phi_i[e], seed_phi_i) < int'(tau_signal_dr2_i);
      tau_pt_ref[e] = tau_ref[e] && (photon_i[e] || (!tau_photon_i && prong_i[e]));
      tau_count_ref[e] = tau_ref[e] && (tau_photon_i ? photon_i[e] : prong_i[e]);
    end
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, seed_valid_i, iso_valid_i, tau_valid_i, sum_valid_i}
  ));

  // The seed, and every other unclaimed entry with pT inside the cone
  a_cone_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_valid_i && !clear_i ##1 !clear_i |=>
      member_o == ($past(
      seed_ref, 2
  ) | ($past(
      cone_ref, 2
  ) & ~exclude_i)));

  a_one_request_per_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {seed_valid_i, iso_valid_i, tau_valid_i}
  ) && (cone_valid_q & iso_valid_q) == '0 && (cone_valid_q & tau_valid_q) == '0 &&
      (iso_valid_q & tau_valid_q) == '0);

  a_one_mask_into_pt_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sum_valid_i, iso_mask_valid_q, tau_mask_valid_q}
  ));

  a_one_load_per_tree_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sum_load & iso_load) == '0 && (sum_load & tau_load) == '0 && (iso_load & tau_load) == '0);

  a_tau_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> tau_valid_q == '0 && !tau_mask_valid_q && tau_sum_valid_q == '0);

  a_tau_not_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_valid_q[ConeLatency-1] |-> !member_valid_o && member_o == '0);

  // Members of the tau signal cone by kind, the seed included
  a_tau_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_valid_i && !seed_valid_i && !iso_valid_i && !clear_i ##1 !clear_i |=>
      tau_pt_member == $past(
      tau_pt_ref, 2
  ) && tau_count_member == $past(
      tau_count_ref, 2
  ));

  a_tau_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tau_mask_valid_q && !clear_i ##1 !clear_i [* SumLatency - 1] |=>
      tau_sum_valid_o && sum_pt_o == $past(
      masked_pt(tau_pt_mask_q, pt_i), SumLatency
  ) && sum_members_o == JetMembersW'($past(
      $countones(tau_count_mask_q), SumLatency
  )) && sum_sat_o == $past(
      (tau_count_mask_q & sat_i) != '0, SumLatency
  ));

  a_iso_not_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iso_valid_q[ConeLatency-1] |-> !member_valid_o && member_o == '0);

  a_iso_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iso_valid_q[ConeLatency-1] |-> (iso_member & seed_hit) == '0);

  a_iso_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iso_mask_valid_q && !clear_i ##1 !clear_i [* SumLatency - 1] |=>
      iso_sum_valid_o && sum_pt_o == $past(
      masked_pt(iso_mask_q, pt_i), SumLatency
  ));

  a_seed_is_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    member_valid_o && cone_seed_q[ConeLatency-1].found |-> $onehot(
      seed_hit
  ) && (member_o & seed_hit) == seed_hit);

  a_no_member_without_seed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(member_valid_o && cone_seed_q[ConeLatency-1].found) |-> member_o == '0);

  a_member_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_i && !clear_i ##1 !clear_i [* SumLatency - 1] |=> sum_valid_o && sum_members_o == JetMembersW'($past(
      $countones(sum_mask_i), SumLatency
  )));

  a_members_not_excluded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    member_valid_o |-> (member_o & ~seed_hit & exclude_i) == '0);
`endif

endmodule
