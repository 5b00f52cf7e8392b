// One-port RAM stand-in for proofs

module ym_ram_1p #(
    parameter type data_t = logic [63:0],
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic  [AddrW-1:0] addr_i,
    input  data_t             wdata_i,
    output data_t             rdata_o
);

  // Leave the read data undriven, so the proof takes any value for it
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, req_i, we_i, addr_i, wdata_i};

endmodule
