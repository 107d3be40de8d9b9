// Round-robin arbiter, one grant per cycle, combinational from req

module gi_rr_arb #(
  parameter int unsigned Width = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] req,
  output logic [Width-1:0] grant
);

  // Requests at or above the pointer win first; the mask holds ones from
  // the pointer upward.
  logic [Width-1:0] mask;
  logic [Width-1:0] masked_req;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  assign masked_req = req & mask;
  assign masked_grant = masked_req & ~(masked_req - Width'(1));
  assign plain_grant = req & ~(req - Width'(1));

  // No grant while the reset is held, so nothing is taken in by logic in reset
  assign grant = !rst_n ? '0 : (|masked_req) ? masked_grant : plain_grant;

  // Pointer moves past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (|req) begin
      mask <= ~((grant << 1) - Width'(1));
    end
  end

`ifndef SYNTHESIS
  // Requests may be held through a reset. The checks start one cycle after
  // the release, because the release edge still samples the reset cycle.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else begin
      checking <= 1'b1;
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) checking && |req |-> |grant);

  for (genvar index = 0; index < Width; index++) begin : g_fair
    a_served_within_round :
    assert property (@(posedge clk) disable iff (!rst_n)
      checking && req[index] |-> ##[0:Width-1] (grant[index] || !req[index]));
  end
`endif

endmodule
