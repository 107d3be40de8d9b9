// Ethernet CRC-32 remainder of the first bytes of a beat, lane 0 first, from a zero register.
// Leading zero bytes leave a zero register at zero, so we move the bytes up against lane 7 and
// every byte count shares one flat XOR matrix of eight bytes.

module gi_crc32_data (
  input  logic [63:0] data,
  input  logic [ 3:0] bytes,
  output logic [31:0] remainder
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;
  localparam int unsigned CrcW = 32;
  localparam int unsigned DataW = 64;
  localparam int unsigned MaxBytes = DataW / 8;

  typedef logic [CrcW-1:0][DataW-1:0] matrix_t;

  // Column j holds the remainder of a beat whose only set bit is bit j
  function automatic matrix_t data_matrix();
    matrix_t matrix;
    logic [CrcW-1:0] crc;
    for (int column = 0; column < DataW; column++) begin
      crc = '0;
      for (int bit_index = 0; bit_index < DataW; bit_index++) begin
        crc = {1'b0, crc[CrcW-1:1]} ^ ((crc[0] ^ (bit_index == column)) ? Polynomial : '0);
      end
      for (int row = 0; row < CrcW; row++) begin
        matrix[row][column] = crc[row];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t DataMatrix = data_matrix();

  // Bytes against the top lane
  logic [3:0] count;
  logic [DataW-1:0] aligned;

  assign count = (bytes > 4'(MaxBytes)) ? 4'(MaxBytes) : bytes;

  always_comb begin
    aligned = '0;
    for (int shift = 0; shift <= MaxBytes; shift++) begin
      if (count == 4'(MaxBytes - shift)) begin
        aligned = data << (8 * shift);
      end
    end
  end

  for (genvar row = 0; row < CrcW; row++) begin : g_row
    assign remainder[row] = ^(aligned & DataMatrix[row]);
  end

endmodule
