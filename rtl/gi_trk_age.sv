// Aging sweep of the tracker. Every entry is visited once a tick, and a small RAM counts the
// visits since its allocation, so an entry whose count has reached the limit is reported.

module gi_trk_age #(
  parameter int unsigned Entries = 256,
  parameter int unsigned TickCycles = 256,
  parameter int unsigned CountW = 16,
  parameter int unsigned LimitW = 16,
  localparam int unsigned IndexW = $clog2(Entries)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic [LimitW-1:0] limit,
  input  logic [Entries-1:0] allocated,
  output logic              expired,
  output logic [IndexW-1:0] expired_index
);

  localparam int unsigned TickW = $clog2(TickCycles);
  localparam int unsigned CompareW = (CountW > LimitW) ? CountW : LimitW;

  logic [TickW-1:0] tick_cycle;
  logic visit;
  logic visit_q;
  logic [IndexW-1:0] visit_index_q;

  // Sweep position
  assign visit = 32'(tick_cycle) < Entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_cycle <= '0;
      visit_q    <= 1'b0;
    end else begin
      tick_cycle <= (32'(tick_cycle) == TickCycles - 1) ? '0 : tick_cycle + TickW'(1);
      visit_q    <= visit;
    end
  end

  always_ff @(posedge clk) begin
    visit_index_q <= tick_cycle[IndexW-1:0];
  end

  // Visit counts. A new entry reads as zero until its first visit, because its RAM word still
  // holds the count of the entry before it.
  logic [Entries-1:0] fresh;
  logic [ CountW-1:0] stored;
  logic [ CountW-1:0] visits;
  logic [ CountW-1:0] visits_next;

  assign visits      = fresh[visit_index_q] ? '0 : stored;
  assign visits_next = (&visits) ? visits : visits + CountW'(1);

  gi_ram_1r1w #(
    .T    (logic [CountW-1:0]),
    .Depth(Entries)
  ) u_count (
    .clk  (clk),
    .we   (visit_q),
    .waddr(visit_index_q),
    .wdata(visits_next),
    .raddr(tick_cycle[IndexW-1:0]),
    .rdata(stored)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (allocated[entry]) begin
          fresh[entry] <= 1'b1;
        end else if (visit_q && visit_index_q == IndexW'(entry)) begin
          fresh[entry] <= 1'b0;
        end
      end
    end
  end

  logic [CompareW-1:0] visits_wide;
  logic [CompareW-1:0] limit_wide;

  assign visits_wide   = visits;
  assign limit_wide    = limit;
  assign expired       = visit_q && (limit != '0) && (visits_wide >= limit_wide);
  assign expired_index = visit_index_q;

`ifndef SYNTHESIS
  initial begin
    assert (TickCycles >= Entries && Entries >= 2)
    else $fatal(1, "gi_trk_age needs a tick of at least one cycle per entry");
  end

  // The read of the next entry never meets the write back of the one visited
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n) visit_q |-> visit_index_q != tick_cycle[IndexW-1:0]);
`endif

endmodule
