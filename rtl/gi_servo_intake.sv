// Sync and Follow_Up pairing of one domain. We take the domain's records from its upstream port
// in the cycle they are valid, hold the last two-step Sync, and queue each finished pair for the
// servo's engine. A pair that finds the queue full is lost and counted.

module gi_servo_intake
  import gi_pkg::*;
  import gi_servo_pkg::*;
#(
  parameter int unsigned DomainIndex = 0,
  parameter type evt_t = gi_evt_rec_t,
  parameter type pair_t = gi_servo_pair_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  gi_domain_cfg_t      domain_cfg,
  input  logic [NumPorts-1:0] evt_valid,
  input  evt_t [NumPorts-1:0] evt,
  output logic                pair_valid,
  output pair_t               pair,
  input  logic                pair_pop,
  output logic                lost
);

  typedef struct packed {
    logic sync;
    logic two_step;
    logic [SeqIdW-1:0] seq_id;
    logic [PortIdW-1:0] src_port_id;
    logic [CfW-1:0] cf;
    logic [BodyTsW-1:0] body_ts;
    logic [FrtW-1:0] stamp;
    gi_ts_t local_stamp;
  } record_t;

  typedef struct packed {
    logic [SeqIdW-1:0] seq_id;
    logic [PortIdW-1:0] src_port_id;
    logic [CfW-1:0] cf;
    logic [FrtW-1:0] stamp;
    gi_ts_t local_stamp;
  } held_t;

  typedef struct packed {
    logic valid;
    logic [DomainNumW-1:0] number;
    logic [PortW-1:0] upstream_port;
    logic [WindowW-1:0] rr_window;
  } entry_t;

  // Record of the upstream port
  evt_t selected;
  logic selected_valid;
  logic take;

  assign selected = evt[domain_cfg.upstream_port];
  assign selected_valid = evt_valid[domain_cfg.upstream_port];
  assign take = selected_valid && domain_cfg.valid && (selected.cls == ClassPtp)
              && (selected.domain_idx == DomainIdxW'(DomainIndex)) && selected.stamp_valid
              && (selected.msg_type == MsgSync || selected.msg_type == MsgFollowUp);

  logic record_valid;
  record_t record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      record.sync        <= (selected.msg_type == MsgSync);
      record.two_step    <= selected.flags[TwoStepFlagBit];
      record.seq_id      <= selected.seq_id;
      record.src_port_id <= selected.src_port_id;
      record.cf          <= selected.cf;
      record.body_ts     <= selected.body_ts;
      record.stamp       <= selected.frt_stamp;
      record.local_stamp <= selected.phc_stamp;
    end
  end

  // A write of the domain entry drops the held Sync and restarts the rate window
  entry_t entry;
  entry_t entry_q;
  logic   entry_changed;

  assign entry = '{
          valid: domain_cfg.valid,
          number: domain_cfg.number,
          upstream_port: domain_cfg.upstream_port,
          rr_window: domain_cfg.rr_window
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry;
    end
  end

  assign entry_changed = (entry != entry_q);

  // Held two-step Sync
  logic  held_valid;
  held_t held;
  logic  hold;
  logic  match;
  logic  one_step;
  logic  formed;

  assign hold = record_valid && record.sync && record.two_step;
  assign one_step = record_valid && record.sync && !record.two_step;
  assign match    = record_valid && !record.sync && held_valid && (record.seq_id == held.seq_id)
                  && (record.src_port_id == held.src_port_id);
  assign formed = one_step || match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (entry_changed) begin
      held_valid <= 1'b0;
    end else if (hold) begin
      held_valid <= 1'b1;
    end else if (match) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold) begin
      held.seq_id      <= record.seq_id;
      held.src_port_id <= record.src_port_id;
      held.cf          <= record.cf;
      held.stamp       <= record.stamp;
      held.local_stamp <= record.local_stamp;
    end
  end

  // Master of the last queued pair
  logic last_valid;
  logic [PortIdW-1:0] last_port_id;
  logic push;
  logic full;

  assign push = formed && (!full || pair_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (entry_changed) begin
      last_valid <= 1'b0;
    end else if (push) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      last_port_id <= record.src_port_id;
    end
  end

  // Pair
  pair_t formed_pair;

  always_comb begin
    formed_pair.origin_sec   = record.body_ts[BodyTsW-1:NsW];
    formed_pair.origin_ns    = record.body_ts[NsW-1:0];
    formed_pair.cf_sync      = record.sync ? record.cf : held.cf;
    formed_pair.cf_follow_up = record.sync ? '0 : record.cf;
    formed_pair.stamp        = record.sync ? record.stamp : held.stamp;
    formed_pair.local_stamp  = record.sync ? record.local_stamp : held.local_stamp;
    formed_pair.restart      = !last_valid || (record.src_port_id != last_port_id);
    formed_pair.window       = entry_q.rr_window;
  end

  logic empty;
  logic [$clog2(PairQueueDepth+1)-1:0] count;

  gi_fifo #(
    .T    (pair_t),
    .Depth(PairQueueDepth)
  ) u_pairs (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .wdata(formed_pair),
    .full (full),
    .pop  (pair_pop),
    .rdata(pair),
    .empty(empty),
    .count(count)
  );

  assign pair_valid = !empty;
  assign lost = formed && !push;

  // Fields the servo has no use for
  logic unused_signals;

  assign unused_signals = ^{
    count,
    domain_cfg.rr,
    selected.udp,
    selected.domain_num,
    selected.domain_known,
    selected.req_port_id
  };

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pop |-> pair_valid);

  a_lost_full :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> full && !pair_pop);

  // A Sync is held or paired, never both
  a_sync_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold && formed && record.sync));

  a_follow_up_needs_sync :
  assert property (@(posedge clk) disable iff (!rst_n) match |-> held_valid);
`endif

endmodule
