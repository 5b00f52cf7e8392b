// One-read one-write RAM stand-in for proofs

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

  // Leave the read data undriven, so the proof takes any value for it
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, we_i, waddr_i, wdata_i, re_i, raddr_i};

endmodule
