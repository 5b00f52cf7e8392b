// Object decode and cuts

module ym_unpack
  import ym_pkg::*;
#(
    parameter type raw_lane_t = ym_pkg::ym_raw_lane_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type obj_lane_t = ym_pkg::ym_obj_lane_t,
    parameter type drop_t = ym_pkg::ym_drop_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pipe_clear_i,
    // Only sat_drop and default_z0 are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ym_static_t                      static_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ym_bank_t   [               1:0] bank_i,
    input  raw_lane_t  [      NumLinks-1:0] lane_i,
    input  logic                            token_valid_i,
    input  token_t                          token_i,
    output obj_lane_t  [          LinkMu:0] obj_o,
    output logic                            token_valid_o,
    output token_t                          token_o,
    output drop_t      [NumUnpackDrops-1:0] drop_o
);

  localparam int unsigned NumObjLanes = LinkMu + 1;
  localparam int unsigned WordsPerEvent = MaxLinkCap;
  localparam int unsigned StepW = 6;
  localparam int unsigned DropCountW = $clog2(WordsPerEvent + 1);

  // Last step of an event; the token leaves after it, at R + OffUnpackToken
  localparam int unsigned TokenStep = OffUnpackToken - OffAlignOut - 1;

  // Object word fields
  localparam int unsigned PtLsb = 0;
  localparam int unsigned EtaLsb = 14;
  localparam int unsigned PhiLsb = 26;
  localparam int unsigned Z0Lsb = 38;
  localparam int unsigned ChargeBit = 48;
  localparam int unsigned QualLsb = 49;
  localparam int unsigned EmBit = 52;

  typedef struct packed {
    logic [PtW-1:0]           pt;
    logic signed [AngleW-1:0] eta;
    logic [AngleW-1:0]        phi;
    logic signed [Z0W-1:0]    z0;
    logic                     charge;
    logic [QualW-1:0]         quality;
    logic                     em;
  } word_fields_t;

  function automatic word_fields_t fields_of(input logic [WordW-1:0] data);
    word_fields_t fields;
    fields.pt      = data[PtLsb+:PtW];
    fields.eta     = data[EtaLsb+:AngleW];
    fields.phi     = data[PhiLsb+:AngleW];
    fields.z0      = data[Z0Lsb+:Z0W];
    fields.charge  = data[ChargeBit];
    fields.quality = data[QualLsb+:QualW];
    fields.em      = data[EmBit];
    return fields;
  endfunction

  logic                                          token_take;
  logic                                          word_due;
  logic                                          busy_q;
  logic        [      StepW-1:0]                 step_q;

  ym_cut_t     [NumObjLanes-1:0]                 cut_q;
  logic signed [        Z0W-1:0]                 z0_min_q;
  logic signed [        Z0W-1:0]                 z0_max_q;
  logic        [NumObjLanes-1:0]                 sat_drop_q;

  logic        [NumObjLanes-1:0]                 lane_valid_q;
  logic        [NumObjLanes-1:0][           4:0] lane_index_q;
  logic        [NumObjLanes-1:0][     WordW-1:0] lane_data_q;
  logic        [NumObjLanes-1:0]                 drop_word;
  ym_reason_e  [NumObjLanes-1:0]                 drop_reason;
  ym_obj_t     [NumObjLanes-1:0]                 decoded;
  logic        [NumObjLanes-1:0][DropCountW-1:0] drop_count_q;

  token_t                                        token_q;
  logic                                          vertex_present;

  // Take a token unless a clear discards it. Words are taken only with their token and in the
  // 31 cycles after it, so the words of a discarded token are dropped as well.
  assign token_take = token_valid_i && !pipe_clear_i;
  assign word_due = !pipe_clear_i && (token_valid_i || (busy_q && step_q < StepW'(WordsPerEvent)));

  // Step through the event from its token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (pipe_clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (token_valid_i) begin
      busy_q <= 1'b1;
      step_q <= StepW'(1);
    end else if (busy_q) begin
      busy_q <= step_q != StepW'(TokenStep);
      step_q <= step_q + 1'b1;
    end
  end

  // Latch the event's settings from the bank named by its token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q      <= '0;
      z0_min_q   <= '0;
      z0_max_q   <= '0;
      sat_drop_q <= '0;
    end else if (token_take) begin
      cut_q[LinkTrk0] <= bank_i[token_i.bank].trk;
      cut_q[LinkTrk1] <= bank_i[token_i.bank].trk;
      cut_q[LinkClu0] <= bank_i[token_i.bank].clu;
      cut_q[LinkClu1] <= bank_i[token_i.bank].clu;
      cut_q[LinkMu]   <= bank_i[token_i.bank].mu;
      z0_min_q        <= bank_i[token_i.bank].z0_min;
      z0_max_q        <= bank_i[token_i.bank].z0_max;
      sat_drop_q      <= static_i.sat_drop[NumObjLanes-1:0];
    end
  end

  // Register the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        lane_valid_q[l] <= lane_i[l].valid && word_due;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumObjLanes; l++) begin
      if (lane_i[l].valid && word_due) begin
        lane_index_q[l] <= lane_i[l].index;
        lane_data_q[l]  <= lane_i[l].data;
      end
    end
  end

  // Decode each word and find the first reason to drop it
  always_comb begin
    for (int unsigned l = 0; l < NumObjLanes; l++) begin
      word_fields_t fields;
      logic is_track;
      logic is_cluster;
      logic saturated;
      logic [AngleW-1:0] eta_abs;
      logic below_cut;
      logic out_of_range;

      fields = fields_of(lane_data_q[l]);
      is_track = l == LinkTrk0 || l == LinkTrk1;
      is_cluster = l == LinkClu0 || l == LinkClu1;
      saturated = fields.pt == PtSaturated;
      eta_abs = fields.eta[AngleW-1] ? AngleW'(-fields.eta) : fields.eta;
      below_cut = fields.pt < cut_q[l].pt_min || fields.quality < cut_q[l].qual_min;
      out_of_range = eta_abs > {1'b0, cut_q[l].eta_max} ||
          (is_track && (fields.z0 < z0_min_q || fields.z0 > z0_max_q));

      drop_word[l] = 1'b1;
      if (saturated && sat_drop_q[l]) begin
        drop_reason[l] = ReasonSaturated;
      end else if (below_cut) begin
        drop_reason[l] = ReasonCut;
      end else if (out_of_range) begin
        drop_reason[l] = ReasonRange;
      end else begin
        drop_reason[l] = ReasonRange;
        drop_word[l]   = 1'b0;
      end

      decoded[l].pt      = fields.pt;
      decoded[l].eta     = fields.eta;
      decoded[l].phi     = fields.phi;
      decoded[l].z0      = is_track ? fields.z0 : '0;
      decoded[l].charge  = is_track && fields.charge;
      decoded[l].quality = fields.quality;
      decoded[l].sat     = saturated;
      decoded[l].em      = is_cluster && fields.em;
      decoded[l].link    = 3'(l);
      decoded[l].index   = lane_index_q[l];
    end
  end

  // Send kept objects and drop reports. A clear stops the words decoded in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obj_o  <= '0;
      drop_o <= '0;
    end else begin
      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        obj_o[l].valid   <= lane_valid_q[l] && !drop_word[l] && !pipe_clear_i;
        obj_o[l].obj     <= lane_valid_q[l] ? decoded[l] : '0;
        drop_o[l].valid  <= lane_valid_q[l] && drop_word[l] && !pipe_clear_i;
        drop_o[l].link   <= 3'(l);
        drop_o[l].reason <= drop_reason[l];
        drop_o[l].count  <= CountW'(1);
      end
    end
  end

  // Count the drops of each link in the event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (token_valid_i || pipe_clear_i) begin
      drop_count_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        if (lane_valid_q[l] && drop_word[l]) begin
          drop_count_q[l] <= drop_count_q[l] + 1'b1;
        end
      end
    end
  end

  // Take the vertex from word 0 of the vertex lane, which comes with the token
  assign vertex_present = lane_i[LinkVtx].valid && lane_i[LinkVtx].index == '0;

  // Hold the token, then add the decode drops as it leaves
  always_ff @(posedge clk_i) begin
    if (token_take) begin
      token_q <= token_i;
      token_q.vtx_missing <= !vertex_present;
      token_q.vtx_z0 <= vertex_present ? lane_i[LinkVtx].data[Z0Lsb+:Z0W] : static_i.default_z0;
    end else if (busy_q && step_q == StepW'(TokenStep)) begin
      for (int unsigned l = 0; l < NumObjLanes; l++) begin
        token_q.link[l].dropped <=
            add_status_count(token_q.link[l].dropped, StatusCountW'(drop_count_q[l]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_o <= 1'b0;
    end else begin
      token_valid_o <= busy_q && step_q == StepW'(TokenStep) && !pipe_clear_i;
    end
  end

  assign token_o = token_q;

  // Checks
`ifndef SYNTHESIS
  localparam int unsigned AgeW = $clog2(TokenStep + 2);

  logic            orphan;
  logic [AgeW-1:0] clear_age;
  logic [AgeW-1:0] token_age;

  // Mark the words of a discarded event and age the clear and the last token
  ym_clear_track #(
      .AgeW(AgeW)
  ) u_clear_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pipe_clear_i),
      .start_i    (token_valid_i),
      .take_i     (token_take),
      .orphan_o   (orphan),
      .clear_age_o(clear_age),
      .take_age_o (token_age)
  );

  for (genvar l = 0; l < NumLinks; l++) begin : g_lane_check
    a_word_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_i[l].valid |-> word_due || orphan || pipe_clear_i);

    a_word_index_on_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_i[l].valid && word_due && !token_valid_i |-> lane_i[l].index == step_q[4:0]);
  end

  a_vertex_word_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_i[LinkVtx].valid |-> token_valid_i);

  a_token_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_i |-> !busy_q);

  a_token_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o |-> token_age == AgeW'(TokenStep + 1));

  a_token_unless_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_age == AgeW'(TokenStep + 1) && clear_age > AgeW'(TokenStep) |-> token_valid_o);

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> !token_valid_o && !busy_q && step_q == '0 && lane_valid_q == '0 &&
      drop_count_q == '0);

  for (genvar l = 0; l < NumObjLanes; l++) begin : g_out_check
    a_keep_or_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(obj_o[l].valid && drop_o[l].valid));

    a_no_object_after_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_clear_i |=> !obj_o[l].valid && !drop_o[l].valid);

    if (l != LinkClu0 && l != LinkClu1) begin : g_no_em
      a_em_clusters_only :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !obj_o[l].obj.em);
    end
  end
`endif

endmodule
