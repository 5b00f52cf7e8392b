// Track to object distance

module ym_pf_dist
  import ym_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     trk_valid_i,
    input  logic signed [AngleW-1:0] trk_eta_i,
    input  logic        [AngleW-1:0] trk_phi_i,
    input  logic                     obj_valid_i,
    input  logic signed [AngleW-1:0] obj_eta_i,
    input  logic        [AngleW-1:0] obj_phi_i,
    input  logic        [  Dr2W-1:0] limit_i,
    output logic        [  Dr2W-1:0] dr2_o,
    output logic                     inside_o
);

  localparam int unsigned DeltaW = AngleW + 1;
  localparam int unsigned MagW = $clog2(DeltaClamp + 1);
  localparam int unsigned SquareW = 2 * MagW;
  localparam logic [Dr2W-1:0] Dr2Far = '1;

  logic [ DeltaW-1:0] delta_eta;
  logic [ AngleW-1:0] phi_wrap;
  logic [ DeltaW-1:0] delta_phi;
  logic               near;

  logic               valid_q;
  logic               near_q;
  logic [   MagW-1:0] eta_mag_q;
  logic [   MagW-1:0] phi_mag_q;

  logic               valid_square_q;
  logic               near_square_q;
  logic [SquareW-1:0] eta_square_q;
  logic [SquareW-1:0] phi_square_q;

  logic [   Dr2W-1:0] square_sum;
  logic [   Dr2W-1:0] dr2;

  if (DeltaClamp != 2 ** MagW - 1) begin : g_bad_clamp
    $error("ym_pf_dist: the clamp test needs a clamp of all ones");
  end

  // Test a difference against the clamp, |d| <= DeltaClamp
  function automatic logic within_clamp(input logic [DeltaW-1:0] delta);
    logic [DeltaW-MagW-1:0] high;
    high = delta[DeltaW-1:MagW];
    return (high == '0) || ((high == '1) && (delta[MagW-1:0] != '0));
  endfunction

  // Magnitude of a difference known to be within the clamp
  function automatic logic [MagW-1:0] magnitude(input logic [DeltaW-1:0] delta);
    return delta[DeltaW-1] ? (~delta[MagW-1:0] + 1'b1) : delta[MagW-1:0];
  endfunction

  // Subtract with sign extension in eta and wrap in phi
  assign delta_eta = {trk_eta_i[AngleW-1], trk_eta_i} - {obj_eta_i[AngleW-1], obj_eta_i};
  assign phi_wrap = trk_phi_i - obj_phi_i;
  assign delta_phi = {phi_wrap[AngleW-1], phi_wrap};
  assign near = within_clamp(delta_eta) && within_clamp(delta_phi);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      near_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      near_q  <= 1'b0;
    end else begin
      valid_q <= trk_valid_i && obj_valid_i;
      near_q  <= near;
    end
  end

  always_ff @(posedge clk_i) begin
    eta_mag_q <= magnitude(delta_eta);
    phi_mag_q <= magnitude(delta_phi);
  end

  // Square each magnitude
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_square_q <= 1'b0;
      near_square_q  <= 1'b0;
    end else if (clear_i) begin
      valid_square_q <= 1'b0;
      near_square_q  <= 1'b0;
    end else begin
      valid_square_q <= valid_q;
      near_square_q  <= near_q;
    end
  end

  always_ff @(posedge clk_i) begin
    eta_square_q <= eta_mag_q * eta_mag_q;
    phi_square_q <= phi_mag_q * phi_mag_q;
  end

  // Add and compare against the limit
  assign square_sum = Dr2W'(eta_square_q) + Dr2W'(phi_square_q);
  assign dr2 = (valid_square_q && near_square_q) ? square_sum : Dr2Far;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_o <= 1'b0;
    end else if (clear_i) begin
      inside_o <= 1'b0;
    end else begin
      inside_o <= valid_square_q && (dr2 <= limit_i);
    end
  end

  always_ff @(posedge clk_i) begin
    dr2_o <= dr2;
  end

`ifndef SYNTHESIS
  localparam logic [Dr2W-1:0] Dr2NearMax = Dr2W'(2 * DeltaClamp * DeltaClamp);

  a_far_when_absent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_square_q |=> dr2_o == Dr2Far && !inside_o);

  a_near_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) near_square_q |=> dr2_o <= Dr2NearMax || dr2_o == Dr2Far);

  a_inside_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_o |-> dr2_o <= $past(limit_i));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> !valid_q && !near_q && !valid_square_q && !near_square_q && !inside_o);
`endif

endmodule
