// Linker test for one configuration

module tb_ym_pf_link_env
  import ym_pkg::*;
#(
    parameter ym_cfg_t     Cfg  = YmCfgFull,
    parameter string       Name = "full",
    parameter int unsigned Seed = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned NumTrk = Cfg.trk_cap;
  localparam int unsigned NumClu = Cfg.clu_cap;
  localparam int unsigned NumMu = Cfg.mu_cap;
  localparam int unsigned CluLoadCycles = (NumClu + 1) / 2;
  localparam int unsigned MaxEvents = 160;
  localparam int unsigned FirstReadout = 16;
  localparam int unsigned MaxReports = 30;
  localparam int DistFar = 131071;

  // Settings window before the first track, junk elsewhere
  localparam int unsigned BankFrom = 20;

  // Clears, counted from the read-out of the last event before them: at its load start, while it
  // loads and the event before streams, at its first track, early in its stream, in the middle,
  // at its last result and at its neutrals
  localparam int unsigned NumClearPhases = 8;
  localparam int unsigned ClearPhase[NumClearPhases-1] = '{48, 50, 68, 70, 100, 123, 124};

  // Short reset pulses, counted like the clears: before the first track, at it, early and late in
  // the track stream, among the last results and past the neutrals
  localparam int unsigned NumResetPhases = 8;
  localparam int unsigned ResetPhase[NumResetPhases-2] = '{60, 68, 71, 90, 116, 130};

  // DUT ports
  logic                                dut_rst_n;
  logic                                pulse_n;
  logic                                pipe_clear;
  ym_bank_t     [       1:0]           bank;
  logic                                load_start;
  ym_obj_lane_t [       1:0]           clu_load;
  ym_obj_lane_t                        mu_load;
  ym_obj_lane_t                        trk;
  logic                                trk_first;
  logic                                token_valid;
  ym_token_t                           token;
  ym_trk_res_t                         res;
  logic         [NumClu-1:0][Dr2W-1:0] dr2;
  logic                                res_first;
  logic                                neutral_valid;
  ym_neutral_t  [NumClu-1:0]           neutral;
  ym_muon_t     [ NumMu-1:0]           muon;
  logic                                out_token_valid;
  ym_token_t                           out_token;

  // Events and their expected results
  ym_obj_lane_t                        ev_trk          [MaxEvents] [NumTrk];
  ym_obj_lane_t                        ev_clu          [MaxEvents] [NumClu];
  ym_obj_lane_t                        ev_mu           [MaxEvents] [ NumMu];
  ym_bank_t                            ev_bank         [MaxEvents] [     2];
  ym_token_t                           ev_token        [MaxEvents];
  bit                                  ev_present      [MaxEvents];
  bit                                  ev_tagged       [MaxEvents];
  logic signed  [   Z0W-1:0]           ev_tag          [MaxEvents];
  string                               ev_phase        [MaxEvents];
  int                                  ev_readout      [MaxEvents];
  int                                  ev_cut          [MaxEvents];
  bit                                  ev_orphan       [MaxEvents];
  bit                                  clear_at        [int];
  int unsigned                         reset_at        [int];
  int unsigned                         num_resets;
  int                                  next_readout;
  int unsigned                         num_clears;
  ym_trk_res_t                         exp_res         [MaxEvents] [NumTrk];
  int                                  exp_dr2         [MaxEvents] [NumTrk] [NumClu];
  ym_neutral_t                         exp_neutral     [MaxEvents] [NumClu];
  ym_muon_t                            exp_muon        [MaxEvents] [ NumMu];
  int unsigned                         num_events;
  int unsigned                         num_linked;
  int unsigned                         num_claimed;
  int unsigned                         num_absorbed;
  int unsigned                         num_em_linked;
  int unsigned                         errors;
  int unsigned                         checks;

  // Pass the bench reset and the short pulses through the block's synchronizer
  ym_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni && pulse_n),
      .rst_no(dut_rst_n)
  );

  ym_pf_link #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (dut_rst_n),
      .pipe_clear_i   (pipe_clear),
      .bank_i         (bank),
      .load_start_i   (load_start),
      .clu_load_i     (clu_load),
      .mu_load_i      (mu_load),
      .trk_i          (trk),
      .trk_first_i    (trk_first),
      .token_valid_i  (token_valid),
      .token_i        (token),
      .res_o          (res),
      .dr2_o          (dr2),
      .res_first_o    (res_first),
      .neutral_valid_o(neutral_valid),
      .neutral_o      (neutral),
      .muon_o         (muon),
      .token_valid_o  (out_token_valid),
      .token_o        (out_token)
  );

  `include "dv/units/ym_unit_seed.svh"

  // Report a mismatch, printing only the first few
  function automatic void fail(input string text);
    errors++;
    if (errors <= MaxReports) begin
      $error("tb_ym_pf_link %s: %s", Name, text);
    end
  endfunction

  // Random words
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  //---------------------------------------------------------------------------
  // Model
  //---------------------------------------------------------------------------

  // Distance as the Distance section defines it
  function automatic int distance(input ym_obj_lane_t t, input ym_obj_lane_t c);
    int delta_eta;
    int delta_phi;
    if (!t.valid || !c.valid) return DistFar;
    delta_eta = int'($signed(t.obj.eta)) - int'($signed(c.obj.eta));
    delta_phi = (int'(t.obj.phi) - int'(c.obj.phi) + 4096) % 4096;
    if (delta_phi >= 2048) delta_phi -= 4096;
    if (delta_eta > 255 || delta_eta < -255 || delta_phi > 255 || delta_phi < -255) return DistFar;
    return delta_eta * delta_eta + delta_phi * delta_phi;
  endfunction

  // Link and claim one event, tracks hardest first
  function automatic void model_event(input int unsigned e);
    ym_bank_t settings;
    bit claimed[NumMu];
    ym_obj_t claimer[NumMu];
    int linked_sum[NumClu];
    bit linked_any[NumClu];

    settings = ev_bank[e][ev_token[e].bank];
    for (int m = 0; m < NumMu; m++) begin
      claimed[m] = 0;
      claimer[m] = '0;
    end
    for (int c = 0; c < NumClu; c++) begin
      linked_sum[c] = 0;
      linked_any[c] = 0;
    end

    for (int j = 0; j < NumTrk; j++) begin
      ym_trk_res_t r;
      int best;
      int best_dist;
      r = '0;
      r.valid = ev_trk[e][j].valid;
      r.rank = 6'(j);
      for (int c = 0; c < NumClu; c++) begin
        exp_dr2[e][j][c] = distance(ev_trk[e][j], ev_clu[e][c]);
      end
      if (r.valid) begin
        r.obj = ev_trk[e][j].obj;

        // Claim the nearest unclaimed muon in the cone
        best = -1;
        best_dist = 0;
        for (int m = 0; m < NumMu; m++) begin
          int d = distance(ev_trk[e][j], ev_mu[e][m]);
          if (ev_mu[e][m].valid && !claimed[m] && d <= int'(settings.muon_dr2) &&
              (best < 0 || d < best_dist)) begin
            best = m;
            best_dist = d;
          end
        end
        if (best >= 0) begin
          claimed[best] = 1;
          claimer[best] = ev_trk[e][j].obj;
          num_claimed++;
          r.claimed = 1;
          r.muon = 3'(best);
        end else begin
          // Link to the nearest cluster that passes the energy test
          for (int c = 0; c < NumClu; c++) begin
            int d = exp_dr2[e][j][c];
            if (ev_clu[e][c].valid && d <= int'(settings.link_dr2) &&
                int'(ev_trk[e][j].obj.pt) <=
                int'(ev_clu[e][c].obj.pt) + int'(settings.energy_margin) &&
                (best < 0 || d < best_dist)) begin
              best = c;
              best_dist = d;
            end
          end
          if (best >= 0) begin
            r.linked  = 1;
            r.cluster = 6'(best);
            r.em      = ev_clu[e][best].obj.em;
            if (r.em) num_em_linked++;
            linked_sum[best] += int'(ev_trk[e][j].obj.pt);
            linked_any[best] = 1;
            num_linked++;
          end
        end
      end
      exp_res[e][j] = r;
    end

    for (int c = 0; c < NumClu; c++) begin
      ym_neutral_t n;
      n = '0;
      if (ev_clu[e][c].valid) begin
        int residual = int'(ev_clu[e][c].obj.pt) - linked_sum[c];
        if (residual < 0) residual = 0;
        n.valid = 1;
        n.obj = ev_clu[e][c].obj;
        n.residual = PtW'(residual);
        n.absorbed = (residual == 0) && linked_any[c];
        if (n.absorbed) num_absorbed++;
      end
      exp_neutral[e][c] = n;
    end

    for (int m = 0; m < NumMu; m++) begin
      ym_muon_t u;
      u = '0;
      if (ev_mu[e][m].valid) begin
        u.valid = 1;
        u.obj = ev_mu[e][m].obj;
        u.claimed = claimed[m];
        u.track = claimer[m];
      end
      exp_muon[e][m] = u;
    end
  endfunction

  // Check the model against distances worked out by hand
  task automatic check_model();
    ym_obj_lane_t t;
    ym_obj_lane_t c;
    int cases[9][5] = '{
        '{0, 4095, 0, 0, 1},
        '{0, 4095, 0, 4000, 9025},
        '{0, 4095, 0, 100, 10201},
        '{0, 0, 0, 4095, 1},
        '{0, 0, 255, 0, 65025},
        '{0, 0, -256, 0, DistFar},
        '{0, 0, 0, 3840, DistFar},
        '{0, 0, -255, 3841, 130050},
        '{-2048, 0, 2047, 0, DistFar}
    };
    t = '0;
    c = '0;
    t.valid = 1;
    c.valid = 1;
    foreach (cases[i]) begin
      t.obj.eta = AngleW'(cases[i][0]);
      t.obj.phi = AngleW'(cases[i][1]);
      c.obj.eta = AngleW'(cases[i][2]);
      c.obj.phi = AngleW'(cases[i][3]);
      if (distance(t, c) != cases[i][4]) begin
        fail($sformatf(
             "model distance case %0d gives %0d, expected %0d", i, distance(t, c), cases[i][4]));
      end
    end
  endtask

  //---------------------------------------------------------------------------
  // Events
  //---------------------------------------------------------------------------

  // Object with the given kinematics and random other fields
  function automatic ym_obj_lane_t object(input int pt, input int eta, input int phi);
    ym_obj_lane_t o;
    o.obj = ym_obj_t'(random64());
    o.valid = 1;
    o.obj.pt = PtW'(pt);
    o.obj.eta = AngleW'(eta);
    o.obj.phi = AngleW'((phi + 4096) % 4096);
    return o;
  endfunction

  // Absent object with junk in its fields
  function automatic ym_obj_lane_t absent();
    ym_obj_lane_t o;
    o.obj   = ym_obj_t'(random64());
    o.valid = 0;
    return o;
  endfunction

  // Start an event with nothing present and the given thresholds
  function automatic int unsigned open_event(input string phase, input int link_dr2,
                                             input int margin, input int muon_dr2);
    int unsigned e;
    logic sel;
    e = num_events++;
    if (e >= MaxEvents) $fatal(1, "tb_ym_pf_link %s: too many events", Name);
    for (int j = 0; j < NumTrk; j++) ev_trk[e][j] = absent();
    for (int c = 0; c < NumClu; c++) ev_clu[e][c] = absent();
    for (int m = 0; m < NumMu; m++) ev_mu[e][m] = absent();
    sel = 1'($urandom());
    ev_bank[e][0] = ym_bank_t'({8{$urandom()}});
    ev_bank[e][1] = ym_bank_t'({8{$urandom()}});
    ev_bank[e][sel].link_dr2 = Dr2W'(link_dr2);
    ev_bank[e][sel].energy_margin = PtW'(margin);
    ev_bank[e][sel].muon_dr2 = Dr2W'(muon_dr2);
    ev_token[e] = ym_token_t'({8{$urandom()}});
    ev_token[e].bank = sel;
    ev_token[e].event_num = EventW'(16'h1000 + e);
    ev_present[e] = 1;
    ev_tagged[e] = 0;
    ev_tag[e] = '0;
    ev_phase[e] = phase;
    ev_readout[e] = next_readout;
    ev_cut[e] = -1;
    ev_orphan[e] = 0;
    next_readout += SlotCycles;
    return e;
  endfunction

  // Clear the block at an offset from the read-out of the last event. Every event read out two or
  // more cycles before the clear is lost, and nothing of it may come out after the clear. Its inputs
  // after the clear are left out, or kept as words without their load start and first track. The
  // next event follows a slot later, or at the earliest, a read-out in the cycle before the clear.
  function automatic void plan_clear(input int unsigned offset, input bit tight, input bit orphan);
    int clear_cycle;
    clear_cycle = ev_readout[num_events-1] + int'(offset);
    clear_at[clear_cycle] = 1;
    num_clears++;
    for (int unsigned e = 0; e < num_events; e++) begin
      if (ev_cut[e] < 0 && ev_readout[e] <= clear_cycle - 2) begin
        ev_cut[e] = clear_cycle;
        ev_orphan[e] = orphan;
      end
    end
    if (tight || next_readout < clear_cycle - 1) next_readout = clear_cycle - 1;
  endfunction

  function automatic void clear_events();
    for (int unsigned i = 0; i < 2 * NumClearPhases; i++) begin
      int unsigned pick;
      int unsigned offset;
      pick   = i % NumClearPhases;
      offset = (pick < NumClearPhases - 1) ? ClearPhase[pick] : random_range(48, 130);
      dense_event("clears", 1, 1);
      dense_event("clears", 1, 1);
      plan_clear(offset, i % 2 == 0, i >= NumClearPhases);
    end
    dense_event("after the clears", 1, 1);
  endfunction

  // Pulse the reset for part of a cycle at an offset from the read-out of the last event. The
  // synchronized reset then holds the block over two edges. Every event read out by then is lost
  // and its inputs stop, and the next event is read out after the reset.
  function automatic void plan_reset(input int unsigned offset);
    int reset_cycle;
    reset_cycle = ev_readout[num_events-1] + int'(offset);
    reset_at[reset_cycle] = 1 + $urandom_range(2);
    num_resets++;
    for (int unsigned e = 0; e < num_events; e++) begin
      if (ev_cut[e] < 0 && ev_readout[e] <= reset_cycle) begin
        ev_cut[e] = reset_cycle;
        ev_orphan[e] = 0;
      end
    end
    if (next_readout < reset_cycle + 2) next_readout = reset_cycle + 2;
  endfunction

  function automatic void reset_events();
    for (int unsigned i = 0; i < NumResetPhases; i++) begin
      int unsigned offset;
      offset = (i < NumResetPhases - 2) ? ResetPhase[i] : random_range(60, 130);
      dense_event("short resets", 1, 1);
      dense_event("short resets", 1, 1);
      plan_reset(offset);
    end
    dense_event("after the short resets", 1, 1);
  endfunction

  // Leave a slot without an event
  function automatic void skip_slot();
    int unsigned e;
    e = open_event("gap", 0, 0, 0);
    ev_present[e] = 0;
  endfunction

  function automatic void seam_events();
    int unsigned e;
    int cluster_phi[8] = '{0, 4000, 100, 4095, 3840, 3841, 255, 256};
    int track_phi[8] = '{4095, 0, 4000, 100, 2048, 2047, 3968, 128};
    e = open_event("phi seam", 131070, 16383, 256);
    for (int c = 0; c < 8; c++) ev_clu[e][c] = object(1000 + c, 0, cluster_phi[c]);
    for (int j = 0; j < 8; j++) ev_trk[e][j] = object(900 - j, 0, track_phi[j]);
    ev_mu[e][0] = object(50, 3, 4094);
    ev_mu[e][1] = object(40, 0, 1);
  endfunction

  function automatic void clamp_events();
    int cluster_eta[8] = '{255, -255, 256, -256, 2047, 0, 0, 0};
    int cluster_phi[8] = '{0, 0, 0, 0, 0, 255, 3841, 3840};
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned e;
      // Take every cluster when the limit is the far code itself
      e = open_event("clamp edges", pass == 0 ? 65025 : DistFar, 16383, 0);
      for (int c = 0; c < 8; c++) ev_clu[e][c] = object(2000, cluster_eta[c], cluster_phi[c]);
      ev_trk[e][0] = object(700, 0, 0);
      ev_trk[e][1] = object(600, -2048, 0);
      ev_trk[e][2] = object(500, 2047, 4095);
      ev_trk[e][3] = object(400, -1, 0);
      ev_trk[e][4] = object(300, 1, 1);
      ev_trk[e][5] = object(200, 0, 256);
      ev_trk[e][6] = object(100, 0, 3840);
      ev_mu[e][0]  = object(10, 256, 0);
      ev_mu[e][1]  = object(10, -255, 0);
    end
  endfunction

  function automatic void tie_events();
    int unsigned e;
    e = open_event("distance ties", 1024, 16383, 64);
    ev_clu[e][0] = object(900, 300, 600);
    ev_clu[e][1] = object(800, 3, 4);
    ev_clu[e][2] = object(700, 103, 96);
    ev_clu[e][3] = object(600, 97, 104);
    ev_clu[e][4] = object(500, -4, 4093);
    ev_clu[e][5] = object(400, 105, 100);
    ev_clu[e][6] = object(300, 100, 95);
    ev_clu[e][7] = object(200, -5, 0);
    ev_trk[e][0] = object(500, 0, 0);
    ev_trk[e][1] = object(400, 100, 100);
    ev_trk[e][2] = object(300, 0, 0);
    ev_trk[e][3] = object(200, 100, 100);
    // Tie between the two muons, then the second for the next track
    ev_mu[e][0] = object(90, -400, 5);
    ev_mu[e][1] = object(80, -400, 4091);
    ev_trk[e][4] = object(150, -400, 0);
    ev_trk[e][5] = object(140, -400, 0);
    ev_trk[e][6] = object(130, -400, 0);
  endfunction

  function automatic void energy_events();
    int unsigned e;
    e = open_event("energy test", 1024, 100, 0);
    ev_clu[e][0] = object(400, 0, 0);
    ev_clu[e][1] = object(1000, 10, 0);
    ev_trk[e][0] = object(500, 0, 0);
    ev_trk[e][1] = object(501, 0, 0);
    ev_trk[e][2] = object(1101, 0, 0);
    ev_trk[e][3] = object(1100, 10, 0);
    ev_trk[e][4] = object(1099, 9, 1);

    e = open_event("energy test", 1024, 0, 0);
    ev_clu[e][0] = object(300, 0, 0);
    ev_clu[e][1] = object(0, 20, 0);
    ev_trk[e][0] = object(301, 0, 0);
    ev_trk[e][1] = object(300, 0, 0);
    ev_trk[e][2] = object(0, 20, 0);
    ev_trk[e][3] = object(1, 20, 0);

    e = open_event("energy test", 1024, 16383, 0);
    ev_clu[e][0] = object(0, 0, 0);
    ev_trk[e][0] = object(16383, 0, 0);
  endfunction

  function automatic void residual_events();
    int unsigned e;
    e = open_event("residuals", 100, 16383, 0);
    ev_clu[e][0] = object(50, 0, 0);
    ev_clu[e][1] = object(60, 0, 500);
    ev_clu[e][2] = object(70, 0, 1000);
    ev_clu[e][3] = object(0, 0, 1500);
    ev_clu[e][4] = object(16383, 0, 2000);
    ev_clu[e][5] = object(0, 0, 2500);
    ev_trk[e][0] = object(16383, 0, 2000);
    ev_trk[e][1] = object(30, 0, 0);
    ev_trk[e][2] = object(30, 1, 0);
    ev_trk[e][3] = object(30, 0, 500);
    ev_trk[e][4] = object(30, 0, 501);
    ev_trk[e][5] = object(30, 0, 1000);
    ev_trk[e][6] = object(30, 2, 1000);
    ev_trk[e][7] = object(0, 0, 2500);
    // Overflow the cluster's pT many times over
    for (int j = 8; j < NumTrk; j++) ev_trk[e][j] = object(16383, 0, 2000);
  endfunction

  function automatic void claim_events();
    int unsigned e;
    e = open_event("muon claims", 1024, 16383, 256);
    ev_mu[e][0] = object(500, 0, 0);
    ev_mu[e][1] = object(400, 10, 0);
    ev_clu[e][0] = object(1000, 0, 0);
    ev_trk[e][0] = object(900, 2, 0);
    ev_trk[e][1] = object(800, 1, 0);
    ev_trk[e][2] = object(700, 0, 0);
    ev_trk[e][3] = object(600, 5, 0);
    ev_trk[e][4] = object(500, 40, 0);

    e = open_event("muon claims", 1024, 16383, 256);
    for (int m = 0; m < NumMu; m++) ev_mu[e][m] = object(300 - m, 2 * m, 2 * m);
    for (int c = 0; c < NumClu; c++) ev_clu[e][c] = object(100 + c, 3 * c, 0);
    for (int j = 0; j < NumTrk; j++) ev_trk[e][j] = object(1000 - j, 2 * j - 4, 1);
  endfunction

  // Clusters in a row along eta with em set on one of them, or on all but one. The first tracks
  // sit near the middle between that cluster and its neighbours, the rest on the clusters.
  function automatic void em_neighbour_events();
    int spot = int'(NumClu) / 2 + 1;
    int offset[6] = '{24, 26, -24, -26, 25, -25};
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned e;
      e = open_event("em neighbours", 1024, 16383, 0);
      for (int c = 0; c < NumClu; c++) begin
        ev_clu[e][c] = object(1000, -1000 + 50 * c, 0);
        ev_clu[e][c].obj.em = (c == spot) ^ (pass == 1);
      end
      for (int j = 0; j < NumTrk; j++) begin
        int target = (7 * j) % int'(NumClu);
        if (j < 6) ev_trk[e][j] = object(100, -1000 + 50 * spot + offset[j], 0);
        else ev_trk[e][j] = object(100, -1000 + 50 * target + random_range(-8, 8), 0);
      end
    end
  endfunction

  // Links across the phi seam and distance ties between clusters that differ in em
  function automatic void em_seam_events();
    int unsigned e;
    int cluster_eta[8] = '{0, 0, 50, 50, 100, 100, 150, 150};
    int cluster_phi[8] = '{4094, 3, 1, 4092, 4095, 1, 4095, 1};
    bit cluster_em[8] = '{1, 0, 1, 0, 0, 1, 1, 0};
    int track_eta[8] = '{0, 0, 50, 50, 100, 150, 0, 600};
    int track_phi[8] = '{0, 1, 4095, 4094, 0, 0, 4094, 2048};
    e = open_event("em at the phi seam", 1024, 16383, 0);
    for (int c = 0; c < 8; c++) begin
      ev_clu[e][c] = object(1000, cluster_eta[c], cluster_phi[c]);
      ev_clu[e][c].obj.em = cluster_em[c];
    end
    for (int j = 0; j < 8; j++) ev_trk[e][j] = object(900 - j, track_eta[j], track_phi[j]);
    // The track on cluster 0 claims this muon instead
    ev_mu[e][0] = object(50, 0, 4094);
  endfunction

  function automatic void sparse_events();
    int unsigned e;
    e = open_event("sparse", 1024, 16383, 256);
    e = open_event("sparse", 1024, 16383, 256);
    for (int j = 0; j < NumTrk; j++) ev_trk[e][j] = object(100, j, j);
    e = open_event("sparse", 1024, 16383, 256);
    for (int c = 0; c < NumClu; c++) ev_clu[e][c] = object(100, c, c);
    for (int m = 0; m < NumMu; m++) ev_mu[e][m] = object(100, m, m);
  endfunction

  // Dense event with every rank present
  function automatic void dense_event(input string phase, input bit full, input bit marked);
    int unsigned e;
    int link_choice[4] = '{0, 1024, random_range(1, 20000), DistFar};
    int margin_choice[4] = '{0, 100, random_range(0, 16383), 16383};
    int muon_choice[4] = '{0, 256, random_range(1, 20000), DistFar};
    int centre;
    int spread;
    int pt;
    e = open_event(
        phase,
        link_choice[$urandom_range(
            3
        )],
        margin_choice[$urandom_range(
            3
        )],
        muon_choice[$urandom_range(
            3)]
    );
    centre = random_range(-100, 100);
    spread = $urandom_range(3) == 0 ? 400 : 120;
    pt = 16383;
    for (int j = 0; j < NumTrk; j++) begin
      pt = pt - random_range(0, 300);
      if (pt < 0) pt = 0;
      if (full || $urandom_range(3) != 0) begin
        ev_trk[e][j] =
            object(pt, centre + random_range(-spread, spread), random_range(-spread, spread));
      end
    end
    pt = 16383;
    for (int c = 0; c < NumClu; c++) begin
      pt = pt - random_range(0, 400);
      if (pt < 0) pt = 0;
      if (full || $urandom_range(3) != 0) begin
        ev_clu[e][c] =
            object(pt, centre + random_range(-spread, spread), random_range(-spread, spread));
      end
    end
    for (int m = 0; m < NumMu; m++) begin
      if (full || $urandom_range(1) != 0) begin
        ev_mu[e][m] = object(
            random_range(
                0, 16383
            ),
            centre + random_range(
                -spread, spread
            ),
            random_range(
                -spread, spread)
        );
      end
    end
    if (marked) begin
      // Mark every object of the event with its own z0
      ev_tagged[e] = 1;
      ev_tag[e] = Z0W'(int'(e % 64) * 7 - 200);
      for (int j = 0; j < NumTrk; j++) ev_trk[e][j].obj.z0 = ev_tag[e];
      for (int c = 0; c < NumClu; c++) ev_clu[e][c].obj.z0 = ev_tag[e];
      for (int m = 0; m < NumMu; m++) ev_mu[e][m].obj.z0 = ev_tag[e];
    end
  endfunction

  //---------------------------------------------------------------------------
  // Stimulus and checks, one cycle at a time
  //---------------------------------------------------------------------------

  // Drive the inputs of cycle t
  function automatic void drive(input int unsigned t);
    pipe_clear = clear_at.exists(int'(t));
    load_start = 0;
    clu_load[0] = absent();
    clu_load[1] = absent();
    mu_load = absent();
    trk = absent();
    trk_first = 0;
    token_valid = 0;
    token = ym_token_t'({8{$urandom()}});
    bank[0] = ym_bank_t'({8{$urandom()}});
    bank[1] = ym_bank_t'({8{$urandom()}});
    for (int unsigned e = 0; e < num_events; e++) begin
      int k = int'(t) - ev_readout[e];
      bit lost;
      lost = ev_cut[e] >= 0 && int'(t) > ev_cut[e];
      if (!ev_present[e] || k < 0 || k >= 2 * SlotCycles || (lost && !ev_orphan[e])) continue;
      if (k >= int'(BankFrom) && k <= int'(OffTrackStream) && !lost) begin
        bank[0] = ev_bank[e][0];
        bank[1] = ev_bank[e][1];
      end
      if (k == int'(OffClusterLoad) && !lost) load_start = 1;
      if (k >= int'(OffClusterLoad) && k < int'(OffClusterLoad + CluLoadCycles)) begin
        int i = k - int'(OffClusterLoad);
        clu_load[0] = ev_clu[e][2*i];
        if (2 * i + 1 < NumClu) clu_load[1] = ev_clu[e][2*i+1];
      end
      if (k >= int'(OffClusterLoad) && k < int'(OffClusterLoad + NumMu)) begin
        mu_load = ev_mu[e][k-int'(OffClusterLoad)];
      end
      if (k == int'(OffTrackStream) && !lost) begin
        trk_first = 1;
        token_valid = 1;
        token = ev_token[e];
      end
      if (k >= int'(OffTrackStream) && k < int'(OffTrackStream + NumTrk)) begin
        trk = ev_trk[e][k-int'(OffTrackStream)];
      end
    end
  endfunction

  // Check that an output object belongs to its event
  function automatic void check_tag(input int unsigned e, input ym_obj_t obj, input string what);
    if (ev_tagged[e] && obj.z0 !== ev_tag[e]) begin
      fail($sformatf("event %0d %s carries z0 %0d of another event", e, what, $signed(obj.z0)));
    end
  endfunction

  // Check the outputs seen in cycle t
  function automatic void check(input int unsigned t);
    bit result_due = 0;
    bit neutral_due = 0;
    for (int unsigned e = 0; e < num_events; e++) begin
      int k = int'(t) - ev_readout[e];
      if (!ev_present[e] || k < 0 || k >= 2 * SlotCycles + int'(OffTrackStream)) continue;
      if (ev_cut[e] >= 0 && int'(t) > ev_cut[e]) continue;
      if (k >= int'(OffTrackResult) && k < int'(OffTrackResult + NumTrk)) begin
        int j = k - int'(OffTrackResult);
        result_due = 1;
        checks++;
        if (res !== exp_res[e][j]) begin
          fail($sformatf(
               "event %0d (%s) track %0d: result valid %b linked %b cluster %0d em %b claimed %b muon %0d rank %0d, expected valid %b linked %b cluster %0d em %b claimed %b muon %0d rank %0d%s",
               e,
               ev_phase[e],
               j,
               res.valid,
               res.linked,
               res.cluster,
               res.em,
               res.claimed,
               res.muon,
               res.rank,
               exp_res[e][j].valid,
               exp_res[e][j].linked,
               exp_res[e][j].cluster,
               exp_res[e][j].em,
               exp_res[e][j].claimed,
               exp_res[e][j].muon,
               exp_res[e][j].rank,
               res.obj !== exp_res[e][j].obj ? ", object differs" : ""
               ));
        end
        if (res.valid) check_tag(e, res.obj, "track");
        for (int c = 0; c < NumClu; c++) begin
          if (dr2[c] !== Dr2W'(exp_dr2[e][j][c])) begin
            fail($sformatf(
                 "event %0d (%s) track %0d cluster %0d: dR2 %0d, expected %0d",
                 e,
                 ev_phase[e],
                 j,
                 c,
                 dr2[c],
                 exp_dr2[e][j][c]
                 ));
          end
        end
        if (res_first !== (j == 0) || out_token_valid !== (j == 0)) begin
          fail($sformatf(
               "event %0d track %0d: res_first %b token_valid %b", e, j, res_first, out_token_valid
               ));
        end
        if (j == 0 && out_token !== ev_token[e]) begin
          fail($sformatf("event %0d: token differs", e));
        end
      end
      if (k == int'(OffNeutral)) begin
        neutral_due = 1;
        checks++;
        if (neutral_valid !== 1'b1) fail($sformatf("event %0d: no neutral_valid", e));
        for (int c = 0; c < NumClu; c++) begin
          if (neutral[c] !== exp_neutral[e][c]) begin
            fail($sformatf(
                 "event %0d (%s) cluster %0d: valid %b residual %0d absorbed %b, expected valid %b residual %0d absorbed %b%s",
                 e,
                 ev_phase[e],
                 c,
                 neutral[c].valid,
                 neutral[c].residual,
                 neutral[c].absorbed,
                 exp_neutral[e][c].valid,
                 exp_neutral[e][c].residual,
                 exp_neutral[e][c].absorbed,
                 neutral[c].obj !== exp_neutral[e][c].obj ? ", object differs" : ""
                 ));
          end
          if (neutral[c].valid) check_tag(e, neutral[c].obj, "cluster");
        end
        for (int m = 0; m < NumMu; m++) begin
          if (muon[m] !== exp_muon[e][m]) begin
            fail($sformatf(
                 "event %0d (%s) muon %0d: valid %b claimed %b, expected valid %b claimed %b%s%s",
                 e,
                 ev_phase[e],
                 m,
                 muon[m].valid,
                 muon[m].claimed,
                 exp_muon[e][m].valid,
                 exp_muon[e][m].claimed,
                 muon[m].obj !== exp_muon[e][m].obj ? ", object differs" : "",
                 muon[m].track !== exp_muon[e][m].track ? ", track differs" : ""
                 ));
          end
          if (muon[m].valid) check_tag(e, muon[m].obj, "muon");
          if (muon[m].claimed) check_tag(e, muon[m].track, "claiming track");
        end
      end
    end
    if (!result_due && (res.valid !== 1'b0 || res_first !== 1'b0 || out_token_valid !== 1'b0)) begin
      fail($sformatf("cycle %0d: result outside a stream", t));
    end
    if (!neutral_due && neutral_valid !== 1'b0) begin
      fail($sformatf("cycle %0d: neutral_valid out of schedule", t));
    end
  endfunction

  // Run every event through and report each phase as it completes
  task automatic run();
    int unsigned last_cycle;
    int unsigned reported;
    last_cycle = ev_readout[num_events-1] + 2 * SlotCycles + OffTrackStream;
    reported   = 0;
    for (int unsigned t = 0; t <= last_cycle; t++) begin
      @(negedge clk_i);
      check(t);
      drive(t);
      if (pipe_clear) $display("tb_ym_pf_link %s: clear at cycle %0d", Name, t);

      // Fall and rise again before the next rising edge
      if (reset_at.exists(int'(t))) begin
        $display("tb_ym_pf_link %s: short reset at cycle %0d", Name, t);
        #(reset_at[int'(t)]);
        pulse_n = 1'b0;
        #1;
        pulse_n = 1'b1;
      end

      // An event is complete once its neutrals were checked
      while (reported < num_events && t >= ev_readout[reported] + OffNeutral) begin
        if (reported + 1 == num_events || ev_phase[reported+1] != ev_phase[reported]) begin
          $display("tb_ym_pf_link %s: phase %s done at event %0d, %0d checks, %0d errors", Name,
                   ev_phase[reported], reported, checks, errors);
        end
        reported++;
      end
    end
  endtask

  initial begin
    done_o = 0;
    errors = 0;
    checks = 0;
    num_events = 0;
    num_linked = 0;
    num_claimed = 0;
    num_absorbed = 0;
    num_em_linked = 0;
    num_clears = 0;
    num_resets = 0;
    pulse_n = 1'b1;
    next_readout = FirstReadout;
    void'($urandom(mix_seed(Seed)));
    drive(0);

    check_model();
    seam_events();
    clamp_events();
    tie_events();
    energy_events();
    residual_events();
    claim_events();
    sparse_events();
    skip_slot();
    for (int i = 0; i < 12; i++) dense_event("back to back, full", 1, 1);
    skip_slot();
    for (int i = 0; i < 50; i++) dense_event("random", 0, 0);
    clear_events();
    reset_events();
    em_neighbour_events();
    em_seam_events();
    for (int unsigned e = 0; e < num_events; e++) begin
      if (ev_present[e]) model_event(e);
    end
    $display(
        "tb_ym_pf_link %s: %0d events planned with %0d links, %0d claims, %0d absorbed, %0d clears, %0d resets",
        Name, num_events, num_linked, num_claimed, num_absorbed, num_clears, num_resets);
    $display("tb_ym_pf_link %s: %0d links to a cluster with em", Name, num_em_linked);
    if (num_em_linked == 0 || num_em_linked == num_linked) begin
      fail("links to clusters with and without em were not both exercised");
    end

    @(posedge rst_ni);
    run();
    done_o = 1;
  end

  assign errors_o = errors;

endmodule
