// Proof harness of the egress launch for two mutant rows. With WireStart clear it shows that
// nothing starts or is sent before the first beat taken after reset (M035). With it set, and full
// beats up to the last one, no start of frame sees a negative wire time (M033).

module launch_harness
  import gi_pkg::*;
#(
  parameter bit WireStart = 1'b0
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   link_up,
  input logic [FrtW-1:0]        frt_lead,
  input logic [CalW-1:0]        tx_latency,
  input logic                   fab_valid,
  input gi_beat_t               fab_beat,
  input logic                   fab_meta_valid,
  input logic                   gen_valid,
  input gi_beat_t               gen_beat,
  input logic                   leave_allowed,
  input logic                   leave_drop,
  input logic                   request_pending,
  input gi_rtc_req_t            request_fields,
  input logic                   mac_ready,
  input logic [SubnsW-1:0]      mac_slot_subns,
  input logic                   rtc_grant
);

  logic take;
  logic take_first;
  logic start;
  logic launch;
  logic underrun;

  gi_egress_launch u_launch (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .frt_lead       (frt_lead),
    .tx_latency     (tx_latency),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_meta_valid (fab_meta_valid),
    .fab_ready      (),
    .gen_valid      (gen_valid),
    .gen_beat       (gen_beat),
    .gen_ready      (),
    .take           (take),
    .take_beat      (),
    .take_first     (take_first),
    .take_gen       (),
    .take_tag       (),
    .frame_tag      (),
    .source_gap     (),
    .leave_allowed  (leave_allowed),
    .leave_drop     (leave_drop),
    .request_pending(request_pending),
    .request_fields (request_fields),
    .hold_first     (),
    .start          (start),
    .discard        (),
    .drop           (),
    .underrun       (underrun),
    .egress_stamp   (),
    .launch         (launch),
    .launch_beat    (),
    .launch_fcs_mask(),
    .launch_fcs_lane(),
    .mac_ready      (mac_ready),
    .mac_slot_subns (mac_slot_subns),
    .rtc_req_valid  (),
    .rtc_req        (),
    .rtc_grant      (rtc_grant)
  );

  // Reset at the start
  logic started;

  reset_start u_reset_start (
    .clk        (clk),
    .rst_n      (rst_n),
    .started    (started),
    .since_reset()
  );

  if (WireStart) begin : g_wire_start
    function automatic logic legal(input gi_beat_t beat);
      return beat.last || (beat.keep == '1);
    endfunction

    // Beats as the fabric and the generator send them
    always_comb begin
      if (fab_valid) begin
        assume (legal(fab_beat));
      end
      if (gen_valid) begin
        assume (legal(gen_beat));
      end
    end

    // Beats in the look-ahead queue, the read in flight and the output stage
    localparam int unsigned Depth = 16;
    localparam int MaxWireNet = (KeepW + WireGapBytes) * WireByteTime;

    logic [4:0] ram_count;
    logic [1:0] stage_count;
    logic [3:0] rd_ptr;
    logic [3:0] wr_ptr;
    logic read_pending;

    assign ram_count    = u_launch.u_ahead.g_ram.ram_count;
    assign stage_count  = u_launch.u_ahead.g_ram.stage_count;
    assign rd_ptr       = u_launch.u_ahead.g_ram.rd_ptr;
    assign wr_ptr       = u_launch.u_ahead.g_ram.wr_ptr;
    assign read_pending = u_launch.u_ahead.g_ram.read_pending;

    always_comb begin
      if (started && rst_n) begin
        assert (!(u_launch.fab_ready && u_launch.gen_ready));
        assert (32'(u_launch.u_ahead.count) == 32'(ram_count) + 32'(stage_count) + 32'(read_pending));
        assert (32'(u_launch.u_ahead.count) <= Depth);
        assert (stage_count <= 2'd2);
        assert (ram_count == '0 || 32'(stage_count) + 32'(read_pending) == 2);
        assert (4'(wr_ptr - rd_ptr) == 4'(ram_count));
        assert (!read_pending || legal(u_launch.u_ahead.g_ram.ram_rdata));
        assert (stage_count == '0 || legal(u_launch.u_ahead.g_ram.stage[0]));
        assert (stage_count < 2'd2 || legal(u_launch.u_ahead.g_ram.stage[1]));
        assert (!u_launch.hold_valid || (u_launch.hold_wire_net >= 0 && u_launch.hold_wire_net <= MaxWireNet));
        assert (!start || $signed(u_launch.slot_time) + u_launch.hold_wire_net >= 0);
      end
    end

    for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
      always_comb begin
        if (started && rst_n && 5'(4'(slot - rd_ptr)) < ram_count) begin
          assert (legal(u_launch.u_ahead.g_ram.u_ram.g_flops.mem[slot]));
        end
      end
    end
  end else begin : g_first_take
    logic taken;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken <= 1'b0;
      end else if (take) begin
        taken <= 1'b1;
      end
    end

    always_comb begin
      if (started && rst_n && !taken) begin
        assert (!start && !launch && !u_launch.sending);
        assert (!u_launch.hold_valid && u_launch.ahead_empty);
        assert (take_first);
        assert (!underrun);
      end
    end
  end

endmodule
