// Ingress stamp of one frame. The tag selects a published FRT and PHC time from the history in
// the cycle the first beat arrives, and the calibration is added over the next three stages.
// Each stage loads when the frame's first beat enters the matching stage of the beat pipeline,
// so the result sits beside the frame however short it is.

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

  localparam int unsigned DeltaW = CalW + 2;
  localparam int unsigned HalfW = FrtW / 2;
  localparam int unsigned NsFracW = NsW + TsFracW;
  localparam int unsigned NsLowW = NsFracW / 2;
  localparam int unsigned AgeW = CycleW;
  localparam logic [NsW-1:0] NsLimit = NsPerSecond;
  localparam logic signed [NsW-1:0] NsSecond = NsPerSecond;

  // Selected history entry and calibration sums
  typedef struct packed {
    logic valid;
    logic [FrtW-1:0] frt;
    gi_ts_t phc;
    logic [DeltaW-1:0] delta;
    logic [DeltaW-1:0] delta_asym;
  } select_t;

  // Low halves added
  typedef struct packed {
    logic valid;
    logic [HalfW:0] frt_low;
    logic [HalfW:0] frt_asym_low;
    logic [HalfW-1:0] frt_high;
    logic [1:0] delta_high;
    logic [1:0] delta_asym_high;
    logic [NsLowW:0] phc_low;
    logic [NsFracW-NsLowW-1:0] phc_high;
    logic [DeltaW-NsLowW-1:0] phc_delta_high;
    logic [SecW-1:0] sec;
    logic [EpochW-1:0] epoch;
  } low_t;

  // Full sums, PHC time not yet normalized
  typedef struct packed {
    logic valid;
    logic [FrtW-1:0] frt;
    logic [FrtW-1:0] frt_asym;
    logic [NsFracW-1:0] phc_sum;
    logic [SecW-1:0] sec;
    logic [EpochW-1:0] epoch;
  } high_t;

  select_t select_q;
  low_t low_q;
  high_t high_q;

  // History select and calibration
  logic [AgeW-1:0] age;
  logic [HistoryIdxW-1:0] age_index;
  select_t select_next;
  logic [DeltaW-1:0] subns_offset;

  assign age = hist.cycle - tag.cycle;
  assign age_index = age[HistoryIdxW-1:0];
  assign subns_offset = DeltaW'({tag.subns, 8'h00});

  always_comb begin
    select_next.valid = (age < AgeW'(HistoryDepth));
    select_next.frt = hist.frt[age_index];
    select_next.phc = gi_ts_t'(hist.phc[age_index]);
    select_next.delta = subns_offset - DeltaW'(rx_latency);
    select_next.delta_asym = subns_offset - DeltaW'(rx_latency) + {{(DeltaW - CalW) {asymmetry[CalW-1]}}, asymmetry};
  end

  // Low halves
  low_t low_next;

  always_comb begin
    logic [NsFracW-1:0] ns_frac;
    ns_frac = {select_q.phc.ns, select_q.phc.frac};
    low_next.valid = select_q.valid;
    low_next.frt_low = {1'b0, select_q.frt[HalfW-1:0]} + {1'b0, select_q.delta[HalfW-1:0]};
    low_next.frt_asym_low = {1'b0, select_q.frt[HalfW-1:0]} + {1'b0, select_q.delta_asym[HalfW-1:0]};
    low_next.frt_high = select_q.frt[FrtW-1:HalfW];
    low_next.delta_high = select_q.delta[DeltaW-1:HalfW];
    low_next.delta_asym_high = select_q.delta_asym[DeltaW-1:HalfW];
    low_next.phc_low = {1'b0, ns_frac[NsLowW-1:0]} + {1'b0, select_q.delta_asym[NsLowW-1:0]};
    low_next.phc_high = ns_frac[NsFracW-1:NsLowW];
    low_next.phc_delta_high = select_q.delta_asym[DeltaW-1:NsLowW];
    low_next.sec = select_q.phc.sec;
    low_next.epoch = select_q.phc.epoch;
  end

  // High halves, with the signed upper parts of the calibration
  high_t high_next;

  always_comb begin
    high_next.valid = low_q.valid;
    high_next.frt[HalfW-1:0] = low_q.frt_low[HalfW-1:0];
    high_next.frt[FrtW-1:HalfW] = low_q.frt_high + {{(HalfW - 2) {low_q.delta_high[1]}}, low_q.delta_high}
                                + HalfW'(low_q.frt_low[HalfW]);
    high_next.frt_asym[HalfW-1:0] = low_q.frt_asym_low[HalfW-1:0];
    high_next.frt_asym[FrtW-1:HalfW] = low_q.frt_high
                                     + {{(HalfW - 2) {low_q.delta_asym_high[1]}}, low_q.delta_asym_high}
                                     + HalfW'(low_q.frt_asym_low[HalfW]);
    high_next.phc_sum[NsLowW-1:0] = low_q.phc_low[NsLowW-1:0];
    high_next.phc_sum[NsFracW-1:NsLowW] = low_q.phc_high
        + {{(NsFracW - DeltaW) {low_q.phc_delta_high[DeltaW-NsLowW-1]}}, low_q.phc_delta_high}
        + (NsFracW - NsLowW)'(low_q.phc_low[NsLowW]);
    high_next.sec = low_q.sec;
    high_next.epoch = low_q.epoch;
  end

  // Nanoseconds back into 0 .. 1e9-1, borrowing from or carrying into the seconds. The
  // calibration moves the time by far less than a second, so one step either way is enough.
  gi_ts_t phc_next;
  logic signed [NsW-1:0] ns_signed;
  logic [NsW-1:0] ns_up;
  logic [NsW-1:0] ns_down;

  assign ns_signed = high_q.phc_sum[NsFracW-1:TsFracW];
  assign ns_up = ns_signed + NsSecond;
  assign ns_down = ns_signed - NsSecond;

  always_comb begin
    phc_next.frac  = high_q.phc_sum[TsFracW-1:0];
    phc_next.epoch = high_q.epoch;
    if (ns_signed < 0) begin
      phc_next.ns  = ns_up;
      phc_next.sec = high_q.sec - 1'b1;
    end else if (ns_signed >= NsSecond) begin
      phc_next.ns  = ns_down;
      phc_next.sec = high_q.sec + 1'b1;
    end else begin
      phc_next.ns  = ns_signed;
      phc_next.sec = high_q.sec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      low_q <= '0;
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
        phc_stamp <= phc_next;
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
