// Pipelined multiply-add in carry-save form for the correction pipeline.
// Every bit of the signed multiplier selects one row of the unsigned multiplicand,
// and a 3:2 compressor tree folds the rows into a product in carry-save form,
// which is registered. A second tree adds the addends, so no carry ripples
// through either stage. Latency is two cycles, and clear drops the product.

module gi_rtc_mul #(
  parameter int unsigned MultiplicandW = 40,
  parameter int unsigned MultiplierW = 40,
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

  // One row per multiplier bit and one for the sign correction
  localparam int unsigned ProductRows = MultiplierW + 1;
  localparam int unsigned Rows = 2 + AddendN;

  // Rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count = count - count / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned ProductLevels = tree_levels(ProductRows);
  localparam int unsigned Levels = tree_levels(Rows);

  // Partial products. The sign bit weighs -2^(MultiplierW-1), so its row holds the
  // inverted multiplicand and the correction row adds the one that completes the negation.
  logic [ProductLevels:0][ProductRows-1:0][SumW-1:0] product_row;

  for (genvar bit_index = 0; bit_index < MultiplierW - 1; bit_index++) begin : g_product_row
    assign product_row[0][bit_index] = multiplier[bit_index] ? SumW'(multiplicand) << bit_index : '0;
  end

  assign product_row[0][MultiplierW-1] = multiplier[MultiplierW-1] ? ~SumW'(multiplicand) << (MultiplierW - 1) : '0;
  assign product_row[0][MultiplierW]   = SumW'(multiplier[MultiplierW-1]) << (MultiplierW - 1);

  // Product tree
  for (genvar level = 0; level < ProductLevels; level++) begin : g_product_level
    localparam int unsigned Count = rows_after(ProductRows, level);
    localparam int unsigned Groups = Count / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [SumW-1:0] x;
      logic [SumW-1:0] y;
      logic [SumW-1:0] z;

      assign x = product_row[level][3*group];
      assign y = product_row[level][3*group+1];
      assign z = product_row[level][3*group+2];
      assign product_row[level+1][2*group] = x ^ y ^ z;
      assign product_row[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar rest = 3 * Groups; rest < Count; rest++) begin : g_pass
      assign product_row[level+1][rest-Groups] = product_row[level][rest];
    end

    for (genvar spare = Count - Groups; spare < ProductRows; spare++) begin : g_spare
      assign product_row[level+1][spare] = '0;
    end
  end

  // Product in carry-save form
  logic [1:0][SumW-1:0] product_q;
  logic [AddendN-1:0][SumW-1:0] addend_q;
  logic clear_q;

  always_ff @(posedge clk) begin
    product_q <= {product_row[ProductLevels][1], product_row[ProductLevels][0]};
    addend_q  <= addend;
    clear_q   <= clear;
  end

  // Sum tree
  logic [Levels:0][Rows-1:0][SumW-1:0] row;

  assign row[0][0] = clear_q ? '0 : product_q[0];
  assign row[0][1] = clear_q ? '0 : product_q[1];

  for (genvar index = 0; index < AddendN; index++) begin : g_row_addend
    assign row[0][2+index] = addend_q[index];
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(Rows, level);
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
