// Behaviour of the fakeregfile macros (one write and one read port) for gate-level simulation

module gi_fakeregfile_model #(
  parameter  int unsigned Depth = 32,
  parameter  int unsigned Width = 46,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             rclk,
  input  logic             wclk,
  input  logic             ren_in,
  input  logic [AddrW-1:0] raddr_in,
  output logic [Width-1:0] rdata_out,
  input  logic             wen_in,
  input  logic [AddrW-1:0] waddr_in,
  input  logic [Width-1:0] wdata_in,
  input  logic [Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  // Time and address of the last edge of each port, to find a read and a write of one word at one edge
  realtime read_time = -1.0;
  realtime write_time = -1.0;
  logic [AddrW-1:0] read_address;
  logic [AddrW-1:0] write_address;

  initial rdata_out = 'x;

  function automatic logic same_word(input logic [AddrW-1:0] first, input logic [AddrW-1:0] second);
    return $isunknown(first) || $isunknown(second) || first == second;
  endfunction

  // Bits under a high mask bit take the data, bits under a low one keep their value, and any other bit becomes
  // unknown
  function automatic logic [Width-1:0] merged(input logic [Width-1:0] old, input logic enable,
                                              input logic [Width-1:0] data, input logic [Width-1:0] mask);
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      if (mask[bit_index] === 1'b0) word[bit_index] = old[bit_index];
      else if (enable === 1'b1 && mask[bit_index] === 1'b1) word[bit_index] = data[bit_index];
      else word[bit_index] = 1'bx;
    end
    return word;
  endfunction

  // Both ports take their inputs as sampled before the edge, because the flops that drive them switch at the same
  // edge and a zero-delay netlist gives no order between them and these blocks

  // Write port
  always @(posedge wclk) begin
    logic enable;
    logic [AddrW-1:0] address;
    logic [Width-1:0] data;
    logic [Width-1:0] mask;

    enable  = $sampled(wen_in);
    address = $sampled(waddr_in);
    data    = $sampled(wdata_in);
    mask    = $sampled(wmask_in);

    if (enable !== 1'b0 && mask !== '0) begin
      write_time    = $realtime;
      write_address = address;
      if (!$isunknown(address)) begin
        mem[address] <= merged(mem[address], enable, data, mask);
      end else begin
        for (int unsigned word = 0; word < Depth; word++) mem[word] <= merged(mem[word], 1'bx, data, mask);
      end

      // The macro leaves a read of the word written at the same edge undefined. This nonblocking assignment comes
      // after the read port's own when the read block ran first at this edge.
      if (read_time == $realtime && same_word(read_address, address)) rdata_out <= 'x;
    end
  end

  // Read port, holding its data while ren_in is low
  always @(posedge rclk) begin
    logic enable;
    logic [AddrW-1:0] address;

    enable  = $sampled(ren_in);
    address = $sampled(raddr_in);

    if (enable === 1'b1) begin
      read_time    = $realtime;
      read_address = address;
      if ($isunknown(address) || (write_time == $realtime && same_word(write_address, address))) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[address];
      end
    end else if (enable !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
