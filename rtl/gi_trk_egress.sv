// Egress side of the tracker. The operations of all ports are registered, checked against the
// entries a cycle later in port order, and answered from the per-port residence banks. The entry
// state an operation needs is read when the operation arrives, and the update of that cycle is
// merged in from registered compares, so no operation reads the entry arrays through its index.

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

  // Changes that the update of this cycle makes to the entries
  input  logic                                allocate,
  input  logic  [ IndexW-1:0]                 allocate_index,
  input  logic                                found,
  input  logic  [ IndexW-1:0]                 found_index,
  input  logic  [  Ports:0]                   killed_valid_q,
  input  logic  [ IndexW-1:0]                 age_index,

  // Outcome of the operations registered in the cycle before
  output logic  [  Ports-1:0][  IndexW-1:0]   index,
  output logic  [  Ports-1:0][    GenW-1:0]   handle_gen,
  output logic  [  Ports-1:0][ Entries-1:0]   entry_select,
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
  localparam int unsigned LowW = IndexW / 2;
  localparam int unsigned HighW = IndexW - LowW;

  typedef logic [Ports-1:0] port_mask_t;
  typedef logic [IndexW-1:0] index_t;

  // Arriving operations. The generation before the handle's is formed beside the entry read, so
  // the renewal compare does not wait for an add behind the 256:1 mux.
  index_t [Ports-1:0] arriving_index;
  logic [Ports-1:0][GenW-1:0] arriving_previous_gen;
  port_mask_t arriving_in_range;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      arriving_index[port]        = egr[port].handle.index[IndexW-1:0];
      arriving_previous_gen[port] = egr[port].handle.gen - GenW'(1);
    end
  end

  // A handle type wider than the table, as in a reduced build, can name no entry above it
  if (HandleIndexW > IndexW) begin : g_wide_handle
    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign arriving_in_range[port] = egr[port].handle.index[HandleIndexW-1:IndexW] == '0;
    end
  end else begin : g_exact_handle
    assign arriving_in_range = '1;
  end

  // Operations, registered with their pairwise handle compares, the compare with the entry of
  // the request that reaches the update beside them, and the entry decoded in two halves
  logic [Ports-1:0] egr_valid_q;
  egr_t [Ports-1:0] egr_q;
  port_mask_t [Ports-1:0] same_handle_q;
  port_mask_t on_request_q;
  logic [Ports-1:0][2**LowW-1:0] low_q;
  logic [Ports-1:0][2**HighW-1:0] high_q;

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
      on_request_q[port] <= arriving_index[port] == request_index;
      for (int earlier = 0; earlier < Ports; earlier++) begin
        same_handle_q[port][earlier] <= (earlier < port) && egr_valid[earlier] && egr_valid[port]
                                     && egr[earlier].handle == egr[port].handle;
      end
      for (int value = 0; value < 2 ** LowW; value++) begin
        low_q[port][value] <= arriving_index[port][LowW-1:0] == LowW'(value);
      end
      for (int value = 0; value < 2 ** HighW; value++) begin
        high_q[port][value] <= arriving_index[port][IndexW-1:LowW] == HighW'(value);
      end
    end
  end

  assign on_request = on_request_q;

  // One process builds the whole decode, so a simulator wakes its readers once per change
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      index[port] = egr_q[port].handle.index[IndexW-1:0];
      handle_gen[port] = egr_q[port].handle.gen;
      for (int entry = 0; entry < Entries; entry++) begin
        entry_select[port][entry] = high_q[port][entry>>LowW] && low_q[port][entry%(2**LowW)];
      end
    end
  end

  // Entry state read on arrival. The update of the same cycle is merged in a cycle later from
  // what it changed: the entry it allocated, the entry a lookup found, the entries it freed, and
  // the marks of the operations it applied, each compared with the arriving entry now.
  port_mask_t live_q;
  port_mask_t renewed_live_q;
  port_mask_t matched_q;
  port_mask_t [Ports-1:0] done_q;
  port_mask_t stamped_q;
  port_mask_t slot_read_q;
  port_mask_t [Ports-1:0] same_entry_q;
  port_mask_t on_allocate_q;
  port_mask_t on_found_q;
  port_mask_t on_age_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      live_q[port] <= arriving_in_range[port] && live[arriving_index[port]]
                   && generation[arriving_index[port]] == egr[port].handle.gen;
      renewed_live_q[port] <= arriving_in_range[port]
                           && generation[arriving_index[port]] == arriving_previous_gen[port];
      matched_q[port] <= matched[arriving_index[port]];
      done_q[port] <= port_done[arriving_index[port]];
      stamped_q[port] <= slot_stamped[arriving_index[port]][port];
      slot_read_q[port] <= slot_read[arriving_index[port]][port];
      on_found_q[port] <= arriving_index[port] == found_index;
      on_age_q[port] <= arriving_index[port] == age_index;
      for (int other = 0; other < Ports; other++) begin
        same_entry_q[port][other] <= arriving_index[port] == index[other];
      end
    end
  end

  logic found_q;
  port_mask_t finish_q;
  port_mask_t stamp_q;
  port_mask_t read_q;

  // The allocation of this cycle is compared with the arriving entries now, because it is
  // decided late and the retirement of the next cycle depends on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_allocate_q <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        on_allocate_q[port] <= allocate && arriving_index[port] == allocate_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q  <= 1'b0;
      finish_q <= '0;
      stamp_q  <= '0;
      read_q   <= '0;
    end else begin
      found_q  <= found;
      finish_q <= finish;
      stamp_q  <= stamp;
      read_q   <= read;
    end
  end

  // Entry state as the operations see it, after the last update
  port_mask_t renewed;
  port_mask_t killed;
  port_mask_t handle_live;
  port_mask_t entry_matched;
  port_mask_t [Ports-1:0] done_merged;
  port_mask_t [Ports-1:0] entry_done;
  port_mask_t entry_stamped;
  port_mask_t entry_read;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      renewed[port] = on_allocate_q[port];
      killed[port] = |({on_age_q[port], same_entry_q[port]} & killed_valid_q);
      handle_live[port] = renewed[port] ? renewed_live_q[port] : live_q[port] && !killed[port];
      entry_matched[port] = !renewed[port] && (matched_q[port] || (found_q && on_found_q[port]));
      done_merged[port] = done_q[port] | (same_entry_q[port] & finish_q);
      entry_done[port] = renewed[port] ? '0 : done_merged[port];
      entry_stamped[port] = !renewed[port] && (stamped_q[port] || (same_entry_q[port][port] && stamp_q[port]));
      entry_read[port] = !renewed[port] && (slot_read_q[port] || (same_entry_q[port][port] && read_q[port]));
    end
  end

  // Port order. A port sees the done marks of the lower ports on the same handle, and a handle
  // that a lower port retires is stale for it.
  port_mask_t finishing;
  port_mask_t covered;
  port_mask_t may_retire;
  port_mask_t retired_before;
  port_mask_t effective;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_mask_t done_before;

      finishing[port] = egr_valid_q[port] && (egr_q[port].op == TrkEgrRead || egr_q[port].op == TrkEgrRelease);

      done_before = '0;
      for (int earlier = 0; earlier < port; earlier++) begin
        done_before[earlier] = same_handle_q[port][earlier] && finishing[earlier];
      end
      covered[port] = ((done_merged[port] | done_before | port_mask_t'(1 << port)) & egr_q[port].dest_mask)
                   == egr_q[port].dest_mask;

      // A renewed entry is never matched, so the renewal only masks the retirement at the end
      may_retire[port] = finishing[port] && live_q[port] && !killed[port]
                      && (matched_q[port] || (found_q && on_found_q[port])) && covered[port] && !renewed[port];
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
      read_hit[port] = read[port] && entry_stamped[port] && !entry_read[port];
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

    // The state merged from the last update is the state the entries hold now
    a_state_merged :
    assert property (@(posedge clk) disable iff (!rst_n)
      handle_live[port] == (32'(index[port]) == 32'(egr_q[port].handle.index) && live[index[port]]
                            && generation[index[port]] == egr_q[port].handle.gen)
      && entry_matched[port] == matched[index[port]] && entry_done[port] == port_done[index[port]]
      && entry_stamped[port] == slot_stamped[index[port]][port] && entry_read[port] == slot_read[index[port]][port]);

    a_entry_select :
    assert property (@(posedge clk) disable iff (!rst_n) entry_select[port] == Entries'(1) << index[port]);

    a_one_retire_per_handle :
    assert property (@(posedge clk) disable iff (!rst_n) retire[port] |-> (same_handle_q[port] & retire) == '0);

    // The tracker takes the generation of a retiring entry from its handle
    a_retire_generation :
    assert property (@(posedge clk) disable iff (!rst_n) retire[port] |-> handle_gen[port] == generation[index[port]]);
  end

  initial begin
    assert (TrkReadLatency == 2 && HandleIndexW >= IndexW && $bits(egr[0].dest_mask) == Ports)
    else $fatal(1, "gi_trk_egress: handle, mask or read latency do not fit the parameters");
  end
`endif

endmodule
