// Event counters of the register block. Every counter saturates, any write to it clears it,
// and a clear that meets an increment leaves the increment. Events are registered once on
// the way in because they come from every unit of the engine, and the registered events
// also go to the interrupt bits.

module gi_regs_counters
  import gi_pkg::*;
#(
  parameter int unsigned AddrW = 12
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  gi_parse_cnt_t [NumPorts-1:0]  parse_cnt,
  input  gi_egress_cnt_t [NumPorts-1:0] egress_cnt,
  input  gi_patch_cnt_t [NumPorts-1:0]  patch_cnt,
  input  gi_pdly_cnt_t [NumPorts-1:0]   pdly_cnt,
  input  gi_trk_cnt_t                   trk_cnt,
  input  gi_servo_cnt_t                 servo_cnt,

  // Events as registered
  output gi_parse_cnt_t [NumPorts-1:0]  parse_event,
  output gi_egress_cnt_t [NumPorts-1:0] egress_event,
  output gi_patch_cnt_t [NumPorts-1:0]  patch_event,
  output gi_pdly_cnt_t [NumPorts-1:0]   pdly_event,
  output gi_trk_cnt_t                   trk_event,
  output gi_servo_cnt_t                 servo_event,

  // Register access, clear qualified by the block's own decode
  input  logic [AddrW-1:0]              addr,
  input  logic                          clear,
  output logic                          hit,
  output logic [31:0]                   read_data
);

  localparam int unsigned CounterW = 32;
  localparam int unsigned NumPortCounters = 24;
  localparam int unsigned NumGlobalCounters = 15;
  localparam int unsigned CounterIdxW = 5;

  localparam logic [AddrW-1:0] PortBase = AddrW'('h400);
  localparam logic [AddrW-1:0] PortMask = AddrW'('h3FF);
  localparam logic [AddrW-1:0] GlobalBase = AddrW'('h800);
  localparam logic [AddrW-1:0] GlobalMask = AddrW'('h07F);

  // Address decode
  logic aligned;
  logic port_hit;
  logic global_hit;
  logic [PortW-1:0] port_index;
  logic [CounterIdxW-1:0] index;

  assign aligned = (addr[1:0] == 2'b00);
  assign port_index = addr[9:7];
  assign index = addr[6:2];
  assign port_hit = aligned && ((addr & ~PortMask) == PortBase) && (32'(index) < NumPortCounters);
  assign global_hit = aligned && ((addr & ~GlobalMask) == GlobalBase) && (32'(index) < NumGlobalCounters);
  assign hit = port_hit || global_hit;

  function automatic logic [CounterW-1:0] advance(input logic [CounterW-1:0] value,
                                                  input logic [EventCountW-1:0] amount);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(amount);
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // Events in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_event  <= '0;
      egress_event <= '0;
      patch_event  <= '0;
      pdly_event   <= '0;
      trk_event    <= '0;
      servo_event  <= '0;
    end else begin
      parse_event  <= parse_cnt;
      egress_event <= egress_cnt;
      patch_event  <= patch_cnt;
      pdly_event   <= pdly_cnt;
      trk_event    <= trk_cnt;
      servo_event  <= servo_cnt;
    end
  end

  // Per-port events, in counter order
  logic [NumPortCounters-1:0] port_event[NumPorts];
  logic [CounterW-1:0] port_counter[NumPorts][NumPortCounters];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_event
    assign port_event[p] = {
      pdly_event[p].evt_overflow,
      pdly_event[p].discarded,
      pdly_event[p].timeout,
      pdly_event[p].exchange_done,
      pdly_event[p].resp_sent,
      pdly_event[p].req_sent,
      egress_event[p].follow_up_dropped,
      patch_event[p].saturated,
      patch_event[p].poisoned,
      patch_event[p].corrected,
      egress_event[p].two_step_unhandled,
      egress_event[p].metadata_missing,
      egress_event[p].header_mismatch,
      egress_event[p].fabric_underrun,
      egress_event[p].link_down_discard,
      egress_event[p].launched,
      parse_event[p].stamp_missing,
      parse_event[p].overflow,
      parse_event[p].unknown_domain,
      parse_event[p].fcs_error,
      parse_event[p].mac_error,
      parse_event[p].malformed,
      parse_event[p].truncated,
      parse_event[p].ptp_frame
    };
  end

  // Global events, some of them several in one cycle
  logic [EventCountW-1:0] global_amount[NumGlobalCounters];
  logic [CounterW-1:0] global_counter[NumGlobalCounters];

  assign global_amount[0]  = EventCountW'(trk_event.alloc);
  assign global_amount[1]  = EventCountW'(trk_event.refused_full);
  assign global_amount[2]  = EventCountW'(trk_event.refused_collision);
  assign global_amount[3]  = EventCountW'(trk_event.ambiguous);
  assign global_amount[4]  = EventCountW'(trk_event.lookup_hit);
  assign global_amount[5]  = EventCountW'(trk_event.lookup_miss);
  assign global_amount[6]  = trk_event.stale;
  assign global_amount[7]  = trk_event.retired;
  assign global_amount[8]  = EventCountW'(trk_event.aged);
  assign global_amount[9]  = EventCountW'(servo_event.sample);
  assign global_amount[10] = EventCountW'(servo_event.outlier);
  assign global_amount[11] = EventCountW'(servo_event.step);
  assign global_amount[12] = EventCountW'(servo_event.pair_discarded);
  assign global_amount[13] = EventCountW'(servo_event.clamped);
  assign global_amount[14] = servo_event.evt_overflow;

`ifndef SYNTHESIS
  // Counters that went down without a clear, one bit each. All 207 counters are checked in one
  // property, because the simulator spends its assertion time per property and cycle.
  logic [NumPorts-1:0][NumPortCounters-1:0] port_wrapped;
  logic [NumGlobalCounters-1:0] global_wrapped;
`endif

  // Per-port counters
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    for (genvar i = 0; i < NumPortCounters; i++) begin : g_counter
      logic clear_this;
      logic [CounterW-1:0] value;

      assign clear_this = clear && port_hit && (32'(port_index) == p) && (32'(index) == i);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value <= '0;
        end else if (clear_this) begin
          value <= CounterW'(port_event[p][i]);
        end else if (port_event[p][i]) begin
          value <= advance(value, EventCountW'(1));
        end
      end

      assign port_counter[p][i] = value;

`ifndef SYNTHESIS
      // Explicit flops instead of $past, which the simulator mixes up between generate instances
      logic [CounterW-1:0] previous;
      logic kept;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          previous <= '0;
          kept     <= 1'b0;
        end else begin
          previous <= value;
          kept     <= !clear_this;
        end
      end

      assign port_wrapped[p][i] = kept && (value < previous);
`endif
    end
  end

  // Global counters
  for (genvar i = 0; i < NumGlobalCounters; i++) begin : g_global
    logic clear_this;
    logic [CounterW-1:0] value;

    assign clear_this = clear && global_hit && (32'(index) == i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        value <= '0;
      end else if (clear_this) begin
        value <= CounterW'(global_amount[i]);
      end else if (global_amount[i] != '0) begin
        value <= advance(value, global_amount[i]);
      end
    end

    assign global_counter[i] = value;

`ifndef SYNTHESIS
    logic [CounterW-1:0] previous;
    logic kept;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        previous <= '0;
        kept     <= 1'b0;
      end else begin
        previous <= value;
        kept     <= !clear_this;
      end
    end

    assign global_wrapped[i] = kept && (value < previous);
`endif
  end

`ifndef SYNTHESIS
  a_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) port_wrapped == '0 && global_wrapped == '0);
`endif

  // Read
  always_comb begin
    read_data = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumPortCounters; i++) begin
        if (port_hit && (32'(port_index) == p) && (32'(index) == i)) begin
          read_data = port_counter[p][i];
        end
      end
    end
    for (int i = 0; i < NumGlobalCounters; i++) begin
      if (global_hit && (32'(index) == i)) begin
        read_data = global_counter[i];
      end
    end
  end

endmodule
