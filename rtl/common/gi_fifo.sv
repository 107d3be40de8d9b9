module gi_fifo #(
  parameter type T = logic [7:0],
  parameter int unsigned Depth = 16,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              push,
  input  T                  wdata,
  output logic              full,
  input  logic              pop,
  output T                  rdata,
  output logic              empty,
  output logic [CountW-1:0] count
);
endmodule
