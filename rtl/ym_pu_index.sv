// Weight table index of one pile-up sum

module ym_pu_index #(
    parameter  int unsigned SumW    = 52,
    parameter  int unsigned OffsetW = 10,
    localparam int unsigned IndexW  = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic               start_i,
    input logic [   SumW-1:0] sum_i,
    input logic [OffsetW-1:0] log_offset_i,

    output logic [IndexW-1:0] index_o
);

  localparam int unsigned GroupW = 16;
  localparam int unsigned Groups = (SumW + GroupW - 1) / GroupW;
  localparam int unsigned GroupSelW = $clog2(Groups);
  localparam int unsigned LeadW = $clog2(GroupW);
  localparam int unsigned FracW = 4;
  localparam int unsigned WindowW = GroupW + FracW;
  localparam int unsigned LogW = GroupSelW + LeadW + FracW;
  localparam int unsigned DiffW = ((LogW > OffsetW) ? LogW : OffsetW) + 1;
  localparam logic [IndexW-1:0] IndexMax = '1;

  logic [Groups*GroupW+FracW-1:0] sum_padded;
  logic [Groups-1:0] group_nonzero;
  logic [GroupSelW-1:0] group;
  logic [WindowW-1:0] window;
  logic coarse_q;
  logic [GroupSelW-1:0] group_q;
  logic [WindowW-1:0] window_q;

  logic [LeadW-1:0] lead;
  logic [FracW-1:0] frac;
  logic fine_q;
  logic [LogW-1:0] log_q;

  logic signed [DiffW-1:0] diff;
  logic [IndexW-1:0] index_q;

  // Select the highest nonzero 16-bit group and the four bits below it
  assign sum_padded = {(Groups * GroupW - SumW)'(0), sum_i, FracW'(0)};

  always_comb begin
    group = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_nonzero[g] = |sum_padded[FracW+g*GroupW+:GroupW];
      if (group_nonzero[g]) group = GroupSelW'(g);
    end
    window = sum_padded[group*GroupW+:WindowW];
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      group_q  <= group;
      window_q <= window;
    end
  end

  // Find the leading one in the group and form 16 e + g
  always_comb begin
    lead = '0;
    for (int unsigned i = 1; i < GroupW; i++) begin
      if (window_q[FracW+i]) lead = LeadW'(i);
    end
    frac = FracW'(window_q >> lead);
  end

  always_ff @(posedge clk_i) begin
    if (coarse_q) begin
      log_q <= {group_q, lead, frac};
    end
  end

  // Subtract the offset and clamp to the table. A zero sum gives 16 e + g = 0
  // and so index 0 without a case of its own.
  assign diff = DiffW'(log_q) - DiffW'(log_offset_i);

  always_ff @(posedge clk_i) begin
    if (fine_q) begin
      if (diff < 0) begin
        index_q <= '0;
      end else if (diff > $signed(DiffW'(IndexMax))) begin
        index_q <= IndexMax;
      end else begin
        index_q <= IndexW'(diff);
      end
    end
  end

  assign index_o = index_q;

  // Step through the three stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q <= 1'b0;
      fine_q   <= 1'b0;
    end else if (clear_i) begin
      coarse_q <= 1'b0;
      fine_q   <= 1'b0;
    end else begin
      coarse_q <= start_i;
      fine_q   <= coarse_q;
    end
  end

`ifndef SYNTHESIS
  // Checks
  if (GroupW != 2 ** LeadW) begin : g_bad_group
    $error("ym_pu_index: the group of %0d bits is not a power of two", GroupW);
  end

  a_start_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, start_i}));

  a_sum_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !$isunknown(sum_i));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !coarse_q && !fine_q);
`endif

endmodule
