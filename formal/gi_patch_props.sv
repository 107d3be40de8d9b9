// Checks of the rewriter at its ports, bound into gi_patch in simulation and instantiated by the
// formal harness. Every beat leaves PatchLatency cycles after it came, with its framing, and
// the beats of a frame that asks for no change leave exactly as they came.

module gi_patch_props
  import gi_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          in_valid,
  input gi_beat_t      in_beat,
  input logic          ctl_valid,
  input gi_patch_ctl_t ctl,
  input logic          mac_valid,
  input gi_beat_t      mac_beat
);

  // A frame passes untouched while every beat so far asked for no change
  logic frame_open;
  logic open_untouched;
  logic untouched;

  assign untouched = (frame_open ? open_untouched : 1'b1) && ctl.op == PatchPass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      open_untouched <= 1'b0;
    end else if (in_valid) begin
      frame_open <= !in_beat.last;
      open_untouched <= untouched;
    end
  end

  // Beats that came PatchLatency cycles back
  logic [PatchLatency-1:0] valid_line;
  logic [PatchLatency-1:0] untouched_line;
  gi_beat_t [PatchLatency-1:0] beat_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[PatchLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    untouched_line <= {untouched_line[PatchLatency-2:0], untouched};
    beat_line <= {beat_line[PatchLatency-2:0], in_beat};
  end

`ifdef FORMAL
  a_latency :
  assert property (@(posedge clk) !rst_n || mac_valid == valid_line[PatchLatency-1]);

  a_framing :
  assert property (@(posedge clk) !rst_n || !mac_valid || (mac_beat.last == beat_line[PatchLatency-1].last
                                  && mac_beat.keep == beat_line[PatchLatency-1].keep));

`ifndef GI_FORMAL_FRAMING_ONLY
  a_untouched :
  assert property (@(posedge clk) !rst_n || !mac_valid || !untouched_line[PatchLatency-1]
                                  || mac_beat.data == beat_line[PatchLatency-1].data);
`endif

  always_comb begin
    if (rst_n) begin
      cover (mac_valid && mac_beat.last && untouched_line[PatchLatency-1] && !frame_open && in_valid);
      cover (mac_valid && mac_beat.data != beat_line[PatchLatency-1].data);
    end
  end
`else
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##PatchLatency mac_valid);

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n) mac_valid |-> $past(in_valid, PatchLatency));

  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##PatchLatency mac_beat.last == $past(in_beat.last, PatchLatency)
                                && mac_beat.keep == $past(in_beat.keep, PatchLatency));

  a_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && untouched |-> ##PatchLatency mac_beat.data == $past(in_beat.data, PatchLatency));
`endif

endmodule
