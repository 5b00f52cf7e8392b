// Sorter against a reference sort, one size

module tb_ym_bitonic_sorter_case #(
    parameter int unsigned N = 64,
    parameter int unsigned LayersPerStage = 3,
    // Width of the random pT; small widths give many ties
    parameter int unsigned PtBits = 4,
    // 1: entries {valid, pt, ~index}, all of it the key, so the order is exact.
    // 0: entries {pt, position} keyed on pt alone, so only the keys and the
    // permutation can be checked.
    parameter bit FullKey = 1,
    parameter int unsigned Sets = 300,
    // One cycle in this many clears the sorter, 0 for never
    parameter int unsigned ClearEvery = 0,
    parameter int unsigned ExpectedLatency = 7,
    parameter logic [31:0] Seed = 32'h1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned IndexW = $clog2(N);
  localparam int unsigned EntryW = FullKey ? 1 + PtBits + IndexW : PtBits + IndexW;
  localparam int unsigned KeyW = FullKey ? EntryW : PtBits;
  localparam int unsigned HistoryW = 32;

  typedef logic [EntryW-1:0] entry_t;
  typedef entry_t [N-1:0] set_t;

  logic                       clear;
  logic                       in_valid;
  set_t                       in_data;
  logic                       out_valid;
  set_t                       out_data;

  set_t                       input_q       [$];
  set_t                       expected_q    [$];
  logic        [HistoryW-1:0] valid_history;
  int unsigned                sent;
  int unsigned                checked;
  int unsigned                cleared;
  logic        [        31:0] rng_state;

  ym_bitonic_sorter #(
      .entry_t       (entry_t),
      .N             (N),
      .LayersPerStage(LayersPerStage),
      .KeyW          (KeyW)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_o      (out_data)
  );

  `include "dv/units/ym_unit_seed.svh"
  `include "dv/units/ym_unit_random.svh"

  function automatic logic [KeyW-1:0] key_of(input entry_t entry);
    return entry[EntryW-1-:KeyW];
  endfunction

  // Stable insertion sort, larger keys first
  function automatic set_t reference_sort(input set_t set);
    set_t sorted;
    sorted = set;
    for (int i = 1; i < int'(N); i++) begin
      entry_t moving;
      int j;
      moving = sorted[i];
      j = i - 1;
      while (j >= 0 && key_of(
          sorted[j]
      ) < key_of(
          moving
      )) begin
        sorted[j+1] = sorted[j];
        j--;
      end
      sorted[j+1] = moving;
    end
    return sorted;
  endfunction

  // Make a set: mostly valid entries with pT from a narrow range
  task automatic make_set(output set_t set);
    int unsigned invalid_share;
    rng_state = xorshift(rng_state);
    invalid_share = rng_state % 4;
    for (int unsigned i = 0; i < N; i++) begin
      logic valid;
      logic [PtBits-1:0] pt;
      rng_state = xorshift(rng_state);
      valid = (rng_state[7:0] % 4) >= invalid_share;
      pt = PtBits'(rng_state >> 8);
      if (FullKey) begin
        set[i] = entry_t'({valid, valid ? pt : PtBits'(0), ~IndexW'(i)});
      end else begin
        set[i] = entry_t'({pt, IndexW'(i)});
      end
    end
  endtask

  task automatic check_set(input set_t actual, input set_t given, input set_t expected);
    logic [N-1:0] seen;
    int unsigned mismatches;
    seen = '0;
    mismatches = 0;
    for (int unsigned r = 0; r < N; r++) begin
      if (FullKey) begin
        if (actual[r] !== expected[r]) mismatches++;
      end else begin
        logic [IndexW-1:0] position;
        position = actual[r][IndexW-1:0];
        if (key_of(actual[r]) !== key_of(expected[r])) mismatches++;
        if (seen[position] || actual[r] !== given[position]) mismatches++;
        seen[position] = 1'b1;
      end
    end
    if (mismatches != 0) begin
      errors++;
      $error("sorter N=%0d: set %0d has %0d mismatches", N, checked, mismatches);
      for (int unsigned r = 0; r < N; r++) begin
        $display("  rank %2d: got %h, expected %h", r, actual[r], expected[r]);
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear    <= 1'b0;
      in_valid <= 1'b0;
      in_data  <= '0;
      done     <= 1'b0;
      valid_history = '0;
      sent          = 0;
      checked       = 0;
      cleared       = 0;
      errors        = 0;
      rng_state     = mix_seed(Seed);
    end else begin
      // Output and its latency
      if (out_valid !== valid_history[ExpectedLatency-1]) begin
        errors++;
        $error("sorter N=%0d: out_valid %b does not follow in_valid by %0d cycles", N, out_valid,
               ExpectedLatency);
      end

      // A clear drops the sets inside the sorter and the one entering with it
      if (clear) begin
        int unsigned in_flight;
        in_flight = $countones(valid_history[ExpectedLatency-1:0]) -
            $countones(valid_history[ExpectedLatency-1]) + int'(in_valid);
        for (int unsigned i = 0; i < in_flight; i++) begin
          void'(input_q.pop_back());
          void'(expected_q.pop_back());
        end
        cleared += in_flight;
        valid_history = {valid_history[HistoryW-2:0], 1'b0};
        for (int unsigned k = 1; k < ExpectedLatency; k++) valid_history[k] = 1'b0;
      end else begin
        valid_history = {valid_history[HistoryW-2:0], in_valid};
      end
      if (out_valid) begin
        if (expected_q.size() == 0) begin
          errors++;
          $error("sorter N=%0d: output without input", N);
        end else begin
          check_set(out_data, input_q.pop_front(), expected_q.pop_front());
          checked++;
          if (checked % 100 == 0) begin
            $display(
                "tb_ym_bitonic_sorter: N=%0d full_key=%0d: %0d sets checked, %0d cut by clears", N,
                FullKey, checked, cleared);
          end
        end
      end

      // Next input, in bursts with gaps
      rng_state = xorshift(rng_state);
      clear <= ClearEvery != 0 && sent < Sets && (rng_state >> 8) % ClearEvery == 0;
      if (sent < Sets && rng_state % 5 != 0) begin
        set_t set;
        make_set(set);
        in_valid <= 1'b1;
        in_data  <= set;
        input_q.push_back(set);
        expected_q.push_back(reference_sort(set));
        sent++;
      end else begin
        in_valid <= 1'b0;
      end

      done <= checked + cleared == Sets && (ClearEvery == 0 || cleared != 0);
    end
  end

  if (ExpectedLatency < 1 || ExpectedLatency > HistoryW) begin : g_bad_latency
    $error("tb_ym_bitonic_sorter_case: latency %0d is outside the history", ExpectedLatency);
  end

endmodule
