// Clear tracker for assertions

module ym_clear_track #(
    parameter int unsigned AgeW = 4
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            start_i,
    input  logic            take_i,
    output logic            orphan_o,
    output logic [AgeW-1:0] clear_age_o,
    output logic [AgeW-1:0] take_age_o
);

  logic            orphan_q;
  logic [AgeW-1:0] clear_age_q;
  logic [AgeW-1:0] take_age_q;

  // Hold the orphan flag from a clear to the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= 1'b0;
    end else if (clear_i) begin
      orphan_q <= 1'b1;
    end else if (start_i) begin
      orphan_q <= 1'b0;
    end
  end

  // Count the cycles since the clear, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_age_q <= '1;
    end else if (clear_i) begin
      clear_age_q <= AgeW'(1);
    end else if (clear_age_q != '1) begin
      clear_age_q <= clear_age_q + 1'b1;
    end
  end

  // Count the cycles since the last take, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_age_q <= '1;
    end else if (take_i) begin
      take_age_q <= AgeW'(1);
    end else if (take_age_q != '1) begin
      take_age_q <= take_age_q + 1'b1;
    end
  end

  assign orphan_o = orphan_q;
  assign clear_age_o = clear_age_q;
  assign take_age_o = take_age_q;

  // Checks
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, start_i, take_i}));
`endif

endmodule
