// Neutral pile-up sum of one cluster

module ym_pu_accum
  import ym_pkg::*;
#(
    parameter  int unsigned MantW    = 16,
    parameter  int unsigned MantExpW = 4,
    parameter  int unsigned SumW     = 52,
    localparam int unsigned Dr2ExpW  = $clog2(Dr2W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Event settings
    input logic [Dr2W-1:0] min_dr2_i,
    input logic [Dr2W-1:0] cone_dr2_i,

    // Track stream: distance at the input, pT^2 one cycle later, vertex
    // and first flags two cycles later
    input logic [    Dr2W-1:0] dr2_i,
    input logic [   MantW-1:0] pt2_mant_i,
    input logic [MantExpW-1:0] pt2_exp_i,
    input logic                vertex_i,
    input logic                first_i,

    output logic [SumW-1:0] sum_o
);

  localparam int unsigned FracW = 8;
  localparam int unsigned RecipW = 16;
  localparam int unsigned Halves = 2;
  localparam int unsigned MantHalfW = MantW / Halves;
  localparam int unsigned RecipHalfW = RecipW / Halves;
  localparam int unsigned PartialW = MantHalfW + RecipHalfW;
  localparam int unsigned ProductW = MantW + RecipW;
  localparam int unsigned TermW = ProductW + 2 ** MantExpW - 1;
  localparam int unsigned LowW = SumW / 2;
  localparam int unsigned HighW = SumW - LowW;

  logic [Dr2ExpW-1:0] dr2_exp;
  logic [Dr2W-1:0] dr2_norm;
  logic [Dr2W-1:0] dr2_q;
  logic [Dr2ExpW-1:0] dr2_exp_a_q;
  logic [FracW-1:0] frac_a_q;

  logic [RecipW-1:0] recip_b;
  logic in_cone;
  logic in_cone_b_q;
  logic [Dr2ExpW-1:0] dr2_exp_b_q;
  logic [MantW-1:0] pt2_mant_b_q;
  logic [MantExpW-1:0] pt2_exp_b_q;

  logic [Halves-1:0][Halves-1:0][PartialW-1:0] partial_c_q;
  logic in_cone_c_q;
  logic [Dr2ExpW-1:0] dr2_exp_c_q;
  logic [MantExpW-1:0] pt2_exp_c_q;
  logic vertex_c_q;
  logic first_c_q;

  logic [ProductW-1:0] product;
  logic [ProductW-1:0] product_d_q;
  logic [MantExpW-1:0] pt2_exp_d_q;
  logic [Dr2ExpW-1:0] dr2_exp_d_q;
  logic add_d_q;
  logic first_d_q;

  logic [TermW-1:0] term;
  logic [TermW-1:0] term_e_q;
  logic add_e_q;
  logic first_e_q;

  logic [SumW-1:0] term_wide;
  logic [LowW:0] sum_low;
  logic [HighW:0] sum_high;
  logic [HighW:0] sum_high_carry;
  logic [SumW:0] sum_wide;
  logic [SumW-1:0] sum_q;
  logic saturated_q;

  // Find the leading one of dR2 and the eight bits below it
  always_comb begin
    dr2_exp = '0;
    for (int unsigned i = 1; i < Dr2W; i++) begin
      if (dr2_i[i]) dr2_exp = Dr2ExpW'(i);
    end
    dr2_norm = dr2_i << (Dr2ExpW'(Dr2W - 1) - dr2_exp);
  end

  always_ff @(posedge clk_i) begin
    dr2_q       <= dr2_i;
    dr2_exp_a_q <= dr2_exp;
    frac_a_q    <= FracW'(dr2_norm >> (Dr2W - 1 - FracW));
  end

  // Look up the reciprocal of the fraction
  ym_pu_recip_rom u_recip_rom (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_i(frac_a_q),
      .data_o(recip_b)
  );

  // Test the cone once the event's settings are loaded
  assign in_cone = (dr2_q >= min_dr2_i) && (dr2_q < cone_dr2_i);

  // Copy pT^2 into the lane, zero outside the cone. The term of such a track
  // is dropped anyway. The gate makes every lane's copy hold its own data, so
  // synthesis cannot join the copies into one register that drives all the
  // multipliers.
  always_ff @(posedge clk_i) begin
    in_cone_b_q  <= in_cone;
    dr2_exp_b_q  <= dr2_exp_a_q;
    pt2_mant_b_q <= in_cone ? pt2_mant_i : '0;
    pt2_exp_b_q  <= in_cone ? pt2_exp_i : '0;
  end

  // Multiply each half of the mantissa by each half of the reciprocal
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Halves; m++) begin
      for (int unsigned r = 0; r < Halves; r++) begin
        partial_c_q[m][r] <= pt2_mant_b_q[m*MantHalfW+:MantHalfW] *
            recip_b[r*RecipHalfW+:RecipHalfW];
      end
    end
    in_cone_c_q <= in_cone_b_q;
    dr2_exp_c_q <= dr2_exp_b_q;
    pt2_exp_c_q <= pt2_exp_b_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_c_q <= 1'b0;
      first_c_q  <= 1'b0;
    end else if (clear_i) begin
      vertex_c_q <= 1'b0;
      first_c_q  <= 1'b0;
    end else begin
      vertex_c_q <= vertex_i;
      first_c_q  <= first_i;
    end
  end

  // Add the partial products at their weights
  always_comb begin
    product = '0;
    for (int unsigned m = 0; m < Halves; m++) begin
      for (int unsigned r = 0; r < Halves; r++) begin
        product = product + (ProductW'(partial_c_q[m][r]) << (m * MantHalfW + r * RecipHalfW));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_d_q <= product;
    pt2_exp_d_q <= pt2_exp_c_q;
    dr2_exp_d_q <= dr2_exp_c_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_d_q   <= 1'b0;
      first_d_q <= 1'b0;
    end else if (clear_i) begin
      add_d_q   <= 1'b0;
      first_d_q <= 1'b0;
    end else begin
      add_d_q   <= vertex_c_q && in_cone_c_q;
      first_d_q <= first_c_q;
    end
  end

  // Scale the product back, truncating
  assign term = (TermW'(product_d_q) << pt2_exp_d_q) >> dr2_exp_d_q;

  always_ff @(posedge clk_i) begin
    term_e_q <= add_d_q ? term : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_e_q   <= 1'b0;
      first_e_q <= 1'b0;
    end else if (clear_i) begin
      add_e_q   <= 1'b0;
      first_e_q <= 1'b0;
    end else begin
      add_e_q   <= add_d_q;
      first_e_q <= first_d_q;
    end
  end

  // Accumulate, restarting at the first track. The sum wraps and a sticky flag
  // saturates the output instead, which keeps the select out of the adder
  // loop; the terms are never negative, so the result is the same.
  //
  // The loop add is split in two halves to meet the clock. The upper half is
  // added for both carries in and the low carry out picks one. Appending a one
  // to both operands adds the carry in without a second adder in series.
  assign term_wide = SumW'(term_e_q);
  assign sum_low = {1'b0, sum_q[LowW-1:0]} + {1'b0, term_wide[LowW-1:0]};
  assign sum_high = {1'b0, sum_q[SumW-1:LowW]} + {1'b0, term_wide[SumW-1:LowW]};
  assign sum_high_carry = (HighW + 1)'(({1'b0, sum_q[SumW-1:LowW], 1'b1} +
                                         {1'b0, term_wide[SumW-1:LowW], 1'b1}) >> 1);

  assign sum_wide = {sum_low[LowW] ? sum_high_carry : sum_high, sum_low[LowW-1:0]};

  always_ff @(posedge clk_i) begin
    if (first_e_q) begin
      sum_q <= SumW'(term_e_q);
    end else if (add_e_q) begin
      sum_q <= sum_wide[SumW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else if (clear_i || first_e_q) begin
      saturated_q <= 1'b0;
    end else if (add_e_q && sum_wide[SumW]) begin
      saturated_q <= 1'b1;
    end
  end

  assign sum_o = saturated_q ? '1 : sum_q;

`ifndef SYNTHESIS
  // Checks
  if (TermW > SumW) begin : g_bad_width
    $error("ym_pu_accum: a term of %0d bits does not fit the %0d-bit sum", TermW, SumW);
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, vertex_i, first_i}
  ));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> !vertex_c_q && !first_c_q && !add_d_q && !first_d_q && !add_e_q && !first_e_q &&
      !saturated_q);
`endif

endmodule
