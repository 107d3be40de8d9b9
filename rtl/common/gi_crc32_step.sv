// Ethernet CRC-32 over up to eight bytes of one beat, lane 0 first

module gi_crc32_step (
  input  logic [31:0] crc_in,
  input  logic [63:0] data,
  input  logic [ 3:0] bytes,
  output logic [31:0] crc_out
);

  localparam int unsigned CrcBytes = 4;

  logic [31:0] merged;
  logic [31:0] carry;

  // The register enters like the first four data bytes, so one data matrix serves both
  gi_crc32_data u_data (
    .data     (data ^ {32'h0, crc_in}),
    .bytes    (bytes),
    .remainder(merged)
  );

  // Register bits that a beat of fewer than four bytes does not shift out
  always_comb begin
    carry = '0;
    for (int count = 0; count < CrcBytes; count++) begin
      if (bytes == 4'(count)) begin
        carry = crc_in >> (8 * count);
      end
    end
  end

  assign crc_out = merged ^ carry;

endmodule
