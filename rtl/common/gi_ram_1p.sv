// One-port RAM wrapper, a read or a write per cycle, read data registered

module gi_ram_1p #(
  parameter type T = logic [63:0],
  parameter int unsigned Depth = 256,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk,
  input  logic             en,
  input  logic             we,
  input  logic [AddrW-1:0] addr,
  input  T                 wdata,
  output T                 rdata
);

  // Flop array model. Read data is held until the next read, and a write leaves it unchanged.
  T mem[Depth];

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "gi_ram_1p needs Depth >= 2");
  end

  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < Depth));
`endif

endmodule
