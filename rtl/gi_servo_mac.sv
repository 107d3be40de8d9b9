// Arithmetic engine of the servo. A program is a list of terms, each a 16-bit limb of one operand
// times 1, a limb of 10^9 or a limb of the loop error, added to or taken from one column of the
// result. We issue one term per cycle through a two-stage 17 x 18 multiplier and sum a column at a
// time in a narrow accumulator, so every wide sum, product and comparison of the servo is exact
// and no add is wider than 34 bits.

module gi_servo_mac
  import gi_pkg::*;
  import gi_servo_pkg::*;
#(
  parameter type operand_t = gi_servo_operand_t
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  start,
  input  gi_servo_prog_e        prog,
  input  operand_t              operand,
  output logic                  busy,
  output logic                  done,
  output logic [Limbs-1:0][LimbW-1:0] result,
  output logic                  negative
);

  // Sequencer
  logic running;
  gi_servo_prog_e prog_q;
  logic [StepW-1:0] step_q;
  gi_servo_term_t term;
  logic term_last;

  assign term = program_term(prog_q, step_q);
  assign term_last = (step_q == program_last(prog_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      prog_q  <= ProgOrigin;
      step_q  <= '0;
    end else if (start) begin
      running <= 1'b1;
      prog_q  <= prog;
      step_q  <= '0;
    end else if (running) begin
      running <= !term_last;
      step_q  <= step_q + StepW'(1);
    end
  end

  // Operand limbs, padded to every limb index a term can name
  localparam int unsigned LimbSlots = 2 ** LimbIdxW;
  localparam int unsigned SourceW = LimbSlots * LimbW;

  logic [LimbSlots-1:0][LimbW-1:0] source;
  logic [LimbW-1:0] source_limb;
  logic source_signed;
  logic [OperandW-1:0] mul_value;

  always_comb begin
    case (term.src)
      SrcOriginSec: source = SourceW'(operand.origin_sec);
      SrcOriginNs: source = SourceW'(operand.origin_ns);
      SrcCfSync: source = SourceW'(operand.cf_sync);
      SrcCfFollowUp: source = SourceW'(operand.cf_follow_up);
      SrcOrigin: source = SourceW'(operand.origin);
      SrcOriginAnchor: source = SourceW'(operand.origin_anchor);
      SrcStamp: source = SourceW'(operand.stamp);
      SrcStampAnchor: source = SourceW'(operand.stamp_anchor);
      SrcLocalSec: source = SourceW'(operand.local_sec);
      SrcLocalNs: source = SourceW'(operand.local_ns);
      SrcLocalFrac: source = SourceW'(operand.local_frac);
      SrcPathDelay: source = SourceW'(operand.path_delay);
      SrcOffset: source = SourceW'(operand.offset);
      SrcBase: source = SourceW'(operand.base);
      SrcThreshold: source = SourceW'(operand.threshold);
      SrcGainA: source = SourceW'(operand.gain_a);
      SrcGainB: source = SourceW'(operand.gain_b);
      SrcFreq: source = SourceW'(operand.freq);
      default: source = '0;
    endcase
  end

  assign source_limb   = source[term.limb];
  assign source_signed = (term.limb == signed_limb(term.src)) && source_limb[LimbW-1];

  // The loop errors are signed, so their upper limb carries the sign into the 17th bit
  always_comb begin
    case (term.mul)
      MulGiga: mul_value = {1'b0, term.mul_limb ? GigaHigh : GigaLow};
      MulError: begin
        mul_value = term.mul_limb ? {operand.error[FreqW-1], operand.error[FreqW-1-:LimbW]}
                                  : {1'b0, operand.error[LimbW-1:0]};
      end
      MulErrorPrev: begin
        mul_value = term.mul_limb ? {operand.error_prev[FreqW-1], operand.error_prev[FreqW-1-:LimbW]}
                                  : {1'b0, operand.error_prev[LimbW-1:0]};
      end
      default: mul_value = OperandW'(1);
    endcase
  end

  // Stage 1: operands. A taken term negates its multiplier limb, so the column sum only adds.
  localparam int unsigned MultiplierW = OperandW + 1;

  logic issue_valid;
  logic issue_first;
  logic issue_last;
  logic [ColW-1:0] issue_col;
  logic signed [OperandW-1:0] operand_a;
  logic signed [MultiplierW-1:0] operand_b;
  logic signed [MultiplierW-1:0] multiplier;

  assign multiplier = term.neg ? -MultiplierW'($signed(mul_value)) : MultiplierW'($signed(mul_value));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_first <= 1'b0;
      issue_last  <= 1'b0;
    end else begin
      issue_valid <= running;
      issue_first <= running && (step_q == '0);
      issue_last  <= running && term_last;
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      issue_col <= term.col;
      operand_a <= $signed({source_signed, source_limb});
      operand_b <= multiplier;
    end
  end

  // Stage 2: product in carry-save form. Every multiplier bit selects one row of the
  // multiplicand, and a 3:2 tree folds the rows into two, so no carry ripples through this
  // stage. The sign bit weighs -2^17, so its row holds the inverted multiplicand and one
  // more row adds the one that completes the negation.
  localparam int unsigned Rows = MultiplierW + 1;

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

  logic [Levels:0][Rows-1:0][ProductW-1:0] row;

  for (genvar bit_index = 0; bit_index < MultiplierW - 1; bit_index++) begin : g_row
    assign row[0][bit_index] = operand_b[bit_index] ? ProductW'(operand_a) << bit_index : '0;
  end

  assign row[0][MultiplierW-1] = operand_b[MultiplierW-1] ? ~ProductW'(operand_a) << (MultiplierW - 1) : '0;
  assign row[0][MultiplierW]   = ProductW'(operand_b[MultiplierW-1]) << (MultiplierW - 1);

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(level);
    localparam int unsigned Groups = Count / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [ProductW-1:0] x;
      logic [ProductW-1:0] y;
      logic [ProductW-1:0] z;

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

  logic part_valid;
  logic part_first;
  logic part_last;
  logic [ColW-1:0] part_col;
  logic [ProductW-1:0] part_sum;
  logic [ProductW-1:0] part_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part_first <= 1'b0;
      part_last  <= 1'b0;
    end else begin
      part_valid <= issue_valid;
      part_first <= issue_first;
      part_last  <= issue_last;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      part_col   <= issue_col;
      part_sum   <= row[Levels][0];
      part_carry <= row[Levels][1];
    end
  end

  // Stage 3: product. The add runs in three parts, the upper two for a carry of 0 and 1 from
  // the part below, because one carry chain of 34 bits does not fit the clock. A part with a
  // carry takes it below its lowest bit, so that it shares no partial sum with the other.
  localparam int unsigned AddPartW = 12;
  localparam int unsigned AddTopW = ProductW - 2 * AddPartW;

  function automatic logic [AddPartW:0] add_part(input logic [AddPartW-1:0] a, input logic [AddPartW-1:0] b,
                                                 input logic carry_in);
    return (AddPartW + 1)'(({1'b0, a, carry_in} + {1'b0, b, carry_in}) >> 1);
  endfunction

  logic product_valid;
  logic product_first;
  logic product_last;
  logic [ColW-1:0] product_col;
  logic signed [ProductW-1:0] product;
  logic [AddPartW:0] add_low;
  logic [1:0][AddPartW:0] add_mid;
  logic [1:0][AddTopW-1:0] add_top;
  logic [AddPartW:0] add_mid_picked;

  assign add_low = add_part(part_sum[AddPartW-1:0], part_carry[AddPartW-1:0], 1'b0);

  for (genvar carry_in = 0; carry_in < 2; carry_in++) begin : g_add_carry
    assign add_mid[carry_in] = add_part(
        part_sum[2*AddPartW-1:AddPartW], part_carry[2*AddPartW-1:AddPartW], 1'(carry_in)
    );
    assign add_top[carry_in] = AddTopW'(({part_sum[ProductW-1:2*AddPartW], 1'(carry_in)}
                                         + {part_carry[ProductW-1:2*AddPartW], 1'(carry_in)}) >> 1);
  end

  assign add_mid_picked = add_mid[add_low[AddPartW]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
    end else begin
      product_valid <= part_valid;
      product_first <= part_first;
      product_last  <= part_last;
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid) begin
      product_col <= part_col;
      product     <= {add_top[add_mid_picked[AddPartW]], add_mid_picked[AddPartW-1:0], add_low[AddPartW-1:0]};
    end
  end

  // Stage 4: column sum, kept as a low limb, a high part and the carry between them. The carry
  // out of the low limb is added one cycle late, so no add is wider than the high part.
  localparam int unsigned HighW = AccW - LimbW;

  logic [LimbW-1:0] acc_low;
  logic signed [HighW-1:0] acc_high;
  logic acc_carry;
  logic [ColW-1:0] acc_col;
  logic shift;
  logic [LimbW-1:0] low_base;
  logic signed [HighW-1:0] high_base;
  logic low_carry_in;
  logic high_carry_in;
  logic [LimbW:0] low_next;
  logic signed [HighW-1:0] high_next;

  // The column step is decided a cycle ahead, from the column on its way in and the one it will
  // meet, to keep the compare off the carry chains below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift <= 1'b0;
    end else if (part_valid) begin
      shift <= !part_first && (part_col != (product_valid ? product_col : acc_col));
    end
  end

  // A new column starts from the old one shifted down by a limb, its carry now entering the low limb
  always_comb begin
    if (product_first) begin
      low_base      = '0;
      high_base     = '0;
      low_carry_in  = 1'b0;
      high_carry_in = 1'b0;
    end else if (shift) begin
      low_base      = acc_high[LimbW-1:0];
      high_base     = acc_high >>> LimbW;
      low_carry_in  = acc_carry;
      high_carry_in = 1'b0;
    end else begin
      low_base      = acc_low;
      high_base     = acc_high;
      low_carry_in  = 1'b0;
      high_carry_in = acc_carry;
    end
  end

  assign low_next  = {1'b0, low_base} + {1'b0, product[LimbW-1:0]} + (LimbW + 1)'(low_carry_in);
  assign high_next = high_base + HighW'($signed(product[ProductW-1:LimbW])) + HighW'(high_carry_in);

  always_ff @(posedge clk) begin
    if (product_valid) begin
      acc_low   <= low_next[LimbW-1:0];
      acc_carry <= low_next[LimbW];
      acc_high  <= high_next;
      acc_col   <= product_col;
      if (shift) begin
        result[acc_col] <= acc_low;
      end
      if (product_last) begin
        result[product_col] <= low_next[LimbW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= product_valid && product_last;
    end
  end

  // The sum is negative when the high part with its pending carry is
  assign negative = acc_high[HighW-1] && !(acc_carry && (&acc_high));

  assign busy = running || issue_valid || part_valid || product_valid;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Columns only ever advance by one, so no limb is skipped
  a_column_step :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid && shift |-> product_col == acc_col + ColW'(1));

  a_shift_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    product_valid |-> shift == (!product_first && product_col != acc_col));

  a_first_column :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid && product_first |-> product_col == '0);

  a_column_range :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> 32'(term.col) < Limbs && 32'(term.limb) < Limbs);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy ##1 !done);

  // The accumulator never comes near its range
  a_acc_headroom :
  assert property (@(posedge clk) disable iff (!rst_n)
                   product_valid |-> high_next[HighW-1:HighW-3] == {3{high_next[HighW-1]}});
`endif

endmodule
