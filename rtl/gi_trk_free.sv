// Free entry finder of the tracker. A two-stage priority encoder over the free bitmap keeps a
// few free entries reserved in a small FIFO, so an allocation takes its head without a search.

module gi_trk_free
  import gi_pkg::*;
#(
  parameter  int unsigned Entries = 256,
  parameter  int unsigned Depth   = 4,
  localparam int unsigned IndexW  = $clog2(Entries),
  localparam int unsigned CountW  = $clog2(Depth + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [Entries-1:0] live,
  input  logic               take,
  output logic               available,
  output logic [IndexW-1:0]  index,
  output logic [CountW-1:0]  count
);

  localparam int unsigned PositionW = (IndexW + 1) / 2;
  localparam int unsigned GroupSize = 1 << PositionW;
  localparam int unsigned Groups = Entries / GroupSize;
  localparam int unsigned GroupW = IndexW - PositionW;

  logic [Entries-1:0] reserved;
  logic [Groups-1:0][GroupSize-1:0] open;
  logic [Groups-1:0][GroupSize-1:0] lowest_q;

  assign open = ~live & ~reserved;

  // Stage 1: lowest open entry of every group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lowest_q <= '0;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        lowest_q[group] <= open[group] & ~(open[group] - GroupSize'(1));
      end
    end
  end

  // Stage 2: first group whose pick is still open. The pick of the cycle before is reserved
  // only now, so stage 1 may have chosen it again, and the recheck drops it.
  logic [Groups-1:0] still_open;
  logic [Groups-1:0] first_group;
  logic [GroupW-1:0] group_number;
  logic [GroupSize-1:0] group_pick;
  logic [OneHotW-1:0] group_pick_wide;
  logic [IndexW-1:0] pick;
  logic full;
  logic empty;
  logic push;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      still_open[group] = |(lowest_q[group] & open[group]);
    end
    first_group  = still_open & ~(still_open - Groups'(1));
    group_number = '0;
    group_pick   = '0;
    for (int group = 0; group < Groups; group++) begin
      if (first_group[group]) begin
        group_number = group_number | GroupW'(group);
        group_pick   = group_pick | lowest_q[group];
      end
    end
    group_pick_wide                = '0;
    group_pick_wide[GroupSize-1:0] = group_pick;
    pick                           = {group_number, PositionW'(onehot_index(group_pick_wide))};
  end

  assign push = |still_open && !full;

  gi_fifo #(
    .T    (logic [IndexW-1:0]),
    .Depth(Depth)
  ) u_fifo (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .wdata(pick),
    .full (full),
    .pop  (take),
    .rdata(index),
    .empty(empty),
    .count(count)
  );

  assign available = !empty;

  // Reservations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (push && pick == IndexW'(entry)) begin
          reserved[entry] <= 1'b1;
        end else if (take && index == IndexW'(entry)) begin
          reserved[entry] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Entries >= 4 && Entries == (1 << IndexW))
    else $fatal(1, "gi_trk_free needs a power of two of at least 4 entries");
  end

  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> available);

  a_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !live[pick] && !reserved[pick]);

  a_head_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) available |-> reserved[index] && !live[index]);

  a_reserved_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(reserved) == 32'(count));
`endif

endmodule
