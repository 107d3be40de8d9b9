// Ethernet CRC-32 over up to eight bytes of one beat, lane 0 first

module gi_crc32_step (
  input  logic [31:0] crc_in,
  input  logic [63:0] data,
  input  logic [ 3:0] bytes,
  output logic [31:0] crc_out
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;
  localparam int unsigned MaxBytes = 8;

  logic [MaxBytes:0][31:0] partial;

  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input logic [63:0] value, input int unsigned count);
    logic [31:0] result;
    result = crc;
    for (int unsigned bit_index = 0; bit_index < 8 * count; bit_index++) begin
      result = {1'b0, result[31:1]} ^ ((result[0] ^ value[bit_index]) ? Polynomial : 32'h0);
    end
    return result;
  endfunction

  // Each byte count gets its own flat XOR tree, so the byte count only drives the final mux
  // and the depth stays that of the eight-byte case.
  for (genvar count = 0; count <= MaxBytes; count++) begin : g_count
    assign partial[count] = crc_bytes(crc_in, data, count);
  end

  always_comb begin
    if (bytes >= 4'(MaxBytes)) begin
      crc_out = partial[MaxBytes];
    end else begin
      crc_out = partial[bytes];
    end
  end

endmodule
