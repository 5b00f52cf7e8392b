// CRC-32 next state

module ym_crc32 #(
    parameter  int unsigned DataW = 64,
    localparam int unsigned CrcW  = 32
) (
    input  logic [ CrcW-1:0] crc_i,
    input  logic [DataW-1:0] data_i,
    output logic [ CrcW-1:0] crc_o
);

  localparam logic [CrcW-1:0] Polynomial = 32'hEDB88320;
  localparam int unsigned ByteW = 8;

  // Shift the data in bit by bit, least significant first
  always_comb begin
    logic [CrcW-1:0] state;
    state = crc_i;
    for (int unsigned i = 0; i < DataW; i++) begin
      state = {1'b0, state[CrcW-1:1]} ^ ((state[0] ^ data_i[i]) ? Polynomial : '0);
    end
    crc_o = state;
  end

  // Checks
  if (DataW == 0 || DataW % ByteW != 0) begin : g_bad_width
    $error("ym_crc32: DataW of %0d is not a whole number of bytes", DataW);
  end

endmodule
