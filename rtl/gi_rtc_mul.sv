// Pipelined multiply-add in carry-save form for the correction pipeline.
// The unsigned multiplicand and the signed multiplier are cut into ChunkW-bit
// pieces, the partial products are registered, and a 3:2 compressor tree
// folds them together with the addends into a sum and a carry vector.
// Only the multiplier's top piece is signed, and the pieces are small enough for
// one product to fit a cycle. Latency is two cycles, and clear drops the product.

module gi_rtc_mul #(
  parameter int unsigned MultiplicandW = 40,
  parameter int unsigned MultiplierW = 40,
  parameter int unsigned ChunkW = 10,
  parameter int unsigned AddendN = 3,
  parameter int unsigned SumW = 106
) (
  input  logic                             clk,
  input  logic [MultiplicandW-1:0]         multiplicand,
  input  logic [MultiplierW-1:0]           multiplier,
  input  logic                             clear,
  input  logic [AddendN-1:0][SumW-1:0]     addend,
  output logic [SumW-1:0]                  sum,
  output logic [SumW-1:0]                  carry
);

  localparam int unsigned MultiplicandChunks = (MultiplicandW + ChunkW - 1) / ChunkW;
  localparam int unsigned MultiplierChunks = (MultiplierW + ChunkW - 1) / ChunkW;
  localparam int unsigned ProductN = MultiplicandChunks * MultiplierChunks;
  localparam int unsigned ProductW = 2 * ChunkW + 2;
  localparam int unsigned Rows = ProductN + AddendN;

  // Rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = Rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned count;
    int unsigned levels;
    count  = Rows;
    levels = 0;
    while (count > 2) begin
      count = count - count / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // Operand pieces
  logic [MultiplicandChunks*ChunkW-1:0] multiplicand_padded;
  logic [  MultiplierChunks*ChunkW-1:0] multiplier_padded;

  always_comb begin
    multiplicand_padded = '0;
    multiplicand_padded[MultiplicandW-1:0] = multiplicand;
    multiplier_padded = {(MultiplierChunks * ChunkW) {multiplier[MultiplierW-1]}};
    multiplier_padded[MultiplierW-1:0] = multiplier;
  end

  // Partial products
  logic [ProductN-1:0][ProductW-1:0] product_q;
  logic [AddendN-1:0][SumW-1:0] addend_q;

  for (genvar i = 0; i < MultiplicandChunks; i++) begin : g_multiplicand
    for (genvar j = 0; j < MultiplierChunks; j++) begin : g_multiplier
      logic signed [ChunkW:0] left;
      logic signed [ChunkW:0] right;
      logic [ChunkW-1:0] right_piece;

      assign left = $signed({1'b0, multiplicand_padded[i*ChunkW+:ChunkW]});
      assign right_piece = multiplier_padded[j*ChunkW+:ChunkW];
      if (j == MultiplierChunks - 1) begin : g_signed
        assign right = $signed({right_piece[ChunkW-1], right_piece});
      end else begin : g_unsigned
        assign right = $signed({1'b0, right_piece});
      end

      always_ff @(posedge clk) begin
        product_q[i*MultiplierChunks+j] <= left * right;
      end
    end
  end

  logic clear_q;

  always_ff @(posedge clk) begin
    addend_q <= addend;
    clear_q  <= clear;
  end

  // Compressor tree
  logic [Levels:0][Rows-1:0][SumW-1:0] row;

  for (genvar i = 0; i < MultiplicandChunks; i++) begin : g_row_i
    for (genvar j = 0; j < MultiplierChunks; j++) begin : g_row_j
      localparam int unsigned Index = i * MultiplierChunks + j;
      assign row[0][Index] = clear_q ? '0 : SumW'($signed(product_q[Index])) << ((i + j) * ChunkW);
    end
  end

  for (genvar index = 0; index < AddendN; index++) begin : g_row_addend
    assign row[0][ProductN+index] = addend_q[index];
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(level);
    localparam int unsigned Groups = Count / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [SumW-1:0] x;
      logic [SumW-1:0] y;
      logic [SumW-1:0] z;

      assign x = row[level][3*group];
      assign y = row[level][3*group+1];
      assign z = row[level][3*group+2];
      assign row[level+1][2*group] = x ^ y ^ z;
      assign row[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar rest = 3 * Groups; rest < Count; rest++) begin : g_pass
      assign row[level+1][rest-Groups] = row[level][rest];
    end

    for (genvar spare = Count - Groups; spare < Rows; spare++) begin : g_spare
      assign row[level+1][spare] = '0;
    end
  end

  always_ff @(posedge clk) begin
    sum   <= row[Levels][0];
    carry <= row[Levels][1];
  end

endmodule
