// One-read one-write RAM

module ym_ram_1r1w #(
    parameter type data_t = logic [63:0],
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic  [AddrW-1:0] waddr_i,
    input  data_t             wdata_i,
    input  logic              re_i,
    input  logic  [AddrW-1:0] raddr_i,
    output data_t             rdata_o
);

  localparam int unsigned DataW = $bits(data_t);
  localparam int unsigned FlopBitsMax = 4096;

  if (Depth * DataW <= FlopBitsMax) begin : g_flops
    data_t mem_q[Depth];
    data_t rdata_q;

    // Write one word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read the word as it was before this cycle's write
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if (Depth == 128 && DataW == 64) begin : g_macro_128x64
    logic [DataW-1:0] rdata;

    fakeregfile_128x64 u_macro (
        .wclk     (clk_i),
        .rclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({DataW{1'b1}}),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata)
    );

    assign rdata_o = rdata;

  end else begin : g_no_macro
    $error("ym_ram_1r1w: no one-read one-write macro holds %0d words of %0d bits", Depth, DataW);
  end

  // Checks
  a_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));

  a_waddr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i));

  a_raddr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i));

  if (Depth < 2 ** AddrW) begin : g_range_check
    a_waddr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> waddr_i < AddrW'(Depth));

    a_raddr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> raddr_i < AddrW'(Depth));
  end

endmodule
