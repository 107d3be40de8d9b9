// Interrupt status, enable and request line. The clock sets its bits directly. The counter
// events arrive as the counters registered them, so that a bit and its counter change in the
// same cycle. A set wins over a write-one-to-clear of the same bit.

module gi_regs_irq
  import gi_pkg::*;
#(
  parameter int unsigned RegW = 32
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          pps,
  input  logic [1:0]                    capture_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the error and update events raise interrupts, the others only count
  input  gi_parse_cnt_t [NumPorts-1:0]  parse_event,
  input  gi_egress_cnt_t [NumPorts-1:0] egress_event,
  input  gi_patch_cnt_t [NumPorts-1:0]  patch_event,
  input  gi_pdly_cnt_t [NumPorts-1:0]   pdly_event,
  input  gi_trk_cnt_t                   trk_event,
  input  gi_servo_cnt_t                 servo_event,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          status_write,
  input  logic                          enable_write,
  input  logic [RegW-1:0]               data,
  output logic [RegW-1:0]               status,
  output logic [RegW-1:0]               enable,
  output logic                          irq
);

  // Bit positions
  localparam int unsigned IntPps = 0;
  localparam int unsigned IntCapture = 1;
  localparam int unsigned IntServoSample = 4;
  localparam int unsigned IntServoOutlier = 5;
  localparam int unsigned IntServoStep = 6;
  localparam int unsigned IntServoClamped = 7;
  localparam int unsigned IntTrkRefused = 8;
  localparam int unsigned IntTrkAmbiguous = 9;
  localparam int unsigned IntTrkAged = 10;
  localparam int unsigned IntTrkStale = 11;
  localparam int unsigned IntRxError = 12;
  localparam int unsigned IntTxError = 13;
  localparam int unsigned IntEvtOverflow = 14;
  localparam int unsigned IntPdlyUpdate = 16;
  localparam int unsigned IntPdlyTimeout = 24;

  function automatic logic [RegW-1:0] field_mask(input int unsigned lsb, input int unsigned width);
    logic [RegW-1:0] mask;
    mask = '0;
    for (int i = 0; i < width; i++) begin
      mask[lsb+i] = 1'b1;
    end
    return mask;
  endfunction

  // Bits in use
  localparam logic [RegW-1:0] ClockMask = field_mask(IntPps, IntCapture + 2);
  localparam logic [RegW-1:0] UnitMask = field_mask(IntServoSample, IntEvtOverflow + 1 - IntServoSample);
  localparam logic [RegW-1:0] PortMask = field_mask(IntPdlyUpdate, 2 * NumPorts);
  localparam logic [RegW-1:0] IntMask = ClockMask | UnitMask | PortMask;

  logic [RegW-1:0] event_set;
  logic [RegW-1:0] clock_set;
  logic [RegW-1:0] set;
  logic [RegW-1:0] cleared;

  // Counter events
  always_comb begin
    event_set                  = '0;
    event_set[IntServoSample]  = servo_event.sample;
    event_set[IntServoOutlier] = servo_event.outlier;
    event_set[IntServoStep]    = servo_event.step;
    event_set[IntServoClamped] = servo_event.clamped;
    event_set[IntTrkRefused]   = trk_event.refused_full || trk_event.refused_collision;
    event_set[IntTrkAmbiguous] = trk_event.ambiguous;
    event_set[IntTrkAged]      = trk_event.aged;
    event_set[IntTrkStale]     = (trk_event.stale != '0);
    event_set[IntEvtOverflow]  = (servo_event.evt_overflow != '0);

    for (int p = 0; p < NumPorts; p++) begin
      event_set[IntRxError] |= parse_event[p].truncated || parse_event[p].malformed || parse_event[p].mac_error
                             || parse_event[p].fcs_error || parse_event[p].overflow || parse_event[p].stamp_missing;
      event_set[IntTxError] |= egress_event[p].fabric_underrun || egress_event[p].header_mismatch
                             || egress_event[p].metadata_missing || patch_event[p].poisoned || patch_event[p].saturated
                             || egress_event[p].follow_up_dropped;
      event_set[IntEvtOverflow] |= pdly_event[p].evt_overflow;
      event_set[IntPdlyUpdate+p]  = pdly_event[p].exchange_done;
      event_set[IntPdlyTimeout+p] = pdly_event[p].timeout;
    end
  end

  // Clock events
  always_comb begin
    clock_set                = '0;
    clock_set[IntPps]        = pps;
    clock_set[IntCapture+:2] = capture_valid;
  end

  assign set = clock_set | event_set;
  assign cleared = status_write ? data : '0;

  // Status, enable and request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= (status & ~cleared) | set;
      if (enable_write) begin
        enable <= data & IntMask;
      end
      irq <= |(status & enable);
    end
  end

`ifndef SYNTHESIS
  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  a_unused_bits :
  assert property (@(posedge clk) disable iff (!rst_n) ((status | enable) & ~IntMask) == '0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(status_write && enable_write));

  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (status & $past(set)) == $past(set));

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (status & $past(cleared & ~set)) == '0);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> irq == |($past(status & enable)));
`endif

endmodule
