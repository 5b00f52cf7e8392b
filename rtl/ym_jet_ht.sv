// Jet HT sums

module ym_jet_ht
  import ym_pkg::*;
#(
    localparam int unsigned Levels  = $clog2(NumJets),
    localparam int unsigned Latency = Levels + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      valid_i,
    input  logic        [    NumJets-1:0]             found_i,
    input  logic        [    NumJets-1:0][AngleW-1:0] eta_i,
    input  ym_jet_cal_t [    NumJets-1:0]             exact_i,
    input  logic        [JetExactPtW-1:0]             min_pt_i,
    input  logic        [     AngleW-2:0]             max_eta_i,
    output logic                                      valid_o,
    output ym_ht_sums_t                               sums_o
);

  logic [Latency-1:0] valid_q;
  logic [NumJets-1:0] take;
  logic [NumJets-1:0] take_q;
  ym_ht_sums_t [NumJets-1:0] term;

  // Advance the event through the selection and the adder levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= Latency'({valid_q, valid_i});
    end
  end

  // Select the formed jets inside both bounds
  always_comb begin
    for (int unsigned j = 0; j < NumJets; j++) begin
      logic [AngleW-1:0] eta_mag;
      eta_mag = eta_i[j][AngleW-1] ? AngleW'(-eta_i[j]) : eta_i[j];
      take[j] = found_i[j] && exact_i[j].pt >= JetCalPtW'(min_pt_i) && eta_mag <= AngleW'(max_eta_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      take_q <= take;
    end
  end

  // Register only the selection and read the jet sums again in the next cycle, because they
  // stay in place until the next event's loop. This saves a register level of eight sums.
  always_comb begin
    for (int unsigned j = 0; j < NumJets; j++) begin
      term[j] = '0;
      if (take_q[j]) begin
        term[j].sum = HtSumPtW'(exact_i[j].pt);
        term[j].px  = HtSumXyW'($signed(exact_i[j].px));
        term[j].py  = HtSumXyW'($signed(exact_i[j].py));
      end
    end
  end

  // Add pairs, one level per stage
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = NumJets >> level;

    ym_ht_sums_t [2*Count-1:0] node_in;
    ym_ht_sums_t [  Count-1:0] node_d;
    ym_ht_sums_t [  Count-1:0] node_q;

    if (level == 1) begin : g_first
      assign node_in = term;
    end else begin : g_next
      assign node_in = g_level[level-1].node_q;
    end

    always_comb begin
      for (int unsigned n = 0; n < Count; n++) begin
        node_d[n].px  = node_in[2*n].px + node_in[2*n+1].px;
        node_d[n].py  = node_in[2*n].py + node_in[2*n+1].py;
        node_d[n].sum = node_in[2*n].sum + node_in[2*n+1].sum;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[level-1]) begin
        node_q <= node_d;
      end
    end
  end

  // Hold the sums until the next event reaches the last level
  assign valid_o = valid_q[Latency-1];
  assign sums_o  = g_level[Levels].node_q[0];

  // Checks
  if (NumJets != 2 ** Levels) begin : g_bad_jets
    $error("ym_jet_ht: %0d jets do not fill a tree of pairs", NumJets);
  end

  if (longint'(NumJets) * (2 ** JetCalPtW - 1) >= 2 ** HtSumPtW) begin : g_bad_sum_width
    $error("ym_jet_ht: %0d bits cannot hold the HT", HtSumPtW);
  end

  if (longint'(NumJets) * 2 ** (JetCalXyW - 1) > 2 ** (HtSumXyW - 1)) begin : g_bad_xy_width
    $error("ym_jet_ht: %0d bits cannot hold the px and py sums", HtSumXyW);
  end

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, valid_i}));

  a_one_event_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> valid_q == '0);

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {found_i, min_pt_i, max_eta_i}
  ));

  a_sums_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> $stable(exact_i));
`endif

endmodule
