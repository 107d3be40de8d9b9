// Advances an Ethernet CRC-32 register over the bytes of one beat and adds the beat's remainder
// from gi_crc32_data, so the data matrix can sit a stage earlier than the register loop. The
// register acts like the first four data bytes, and of a beat shorter than four bytes the
// register bits not yet shifted out stay behind, moved down.

module gi_crc32_fold (
  input  logic [31:0] crc_in,
  input  logic [ 3:0] bytes,
  input  logic [31:0] remainder,
  output logic [31:0] crc_out
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned CrcBytes = CrcW / 8;

  logic [31:0] register_part;
  logic [31:0] carry;

  gi_crc32_data u_register (
    .data     ({32'h0, crc_in}),
    .bytes    (bytes),
    .remainder(register_part)
  );

  always_comb begin
    carry = '0;
    for (int count = 0; count < CrcBytes; count++) begin
      if (bytes == 4'(count)) begin
        carry = crc_in >> (8 * count);
      end
    end
  end

  assign crc_out = register_part ^ carry ^ remainder;

endmodule
