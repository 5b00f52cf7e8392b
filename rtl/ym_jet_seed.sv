// Jet seed select

module ym_jet_seed
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull,
    localparam int unsigned Entries = jet_slots(Cfg),
    localparam int unsigned Latency = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Entries and claims
    input logic                           valid_i,
    input logic [Entries-1:0][   PtW-1:0] pt_i,
    input logic [Entries-1:0][AngleW-1:0] eta_i,
    input logic [Entries-1:0][AngleW-1:0] phi_i,
    input logic [Entries-1:0]             seed_i,
    input logic [Entries-1:0]             claim_i,

    // Node put into the last register in a cycle that carries no seed there
    input logic              insert_i,
    input logic [AngleW-1:0] insert_eta_i,
    input logic [AngleW-1:0] insert_phi_i,

    // Seed, Latency cycles later
    output logic                 valid_o,
    output logic                 found_o,
    output logic [CandSlotW-1:0] slot_o,
    output logic [      PtW-1:0] pt_o,
    output logic [   AngleW-1:0] eta_o,
    output logic [   AngleW-1:0] phi_o
);

  // Four-input nodes, four levels, a register after levels 0, 1 and 3
  localparam int unsigned Radix = 4;
  localparam int unsigned Levels = 4;

  typedef struct packed {
    logic [PtW-1:0]       pt;
    logic [AngleW-1:0]    eta;
    logic [AngleW-1:0]    phi;
    logic [CandSlotW-1:0] slot;
  } node_t;

  function automatic int unsigned node_count(input int unsigned level);
    int unsigned count;
    count = Entries;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + Radix - 1) / Radix;
    end
    return count;
  endfunction

  // Compare in the package's tree of greater and equal pairs
  // Pick the highest pT of four, the lower position on a tie. All six pairs are
  // compared at once, so a node costs one compare and one select.
  function automatic node_t best_of(input node_t [Radix-1:0] node);
    logic [Radix-1:0][Radix-1:0] at_least;
    logic [Radix-1:0] wins;
    node_t best;
    at_least = '0;
    for (int unsigned i = 0; i < Radix; i++) begin
      for (int unsigned j = i + 1; j < Radix; j++) begin
        at_least[i][j] = pt_at_least(node[i].pt, node[j].pt);
      end
    end
    for (int unsigned i = 0; i < Radix; i++) begin
      wins[i] = 1'b1;
      for (int unsigned j = 0; j < Radix; j++) begin
        if (j < i) wins[i] &= !at_least[j][i];
        if (j > i) wins[i] &= at_least[i][j];
      end
    end
    best = '0;
    for (int unsigned i = 0; i < Radix; i++) begin
      best |= wins[i] ? node[i] : '0;
    end
    return best;
  endfunction

  node_t [Entries-1:0] leaf;

  // Mask claimed and non-seed entries to pT 0, which never wins a seed
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      leaf[e].pt   = (seed_i[e] && !claim_i[e]) ? pt_i[e] : '0;
      leaf[e].eta  = eta_i[e];
      leaf[e].phi  = phi_i[e];
      leaf[e].slot = CandSlotW'(jet_slot_of(Cfg, e));
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned InCount = node_count(level);
    localparam int unsigned OutCount = node_count(level + 1);
    localparam bit Registered = level != 2;

    logic                 level_valid;
    node_t [ InCount-1:0] level_in;
    node_t [OutCount-1:0] level_out;
    logic                 valid;
    node_t [OutCount-1:0] data;

    if (level == 0) begin : g_first
      assign level_valid = valid_i;
      assign level_in    = leaf;
    end else begin : g_next
      assign level_valid = g_level[level-1].valid;
      assign level_in    = g_level[level-1].data;
    end

    // Fill short groups with pT 0 after the last input, where they lose every tie
    always_comb begin
      for (int unsigned o = 0; o < OutCount; o++) begin
        node_t [Radix-1:0] group;
        for (int unsigned q = 0; q < Radix; q++) begin
          group[q] = (Radix * o + q < InCount) ? level_in[Radix*o+q] : '0;
        end
        level_out[o] = best_of(group);
      end
    end

    if (Registered) begin : g_stage
      logic                 valid_q;
      node_t [OutCount-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else if (clear_i) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= level_valid;
        end
      end

      if (level == Levels - 1) begin : g_insert
        node_t insert_node;

        // Load an inserted node with pT 0, so that it is never a seed. The select
        // sits at this register input rather than in front of the seed fan-out.
        assign insert_node = '{pt: '0, eta: insert_eta_i, phi: insert_phi_i, slot: '0};

        always_ff @(posedge clk_i) begin
          if (level_valid) begin
            data_q <= level_out;
          end else if (insert_i) begin
            data_q <= insert_node;
          end
        end
      end else begin : g_load
        always_ff @(posedge clk_i) begin
          if (level_valid) begin
            data_q <= level_out;
          end
        end
      end

      assign valid = valid_q;
      assign data  = data_q;
    end else begin : g_comb
      assign valid = level_valid;
      assign data  = level_out;
    end
  end

  assign valid_o = g_level[Levels-1].valid;
  assign found_o = g_level[Levels-1].data[0].pt != '0;
  assign slot_o  = g_level[Levels-1].data[0].slot;
  assign pt_o    = g_level[Levels-1].data[0].pt;
  assign eta_o   = g_level[Levels-1].data[0].eta;
  assign phi_o   = g_level[Levels-1].data[0].phi;

  // Checks
  if (node_count(Levels) != 1) begin : g_bad_size
    $error("ym_jet_seed: %0d entries need more than %0d levels", Entries, Levels);
  end

`ifndef SYNTHESIS
  // Search the entries one by one for the check
  function automatic node_t highest(input node_t [Entries-1:0] leaves);
    node_t best;
    best = leaves[0];
    for (int unsigned e = 1; e < Entries; e++) begin
      if (leaves[e].pt > best.pt) best = leaves[e];
    end
    return best;
  endfunction

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, valid_i, insert_i}
  ));

  a_insert_without_seed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_i |-> !g_level[Levels-1].level_valid);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !clear_i ##1 !clear_i [* Latency - 1] |=> valid_o);

  a_highest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !clear_i ##1 !clear_i [* Latency - 1] |=> g_level[Levels-1].data[0] == $past(
      highest(leaf), Latency
  ));

  a_seed_unclaimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !clear_i ##1 !clear_i [* Latency - 1] |=> !found_o || $past(
      seed_i & ~claim_i, Latency
  ) != '0);
`endif

endmodule
