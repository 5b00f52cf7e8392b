// Pipelined bitonic sorter

module ym_bitonic_sorter #(
    parameter type entry_t = logic [15:0],
    parameter int unsigned N = 64,
    parameter int unsigned LayersPerStage = 2,
    // The key is the top KeyW bits of an entry, compared unsigned, larger first
    parameter int unsigned KeyW = $bits(entry_t),
    localparam int unsigned Phases = $clog2(N),
    localparam int unsigned Layers = Phases * (Phases + 1) / 2,
    localparam int unsigned Latency = (Layers + LayersPerStage - 1) / LayersPerStage
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           clear_i,
    input  logic           in_valid_i,
    input  entry_t [N-1:0] in_i,
    output logic           out_valid_o,
    output entry_t [N-1:0] out_o
);

  localparam int unsigned EntryW = $bits(entry_t);

  typedef logic [KeyW-1:0] key_t;

  function automatic key_t key_of(input entry_t entry);
    logic [EntryW-1:0] bits;
    bits = entry;
    return bits[EntryW-1-:KeyW];
  endfunction

  // Compare keys in the shared tree, because the compare that synthesis
  // builds ripples through the key and two layers no longer fit a stage
  function automatic logic key_greater(input key_t a, input key_t b);
    return ym_pkg::compare_tree(ym_pkg::CompareW'(a), ym_pkg::CompareW'(b)).greater;
  endfunction

  // Merge phase of a layer, counted from 1: phase p has p layers
  function automatic int unsigned layer_phase(input int unsigned layer);
    int unsigned first;
    first = 0;
    for (int unsigned phase = 1; phase <= Phases; phase++) begin
      if (layer < first + phase) return phase;
      first += phase;
    end
    return Phases;
  endfunction

  // Compare distance of a layer, halving through each phase
  function automatic int unsigned layer_distance(input int unsigned layer);
    int unsigned first;
    first = 0;
    for (int unsigned phase = 1; phase <= Phases; phase++) begin
      if (layer < first + phase) return 1 << (phase - 1 - (layer - first));
      first += phase;
    end
    return 1;
  endfunction

  // Compare layers, a register after every LayersPerStage of them. The
  // registers are counted back from the last layer, so a short stage comes
  // first, where the caller's own input logic sits.
  for (genvar layer = 0; layer < Layers; layer++) begin : g_layer
    localparam int unsigned Phase = layer_phase(layer);
    localparam int unsigned Distance = layer_distance(layer);
    localparam bit Registered = (Layers - 1 - layer) % LayersPerStage == 0;

    logic           layer_valid;
    entry_t [N-1:0] layer_in;
    entry_t [N-1:0] layer_out;
    logic           valid;
    entry_t [N-1:0] data;

    if (layer == 0) begin : g_first
      assign layer_valid = in_valid_i;
      assign layer_in    = in_i;
    end else begin : g_next
      assign layer_valid = g_layer[layer-1].valid;
      assign layer_in    = g_layer[layer-1].data;
    end

    // Exchange each pair; blocks with bit Phase of the index set sort ascending
    always_comb begin
      layer_out = layer_in;
      for (int unsigned i = 0; i < N; i++) begin
        int unsigned partner;
        logic descending;
        logic exchange;
        partner = i ^ Distance;
        descending = ((i >> Phase) & 1) == 0;
        exchange = 1'b0;
        if (partner > i) begin
          exchange = descending ? key_greater(key_of(layer_in[partner]), key_of(layer_in[i])) :
              key_greater(key_of(layer_in[i]), key_of(layer_in[partner]));
        end
        if (exchange) begin
          layer_out[i]       = layer_in[partner];
          layer_out[partner] = layer_in[i];
        end
      end
    end

    if (Registered) begin : g_stage
      logic           valid_q;
      entry_t [N-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= layer_valid && !clear_i;
        end
      end

      // Load only with a set, to save power between events
      always_ff @(posedge clk_i) begin
        if (layer_valid) begin
          data_q <= layer_out;
        end
      end

      assign valid = valid_q;
      assign data  = data_q;
    end else begin : g_comb
      assign valid = layer_valid;
      assign data  = layer_out;
    end
  end

  assign out_valid_o = g_layer[Layers-1].valid;
  assign out_o       = g_layer[Layers-1].data;

  // Checks
  if (N < 2 || N != 2 ** Phases) begin : g_bad_size
    $error("ym_bitonic_sorter: N of %0d is not a power of two of at least 2", N);
  end

  if (LayersPerStage == 0) begin : g_bad_stage
    $error("ym_bitonic_sorter: LayersPerStage must be at least 1");
  end

  if (KeyW == 0 || KeyW > EntryW) begin : g_bad_key
    $error("ym_bitonic_sorter: KeyW of %0d does not fit an entry of %0d bits", KeyW, EntryW);
  end

  if (KeyW > ym_pkg::CompareW) begin : g_wide_key
    $error(
        "ym_bitonic_sorter: KeyW of %0d is wider than the %0d-bit compare", KeyW, ym_pkg::CompareW
    );
  end

`ifndef SYNTHESIS
  function automatic logic is_sorted(input entry_t [N-1:0] entries);
    for (int unsigned i = 1; i < N; i++) begin
      if (key_of(entries[i-1]) < key_of(entries[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sets in flight, of which a clear drops all
  logic [Latency-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (clear_i) begin
      sent_q <= '0;
    end else begin
      sent_q <= Latency'({sent_q, in_valid_i});
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_q[Latency-1] |-> out_valid_o);

  a_no_spurious_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> sent_q[Latency-1]);

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> is_sorted(out_o));
`endif

endmodule
