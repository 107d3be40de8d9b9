module gi_crc32_step (
  input  logic [31:0] crc_in,
  input  logic [63:0] data,
  input  logic [3:0]  bytes,
  output logic [31:0] crc_out
);
endmodule
