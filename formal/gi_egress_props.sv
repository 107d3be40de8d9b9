// Checks of one egress port at the ports of gi_egress, bound into it in simulation and
// instantiated by the formal harness. A beat handed to the rewriter in cycle t reaches the MAC
// PatchLatency cycles later, so it must use the slot granted in cycle t + PatchLatency - RL. The
// formal harness numbers every fabric beat in its data, so that the beats can be counted off
// in order.

module gi_egress_props
  import gi_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input logic     mac_ready,
  input logic     fab_valid,
  input gi_beat_t fab_beat,
  input logic     fab_ready,
  input logic     dl_valid,
  input gi_beat_t dl_beat
);

  localparam int unsigned SlotDelay = TxReadyLatency - PatchLatency;

  // Slots granted, seen where the rewriter takes its beats
  logic [SlotDelay-1:0] grant_line;
  logic granted;
  logic open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_line <= '0;
      open <= 1'b0;
    end else begin
      grant_line <= {grant_line[SlotDelay-2:0], mac_ready};
      if (dl_valid) begin
        open <= !dl_beat.last;
      end
    end
  end

  assign granted = grant_line[SlotDelay-1];

`ifdef FORMAL
  localparam int unsigned SequenceW = 8;

  // Beats handed on, counted off against the numbers of the fabric beats
  logic [SequenceW-1:0] sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (dl_valid) begin
      sent <= sent + 1'b1;
    end
  end

  a_beat_in_slot :
  assert property (@(posedge clk) !rst_n || !dl_valid || granted);

  a_frame_fills_slots :
  assert property (@(posedge clk) !rst_n || !open || !granted || dl_valid);

`ifndef GI_FORMAL_SLOTS_ONLY
  a_beat_in_order :
  assert property (@(posedge clk) !rst_n || !dl_valid || (dl_beat.data[SequenceW-1:0] == sent
                                  && dl_beat.last == dl_beat.data[SequenceW]
                                  && dl_beat.keep == dl_beat.data[SequenceW+8+:KeepW]));
`endif

  always_comb begin
    if (rst_n) begin
      cover (dl_valid && dl_beat.last && sent > 8'd2);
      cover (dl_valid && open && !grant_line[SlotDelay-2]);
      cover (dl_valid && !dl_beat.last && sent > 8'd3);
    end
  end
`else
  a_beat_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |-> granted);

`ifndef GI_ALLOW_UNDERRUN
  a_frame_fills_slots :
  assert property (@(posedge clk) disable iff (!rst_n) open && granted |-> dl_valid);
`endif
`endif

endmodule
