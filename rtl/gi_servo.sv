// Servo. Placeholder with the final ports until the unit is built.

module gi_servo
  import gi_pkg::*;
#(
  parameter type evt_t = gi_evt_rec_t
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  gi_cfg_t               cfg,

  // Event records of every port
  input  logic [NumPorts-1:0]   evt_valid,
  input  evt_t [NumPorts-1:0]   evt,
  input  logic [EpochW-1:0]     epoch,

  output gi_servo_step_t        step,
  output gi_servo_status_t      status,
  output gi_servo_cnt_t         cnt
);

  assign step = '0;
  assign status = '0;
  assign cnt = '0;

endmodule
