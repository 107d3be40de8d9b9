module gi_rst_sync (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n
);
endmodule
