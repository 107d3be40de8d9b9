// Formal harness of the correction pipeline

module gi_rtc_formal
  import gi_pkg::*;
(
  input logic                       clk,
  input logic        [NumPorts-1:0] req_valid,
  input gi_rtc_req_t [NumPorts-1:0] req
);

  logic rst_n;
  logic [NumPorts-1:0] req_grant;
  logic rsp_valid;
  gi_rtc_rsp_t rsp;

  gi_rtc u_rtc (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req      (req),
    .req_grant(req_grant),
    .rsp_valid(rsp_valid),
    .rsp      (rsp)
  );

  gi_rtc_props u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req      (req),
    .req_grant(req_grant),
    .rsp_valid(rsp_valid),
    .rsp      (rsp)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // A request is held until it is granted
  logic [NumPorts-1:0] held_q;
  gi_rtc_req_t [NumPorts-1:0] req_q;

  always_ff @(posedge clk) begin
    held_q <= rst_n ? (req_valid & ~req_grant) : '0;
    req_q  <= req;
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    always_comb begin
      assume (!held_q[port] || (req_valid[port] && req[port] == req_q[port]));
    end
  end

endmodule
