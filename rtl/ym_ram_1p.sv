// One-port RAM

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

  localparam int unsigned DataW = $bits(data_t);
  localparam int unsigned FlopBitsMax = 4096;

  if (Depth * DataW <= FlopBitsMax) begin : g_flops
    data_t mem_q[Depth];
    data_t rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else if (Depth == 64 && DataW == 256) begin : g_macro_64x256
    logic [DataW-1:0] rdata;

    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata)
    );

    assign rdata_o = rdata;

  end else if (Depth == 256 && DataW == 32) begin : g_macro_256x32
    logic [DataW-1:0] rdata;

    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata)
    );

    assign rdata_o = rdata;

  end else if (Depth == 256 && DataW == 24) begin : g_macro_256x24
    localparam int unsigned MacroW = 32;

    logic [MacroW-1:0] rdata;

    // Write the unused top bits as zero and drop them on read
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (MacroW'(wdata_i)),
        .rd_out (rdata)
    );

    assign rdata_o = rdata[DataW-1:0];

    logic unused_rdata;
    assign unused_rdata = ^rdata[MacroW-1:DataW];

  end else begin : g_no_macro
    $error("ym_ram_1p: no one-port macro holds %0d words of %0d bits", Depth, DataW);
  end

  // Checks
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));

  a_access_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));

  if (Depth < 2 ** AddrW) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> addr_i < AddrW'(Depth));
  end

endmodule
