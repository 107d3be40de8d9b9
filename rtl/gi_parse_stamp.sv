// Ingress stamp of one frame. The tag selects a published FRT and PHC time from the history in
// the cycle the first beat arrives, beside the calibration of that cycle. The next stage adds
// the tag offset and the calibration in carry-save form and then in short segments, and the one
// after picks the segments by their carries. Each stage loads when the frame's first beat enters
// the matching stage of the beat pipeline, so the result sits beside the frame however short it is.

module gi_parse_stamp
  import gi_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  logic [CalW-1:0] rx_latency,
  input  logic [CalW-1:0] asymmetry,
  input  gi_time_hist_t hist,
  input  gi_sof_tag_t   tag,

  // First beat entering each stage
  input  logic          load_select,
  input  logic          load_low,
  input  logic          load_high,
  input  logic          load_final,

  output logic          stamp_valid,
  output logic [FrtW-1:0] frt_stamp,
  output logic [FrtW-1:0] frt_stamp_asym,
  output gi_ts_t        phc_stamp
);

  localparam int unsigned SegmentW = 16;
  localparam int unsigned Segments = FrtW / SegmentW;
  localparam int unsigned NsFracW = NsW + TsFracW;
  localparam int unsigned NsLowW = NsFracW / 2;
  localparam int unsigned NsHighW = NsFracW - NsLowW;
  localparam int unsigned NsSplit = NsLowW - TsFracW;
  localparam int unsigned SecHalfW = SecW / 2;
  localparam int unsigned AgeW = CycleW;
  localparam logic [NsW-1:0] NsLimit = NsPerSecond;
  localparam logic [NsHighW-1:0] SecondHigh = NsHighW'(NsPerSecond >> NsSplit);

  // Selected history entry, tag offset and calibration
  typedef struct packed {
    logic valid;
    logic [FrtW-1:0] frt;
    gi_ts_t phc;
    logic [SubnsW-1:0] subns;
    logic [CalW-1:0] latency;
    logic [CalW-1:0] asymmetry;
  } select_t;

  // An FRT sum in carry-select form, the lowest segment with its carry out and every
  // higher segment for a carry in of 0 and 1
  typedef struct packed {
    logic [Segments-1:1][1:0][SegmentW-1:0] upper;
    logic [Segments-2:1][1:0] upper_carry;
    logic [SegmentW:0] lowest;
  } frt_sum_t;

  // The PHC sum likewise, in two halves. The upper half holds the nanoseconds from bit 8.
  typedef struct packed {
    logic [1:0][NsHighW-1:0] upper;
    logic [NsLowW:0] lowest;
  } phc_sum_t;

  // Seconds with one taken off and one added, in halves, the upper half picked later by
  // the borrow or carry of the lower
  typedef struct packed {
    logic [SecHalfW-1:0] high;
    logic [SecHalfW-1:0] high_down;
    logic [SecHalfW-1:0] high_up;
    logic [SecHalfW-1:0] low;
    logic [SecHalfW:0]   low_down;
    logic [SecHalfW:0]   low_up;
  } sec_split_t;

  // Segments added
  typedef struct packed {
    logic valid;
    frt_sum_t frt;
    frt_sum_t frt_asym;
    phc_sum_t phc;
    sec_split_t sec;
    logic [EpochW-1:0] epoch;
  } low_t;

  // Full sums, PHC time normalized
  typedef struct packed {
    logic valid;
    logic [FrtW-1:0] frt;
    logic [FrtW-1:0] frt_asym;
    gi_ts_t phc;
  } high_t;

  select_t select_q;
  low_t low_q;
  high_t high_q;

  // History select and calibration
  logic [AgeW-1:0] age;
  logic [HistoryIdxW-1:0] age_index;
  select_t select_next;

  assign age = hist.cycle - tag.cycle;
  assign age_index = age[HistoryIdxW-1:0];

  always_comb begin
    select_next.valid = (age < AgeW'(HistoryDepth));
    select_next.frt = hist.frt[age_index];
    select_next.phc = gi_ts_t'(hist.phc[age_index]);
    select_next.subns = tag.subns;
    select_next.latency = rx_latency;
    select_next.asymmetry = asymmetry;
  end

  // value + tag offset - latency, and + asymmetry, as a sum and a carry row. The
  // complement of the latency needs a +1, which goes into the free lowest bit of the
  // carry row.
  function automatic logic [1:0][FrtW-1:0] rows(input logic [FrtW-1:0] value, input logic [SubnsW-1:0] subns,
                                                input logic [CalW-1:0] latency);
    logic [FrtW-1:0] offset;
    logic [FrtW-1:0] latency_not;
    logic [FrtW-2:0] carry;
    offset = FrtW'({subns, 8'h00});
    latency_not = ~FrtW'(latency);
    carry = (value[FrtW-2:0] & offset[FrtW-2:0]) | (value[FrtW-2:0] & latency_not[FrtW-2:0])
          | (offset[FrtW-2:0] & latency_not[FrtW-2:0]);
    return {carry, 1'b1, value ^ offset ^ latency_not};
  endfunction

  function automatic logic [1:0][FrtW-1:0] rows_asym(input logic [FrtW-1:0] value, input logic [SubnsW-1:0] subns,
                                                     input logic [CalW-1:0] latency, input logic [CalW-1:0] asym);
    logic [1:0][FrtW-1:0] first;
    logic [FrtW-1:0] asym_wide;
    logic [FrtW-2:0] carry;
    first = rows(value, subns, latency);
    asym_wide = FrtW'($signed(asym));
    carry = (first[0][FrtW-2:0] & first[1][FrtW-2:0]) | (first[0][FrtW-2:0] & asym_wide[FrtW-2:0])
          | (first[1][FrtW-2:0] & asym_wide[FrtW-2:0]);
    return {carry, 1'b0, first[0] ^ first[1] ^ asym_wide};
  endfunction

  // Segment sums
  function automatic frt_sum_t frt_split(input logic [FrtW-1:0] value, input logic [FrtW-1:0] delta);
    frt_sum_t sum;
    logic [SegmentW:0] candidate;
    sum.lowest = {1'b0, value[SegmentW-1:0]} + {1'b0, delta[SegmentW-1:0]};
    for (int segment = 1; segment < Segments; segment++) begin
      for (int carry = 0; carry < 2; carry++) begin
        candidate = {1'b0, value[segment*SegmentW+:SegmentW]} + {1'b0, delta[segment*SegmentW+:SegmentW]}
                  + (SegmentW + 1)'(carry);
        sum.upper[segment][carry] = candidate[SegmentW-1:0];
        if (segment < Segments - 1) begin
          sum.upper_carry[segment][carry] = candidate[SegmentW];
        end
      end
    end
    return sum;
  endfunction

  function automatic logic [FrtW-1:0] frt_join(input frt_sum_t sum);
    logic [FrtW-1:0] value;
    logic carry;
    value[SegmentW-1:0] = sum.lowest[SegmentW-1:0];
    carry = sum.lowest[SegmentW];
    for (int segment = 1; segment < Segments; segment++) begin
      value[segment*SegmentW+:SegmentW] = sum.upper[segment][carry];
      if (segment < Segments - 1) begin
        carry = sum.upper_carry[segment][carry];
      end
    end
    return value;
  endfunction

  // Time zero in the candidate form, for the reset
  function automatic low_t low_zero();
    low_t value;
    value = '0;
    value.phc.upper[1] = NsHighW'(1);
    value.sec.high_down = '1;
    value.sec.low_down = '1;
    value.sec.low_up = (SecHalfW + 1)'(1);
    value.sec.high_up = SecHalfW'(1);
    return value;
  endfunction

  low_t low_next;

  always_comb begin
    logic [1:0][FrtW-1:0] frt_rows;
    logic [1:0][FrtW-1:0] frt_asym_rows;
    logic [1:0][FrtW-1:0] phc_rows;
    frt_rows = rows(select_q.frt, select_q.subns, select_q.latency);
    frt_asym_rows = rows_asym(select_q.frt, select_q.subns, select_q.latency, select_q.asymmetry);
    phc_rows =
        rows_asym(FrtW'({select_q.phc.ns, select_q.phc.frac}), select_q.subns, select_q.latency, select_q.asymmetry);
    low_next.valid = select_q.valid;
    low_next.frt = frt_split(frt_rows[0], frt_rows[1]);
    low_next.frt_asym = frt_split(frt_asym_rows[0], frt_asym_rows[1]);
    low_next.phc.lowest = {1'b0, phc_rows[0][NsLowW-1:0]} + {1'b0, phc_rows[1][NsLowW-1:0]};
    for (int carry = 0; carry < 2; carry++) begin
      low_next.phc.upper[carry] = NsHighW'(({phc_rows[0][NsFracW-1:NsLowW], 1'(carry)}
                                            + {phc_rows[1][NsFracW-1:NsLowW], 1'(carry)}) >> 1);
    end
    low_next.sec.high = select_q.phc.sec[SecW-1:SecHalfW];
    low_next.sec.high_down = select_q.phc.sec[SecW-1:SecHalfW] - 1'b1;
    low_next.sec.high_up = select_q.phc.sec[SecW-1:SecHalfW] + 1'b1;
    low_next.sec.low = select_q.phc.sec[SecHalfW-1:0];
    low_next.sec.low_down = {1'b0, select_q.phc.sec[SecHalfW-1:0]} - 1'b1;
    low_next.sec.low_up = {1'b0, select_q.phc.sec[SecHalfW-1:0]} + 1'b1;
    low_next.epoch = select_q.phc.epoch;
  end

  // Segments picked by their carries. The nanoseconds go back into 0 .. 1e9-1, borrowing
  // from or carrying into the seconds. The calibration moves the time by far less than a
  // second, so one step either way is enough. 10^9 has its low 8 bits clear, so only the
  // upper half takes the second.
  high_t high_next;

  always_comb begin
    logic [NsHighW-1:0] upper;
    logic [NsHighW-1:0] upper_up;
    logic [NsHighW-1:0] upper_down;
    logic [NsSplit-1:0] ns_low;
    upper = low_q.phc.upper[low_q.phc.lowest[NsLowW]];
    upper_up = upper + SecondHigh;
    upper_down = upper - SecondHigh;
    ns_low = low_q.phc.lowest[NsLowW-1:TsFracW];
    high_next.valid = low_q.valid;
    high_next.frt = frt_join(low_q.frt);
    high_next.frt_asym = frt_join(low_q.frt_asym);
    high_next.phc.frac = low_q.phc.lowest[TsFracW-1:0];
    high_next.phc.epoch = low_q.epoch;
    if (upper[NsHighW-1]) begin
      high_next.phc.ns = {upper_up, ns_low};
      high_next.phc.sec = {
        low_q.sec.low_down[SecHalfW] ? low_q.sec.high_down : low_q.sec.high, low_q.sec.low_down[SecHalfW-1:0]
      };
    end else if (!upper_down[NsHighW-1]) begin
      high_next.phc.ns = {upper_down, ns_low};
      high_next.phc.sec = {
        low_q.sec.low_up[SecHalfW] ? low_q.sec.high_up : low_q.sec.high, low_q.sec.low_up[SecHalfW-1:0]
      };
    end else begin
      high_next.phc.ns  = {upper, ns_low};
      high_next.phc.sec = {low_q.sec.high, low_q.sec.low};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      low_q <= low_zero();
      high_q <= '0;
      stamp_valid <= 1'b0;
      frt_stamp <= '0;
      frt_stamp_asym <= '0;
      phc_stamp <= '0;
    end else begin
      if (load_select) begin
        select_q <= select_next;
      end
      if (load_low) begin
        low_q <= low_next;
      end
      if (load_high) begin
        high_q <= high_next;
      end
      if (load_final) begin
        stamp_valid <= high_q.valid;
        frt_stamp <= high_q.frt;
        frt_stamp_asym <= high_q.frt_asym;
        phc_stamp <= high_q.phc;
      end
    end
  end

`ifndef SYNTHESIS
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> phc_stamp.ns < NsLimit);

  // A history entry always holds nanoseconds below one second
  a_history_ns :
  assert property (@(posedge clk) disable iff (!rst_n) load_low && select_q.valid |-> select_q.phc.ns < NsLimit);
`endif

endmodule
