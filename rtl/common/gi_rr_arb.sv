module gi_rr_arb #(
  parameter int unsigned Width = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] req,
  output logic [Width-1:0] grant
);
endmodule
