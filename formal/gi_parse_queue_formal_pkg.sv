// Reduced record and tracker answer types for the ingress queue proof

package gi_parse_queue_formal_pkg;

  import gi_pkg::*;

  // The port field carries the frame's marker, because a cut frame's record keeps only that field
  typedef struct packed {
    gi_class_e cls;
    logic [0:0] port;
    gi_action_e action;
    logic handle_valid;
    logic [0:0] handle;
  } formal_rec_t;

  typedef struct packed {
    logic handle_valid;
    logic [0:0] handle;
  } formal_answer_t;

  // Beat data as the harness drives it
  localparam int unsigned MarkerBit = 0;
  localparam int unsigned TrackedBit = 1;
  localparam int unsigned LaterBit = 2;
  localparam int unsigned PositionLow = 3;
  localparam int unsigned PositionW = 3;

endpackage
