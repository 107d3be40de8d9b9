// Reduced tracker types for the formal proof

package gi_trk_formal_pkg;

  import gi_pkg::*;

  localparam int unsigned FormalEntries = 4;
  localparam int unsigned FormalPorts = 2;
  localparam int unsigned FormalHashW = 2;

  typedef struct packed {
    logic kind;
    logic [0:0] domain_num;
    logic [0:0] port;
    logic [3:0] src_port_id;
    logic [0:0] seq_id;
  } formal_key_t;

  typedef struct packed {
    gi_trk_op_e  op;
    formal_key_t key;
  } formal_req_t;

  typedef struct packed {
    logic [1:0] gen;
    logic [1:0] index;
  } formal_handle_t;

  typedef struct packed {
    logic handle_valid;
    formal_handle_t handle;
  } formal_rsp_t;

  typedef struct packed {
    gi_trk_egr_op_e op;
    formal_handle_t handle;
    logic [FormalPorts-1:0] dest_mask;
    logic [0:0] residence;
  } formal_egr_t;

  typedef struct packed {
    logic hit;
    logic [0:0] residence;
  } formal_slot_t;

endpackage
