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

  // Synthesis defines GI_RAM_MACROS to put arrays over MaxFlopBits into RAM macros
`ifdef GI_RAM_MACROS
  localparam int unsigned Width = $bits(T);
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Width * Depth > MaxFlopBits);

  // RAM macros of the platform, with their Liberty areas in 0.01 um2
  localparam int unsigned Kinds = 9;
  localparam int unsigned KindDepth[Kinds] = '{32, 64, 128, 256, 256, 256, 256, 512, 2048};
  localparam int unsigned KindWidth[Kinds] = '{46, 28, 64, 32, 64, 128, 256, 8, 39};
  localparam int unsigned KindArea[Kinds] = '{6181, 7525, 34399, 34399, 68797, 137594, 275188, 17199, 335386};

  function automatic int unsigned tiles(input int unsigned macro_depth, input int unsigned macro_width);
    return ((Depth + macro_depth - 1) / macro_depth) * ((Width + macro_width - 1) / macro_width);
  endfunction

  // Cheapest tiling of the array, and of equal ones the one with fewer macros
  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    int unsigned best_tiles = tiles(KindDepth[0], KindWidth[0]);
    int unsigned best_cost = best_tiles * KindArea[0];
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      int unsigned kind_tiles = tiles(KindDepth[kind], KindWidth[kind]);
      int unsigned kind_cost = kind_tiles * KindArea[kind];
      if (kind_cost < best_cost || (kind_cost == best_cost && kind_tiles < best_tiles)) begin
        best       = kind;
        best_tiles = kind_tiles;
        best_cost  = kind_cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = pick_kind();
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // Flop array model. Read data is held until the next read, and a write leaves it unchanged.
    T mem[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    // Addresses past the last entry read zeros, as in the macro tiling
    always_ff @(posedge clk) begin
      if (en && !we) begin
        if (32'(addr) < Depth) begin
          rdata <= mem[addr];
        end else begin
          rdata <= '0;
        end
      end
    end

  end

`ifdef GI_RAM_MACROS
  if (UseMacros) begin : g_macros

    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*MacroWidth-1:0] write_word;
    logic [RowW-1:0] addr_row;
    logic [RowW-1:0] read_row;
    logic [MacroAddrW-1:0] macro_addr;
    logic [2**RowW-1:0][Columns*MacroWidth-1:0] row_word;
    logic read_done;
    logic read_inside;
    T held;

    assign write_word = (Columns * MacroWidth)'(wdata);
    assign addr_row   = RowW'(32'(addr) >> MacroAddrW);
    assign macro_addr = MacroAddrW'(32'(addr));

    // The macro output is valid only in the cycle after a read, so a copy holds it from then
    // on, as the flop model does. read_done has no reset because it only delays en and we.
    // Addresses past the last entry read zeros, also where the last row is part used.
    always_ff @(posedge clk) begin
      read_done <= en && !we;
      if (en && !we) begin
        read_row    <= addr_row;
        read_inside <= 32'(addr) < Depth;
      end
      held <= rdata;
    end

    assign rdata = !read_done ? held : read_inside ? T'(row_word[read_row][Width-1:0]) : '0;

    // Row numbers past the last row read zeros, so that no read passes the end
    for (genvar row = Rows; row < 2 ** RowW; row++) begin : g_spare_row
      assign row_word[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic enable;
      logic write_enable;

      assign enable       = en && (addr_row == RowW'(row));
      assign write_enable = enable && we;

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] write_slice;
        logic [MacroWidth-1:0] read_slice;

        assign write_slice = write_word[column*MacroWidth+:MacroWidth];
        assign row_word[row][column*MacroWidth+:MacroWidth] = read_slice;

        case (Kind)
          0: begin : g_32x46
            fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          1: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          4: begin : g_256x64
            fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          5: begin : g_256x128
            fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          6: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          7: begin : g_512x8
            fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write_enable),
              .addr_in(macro_addr),
              .wd_in  (write_slice),
              .rd_out (read_slice)
            );
          end
        endcase
      end
    end

  end
`endif

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "gi_ram_1p needs Depth >= 2");
  end

  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < Depth));
`endif

endmodule
