// Directed check of the RAM macro models, run by make gates before the netlist

module gi_macro_models_tb;

  logic clk = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  // One-port macro
  logic ce;
  logic we;
  logic [7:0] addr;
  logic [63:0] wd;
  logic [63:0] rd;

  fakeram_256x64 u_ram (
    .clk    (clk),
    .ce_in  (ce),
    .we_in  (we),
    .addr_in(addr),
    .wd_in  (wd),
    .rd_out (rd)
  );

  // Register file macro
  logic ren;
  logic wen;
  logic [6:0] raddr;
  logic [6:0] waddr;
  logic [63:0] wdata;
  logic [63:0] wmask;
  logic [63:0] rdata;

  fakeregfile_128x64 u_regfile (
    .rclk     (clk),
    .wclk     (clk),
    .ren_in   (ren),
    .raddr_in (raddr),
    .rdata_out(rdata),
    .wen_in   (wen),
    .waddr_in (waddr),
    .wdata_in (wdata),
    .wmask_in (wmask)
  );

  // Inputs change at the rising edge, as a flop in the netlist drives them, and outputs are read a step later
  task automatic next_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic expect_word(input string what, input logic [63:0] seen, input logic [63:0] expected);
    if (seen !== expected) begin
      $error("%s: read %h, expected %h", what, seen, expected);
      errors++;
    end
  endtask

  initial begin
    {ce, we, addr, wd} = '0;
    {ren, wen, raddr, waddr, wdata} = '0;
    wmask = '1;
    next_edge();

    // One-port: data only in the cycle after a read
    {ce, we, addr, wd} = {1'b1, 1'b1, 8'd5, 64'h0123_4567_89ab_cdef};
    next_edge();
    expect_word("ram after a write", rd, 'x);
    we = 1'b0;
    next_edge();
    expect_word("ram read", rd, 64'h0123_4567_89ab_cdef);
    ce = 1'b0;
    next_edge();
    expect_word("ram after an idle cycle", rd, 'x);
    {ce, addr} = {1'b1, 8'd6};
    next_edge();
    expect_word("ram read of an unwritten word", rd, 'x);
    {ce, we, addr} = {1'bx, 1'b1, 8'd5};
    next_edge();
    {ce, we} = {1'b1, 1'b0};
    next_edge();
    expect_word("ram read after a write of unknown enable", rd, 'x);
    ce = 1'b0;

    // Register file: a read of the word written at the same edge is unknown
    {wen, waddr, wdata, ren, raddr} = {1'b1, 7'd3, 64'haaaa, 1'b1, 7'd3};
    next_edge();
    expect_word("register file read of the word being written", rdata, 'x);
    {waddr, wdata} = {7'd4, 64'hbbbb};
    next_edge();
    expect_word("register file read beside a write", rdata, 64'haaaa);
    {wen, ren, raddr} = {1'b0, 1'b0, 7'd4};
    next_edge();
    expect_word("register file output held while ren_in is low", rdata, 64'haaaa);
    ren = 1'b1;
    next_edge();
    expect_word("register file read", rdata, 64'hbbbb);

    // Register file: mask bits and an unknown write address
    {wen, waddr, wdata, wmask, ren} = {1'b1, 7'd4, 64'h0, 64'hff, 1'b0};
    next_edge();
    {wen, ren} = {1'b0, 1'b1};
    next_edge();
    expect_word("register file masked write", rdata, 64'hbb00);
    {wen, waddr, wdata, wmask, ren} = {1'b1, 7'bx, 64'h1, 64'hffff_ffff_ffff_ffff, 1'b0};
    next_edge();
    {wen, ren, raddr} = {1'b0, 1'b1, 7'd3};
    next_edge();
    expect_word("register file read after a write of unknown address", rdata, 'x);

    if (errors == 0) $display("macro models: every check passed");
    $finish;
  end

endmodule
