// Sequential unsigned multiplier for the peer delay engine. One 16 x 16 partial product is
// formed per cycle, column by column of the result, and a narrow running sum gives out one
// result digit at the end of each column, so no adder is wider than a column sum. A product
// of m by n digits is done m * n + 3 cycles after start.

module gi_pdly_mul #(
  parameter  int unsigned DigitW   = 16,
  parameter  int unsigned Digits   = 4,
  localparam int unsigned OperandW = DigitW * Digits,
  localparam int unsigned CountW   = $clog2(Digits + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  start,
  input  logic [  OperandW-1:0] a,
  input  logic [    CountW-1:0] a_digits,
  input  logic [  OperandW-1:0] b,
  input  logic [    CountW-1:0] b_digits,
  output logic                  busy,
  output logic                  done,
  output logic [2*OperandW-1:0] product
);

  localparam int unsigned IndexW = $clog2(Digits);
  localparam int unsigned ColumnW = $clog2(2 * Digits);
  localparam int unsigned SumW = 2 * DigitW + $clog2(Digits) + 2;

  localparam int unsigned Slots = 2 ** IndexW;

  logic [Slots-1:0][DigitW-1:0] a_q;
  logic [Slots-1:0][DigitW-1:0] b_q;
  logic [IndexW-1:0] a_last;
  logic [IndexW-1:0] b_last;

  // Issue order
  logic issuing;
  logic [IndexW-1:0] i_q;
  logic [IndexW-1:0] j_q;
  logic [ColumnW-1:0] column_q;
  logic column_end;
  logic final_product;
  logic [ColumnW-1:0] next_column;
  logic [IndexW-1:0] next_i;

  assign column_end = (i_q == a_last) || (j_q == '0);
  assign final_product = column_end && (column_q == ColumnW'(a_last) + ColumnW'(b_last));
  assign next_column = column_q + 1'b1;
  assign next_i = (next_column > ColumnW'(b_last)) ? IndexW'(next_column - ColumnW'(b_last)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy     <= 1'b0;
      issuing  <= 1'b0;
      i_q      <= '0;
      j_q      <= '0;
      column_q <= '0;
      a_last   <= '0;
      b_last   <= '0;
    end else if (start && !busy) begin
      busy     <= 1'b1;
      issuing  <= 1'b1;
      i_q      <= '0;
      j_q      <= '0;
      column_q <= '0;
      a_last   <= a_digits[IndexW-1:0] - 1'b1;
      b_last   <= b_digits[IndexW-1:0] - 1'b1;
    end else begin
      if (done) begin
        busy <= 1'b0;
      end
      if (issuing) begin
        if (final_product) begin
          issuing <= 1'b0;
        end else if (column_end) begin
          column_q <= next_column;
          i_q      <= next_i;
          j_q      <= IndexW'(next_column - ColumnW'(next_i));
        end else begin
          i_q <= i_q + 1'b1;
          j_q <= j_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      a_q <= (Slots * DigitW)'(a);
      b_q <= (Slots * DigitW)'(b);
    end
  end

  // Digit select
  logic               select_valid;
  logic [ DigitW-1:0] select_a;
  logic [ DigitW-1:0] select_b;
  logic               select_end;
  logic               select_final;
  logic [ColumnW-1:0] select_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
      select_end   <= 1'b0;
      select_final <= 1'b0;
    end else begin
      select_valid <= issuing;
      select_end   <= column_end;
      select_final <= final_product;
    end
  end

  always_ff @(posedge clk) begin
    select_a      <= a_q[i_q];
    select_b      <= b_q[j_q];
    select_column <= column_q;
  end

  // Partial product
  logic                pp_valid;
  logic [2*DigitW-1:0] pp;
  logic                pp_end;
  logic                pp_final;
  logic [ ColumnW-1:0] pp_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_valid <= 1'b0;
      pp_end   <= 1'b0;
      pp_final <= 1'b0;
    end else begin
      pp_valid <= select_valid;
      pp_end   <= select_end;
      pp_final <= select_final;
    end
  end

  always_ff @(posedge clk) begin
    pp        <= select_a * select_b;
    pp_column <= select_column;
  end

  // Column sums
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum;
  logic [ColumnW-1:0] top_column;

  assign top_column = pp_column + 1'b1;

  assign sum = sum_q + SumW'(pp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
      done  <= 1'b0;
    end else begin
      done <= pp_valid && pp_end && pp_final;
      if (start && !busy) begin
        sum_q <= '0;
      end else if (pp_valid) begin
        sum_q <= pp_end ? (sum >> DigitW) : sum;
      end
    end
  end

  // The carry left after the last column is the top digit, below 2^DigitW because the
  // operands hold no more digits than were counted.
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      product <= '0;
    end else if (pp_valid && pp_end) begin
      product[DigitW*pp_column+:DigitW] <= sum[DigitW-1:0];
      if (pp_final) begin
        product[DigitW*top_column+:DigitW] <= sum[2*DigitW-1:DigitW];
      end
    end
  end

`ifndef SYNTHESIS
  a_digit_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start && !busy |-> a_digits != '0 && b_digits != '0
                                   && a_digits <= CountW'(Digits) && b_digits <= CountW'(Digits));

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_top_digit_fits :
  assert property (@(posedge clk) disable iff (!rst_n) pp_valid && pp_final |-> sum[SumW-1:2*DigitW] == '0);

  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !start);
`endif

endmodule
