module gi_ram_1r1w #(
  parameter type T = logic [63:0],
  parameter int unsigned Depth = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk,
  input  logic             we,
  input  logic [AddrW-1:0] waddr,
  input  T                 wdata,
  input  logic [AddrW-1:0] raddr,
  output T                 rdata
);
endmodule
