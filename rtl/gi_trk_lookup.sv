// Lookup pipeline of the tracker. One waiting request per cycle is picked in round-robin order,
// its signature is compared with every live entry, the hit is encoded, its stored key fetched
// and confirmed, and the request then waits at commit until the tracker admits it. A port whose
// signature is already in the pipeline waits, and every stage drops a hit on an entry that the
// last update freed. The key is read from the port, which holds it until the handshake.

module gi_trk_lookup
  import gi_pkg::*;
#(
  parameter type req_t = gi_trk_req_t,
  parameter type key_t = gi_trk_key_t,
  parameter type stage_t = logic,
  parameter int unsigned Entries = TrkEntries,
  parameter int unsigned Ports = NumPorts,
  parameter int unsigned SigW = 8,
  localparam int unsigned IndexW = $clog2(Entries),
  localparam int unsigned KillSlots = Ports + 1
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Requests and their signatures
  input  logic   [    Ports-1:0]               req_valid,
  input  req_t   [    Ports-1:0]               req,
  input  logic   [    Ports-1:0][  SigW-1:0]   port_sig,
  output logic   [    Ports-1:0]               req_ready,

  // Entries, and those freed by the last update
  input  logic   [  Entries-1:0]               live,
  input  logic   [  Entries-1:0][  SigW-1:0]   entry_sig,
  input  logic   [KillSlots-1:0]               killed_valid_q,
  input  logic   [KillSlots-1:0][IndexW-1:0]   killed_index_q,

  // Key of a new entry
  input  logic                                 key_write,
  input  logic   [   IndexW-1:0]               key_write_index,

  // Request at commit, and the one admitted in the cycle before
  input  logic                                 admit,
  output logic                                 commit_valid_q,
  output stage_t                               commit_q,
  output logic                                 update_valid_q,
  output stage_t                               update_q,
  output key_t                                 update_key_q,
  output logic                                 update_gone
);

  localparam int unsigned PortSelW = (Ports > 1) ? $clog2(Ports) : 1;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [SigW-1:0] sig_t;
  typedef logic [Ports-1:0] port_mask_t;

  // Stages
  logic pick_valid;
  stage_t pick;
  stage_t compare_q;
  logic compare_valid_q;
  stage_t encode_q;
  logic encode_valid_q;
  logic [Entries-1:0] encode_match_q;
  stage_t fetch_q;
  logic fetch_valid_q;
  stage_t confirm_q;
  logic confirm_valid_q;

  logic advance;

  assign advance = !commit_valid_q || admit;

  // Hits on entries the last update freed
  logic encode_gone;
  logic fetch_gone;
  logic confirm_gone;
  logic commit_gone;

  // Pick
  port_mask_t in_flight;
  port_mask_t conflict;
  port_mask_t eligible;
  port_mask_t grant;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      conflict[port] = (compare_valid_q && compare_q.sig == port_sig[port])
                    || (encode_valid_q && encode_q.sig == port_sig[port])
                    || (fetch_valid_q && fetch_q.sig == port_sig[port])
                    || (confirm_valid_q && confirm_q.sig == port_sig[port])
                    || (commit_valid_q && commit_q.sig == port_sig[port]);
    end
  end

  assign eligible = advance ? (req_valid & ~in_flight & ~conflict) : '0;

  gi_rr_arb #(
    .Width(Ports)
  ) u_arb (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (eligible),
    .grant(grant)
  );

  logic [OneHotW-1:0] grant_wide;

  always_comb begin
    pick = '0;
    for (int port = 0; port < Ports; port++) begin
      if (grant[port]) begin
        pick.op  = pick.op | req[port].op;
        pick.sig = pick.sig | port_sig[port];
      end
    end
    grant_wide            = '0;
    grant_wide[Ports-1:0] = grant;
    pick.port             = PortSelW'(onehot_index(grant_wide));
    pick_valid            = |grant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= (in_flight | grant) & ~req_ready;
    end
  end

  always_comb begin
    req_ready = '0;
    for (int port = 0; port < Ports; port++) begin
      req_ready[port] = admit && commit_q.port == PortSelW'(port);
    end
  end

  // Compare, encode, fetch, confirm and commit
  logic [Entries-1:0] compare_match;
  logic encode_any;
  index_t encode_index;
  index_t key_read_index;
  key_t stored_key;
  key_t confirm_key;
  key_t commit_key;

  // Keys of the confirm and commit stages, from their ports, which hold them until the handshake
  always_comb begin
    confirm_key = '0;
    commit_key  = '0;
    for (int port = 0; port < Ports; port++) begin
      if (confirm_q.port == PortSelW'(port)) begin
        confirm_key = confirm_key | req[port].key;
      end
      if (commit_q.port == PortSelW'(port)) begin
        commit_key = commit_key | req[port].key;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      compare_match[entry] = live[entry] && entry_sig[entry] == compare_q.sig;
    end
  end

  logic [OneHotW-1:0] encode_match_wide;

  always_comb begin
    encode_match_wide              = '0;
    encode_match_wide[Entries-1:0] = encode_match_q;
  end

  assign encode_any   = |encode_match_q;
  assign encode_index = IndexW'(onehot_index(encode_match_wide));

  always_comb begin
    encode_gone  = 1'b0;
    fetch_gone   = 1'b0;
    confirm_gone = 1'b0;
    commit_gone  = 1'b0;
    update_gone  = 1'b0;
    for (int slot_index = 0; slot_index < KillSlots; slot_index++) begin
      encode_gone  = encode_gone || (killed_valid_q[slot_index] && killed_index_q[slot_index] == encode_index);
      fetch_gone   = fetch_gone || (killed_valid_q[slot_index] && killed_index_q[slot_index] == fetch_q.index);
      confirm_gone = confirm_gone || (killed_valid_q[slot_index] && killed_index_q[slot_index] == confirm_q.index);
      commit_gone  = commit_gone || (killed_valid_q[slot_index] && killed_index_q[slot_index] == commit_q.index);
      update_gone  = update_gone || (killed_valid_q[slot_index] && killed_index_q[slot_index] == update_q.index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      encode_valid_q  <= 1'b0;
      fetch_valid_q   <= 1'b0;
      confirm_valid_q <= 1'b0;
      commit_valid_q  <= 1'b0;
      update_valid_q  <= 1'b0;
    end else begin
      if (advance) begin
        compare_valid_q <= pick_valid;
        encode_valid_q  <= compare_valid_q;
        fetch_valid_q   <= encode_valid_q;
        confirm_valid_q <= fetch_valid_q;
        commit_valid_q  <= confirm_valid_q;
      end
      update_valid_q <= commit_valid_q && admit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      compare_q          <= pick;
      encode_q           <= compare_q;
      encode_q.hit       <= 1'b1;
      encode_match_q     <= compare_match;
      fetch_q            <= encode_q;
      fetch_q.hit        <= encode_any && encode_q.hit && !encode_gone;
      fetch_q.index      <= encode_index;
      confirm_q          <= fetch_q;
      confirm_q.hit      <= fetch_q.hit && !fetch_gone;
      commit_q           <= confirm_q;
      commit_q.hit       <= confirm_q.hit && !confirm_gone;
      commit_q.key_equal <= stored_key == confirm_key;
    end else begin
      encode_q.hit  <= encode_q.hit && !encode_gone;
      fetch_q.hit   <= fetch_q.hit && !fetch_gone;
      confirm_q.hit <= confirm_q.hit && !confirm_gone;
      commit_q.hit  <= commit_q.hit && !commit_gone;
    end
    update_q     <= commit_q;
    update_q.hit <= commit_q.hit && !commit_gone;
    update_key_q <= commit_key;
  end

  // A held confirm stage reads its own key again, because the RAM output follows the address
  assign key_read_index = advance ? fetch_q.index : confirm_q.index;

  gi_ram_1r1w #(
    .T    (key_t),
    .Depth(Entries)
  ) u_key (
    .clk  (clk),
    .we   (key_write),
    .waddr(key_write_index),
    .wdata(update_key_q),
    .raddr(key_read_index),
    .rdata(stored_key)
  );

`ifndef SYNTHESIS
  // A request held at commit keeps its fields
  a_held_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_q && !admit |=> commit_valid_q && $stable(
      {commit_q.port, commit_q.op, commit_q.sig}
  ));

  // Every request in the pipeline before its handshake is held at its port
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!compare_valid_q || in_flight[compare_q.port]) && (!encode_valid_q || in_flight[encode_q.port])
      && (!fetch_valid_q || in_flight[fetch_q.port]) && (!confirm_valid_q || in_flight[confirm_q.port])
      && (!commit_valid_q || in_flight[commit_q.port]));
`endif

endmodule
