// Behaviour of the one-port fakeram macros for gate-level simulation

module gi_fakeram_model #(
  parameter  int unsigned Depth = 256,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [AddrW-1:0] addr_in,
  input  logic [Width-1:0] wd_in,
  output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  initial rd_out = 'x;

  // The inputs are taken as sampled before the edge, because the flops that drive them switch at the same edge
  // and a zero-delay netlist gives no order between them and this block. Read data is valid only in the cycle
  // after a read, so every other cycle leaves it unknown, and so does a read of an unknown address.
  always @(posedge clk) begin
    logic enable;
    logic write;
    logic [AddrW-1:0] address;
    logic [Width-1:0] data;

    enable  = $sampled(ce_in);
    write   = $sampled(we_in);
    address = $sampled(addr_in);
    data    = $sampled(wd_in);

    rd_out <= 'x;

    // Read
    if (enable === 1'b1 && write === 1'b0) begin
      if (!$isunknown(address)) rd_out <= mem[address];
    end

    // Write, or a cycle that may be one, which leaves the words it may touch unknown
    if (enable !== 1'b0 && write !== 1'b0) begin
      if (enable === 1'b1 && write === 1'b1 && !$isunknown(address)) begin
        mem[address] <= data;
      end else if (!$isunknown(address)) begin
        mem[address] <= 'x;
      end else begin
        for (int unsigned word = 0; word < Depth; word++) mem[word] <= 'x;
      end
    end
  end

endmodule
