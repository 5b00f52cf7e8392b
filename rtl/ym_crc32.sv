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
  localparam int unsigned InW = CrcW + DataW;

  typedef logic [CrcW-1:0][InW-1:0] matrix_t;

  // Build the next-state matrix at elaboration. A bit-serial loop in the
  // logic itself synthesizes to a chain of about 80 XOR levels, so each output
  // bit is formed from its own flat XOR tree instead.
  function automatic matrix_t crc_matrix();
    matrix_t matrix;
    for (int unsigned column = 0; column < InW; column++) begin
      logic [ CrcW-1:0] state;
      logic [DataW-1:0] data;
      state = (column < CrcW) ? (CrcW'(1) << column) : '0;
      data  = (column >= CrcW) ? (DataW'(1) << (column - CrcW)) : '0;
      for (int unsigned i = 0; i < DataW; i++) begin
        state = {1'b0, state[CrcW-1:1]} ^ ((state[0] ^ data[i]) ? Polynomial : '0);
      end
      for (int unsigned bit_index = 0; bit_index < CrcW; bit_index++) begin
        matrix[bit_index][column] = state[bit_index];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = crc_matrix();

  // Fold the state and data through the matrix
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < CrcW; bit_index++) begin
      crc_o[bit_index] = ^({data_i, crc_i} & Matrix[bit_index]);
    end
  end

  // Checks
  if (DataW == 0 || DataW % ByteW != 0) begin : g_bad_width
    $error("ym_crc32: DataW of %0d is not a whole number of bytes", DataW);
  end

endmodule
