module gi_rtc
  import gi_pkg::*;
#(
  parameter type req_t = gi_rtc_req_t,
  parameter type rsp_t = gi_rtc_rsp_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic [NumPorts-1:0] req_valid,
  input  req_t [NumPorts-1:0] req,
  output logic [NumPorts-1:0] req_grant,
  output logic                rsp_valid,
  output rsp_t                rsp
);
endmodule
