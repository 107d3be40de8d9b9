// Unsigned restoring divider, one quotient bit per cycle. With QuoW below NumW only the low QuoW
// quotient bits are formed: the numerator bits above them must lie below the denominator, which a
// first cycle checks, and otherwise overflow is flagged. Done QuoW + 1 cycles after start for a
// full quotient, QuoW + 2 for a narrow one.

module gi_div #(
  parameter int unsigned NumW = 64,
  parameter int unsigned DenW = 64,
  parameter int unsigned QuoW = NumW
) (
  input  logic            clk,
  input  logic            rst_n,
  input  logic            start,
  input  logic [NumW-1:0] numerator,
  input  logic [DenW-1:0] denominator,
  output logic            busy,
  output logic            done,
  output logic            overflow,
  output logic [QuoW-1:0] quotient,
  output logic [DenW-1:0] remainder
);

  localparam int unsigned CountW = $clog2(QuoW + 1);
  localparam bit Narrow = (QuoW < NumW);
  localparam int unsigned TopW = Narrow ? NumW - QuoW : 1;

  if (QuoW > NumW || TopW > DenW) begin : g_width_check
    $error("gi_div needs QuoW <= NumW and the numerator bits above the quotient no wider than DenW");
  end

  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = (DenW + ChunkW) / ChunkW;
  localparam int unsigned PaddedW = Chunks * ChunkW;

  logic [   DenW-1:0] divisor;
  logic [ CountW-1:0] bits_left;
  logic               checking;
  logic               top_lsb;
  logic               shift_in;
  logic [PaddedW-1:0] shifted;
  logic [PaddedW-1:0] subtrahend;
  logic [PaddedW-1:0] difference;
  logic [   Chunks:0] borrow;
  logic [   DenW-1:0] trial;
  logic               fits;

  // The partial remainder stays below the divisor, so DenW + 1 bits hold the shifted value.
  // A zero divisor always fits and leaves an all-ones quotient, or overflow for a narrow one.
  // The check cycle compares the numerator's upper bits with the divisor. They are loaded one
  // place down with their lowest bit aside, so that the check shifts like every other cycle
  // and only the bit shifted in depends on checking, which keeps its fanout small.
  assign shift_in   = checking ? top_lsb : quotient[QuoW-1];
  assign shifted    = PaddedW'({remainder, shift_in});
  assign subtrahend = PaddedW'(divisor);

  // Each chunk is subtracted for both incoming borrows and the borrow ripples through the
  // selects only, because a full-width carry chain does not fit the clock.
  assign borrow[0]  = 1'b0;

  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_chunk
    logic [ChunkW-1:0] minuend;
    logic [ChunkW-1:0] inverted;
    logic [  ChunkW:0] plain;
    logic [  ChunkW:0] borrowed;

    assign minuend  = shifted[ChunkW*chunk+:ChunkW];
    assign inverted = ~subtrahend[ChunkW*chunk+:ChunkW];
    assign plain    = {1'b0, minuend} + {1'b1, inverted} + 1'b1;
    assign borrowed = {1'b0, minuend} + {1'b1, inverted};
    assign difference[ChunkW*chunk+:ChunkW] = borrow[chunk] ? borrowed[ChunkW-1:0] : plain[ChunkW-1:0];
    assign borrow[chunk+1] = borrow[chunk] ? borrowed[ChunkW] : plain[ChunkW];
  end

  assign trial = difference[DenW-1:0];
  assign fits  = !borrow[Chunks];

  // The padding above the shifted remainder always subtracts to zero
  logic unused_padding;

  assign unused_padding = ^difference[PaddedW-1:DenW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      done      <= 1'b0;
      overflow  <= 1'b0;
      checking  <= 1'b0;
      bits_left <= '0;
    end else begin
      done <= 1'b0;
      if (checking) begin
        checking <= 1'b0;
        if (fits) begin
          busy     <= 1'b0;
          done     <= 1'b1;
          overflow <= 1'b1;
        end
      end else if (busy) begin
        bits_left <= bits_left - CountW'(1);
        if (bits_left == CountW'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end else if (start) begin
        busy      <= 1'b1;
        overflow  <= 1'b0;
        checking  <= Narrow;
        bits_left <= CountW'(QuoW);
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (busy) begin
      if (!checking) begin
        quotient <= {quotient[QuoW-2:0], fits};
      end
      if (fits && !checking) begin
        remainder <= trial;
      end else begin
        remainder <= {remainder[DenW-2:0], shift_in};
      end
    end else if (start) begin
      quotient  <= numerator[QuoW-1:0];
      remainder <= Narrow ? DenW'(numerator[NumW-1-:TopW] >> 1) : '0;
      top_lsb   <= Narrow ? numerator[NumW-TopW] : 1'b0;
      divisor   <= denominator;
    end
  end

`ifndef SYNTHESIS
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
    end
  end

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && busy_q);

  a_start_runs :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy);

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !busy_q && !checking |-> busy [* QuoW] ##1 done);

  a_check_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) checking && fits |=> done && overflow);

  a_check_pass :
  assert property (@(posedge clk) disable iff (!rst_n) checking && !fits |=> busy [* QuoW] ##1 done);

  if (!Narrow) begin : g_full_check
    a_full_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow);
  end

  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) done && !overflow && divisor != '0 |-> remainder < divisor);

  a_zero_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) done && !Narrow && divisor == '0 |-> quotient == '1);
`endif

endmodule
