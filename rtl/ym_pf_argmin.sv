// Pipelined argmin tree

module ym_pf_argmin #(
    parameter int unsigned NumEntries = 40,
    parameter int unsigned KeyW = 18,
    localparam int unsigned Levels = (NumEntries > 1) ? $clog2(NumEntries) : 1,
    localparam int unsigned IndexW = Levels
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic [NumEntries-1:0][KeyW-1:0] key_i,
    output logic [      KeyW-1:0]           key_o,
    output logic [    IndexW-1:0]           index_o
);

  // Two compare levels per register stage
  localparam int unsigned LevelsPerStage = 2;
  localparam int unsigned Width = 1 << Levels;
  localparam int unsigned NumNodes = 2 * Width - 1;

  typedef struct packed {
    logic [KeyW-1:0]   key;
    logic [IndexW-1:0] index;
  } node_t;

  node_t node[NumNodes];

  if (NumEntries < 2) begin : g_too_small
    $error("ym_pf_argmin: needs at least two entries");
  end

  // Place the entries as leaves, with spare leaves never winning
  for (genvar k = 0; k < Width; k++) begin : g_leaf
    if (k < NumEntries) begin : g_entry
      assign node[Width-1+k] = '{key: key_i[k], index: IndexW'(k)};
    end else begin : g_spare
      assign node[Width-1+k] = '{key: '1, index: IndexW'(k)};
    end
  end

  // Pick the smaller key, the lower index on a tie
  for (genvar i = 0; i < Width - 1; i++) begin : g_node
    localparam int unsigned Height = Levels + 1 - $clog2(i + 2);
    node_t pick;

    assign pick = (node[2*i+2].key < node[2*i+1].key) ? node[2*i+2] : node[2*i+1];

    if ((Height % LevelsPerStage == 0) || (i == 0)) begin : g_stage
      logic              none_q;
      logic [  KeyW-2:0] key_q;
      logic [IndexW-1:0] index_q;

      // Reset the top key bit, which marks an entry that cannot win, and set it on a clear
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          none_q <= 1'b1;
        end else if (clear_i) begin
          none_q <= 1'b1;
        end else begin
          none_q <= pick.key[KeyW-1];
        end
      end

      always_ff @(posedge clk_i) begin
        key_q   <= pick.key[KeyW-2:0];
        index_q <= pick.index;
      end

      assign node[i] = '{key: {none_q, key_q}, index: index_q};
    end else begin : g_pass
      assign node[i] = pick;
    end
  end

  assign key_o   = node[0].key;
  assign index_o = node[0].index;

`ifndef SYNTHESIS
  localparam int unsigned Latency = (Levels + LevelsPerStage - 1) / LevelsPerStage;

  logic [Latency:1] clear_q;

  // Note the clears of the last Latency cycles, which empty the stages. A reset empties them
  // too, so it counts as a clear. The $past below reaches back across a reset as short as two
  // edges, to keys of the stream that the reset cut off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '1;
    end else begin
      clear_q <= Latency'({clear_q, clear_i});
    end
  end

  if (NumEntries < Width) begin : g_spare_check
    a_index_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !key_o[KeyW-1] |-> index_o < IndexW'(NumEntries));
  end

  // Search the entries one by one for the check
  function automatic node_t smallest(input logic [NumEntries-1:0][KeyW-1:0] keys);
    node_t best;
    best = '{key: keys[0], index: '0};
    for (int unsigned k = 1; k < NumEntries; k++) begin
      if (keys[k] < best.key) begin
        best = '{key: keys[k], index: IndexW'(k)};
      end
    end
    return best;
  endfunction

  a_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q == '0 |-> node[0] === $past(
      smallest(key_i), Latency
  ));
`endif

endmodule
