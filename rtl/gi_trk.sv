// Two-step tracker. Placeholder with the final ports until the unit is built.

module gi_trk
  import gi_pkg::*;
#(
  parameter type req_t = gi_trk_req_t,
  parameter type rsp_t = gi_trk_rsp_t,
  parameter type egr_t = gi_trk_egr_t,
  parameter type slot_t = gi_trk_slot_t
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  gi_trk_cfg_t                 cfg,

  // Ingress requests, answered in order per port
  input  logic [NumPorts-1:0]         req_valid,
  input  req_t [NumPorts-1:0]         req,
  output logic [NumPorts-1:0]         req_ready,
  output logic [NumPorts-1:0]         rsp_valid,
  output rsp_t [NumPorts-1:0]         rsp,

  // Egress slot operations, the answer to a read TrkReadLatency cycles later
  input  logic [NumPorts-1:0]         egr_valid,
  input  egr_t [NumPorts-1:0]         egr,
  output logic [NumPorts-1:0]         slot_valid,
  output slot_t [NumPorts-1:0]        slot,

  output logic [TrkCountW-1:0]        live_count,
  output gi_trk_cnt_t                 cnt
);

  assign req_ready = '1;
  assign rsp_valid = '0;
  assign rsp = '0;
  assign slot_valid = '0;
  assign slot = '0;
  assign live_count = '0;
  assign cnt = '0;

endmodule
