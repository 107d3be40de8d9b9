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

  // Synthesis defines GI_RAM_MACROS to put arrays over MaxFlopBits into register file macros
`ifdef GI_RAM_MACROS
  localparam int unsigned Width = $bits(T);
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Width * Depth > MaxFlopBits);

  // Register file macros of the platform, with their Liberty areas in 0.01 um2
  localparam int unsigned Kinds = 3;
  localparam int unsigned KindDepth[Kinds] = '{32, 64, 128};
  localparam int unsigned KindWidth[Kinds] = '{46, 64, 64};
  localparam int unsigned KindArea[Kinds] = '{8241, 22932, 27519};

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

    // Flop array model. A read of the word being written returns the old word here, but callers
    // must not rely on it, because the register file macros leave that case undefined.
    T mem[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // Addresses past the last entry of a depth that is no power of two read zeros, as in the
    // macro tiling, so no read leaves the array
    always_ff @(posedge clk) begin
      if (32'(raddr) < Depth) begin
        rdata <= mem[raddr];
      end else begin
        rdata <= '0;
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
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [MacroAddrW-1:0] write_addr;
    logic [MacroAddrW-1:0] read_addr;
    logic [2**RowW-1:0][Columns*MacroWidth-1:0] row_word;

    assign write_word = (Columns * MacroWidth)'(wdata);
    assign write_row  = RowW'(32'(waddr) >> MacroAddrW);
    assign read_row   = RowW'(32'(raddr) >> MacroAddrW);
    assign write_addr = MacroAddrW'(32'(waddr));
    assign read_addr  = MacroAddrW'(32'(raddr));

    // Every row reads, and the row of the address picks the word a cycle later. Addresses past
    // the last entry read zeros, as in the flop model, also where the last row is part used.
    logic read_inside_q;

    always_ff @(posedge clk) begin
      read_row_q    <= read_row;
      read_inside_q <= 32'(raddr) < Depth;
    end

    assign rdata = read_inside_q ? T'(row_word[read_row_q][Width-1:0]) : '0;

    // Row numbers past the last row read zeros, so that no read passes the end
    for (genvar row = Rows; row < 2 ** RowW; row++) begin : g_spare_row
      assign row_word[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic write_enable;

      assign write_enable = we && (write_row == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] write_slice;
        logic [MacroWidth-1:0] read_slice;

        assign write_slice = write_word[column*MacroWidth+:MacroWidth];
        assign row_word[row][column*MacroWidth+:MacroWidth] = read_slice;

        case (Kind)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (1'b1),
              .raddr_in (read_addr),
              .rdata_out(read_slice),
              .wen_in   (write_enable),
              .waddr_in (write_addr),
              .wdata_in (write_slice),
              .wmask_in ({MacroWidth{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (1'b1),
              .raddr_in (read_addr),
              .rdata_out(read_slice),
              .wen_in   (write_enable),
              .waddr_in (write_addr),
              .wdata_in (write_slice),
              .wmask_in ({MacroWidth{1'b1}})
            );
          end
          2: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (1'b1),
              .raddr_in (read_addr),
              .rdata_out(read_slice),
              .wen_in   (write_enable),
              .waddr_in (write_addr),
              .wdata_in (write_slice),
              .wmask_in ({MacroWidth{1'b1}})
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
    else $fatal(1, "gi_ram_1r1w needs Depth >= 2");
  end

  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < Depth));
`endif

endmodule
