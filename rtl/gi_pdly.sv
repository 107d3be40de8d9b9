// Peer delay. Placeholder with the final ports until the unit is built.

module gi_pdly
  import gi_pkg::*;
#(
  parameter type evt_t = gi_evt_rec_t,
  parameter type beat_t = gi_beat_t
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  gi_cfg_t                           cfg,

  // Event records of every port
  input  logic [NumPorts-1:0]               evt_valid,
  input  evt_t [NumPorts-1:0]               evt,

  // Generated frames toward each egress port
  output logic [NumPorts-1:0]               gen_valid,
  output beat_t [NumPorts-1:0]              gen_beat,
  output gi_gen_meta_t [NumPorts-1:0]       gen_meta,
  input  logic [NumPorts-1:0]               gen_ready,
  input  logic [NumPorts-1:0]               stamp_report_valid,
  input  gi_stamp_report_t [NumPorts-1:0]   stamp_report,

  output gi_pdly_status_t [NumPorts-1:0]    status,
  output gi_pdly_cnt_t [NumPorts-1:0]       cnt
);

  assign gen_valid = '0;
  assign gen_beat = '0;
  assign gen_meta = '0;
  assign status = '0;
  assign cnt = '0;

endmodule
