// Receive realignment. Frames that start on lane 4 are shifted down by four bytes, so every
// frame leaves on lane 0. We give lane-4 beats one cycle of delay and lane-0 beats two, which
// leaves room for the extra beat at the end of a lane-4 frame even when the next frame follows
// at once, so no queue is needed and the output never carries two beats in one cycle.

module gi_parse_align
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t
) (
  input  logic  clk,
  input  logic  rst_n,

  input  logic  rx_valid,
  input  beat_t rx_beat,
  input  logic  rx_error,

  // Loads of the stamp stages
  output logic  select_load,
  output logic  low_load,

  output logic  out_valid,
  output beat_t out_beat,
  output logic  out_first,
  output logic  out_error
);

  localparam int unsigned HalfW = DataW / 2;
  localparam int unsigned HalfKeepW = KeepW / 2;

  // Frame state at the input
  logic first_q;
  logic lane4_q;
  logic lane4;
  logic lane4_beat;

  // Lane-0 path, one stage before the output
  logic direct_valid_q;
  beat_t direct_beat_q;
  logic direct_first_q;
  logic direct_error_q;

  // Upper half of the previous beat
  logic [HalfW-1:0] hold_data_q;
  logic [HalfKeepW-1:0] hold_keep_q;
  logic hold_first_q;
  logic hold_error_q;

  // Tail of a lane-4 frame whose last beat had bytes in the upper half, taken from the hold
  logic tail_valid_q;

  logic joined_next;
  logic joined_valid;
  beat_t joined_beat;
  logic tail_start;
  logic upper_bytes;

  assign lane4 = first_q ? (rx_beat.keep[HalfKeepW-1:0] == '0) : lane4_q;
  assign lane4_beat = rx_valid && lane4;
  assign upper_bytes = (rx_beat.keep[KeepW-1:HalfKeepW] != '0);

  // Lane-4 beat joined with the held upper half
  always_comb begin
    joined_next = lane4_q && !first_q;
    joined_valid = rx_valid && joined_next;
    joined_beat.data = {rx_beat.data[HalfW-1:0], hold_data_q};
    joined_beat.keep = {rx_beat.keep[HalfKeepW-1:0], hold_keep_q};
    joined_beat.last = rx_beat.last && !upper_bytes;
    tail_start = lane4_beat && rx_beat.last && (upper_bytes || first_q);
  end

  // Every beat register loads on each valid beat and only the valid flags look at the start lane.
  // The keep arrives late from the MAC, and its decode cannot also steer the wide enables and the
  // output select in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      lane4_q <= 1'b0;
      direct_valid_q <= 1'b0;
      direct_beat_q <= '0;
      direct_first_q <= 1'b0;
      direct_error_q <= 1'b0;
      hold_data_q <= '0;
      hold_keep_q <= '0;
      hold_first_q <= 1'b0;
      hold_error_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      direct_valid_q <= rx_valid && !lane4;
      tail_valid_q   <= tail_start;

      if (rx_valid) begin
        first_q <= rx_beat.last;
        lane4_q <= lane4;
        direct_beat_q <= rx_beat;
        direct_first_q <= first_q;
        direct_error_q <= rx_error;
        hold_data_q <= rx_beat.data[DataW-1:HalfW];
        hold_keep_q <= rx_beat.keep[KeepW-1:HalfKeepW];
        hold_first_q <= first_q;
        hold_error_q <= rx_error;
      end
    end
  end

  // Output stage, at most one source per cycle. Inside a lane-4 frame the registers take the
  // joined beat in every cycle, valid or not, and only out_valid looks at rx_valid. rx_valid
  // arrives late from the MAC and must not steer the wide enables through further logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= '0;
      out_first <= 1'b0;
      out_error <= 1'b0;
    end else begin
      out_valid <= joined_valid || tail_valid_q || direct_valid_q;
      if (tail_valid_q) begin
        out_beat.data <= {{HalfW{1'b0}}, hold_data_q};
        out_beat.keep <= {{HalfKeepW{1'b0}}, hold_keep_q};
        out_beat.last <= 1'b1;
        out_first <= hold_first_q;
        out_error <= hold_error_q;
      end else if (direct_valid_q) begin
        out_beat  <= direct_beat_q;
        out_first <= direct_first_q;
        out_error <= direct_error_q;
      end else if (joined_next) begin
        out_beat  <= joined_beat;
        out_first <= hold_first_q;
        out_error <= hold_error_q || rx_error;
      end
    end
  end

  // Stamp loads, from registers only. The select stage reloads in every cycle between frames,
  // so it holds the tag of the first beat once that arrives. The low stage reloads from the held
  // select while a lane-4 first beat waits for its partner, and so holds the same value as if
  // it had loaded with the output.
  assign select_load = first_q;
  assign low_load = ((joined_next || tail_valid_q) && hold_first_q) || (direct_valid_q && direct_first_q);

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({joined_valid, tail_valid_q, direct_valid_q}));

  a_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_valid && first_q |-> rx_beat.keep == '1 || rx_beat.keep[HalfKeepW-1:0] == '0 || rx_beat.last);

  a_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !first_q && !rx_beat.last |-> rx_beat.keep == '1);

  // The select stage has stopped reloading whenever the low stage loads
  a_select_held :
  assert property (@(posedge clk) disable iff (!rst_n) low_load |-> joined_next || $past(rx_valid && first_q));

  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_beat.last |-> out_beat.keep == '1);
`endif

endmodule
