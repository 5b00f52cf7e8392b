// Pipelined masked adder tree

module ym_jet_add_tree #(
    parameter int unsigned Inputs = 96,
    parameter int unsigned InW = 16,
    parameter int unsigned OutW = 23,
    parameter bit Signed = 1'b0,
    localparam int unsigned Stages = 4
) (
    input  logic                       clk_i,
    input  logic [Stages-1:0]          load_i,
    input  logic [Inputs-1:0]          mask_i,
    input  logic [Inputs-1:0][InW-1:0] value_i,
    output logic [  OutW-1:0]          sum_o
);

  // Two adder levels per stage, so each stage sums groups of four
  localparam int unsigned Radix = 4;

  typedef logic [OutW-1:0] sum_t;

  function automatic int unsigned node_count(input int unsigned stage);
    int unsigned count;
    count = Inputs;
    for (int unsigned s = 0; s < stage; s++) begin
      count = (count + Radix - 1) / Radix;
    end
    return count;
  endfunction

  // Return once, so that coverage counts both kinds of input
  function automatic sum_t extend(input logic [InW-1:0] value);
    return Signed ? sum_t'($signed(value)) : sum_t'(value);
  endfunction

  sum_t [Inputs-1:0] term;

  // Mask and extend each input
  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      term[i] = mask_i[i] ? extend(value_i[i]) : '0;
    end
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam int unsigned InCount = node_count(stage);
    localparam int unsigned OutCount = node_count(stage + 1);

    sum_t [ InCount-1:0] stage_in;
    sum_t [OutCount-1:0] stage_sum;
    sum_t [OutCount-1:0] sum_q;

    if (stage == 0) begin : g_first
      assign stage_in = term;
    end else begin : g_next
      assign stage_in = g_stage[stage-1].sum_q;
    end

    // Add pairs, then pairs of pairs
    always_comb begin
      for (int unsigned o = 0; o < OutCount; o++) begin
        sum_t [Radix-1:0] group;
        for (int unsigned q = 0; q < Radix; q++) begin
          group[q] = (Radix * o + q < InCount) ? stage_in[Radix*o+q] : '0;
        end
        stage_sum[o] = (group[0] + group[1]) + (group[2] + group[3]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_i[stage]) begin
        sum_q <= stage_sum;
      end
    end
  end

  assign sum_o = g_stage[Stages-1].sum_q[0];

  // Checks
  if (node_count(Stages) != 1) begin : g_bad_size
    $error("ym_jet_add_tree: %0d inputs need more than %0d stages", Inputs, Stages);
  end

  if (OutW < InW) begin : g_bad_width
    $error("ym_jet_add_tree: a sum of %0d bits cannot hold an input of %0d bits", OutW, InW);
  end

endmodule
