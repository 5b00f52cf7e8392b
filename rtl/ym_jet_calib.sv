// Jet energy calibration

module ym_jet_calib
  import ym_pkg::*;
#(
    localparam int unsigned JetIndexW = $clog2(NumJets)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Settings of the event in the loop
    input logic                    enable_i,
    input logic [JetCalShiftW-1:0] shift_i,
    input logic                    bank_i,

    // Table port
    input  logic                            jtab_req_i,
    input  logic                            jtab_write_i,
    input  logic                            jtab_bank_i,
    input  logic          [JetCalAddrW-1:0] jtab_addr_i,
    input  ym_jtab_word_t                   jtab_wdata_i,
    output ym_jtab_word_t                   jtab_rdata_o,

    // Member sums, one jet per cycle at most
    input logic                          sum_valid_i,
    input logic          [JetIndexW-1:0] sum_tag_i,
    input ym_jet_exact_t                 sum_i,
    input logic                          found_i,
    input logic signed   [   AngleW-1:0] eta_i,

    // Calibrated jets, each held until the same jet of the next event loads
    output logic                                           load_o,
    output logic        [JetIndexW-1:0]                    load_tag_o,
    output ym_jet_cal_t [  NumJets-1:0]                    cal_o,
    output logic        [  NumJets-1:0][JetCalFactorW-1:0] factor_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned EtaBinW = $clog2(JetCalEtaBins);
  localparam int unsigned PtBinW = $clog2(JetCalPtBins);
  localparam logic [JetCalFactorW-1:0] FactorOne = JetCalFactorW'(JetCalOne);
  localparam int unsigned RoundHalf = 2 ** (JetCalFracW - 1);

  // pT, px and py share one signed datapath, and pT stays positive in it
  localparam int unsigned Values = 3;
  localparam int unsigned ValuePt = 0;
  localparam int unsigned ValuePx = 1;
  localparam int unsigned ValuePy = 2;
  localparam int unsigned ValueW = JetExactXyW;

  // The factor is taken in 3-bit digits, two to each half
  localparam int unsigned DigitW = 3;
  localparam int unsigned HalfW = JetCalFactorW / 2;
  localparam int unsigned OddMultiples = 2 ** (DigitW - 1);
  localparam int unsigned MultipleW = ValueW + DigitW;
  localparam int unsigned PartW = ValueW + HalfW;
  localparam int unsigned ProductW = ValueW + JetCalFactorW;

  typedef logic signed [ValueW-1:0] value_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [ProductW-1:0] product_t;

  // v, 3v, 5v and 7v of one value
  typedef multiple_t [OddMultiples-1:0] odd_t;

  // Index stage
  logic [AngleW-1:0] eta_mag;
  logic [AngleW-1:0] eta_shifted;
  logic [EtaBinW-1:0] eta_bin;
  logic [JetExactPtW-1:0] pt_shifted;
  logic [PtBinW-1:0] pt_bin;
  value_t [Values-1:0] sum_value;
  logic index_valid_q;
  logic [JetIndexW-1:0] index_tag_q;
  logic index_read_q;
  logic index_odd_q;
  logic [JetCalAddrW-1:0] index_addr_q;
  value_t [Values-1:0] index_value_q;

  // Table read
  logic [Banks-1:0] lookup_hit;
  logic [Banks-1:0] port_hit;
  ym_jtab_word_t [Banks-1:0] table_rdata;
  logic port_bank_q;
  logic read_valid_q;
  logic [JetIndexW-1:0] read_tag_q;
  logic read_used_q;
  logic read_odd_q;
  value_t [Values-1:0] read_value_q;

  // Factor select and odd multiples
  ym_jtab_word_t table_word;
  logic [JetCalFactorW-1:0] factor;
  odd_t [Values-1:0] odd;
  logic select_valid_q;
  logic [JetIndexW-1:0] select_tag_q;
  logic [JetCalFactorW-1:0] select_factor_q;
  odd_t [Values-1:0] select_odd_q;

  // Products and rounding
  part_t [Values-1:0] part_low;
  part_t [Values-1:0] part_high;
  logic part_valid_q;
  logic [JetIndexW-1:0] part_tag_q;
  logic [JetCalFactorW-1:0] part_factor_q;
  part_t [Values-1:0] part_low_q;
  part_t [Values-1:0] part_high_q;
  logic product_valid_q;
  logic [JetIndexW-1:0] product_tag_q;
  logic [JetCalFactorW-1:0] product_factor_q;
  product_t [Values-1:0] product_q;
  product_t [Values-1:0] rounded;

  // Product of a value and one digit, picked from its odd multiples
  function automatic multiple_t digit_product(input odd_t multiple, input logic [DigitW-1:0] digit);
    unique case (digit)
      3'd0: return '0;
      3'd1: return multiple[0];
      3'd2: return multiple[0] <<< 1;
      3'd3: return multiple[1];
      3'd4: return multiple[0] <<< 2;
      3'd5: return multiple[2];
      3'd6: return multiple[1] <<< 1;
      default: return multiple[3];
    endcase
  endfunction

  // Product of a value and a half of the factor, from its two digits
  function automatic part_t half_product(input odd_t multiple, input logic [HalfW-1:0] half);
    return PartW'(digit_product(multiple, half[DigitW-1:0])) +
        (PartW'(digit_product(multiple, half[HalfW-1:DigitW])) <<< DigitW);
  endfunction

  // Bin the seed |eta| and the shifted pT, both clamped to their last bin
  assign eta_mag = eta_i[AngleW-1] ? AngleW'(-eta_i) : AngleW'(eta_i);
  assign eta_shifted = eta_mag >> JetCalEtaShift;
  assign eta_bin = (eta_shifted >= AngleW'(JetCalEtaBins)) ? EtaBinW'(JetCalEtaBins - 1) :
      EtaBinW'(eta_shifted);

  assign pt_shifted = sum_i.pt >> shift_i;
  assign pt_bin = (pt_shifted >= JetExactPtW'(JetCalPtBins)) ? PtBinW'(JetCalPtBins - 1) :
      PtBinW'(pt_shifted);

  assign sum_value[ValuePt] = ValueW'(sum_i.pt);
  assign sum_value[ValuePx] = sum_i.px;
  assign sum_value[ValuePy] = sum_i.py;

  // Register the bin's word and half. Only a formed jet of an event with calibration on reads the
  // table, so that a disabled event never reads a table that software has not written.
  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      index_tag_q   <= sum_tag_i;
      index_read_q  <= enable_i && found_i;
      index_odd_q   <= pt_bin[0];
      index_addr_q  <= {eta_bin, pt_bin[PtBinW-1:1]};
      index_value_q <= sum_value;
    end
  end

  // Read the table of the event's own bank. The lookup wins over the port, although the control
  // unit never enables a bank's RAM from the port while an event looks it up.
  for (genvar b = 0; b < Banks; b++) begin : g_table
    assign lookup_hit[b] = index_valid_q && index_read_q && (bank_i == 1'(b));
    assign port_hit[b]   = jtab_req_i && (jtab_bank_i == 1'(b));

    ym_ram_1p #(
        .data_t(ym_jtab_word_t),
        .Depth (JetCalWords)
    ) u_table (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lookup_hit[b] || port_hit[b]),
        .we_i   (port_hit[b] && jtab_write_i && !lookup_hit[b]),
        .addr_i (lookup_hit[b] ? index_addr_q : jtab_addr_i),
        .wdata_i(jtab_wdata_i),
        .rdata_o(table_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_bank_q <= 1'b0;
    end else if (jtab_req_i) begin
      port_bank_q <= jtab_bank_i;
    end
  end

  assign jtab_rdata_o = table_rdata[port_bank_q];

  always_ff @(posedge clk_i) begin
    if (index_valid_q) begin
      read_tag_q   <= index_tag_q;
      read_used_q  <= index_read_q;
      read_odd_q   <= index_odd_q;
      read_value_q <= index_value_q;
    end
  end

  // Pick the bin's factor, or one when the table was not read
  assign table_word = table_rdata[bank_i];
  assign factor = !read_used_q ? FactorOne :
      read_odd_q ? table_word[JetCalFactorW+:JetCalFactorW] : table_word[0+:JetCalFactorW];

  // Form the odd multiples while the factor arrives, because synthesis builds a product operator
  // as an array whose carries ripple through it, and a 23 x 6 product missed the period.
  always_comb begin
    for (int unsigned v = 0; v < Values; v++) begin
      odd[v][0] = MultipleW'(read_value_q[v]);
      odd[v][1] = MultipleW'(read_value_q[v]) + (MultipleW'(read_value_q[v]) <<< 1);
      odd[v][2] = MultipleW'(read_value_q[v]) + (MultipleW'(read_value_q[v]) <<< 2);
      odd[v][3] = (MultipleW'(read_value_q[v]) <<< 3) - MultipleW'(read_value_q[v]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      select_tag_q    <= read_tag_q;
      select_factor_q <= factor;
      select_odd_q    <= odd;
    end
  end

  // Multiply by each half of the factor
  always_comb begin
    for (int unsigned v = 0; v < Values; v++) begin
      part_low[v]  = half_product(select_odd_q[v], select_factor_q[HalfW-1:0]);
      part_high[v] = half_product(select_odd_q[v], select_factor_q[JetCalFactorW-1:HalfW]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      part_tag_q    <= select_tag_q;
      part_factor_q <= select_factor_q;
      part_low_q    <= part_low;
      part_high_q   <= part_high;
    end
  end

  // Add the halves
  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      product_tag_q    <= part_tag_q;
      product_factor_q <= part_factor_q;
      for (int unsigned v = 0; v < Values; v++) begin
        product_q[v] <= (ProductW'(part_high_q[v]) <<< HalfW) + ProductW'(part_low_q[v]);
      end
    end
  end

  // Round half up for both signs and load the jet's registers
  always_comb begin
    for (int unsigned v = 0; v < Values; v++) begin
      rounded[v] = (product_q[v] + $signed(ProductW'(RoundHalf))) >>> JetCalFracW;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      cal_o[product_tag_q] <= '{
          pt: JetCalPtW'(rounded[ValuePt]),
          px: JetCalXyW'(rounded[ValuePx]),
          py: JetCalXyW'(rounded[ValuePy])
      };
      factor_o[product_tag_q] <= product_factor_q;
    end
  end

  assign load_o = product_valid_q;
  assign load_tag_o = product_tag_q;

  // Advance the stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q   <= 1'b0;
      read_valid_q    <= 1'b0;
      select_valid_q  <= 1'b0;
      part_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else if (clear_i) begin
      index_valid_q   <= 1'b0;
      read_valid_q    <= 1'b0;
      select_valid_q  <= 1'b0;
      part_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      index_valid_q   <= sum_valid_i;
      read_valid_q    <= index_valid_q;
      select_valid_q  <= read_valid_q;
      part_valid_q    <= select_valid_q;
      product_valid_q <= part_valid_q;
    end
  end

  // Checks
  if (JetCalWords != JetCalEtaBins * JetCalPtBins / 2) begin : g_bad_table
    $error("ym_jet_calib: %0d table words do not hold every bin", JetCalWords);
  end

  if (JetCalAddrW != EtaBinW + PtBinW - 1) begin : g_bad_addr
    $error("ym_jet_calib: the table address is not %0d bits", EtaBinW + PtBinW - 1);
  end

  if (JetExactPtW >= ValueW) begin : g_bad_value_width
    $error("ym_jet_calib: the pT does not stay positive in %0d signed bits", ValueW);
  end

  // A candidate is in one jet at most and its |px| is within 2 of its pT, so
  // the calibrated px and py fit their width although the exact type would not
  localparam longint unsigned CalMax = (longint'(NumCandSlots) * (2 ** PtW + 1) *
      (2 ** JetCalFactorW - 1) + longint'(RoundHalf)) >> JetCalFracW;

  if (CalMax >= 2 ** (JetCalXyW - 1)) begin : g_bad_xy_width
    $error("ym_jet_calib: %0d bits cannot hold the calibrated px and py", JetCalXyW);
  end

  localparam longint unsigned CalPtMax = (longint'(2 ** JetExactPtW - 1) *
      (2 ** JetCalFactorW - 1) + longint'(RoundHalf)) >> JetCalFracW;

  if (CalPtMax >= 2 ** JetCalPtW) begin : g_bad_pt_width
    $error("ym_jet_calib: %0d bits cannot hold the calibrated pT", JetCalPtW);
  end

`ifndef SYNTHESIS
  localparam int unsigned TopW = ProductW - JetCalXyW + 1;

  // The calibrated px and py lose no bit to their width
  function automatic logic fits(input logic [TopW-1:0] top);
    return &top || !(|top);
  endfunction

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, sum_valid_i, jtab_req_i}
  ));

  a_port_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jtab_req_i |-> !$isunknown(
      {jtab_write_i, jtab_bank_i, jtab_addr_i}
  ));

  a_sum_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_i |-> !$isunknown(
      {sum_tag_i, sum_i, found_i, eta_i, enable_i, shift_i}
  ));

  for (genvar b = 0; b < Banks; b++) begin : g_table_check
    a_one_table_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(lookup_hit[b] && port_hit[b]));
  end

  a_no_read_while_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_hit != '0 |-> enable_i);

  a_factor_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> !$isunknown(
      factor
  ) && (read_used_q || factor == FactorOne));

  a_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sum_valid_i || index_valid_q) && !clear_i |=> $stable(
      {enable_i, shift_i, bank_i}
  ));

  a_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid_q |-> rounded[ValuePt][ProductW-1:JetCalPtW] == '0 &&
      fits(
      rounded[ValuePx][ProductW-1-:TopW]
  ) && fits(
      rounded[ValuePy][ProductW-1-:TopW]
  ));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> !index_valid_q && !read_valid_q && !select_valid_q && !part_valid_q &&
      !product_valid_q && !load_o);
`endif

endmodule
