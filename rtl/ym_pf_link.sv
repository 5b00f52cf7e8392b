// Particle-flow linker

module ym_pf_link
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    parameter type obj_lane_t = ym_pkg::ym_obj_lane_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type trk_res_t = ym_pkg::ym_trk_res_t,
    parameter type neutral_t = ym_pkg::ym_neutral_t,
    parameter type muon_t = ym_pkg::ym_muon_t
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           pipe_clear_i,
    input ym_bank_t [1:0] bank_i,

    // Cluster and muon shadows
    input logic            load_start_i,
    input obj_lane_t [1:0] clu_load_i,
    input obj_lane_t       mu_load_i,

    // Track stream
    input obj_lane_t trk_i,
    input logic      trk_first_i,
    input logic      token_valid_i,
    input token_t    token_i,

    // Track results
    output trk_res_t                             res_o,
    output logic     [Cfg.clu_cap-1:0][Dr2W-1:0] dr2_o,
    output logic                                 res_first_o,

    // Neutrals and muons at the end of the event
    output logic                       neutral_valid_o,
    output neutral_t [Cfg.clu_cap-1:0] neutral_o,
    output muon_t    [ Cfg.mu_cap-1:0] muon_o,

    output logic   token_valid_o,
    output token_t token_o
);

  localparam int unsigned NumClusters = Cfg.clu_cap;
  localparam int unsigned NumMuons = Cfg.mu_cap;

  // Shadow loading, two clusters and one muon per cycle
  localparam int unsigned CluLoadCycles = (NumClusters + 1) / 2;
  localparam int unsigned LoadCycles = (CluLoadCycles > NumMuons) ? CluLoadCycles : NumMuons;
  localparam int unsigned LoadCountW = $clog2(LoadCycles + 1);

  // Track pipeline stages, counted from trk_i
  localparam int unsigned ResultLatency = OffTrackResult - OffTrackStream;
  localparam int unsigned NeutralDelay = OffNeutral - OffTrackStream;
  localparam int unsigned DistLatency = 3;
  localparam int unsigned StageDist = 1 + DistLatency;
  localparam int unsigned StageClaim = StageDist + 2;
  localparam int unsigned StageUpdate = ResultLatency - 1;
  localparam int unsigned TreeLevels = $clog2(NumClusters);
  localparam int unsigned TreeLatency = (TreeLevels + 1) / 2;
  localparam int unsigned TreePad = StageUpdate - StageDist - TreeLatency;
  localparam int unsigned Dr2Pad = ResultLatency - StageDist;
  localparam int unsigned StreamCountW = $clog2(NeutralDelay);

  // Index widths
  localparam int unsigned CluIndexW = TreeLevels;
  localparam int unsigned MuIndexW = (NumMuons > 1) ? $clog2(NumMuons) : 1;
  localparam int unsigned RankW = $bits(res_o.rank);
  localparam int unsigned ResCluW = $bits(res_o.cluster);
  localparam int unsigned ResMuW = $bits(res_o.muon);
  localparam int unsigned KeyW = Dr2W + 1;

  // Linked sums hold every track of the event
  localparam int unsigned SumW = $clog2(Cfg.trk_cap * (2 ** PtW - 1) + 1);
  localparam int unsigned ExcessW = PtW + 1;

  typedef struct packed {
    logic first;
    logic token;
    logic valid;
  } trk_ctrl_t;

  typedef struct packed {
    ym_obj_t          obj;
    logic [RankW-1:0] rank;
  } trk_data_t;

  // Inputs taken, all discarded in the cycle of a clear
  logic                                                      first_take;
  logic                                                      trk_due;

  // Shadow and working units
  logic                                                      load_active_q;
  logic        [  LoadCountW-1:0]                            load_count_q;
  logic        [  LoadCountW-1:0]                            load_slot;
  logic                                                      load_write;
  logic        [ NumClusters-1:0]                            clu_shadow_valid_q;
  ym_obj_t     [ NumClusters-1:0]                            clu_shadow_q;
  logic        [ NumClusters-1:0]                            clu_work_valid_q;
  ym_obj_t     [ NumClusters-1:0]                            clu_work_q;
  logic        [    NumMuons-1:0]                            mu_shadow_valid_q;
  ym_obj_t     [    NumMuons-1:0]                            mu_shadow_q;
  logic        [    NumMuons-1:0]                            mu_work_valid_q;
  ym_obj_t     [    NumMuons-1:0]                            mu_work_q;
  logic        [        Dr2W-1:0]                            link_dr2_q;
  logic        [        Dr2W-1:0]                            muon_dr2_q;
  logic        [         PtW-1:0]                            energy_margin_q;
  token_t                                                    token_q;

  // Only the linking thresholds of the event's bank are read here
  // verilator lint_off UNUSEDSIGNAL
  ym_bank_t                                                  bank_event;
  // verilator lint_on UNUSEDSIGNAL

  // Track pipeline
  logic                                                      stream_active_q;
  logic        [StreamCountW-1:0]                            stream_count_q;
  logic                                                      capture;
  trk_ctrl_t   [ ResultLatency:1]                            trk_ctrl_q;
  trk_data_t   [ ResultLatency:1]                            trk_data_q;
  logic signed [     ExcessW-1:0]                            excess_q;
  logic signed [     ExcessW-1:0]                            excess_late_q;

  // Cluster distances and link search
  logic        [ NumClusters-1:0][       Dr2W-1:0]           clu_dr2;
  logic        [ NumClusters-1:0]                            clu_inside;
  logic        [ NumClusters-1:0]                            energy_ok_q;
  logic        [ NumClusters-1:0][       KeyW-1:0]           clu_key;
  logic        [        KeyW-1:0]                            tree_key;
  logic        [   CluIndexW-1:0]                            tree_index;
  logic        [       TreePad:0]                            link_none_pad;
  logic        [       TreePad:0][  CluIndexW-1:0]           link_index_pad;
  logic        [        Dr2Pad:0][NumClusters-1:0][Dr2W-1:0] dr2_pad;

  // Muon distances and claims
  logic        [    NumMuons-1:0][       Dr2W-1:0]           mu_dr2;
  logic        [    NumMuons-1:0]                            mu_inside;
  logic        [    NumMuons-1:0]                            mu_inside_q;
  logic        [    NumMuons-1:0][   NumMuons-1:0]           prefer_q;
  logic        [    NumMuons-1:0]                            eligible;
  logic        [    NumMuons-1:0]                            claim_win;
  logic        [    MuIndexW-1:0]                            claim_index;
  logic        [    NumMuons-1:0]                            claimed_q;
  ym_obj_t     [    NumMuons-1:0]                            mu_track_q;
  logic                                                      claim_q;
  logic        [    MuIndexW-1:0]                            claim_index_q;
  logic                                                      claim_late_q;
  logic        [    MuIndexW-1:0]                            claim_index_late_q;

  // Link update
  logic                                                      update_valid;
  trk_data_t                                                 update_data;
  logic                                                      update_linked;
  logic                                                      update_claimed;
  logic        [   CluIndexW-1:0]                            update_index;
  logic        [2**CluIndexW-1:0]                            cluster_em;
  logic        [ NumClusters-1:0][       SumW-1:0]           linked_sum_q;
  logic        [ NumClusters-1:0]                            linked_any_q;

  // Track result
  logic                                                      res_valid_q;
  ym_obj_t                                                   res_obj_q;
  logic        [       RankW-1:0]                            res_rank_q;
  logic                                                      res_linked_q;
  logic        [     ResCluW-1:0]                            res_cluster_q;
  logic                                                      res_em_q;
  logic                                                      res_claimed_q;
  logic        [      ResMuW-1:0]                            res_muon_q;

  if (NumClusters < 2 || NumClusters > 2 ** ResCluW) begin : g_bad_clusters
    $error("ym_pf_link: %0d clusters do not fit the result", NumClusters);
  end
  if (NumMuons < 1 || NumMuons > 2 ** ResMuW) begin : g_bad_muons
    $error("ym_pf_link: %0d muons do not fit the result", NumMuons);
  end
  if (StageDist + TreeLatency > StageUpdate) begin : g_bad_tree
    $error("ym_pf_link: the cluster search does not fit the track latency");
  end
  if (StageClaim + 1 != StageUpdate) begin : g_bad_claim
    $error("ym_pf_link: the claim is expected one stage before the update");
  end
  if (LoadCycles > OffTrackStream - OffClusterLoad) begin : g_bad_load
    $error("ym_pf_link: the shadows take longer to load than the schedule allows");
  end

  // Take the first track unless a clear discards it. Tracks are taken only with the first one and
  // in the stream after it.
  assign first_take = trk_first_i && !pipe_clear_i;
  assign trk_due = !pipe_clear_i &&
      (trk_first_i || (stream_active_q && stream_count_q < StreamCountW'(Cfg.trk_cap)));

  // Count the load cycles from load_start
  assign load_write = load_start_i || load_active_q;
  assign load_slot = load_start_i ? '0 : load_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_count_q  <= '0;
    end else if (pipe_clear_i) begin
      load_active_q <= 1'b0;
      load_count_q  <= '0;
    end else if (load_start_i) begin
      load_active_q <= (LoadCycles > 1);
      load_count_q  <= LoadCountW'(1);
    end else if (load_active_q) begin
      load_count_q <= load_count_q + 1'b1;
      if (load_count_q == LoadCountW'(LoadCycles - 1)) begin
        load_active_q <= 1'b0;
      end
    end
  end

  // Load the shadows while the previous event streams
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clu_shadow_valid_q <= '0;
      mu_shadow_valid_q  <= '0;
    end else if (pipe_clear_i) begin
      clu_shadow_valid_q <= '0;
      mu_shadow_valid_q  <= '0;
    end else if (load_write) begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        if (load_slot == LoadCountW'(c / 2)) begin
          clu_shadow_valid_q[c] <= clu_load_i[c%2].valid;
        end
      end
      for (int unsigned m = 0; m < NumMuons; m++) begin
        if (load_slot == LoadCountW'(m)) begin
          mu_shadow_valid_q[m] <= mu_load_i.valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_write) begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        if (load_slot == LoadCountW'(c / 2)) begin
          clu_shadow_q[c] <= clu_load_i[c%2].obj;
        end
      end
      for (int unsigned m = 0; m < NumMuons; m++) begin
        if (load_slot == LoadCountW'(m)) begin
          mu_shadow_q[m] <= mu_load_i.obj;
        end
      end
    end
  end

  // Swap every unit to its shadow at the first track
  assign bank_event = bank_i[token_i.bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clu_work_valid_q <= '0;
      mu_work_valid_q  <= '0;
    end else if (pipe_clear_i) begin
      clu_work_valid_q <= '0;
      mu_work_valid_q  <= '0;
    end else if (trk_first_i) begin
      clu_work_valid_q <= clu_shadow_valid_q;
      mu_work_valid_q  <= mu_shadow_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_take) begin
      clu_work_q      <= clu_shadow_q;
      mu_work_q       <= mu_shadow_q;
      link_dr2_q      <= bank_event.link_dr2;
      muon_dr2_q      <= bank_event.muon_dr2;
      energy_margin_q <= bank_event.energy_margin;
      token_q         <= token_i;
    end
  end

  // Count the stream from the first track
  assign capture = stream_active_q && (stream_count_q == StreamCountW'(NeutralDelay - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_count_q  <= '0;
    end else if (pipe_clear_i) begin
      stream_active_q <= 1'b0;
      stream_count_q  <= '0;
    end else if (trk_first_i) begin
      stream_active_q <= 1'b1;
      stream_count_q  <= StreamCountW'(1);
    end else if (stream_active_q) begin
      stream_count_q <= stream_count_q + 1'b1;
      if (capture) begin
        stream_active_q <= 1'b0;
      end
    end
  end

  // Carry each track down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_ctrl_q <= '0;
    end else if (pipe_clear_i) begin
      trk_ctrl_q <= '0;
    end else begin
      trk_ctrl_q[1] <= '{
          first: trk_first_i,
          token: token_valid_i,
          valid: trk_i.valid && trk_due
      };
      for (int unsigned s = 2; s <= ResultLatency; s++) begin
        trk_ctrl_q[s] <= trk_ctrl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    trk_data_q[1].obj  <= trk_i.obj;
    trk_data_q[1].rank <= trk_first_i ? '0 : RankW'(stream_count_q);
    for (int unsigned s = 2; s <= ResultLatency; s++) begin
      trk_data_q[s] <= trk_data_q[s-1];
    end
  end

  // Subtract the margin once per track for the energy test
  always_ff @(posedge clk_i) begin
    excess_q      <= ExcessW'(trk_data_q[1].obj.pt) - ExcessW'(energy_margin_q);
    excess_late_q <= excess_q;
  end

  // Cluster distance units
  for (genvar c = 0; c < NumClusters; c++) begin : g_clu
    ym_pf_dist u_dist (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (pipe_clear_i),
        .trk_valid_i(trk_ctrl_q[1].valid),
        .trk_eta_i  (trk_data_q[1].obj.eta),
        .trk_phi_i  (trk_data_q[1].obj.phi),
        .obj_valid_i(clu_work_valid_q[c]),
        .obj_eta_i  (clu_work_q[c].eta),
        .obj_phi_i  (clu_work_q[c].phi),
        .limit_i    (link_dr2_q),
        .dr2_o      (clu_dr2[c]),
        .inside_o   (clu_inside[c])
    );

    always_ff @(posedge clk_i) begin
      energy_ok_q[c] <= (excess_late_q <= $signed({1'b0, clu_work_q[c].pt}));
    end

    assign clu_key[c] = {!(clu_inside[c] && energy_ok_q[c]), clu_dr2[c]};
  end

  // Nearest eligible cluster
  ym_pf_argmin #(
      .NumEntries(NumClusters),
      .KeyW      (KeyW)
  ) u_argmin (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(pipe_clear_i),
      .key_i  (clu_key),
      .key_o  (tree_key),
      .index_o(tree_index)
  );

  // Pad the search to the update stage
  assign link_none_pad[0]  = tree_key[KeyW-1];
  assign link_index_pad[0] = tree_index;

  for (genvar p = 1; p <= TreePad; p++) begin : g_tree_pad
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_none_pad[p] <= 1'b1;
      end else if (pipe_clear_i) begin
        link_none_pad[p] <= 1'b1;
      end else begin
        link_none_pad[p] <= link_none_pad[p-1];
      end
    end

    always_ff @(posedge clk_i) begin
      link_index_pad[p] <= link_index_pad[p-1];
    end
  end

  // Hold the distances for the result
  assign dr2_pad[0] = clu_dr2;

  for (genvar p = 1; p <= Dr2Pad; p++) begin : g_dr2_pad
    always_ff @(posedge clk_i) begin
      dr2_pad[p] <= dr2_pad[p-1];
    end
  end

  assign dr2_o = dr2_pad[Dr2Pad];

  // Muon distance units
  for (genvar m = 0; m < NumMuons; m++) begin : g_mu
    ym_pf_dist u_dist (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (pipe_clear_i),
        .trk_valid_i(trk_ctrl_q[1].valid),
        .trk_eta_i  (trk_data_q[1].obj.eta),
        .trk_phi_i  (trk_data_q[1].obj.phi),
        .obj_valid_i(mu_work_valid_q[m]),
        .obj_eta_i  (mu_work_q[m].eta),
        .obj_phi_i  (mu_work_q[m].phi),
        .limit_i    (muon_dr2_q),
        .dr2_o      (mu_dr2[m]),
        .inside_o   (mu_inside[m])
    );
  end

  // Order every muon pair ahead of the claim loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_inside_q <= '0;
    end else if (pipe_clear_i) begin
      mu_inside_q <= '0;
    end else begin
      mu_inside_q <= mu_inside;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned n = 0; n < NumMuons; n++) begin
      for (int unsigned m = 0; m < NumMuons; m++) begin
        if (n < m) begin
          prefer_q[n][m] <= mu_dr2[n] <= mu_dr2[m];
        end else if (n > m) begin
          prefer_q[n][m] <= mu_dr2[n] < mu_dr2[m];
        end else begin
          prefer_q[n][m] <= 1'b0;
        end
      end
    end
  end

  // Claim the nearest unclaimed muon, one track per cycle
  assign eligible = mu_inside_q & ~claimed_q;

  always_comb begin
    claim_index = '0;
    for (int unsigned m = 0; m < NumMuons; m++) begin
      claim_win[m] = eligible[m];
      for (int unsigned n = 0; n < NumMuons; n++) begin
        if (eligible[n] && prefer_q[n][m]) begin
          claim_win[m] = 1'b0;
        end
      end
      if (claim_win[m]) begin
        claim_index = claim_index | MuIndexW'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q    <= '0;
      claim_q      <= 1'b0;
      claim_late_q <= 1'b0;
    end else if (pipe_clear_i) begin
      claimed_q    <= '0;
      claim_q      <= 1'b0;
      claim_late_q <= 1'b0;
    end else begin
      if (trk_first_i) begin
        claimed_q <= '0;
      end else begin
        claimed_q <= claimed_q | claim_win;
      end
      claim_q      <= |claim_win;
      claim_late_q <= claim_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NumMuons; m++) begin
      if (claim_win[m]) begin
        mu_track_q[m] <= trk_data_q[StageClaim-1].obj;
      end
    end
    claim_index_q      <= claim_index;
    claim_index_late_q <= claim_index_q;
  end

  // Add the track to its cluster unless it claimed a muon
  assign update_valid   = trk_ctrl_q[StageUpdate].valid;
  assign update_data    = trk_data_q[StageUpdate];
  assign update_claimed = update_valid && claim_late_q;
  assign update_linked  = update_valid && !link_none_pad[TreePad] && !claim_late_q;
  assign update_index   = link_index_pad[TreePad];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_any_q <= '0;
    end else if (trk_first_i || pipe_clear_i) begin
      linked_any_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        if (update_linked && (update_index == CluIndexW'(c))) begin
          linked_any_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_first_i) begin
      linked_sum_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        if (update_linked && (update_index == CluIndexW'(c))) begin
          linked_sum_q[c] <= linked_sum_q[c] + SumW'(update_data.obj.pt);
        end
      end
    end
  end

  // Gather the em bits, zero at the spare indices
  always_comb begin
    cluster_em = '0;
    for (int unsigned c = 0; c < NumClusters; c++) begin
      cluster_em[c] = clu_work_q[c].em;
    end
  end

  // Register the track result, with em of the linked cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q   <= 1'b0;
      res_linked_q  <= 1'b0;
      res_em_q      <= 1'b0;
      res_claimed_q <= 1'b0;
    end else if (pipe_clear_i) begin
      res_valid_q   <= 1'b0;
      res_linked_q  <= 1'b0;
      res_em_q      <= 1'b0;
      res_claimed_q <= 1'b0;
    end else begin
      res_valid_q   <= update_valid;
      res_linked_q  <= update_linked;
      res_em_q      <= update_linked && cluster_em[update_index];
      res_claimed_q <= update_claimed;
    end
  end

  always_ff @(posedge clk_i) begin
    res_obj_q     <= update_valid ? update_data.obj : '0;
    res_rank_q    <= update_data.rank;
    res_cluster_q <= update_linked ? ResCluW'(update_index) : '0;
    res_muon_q    <= update_claimed ? ResMuW'(claim_index_late_q) : '0;
  end

  assign res_o = '{
          valid: res_valid_q,
          obj: res_obj_q,
          rank: res_rank_q,
          linked: res_linked_q,
          cluster: res_cluster_q,
          em: res_em_q,
          claimed: res_claimed_q,
          muon: res_muon_q
      };

  assign res_first_o = trk_ctrl_q[ResultLatency].first;
  assign token_valid_o = trk_ctrl_q[ResultLatency].token;
  assign token_o = token_q;

  // Copy out the residuals and claims after the last track
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neutral_valid_o <= 1'b0;
    end else begin
      neutral_valid_o <= capture && !pipe_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        neutral_o[c].valid <= clu_work_valid_q[c];
        neutral_o[c].obj   <= clu_work_valid_q[c] ? clu_work_q[c] : '0;
        if (!clu_work_valid_q[c] || (linked_sum_q[c] >= SumW'(clu_work_q[c].pt))) begin
          neutral_o[c].residual <= '0;
          neutral_o[c].absorbed <= clu_work_valid_q[c] && linked_any_q[c];
        end else begin
          neutral_o[c].residual <= clu_work_q[c].pt - linked_sum_q[c][PtW-1:0];
          neutral_o[c].absorbed <= 1'b0;
        end
      end
      for (int unsigned m = 0; m < NumMuons; m++) begin
        muon_o[m].valid   <= mu_work_valid_q[m];
        muon_o[m].obj     <= mu_work_valid_q[m] ? mu_work_q[m] : '0;
        muon_o[m].claimed <= claimed_q[m];
        muon_o[m].track   <= claimed_q[m] ? mu_track_q[m] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned AgeW = $clog2(NeutralDelay + 2);

  logic [ResultLatency:1][EventW-1:0] tag_q;
  logic [EventW-1:0] tag_current_q;
  logic orphan;
  logic [AgeW-1:0] clear_age;
  logic [AgeW-1:0] first_age;

  localparam int unsigned WorkW = $bits(clu_work_q) + $bits(mu_work_q) + NumClusters + NumMuons;

  logic [WorkW-1:0] work_now;
  logic [WorkW-1:0] work_last_q;

  // Keep the working units of the cycle before
  assign work_now = {clu_work_valid_q, clu_work_q, mu_work_valid_q, mu_work_q};

  always_ff @(posedge clk_i) begin
    work_last_q <= work_now;
  end

  // Tag every track with the event of its stream
  always_ff @(posedge clk_i) begin
    if (first_take) begin
      tag_current_q <= token_i.event_num;
    end
    tag_q[1] <= first_take ? token_i.event_num : tag_current_q;
    for (int unsigned s = 2; s <= ResultLatency; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Mark the tracks of a discarded event and age the clear and the last first track
  ym_clear_track #(
      .AgeW(AgeW)
  ) u_clear_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .start_i    (trk_first_i),
      .take_i     (first_take),
      .orphan_o   (orphan),
      .clear_age_o(clear_age),
      .take_age_o (first_age)
  );

  a_first_has_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_first_i == token_valid_i);

  a_swap_at_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !trk_first_i && !pipe_clear_i |=> work_now === work_last_q);

  a_no_load_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_first_i |-> !load_write);

  a_no_load_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_start_i |-> !load_active_q);

  a_no_first_mid_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_first_i |-> !stream_active_q && (trk_ctrl_q[ResultLatency:1] == '0));

  a_track_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_i.valid |-> trk_due || orphan || pipe_clear_i);

  a_sums_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_first_i |=> (linked_sum_q == '0) && (linked_any_q == '0) && (claimed_q == '0));

  a_result_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_o.valid || token_valid_o |-> tag_q[ResultLatency] == token_o.event_num);

  a_first_result_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_first_o == token_valid_o);

  a_em_only_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_o.em |-> res_o.valid && res_o.linked && !res_o.claimed);

  a_one_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(claim_win));

  a_claim_unclaimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claim_win & claimed_q) == '0);

  a_neutral_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) neutral_valid_o |=> !neutral_valid_o);

  a_neutral_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    neutral_valid_o |-> first_age == AgeW'(NeutralDelay));

  a_neutral_unless_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_age == AgeW'(NeutralDelay) && clear_age >= AgeW'(NeutralDelay) |-> neutral_valid_o);

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_clear_i |=> !res_o.valid && !res_o.linked && !res_o.em && !res_o.claimed &&
      !res_first_o && !token_valid_o && !neutral_valid_o && !load_active_q && load_count_q == '0 &&
      clu_shadow_valid_q == '0 && mu_shadow_valid_q == '0 && clu_work_valid_q == '0 &&
      mu_work_valid_q == '0 && !stream_active_q && stream_count_q == '0 && trk_ctrl_q == '0 &&
      mu_inside_q == '0 && claimed_q == '0 && !claim_q && !claim_late_q && linked_any_q == '0);
`endif

endmodule
