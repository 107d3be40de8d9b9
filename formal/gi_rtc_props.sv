// Checks of the correction pipeline at its ports, bound into gi_rtc in simulation and
// instantiated by the formal harness

module gi_rtc_props
  import gi_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic        [NumPorts-1:0] req_valid,
  input gi_rtc_req_t [NumPorts-1:0] req,
  input logic        [NumPorts-1:0] req_grant,
  input logic                       rsp_valid,
  input gi_rtc_rsp_t                rsp
);

  localparam int unsigned WaitW = 4;

  typedef struct packed {
    logic valid;
    logic [PortW-1:0] port;
    gi_rtc_kind_e kind;
  } grant_t;

  // Cycles each request has waited, held at the top
  logic [NumPorts-1:0][WaitW-1:0] waited;
  logic [NumPorts-1:0] waiting;

  for (genvar port = 0; port < NumPorts; port++) begin : g_wait
    assign waiting[port] = waited[port] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited[port] <= '0;
      end else if (!req_valid[port] || req_grant[port]) begin
        waited[port] <= '0;
      end else if (waited[port] != '1) begin
        waited[port] <= waited[port] + WaitW'(1);
      end
    end
  end

  // Grants in flight, the oldest at the top
  grant_t grant_now;
  grant_t [RtcLatency-1:0] granted;
  grant_t expected;

  always_comb begin
    grant_now = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (req_grant[port]) begin
        grant_now = '{valid: 1'b1, port: PortW'(port), kind: req[port].kind};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted <= '0;
    end else begin
      granted <= {granted[RtcLatency-2:0], grant_now};
    end
  end

  assign expected = granted[RtcLatency-1];

`ifdef FORMAL
  for (genvar port = 0; port < NumPorts; port++) begin : g_wait_check
    a_granted_in_time :
    assert property (@(posedge clk) !rst_n || !req_valid[port] || req_grant[port]
                                    || 32'(waited[port]) < ArbWaitMax);
  end

  a_result_when_due :
  assert property (@(posedge clk) !rst_n || rsp_valid == expected.valid);

  a_result_owner :
  assert property (@(posedge clk) !rst_n || !rsp_valid || (rsp.port == expected.port && rsp.kind == expected.kind));

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (req_grant[0] && 32'(waited[0]) == ArbWaitMax);
      cover (req_grant[NumPorts-1] && 32'(waited[NumPorts-1]) == ArbWaitMax);
      cover (rsp_valid && rsp.port == PortW'(NumPorts - 1) && rsp.kind == RtcTurnaround);
      cover (&req_valid && rsp_valid && granted[RtcLatency-2].valid);
    end
  end
`else
  for (genvar port = 0; port < NumPorts; port++) begin : g_wait_check
    a_granted_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[port] && !$past(req_valid[port] && !req_grant[port]) |-> ##[0:ArbWaitMax] req_grant[port]);
  end

  a_result_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_now.valid |-> ##RtcLatency rsp_valid && rsp.port == $past(grant_now.port, RtcLatency)
                                   && rsp.kind == $past(grant_now.kind, RtcLatency));

  a_result_granted :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(grant_now.valid, RtcLatency));

  c_longest_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |(req_grant & waiting));
`endif

endmodule
