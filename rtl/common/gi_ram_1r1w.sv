// Two-port RAM wrapper, one write port and one registered read port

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

  // Flop array model. A read of the word being written returns the old word here, but callers
  // must not rely on it, because the register file macros leave that case undefined.
  T mem[Depth];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    rdata <= mem[raddr];
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "gi_ram_1r1w needs Depth >= 2");
  end

  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < Depth));
`endif

endmodule
