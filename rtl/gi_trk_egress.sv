// Egress side of the tracker. The operations of all ports are registered, checked against the
// entries a cycle later in port order, and answered from the per-port residence banks.

module gi_trk_egress
  import gi_pkg::*;
#(
  parameter type egr_t = gi_trk_egr_t,
  parameter type slot_t = gi_trk_slot_t,
  parameter int unsigned Entries = TrkEntries,
  parameter int unsigned Ports = NumPorts,
  parameter int unsigned GenW = TrkGenW,
  localparam int unsigned IndexW = $clog2(Entries)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Operations and read answers
  input  logic  [  Ports-1:0]                 egr_valid,
  input  egr_t  [  Ports-1:0]                 egr,
  output logic  [  Ports-1:0]                 slot_valid,
  output slot_t [  Ports-1:0]                 slot,

  // Entry state, and the entry of the request that takes effect in this cycle
  input  logic  [Entries-1:0]                 live,
  input  logic  [Entries-1:0][    GenW-1:0]   generation,
  input  logic  [Entries-1:0]                 matched,
  input  logic  [Entries-1:0][   Ports-1:0]   port_done,
  input  logic  [Entries-1:0][   Ports-1:0]   slot_stamped,
  input  logic  [Entries-1:0][   Ports-1:0]   slot_read,
  input  logic  [ IndexW-1:0]                 request_index,

  // Outcome of the operations registered in the cycle before
  output logic  [  Ports-1:0][  IndexW-1:0]   index,
  output logic  [  Ports-1:0]                 stamp,
  output logic  [  Ports-1:0]                 read,
  output logic  [  Ports-1:0]                 finish,
  output logic  [  Ports-1:0]                 stale,
  output logic  [  Ports-1:0]                 retire,
  output logic  [  Ports-1:0]                 read_hit,
  output logic  [  Ports-1:0]                 on_request
);

  localparam int unsigned HandleIndexW = $bits(egr[0].handle.index);
  localparam int unsigned ResidenceW = $bits(egr[0].residence);

  typedef logic [Ports-1:0] port_mask_t;

  // Operations, registered with their pairwise handle compares and the compare with the entry
  // of the request that reaches the update beside them
  logic [Ports-1:0] egr_valid_q;
  egr_t [Ports-1:0] egr_q;
  port_mask_t [Ports-1:0] same_handle_q;
  port_mask_t on_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_valid_q <= '0;
    end else begin
      egr_valid_q <= egr_valid;
    end
  end

  always_ff @(posedge clk) begin
    egr_q <= egr;
    for (int port = 0; port < Ports; port++) begin
      on_request_q[port] <= egr[port].handle.index[IndexW-1:0] == request_index;
      for (int earlier = 0; earlier < Ports; earlier++) begin
        same_handle_q[port][earlier] <= (earlier < port) && egr_valid[earlier] && egr_valid[port]
                                     && egr[earlier].handle == egr[port].handle;
      end
    end
  end

  assign on_request = on_request_q;

  // A handle type wider than the table, as in a reduced build, can name no entry above it
  port_mask_t in_range;

  if (HandleIndexW > IndexW) begin : g_wide_handle
    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign in_range[port] = egr_q[port].handle.index[HandleIndexW-1:IndexW] == '0;
    end
  end else begin : g_exact_handle
    assign in_range = '1;
  end

  // Port order. A port sees the done marks of the lower ports on the same handle, and a handle
  // that a lower port retires is stale for it.
  port_mask_t handle_live;
  port_mask_t finishing;
  port_mask_t covered;
  port_mask_t may_retire;
  port_mask_t retired_before;
  port_mask_t effective;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_mask_t done_before;

      index[port] = egr_q[port].handle.index[IndexW-1:0];
      handle_live[port] = in_range[port] && live[index[port]] && generation[index[port]] == egr_q[port].handle.gen;
      finishing[port] = egr_valid_q[port] && (egr_q[port].op == TrkEgrRead || egr_q[port].op == TrkEgrRelease);

      done_before = '0;
      for (int earlier = 0; earlier < port; earlier++) begin
        done_before[earlier] = same_handle_q[port][earlier] && finishing[earlier];
      end
      covered[port] = ((port_done[index[port]] | done_before | port_mask_t'(1 << port)) & egr_q[port].dest_mask)
                   == egr_q[port].dest_mask;
      may_retire[port] = finishing[port] && handle_live[port] && matched[index[port]] && covered[port];
    end

    for (int port = 0; port < Ports; port++) begin
      retired_before[port] = 1'b0;
      for (int earlier = 0; earlier < port; earlier++) begin
        retired_before[port] = retired_before[port] || (same_handle_q[port][earlier] && may_retire[earlier]);
      end
      effective[port] = egr_valid_q[port] && handle_live[port] && !retired_before[port];
      retire[port]    = may_retire[port] && !retired_before[port];
    end
  end

  assign stale  = egr_valid_q & ~effective;
  assign finish = effective & finishing;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      stamp[port]    = effective[port] && egr_q[port].op == TrkEgrStamp;
      read[port]     = effective[port] && egr_q[port].op == TrkEgrRead;
      read_hit[port] = read[port] && slot_stamped[index[port]][port] && !slot_read[index[port]][port];
    end
  end

  // Residence banks, one per port. A read is made whatever its handle, and only a hit is
  // answered with the residence.
  logic [Ports-1:0][ResidenceW-1:0] bank_rdata;
  port_mask_t read_hit_q;

  for (genvar port = 0; port < Ports; port++) begin : g_bank
    logic reading;

    assign reading = egr_valid_q[port] && egr_q[port].op == TrkEgrRead;

    gi_ram_1p #(
      .T    (logic [ResidenceW-1:0]),
      .Depth(Entries)
    ) u_bank (
      .clk  (clk),
      .en   (reading || stamp[port]),
      .we   (stamp[port]),
      .addr (index[port]),
      .wdata(egr_q[port].residence),
      .rdata(bank_rdata[port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[port] <= 1'b0;
        read_hit_q[port] <= 1'b0;
      end else begin
        slot_valid[port] <= reading;
        read_hit_q[port] <= read_hit[port];
      end
    end

    always_comb begin
      slot[port]           = '0;
      slot[port].hit       = read_hit_q[port];
      slot[port].residence = read_hit_q[port] ? bank_rdata[port] : '0;
    end
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < Ports; port++) begin : g_port_sva
    a_egress_op :
    assert property (@(posedge clk) disable iff (!rst_n)
      egr_valid[port] |-> egr[port].op inside {TrkEgrStamp, TrkEgrRead, TrkEgrRelease});

    a_slot_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      egr_valid[port] && egr[port].op == TrkEgrRead |-> ##TrkReadLatency slot_valid[port]);

    a_slot_asked :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[port] |-> $past(
        egr_valid[port] && egr[port].op == TrkEgrRead, TrkReadLatency
    ));

    a_slot_hit_live :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[port] && slot[port].hit |-> $past(read[port]));

    a_one_retire_per_handle :
    assert property (@(posedge clk) disable iff (!rst_n) retire[port] |-> (same_handle_q[port] & retire) == '0);
  end

  initial begin
    assert (TrkReadLatency == 2 && HandleIndexW >= IndexW && $bits(egr[0].dest_mask) == Ports)
    else $fatal(1, "gi_trk_egress: handle, mask or read latency do not fit the parameters");
  end
`endif

endmodule
