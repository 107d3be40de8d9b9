// Two-step tracker. A two-step Sync takes an entry, its copies store their residences in
// per-port banks, and the Follow_Up finds the entry by key and reads them back. A request is
// looked up in a pipeline before its handshake, so it takes effect in the cycle req_ready
// rises, after that cycle's egress operations, and both update the entries one cycle later.
// Requests with one signature never share the pipeline, so only retirements and aging can
// change what a lookup in flight found, and each stage drops a hit whose entry was freed.

module gi_trk
  import gi_pkg::*;
#(
  parameter type req_t = gi_trk_req_t,
  parameter type rsp_t = gi_trk_rsp_t,
  parameter type egr_t = gi_trk_egr_t,
  parameter type slot_t = gi_trk_slot_t,
  parameter int unsigned Entries = TrkEntries,
  parameter int unsigned Ports = NumPorts,
  parameter int unsigned HashW = TrkHashW,
  parameter int unsigned AgeTickCycles = TrkAgeTickCycles,
  parameter int unsigned AgeCountW = TrkAgeW,
  parameter int unsigned CandidateDepth = 4
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  gi_trk_cfg_t          cfg,

  // Ingress requests, answered in order per port
  input  logic  [Ports-1:0]    req_valid,
  input  req_t  [Ports-1:0]    req,
  output logic  [Ports-1:0]    req_ready,
  output logic  [Ports-1:0]    rsp_valid,
  output rsp_t  [Ports-1:0]    rsp,

  // Egress slot operations, the answer to a read TrkReadLatency cycles later
  input  logic  [Ports-1:0]    egr_valid,
  input  egr_t  [Ports-1:0]    egr,
  output logic  [Ports-1:0]    slot_valid,
  output slot_t [Ports-1:0]    slot,

  output logic [TrkCountW-1:0] live_count,
  output gi_trk_cnt_t          cnt
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned HandleIndexW = $bits(rsp[0].handle.index);
  localparam int unsigned GenW = $bits(rsp[0].handle.gen);
  localparam int unsigned OpW = $bits(req[0].op);
  localparam int unsigned KeyW = $bits(req[0].key);
  localparam int unsigned SourceW = $bits(req[0].key.src_port_id);
  localparam int unsigned SourceChunks = (SourceW + HashW - 1) / HashW;
  localparam int unsigned SigW = KeyW - SourceW + HashW;
  localparam int unsigned PortSelW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned LiveW = $clog2(Entries + 1);
  localparam int unsigned CandidateCountW = $clog2(CandidateDepth + 1);
  localparam int unsigned KillSlots = Ports + 1;

  typedef type (req[0].key) key_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [SigW-1:0] sig_t;
  typedef logic [Ports-1:0] port_mask_t;

  // Request in the lookup pipeline. Its key stays at its port until the handshake, and only the
  // update stage holds a copy.
  typedef struct packed {
    logic [PortSelW-1:0] port;
    logic [OpW-1:0] op;
    sig_t sig;
    logic hit;
    index_t index;
    logic key_equal;
  } stage_t;

  // Exact fields and a folded hash of sourcePortIdentity
  function automatic sig_t signature(input key_t key);
    logic [SourceChunks*HashW-1:0] source;
    logic [HashW-1:0] hash;
    source              = '0;
    source[SourceW-1:0] = key.src_port_id;
    hash                = '0;
    for (int chunk = 0; chunk < SourceChunks; chunk++) begin
      hash = hash ^ source[chunk*HashW+:HashW];
    end
    return {key.kind, key.domain_num, key.port, key.seq_id, hash};
  endfunction

  // Entry state
  logic [Entries-1:0] live;
  logic [Entries-1:0][GenW-1:0] generation;
  sig_t [Entries-1:0] entry_sig;
  logic [Entries-1:0] matched;
  logic [Entries-1:0] ambiguous;
  port_mask_t [Entries-1:0] port_done;
  port_mask_t [Entries-1:0] slot_stamped;
  port_mask_t [Entries-1:0] slot_read;
  logic [LiveW-1:0] live_total;

  // Entries freed by the last update, for the lookups in flight
  logic [KillSlots-1:0] killed_valid_q;
  index_t [KillSlots-1:0] killed_index_q;

  //--------------------------------------------------------------------------------------------
  // Lookup pipeline. A request is picked, compared with every signature and confirmed on its
  // stored key, and then waits at commit for admission. It reaches the update one cycle after.

  sig_t [Ports-1:0] port_sig;
  stage_t commit_q;
  logic commit_valid_q;
  stage_t update_q;
  logic update_valid_q;
  key_t update_key_q;
  logic update_gone;
  logic admit;
  logic key_write;
  index_t key_write_index;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_sig[port] = signature(req[port].key);
    end
  end

  gi_trk_lookup #(
    .req_t  (req_t),
    .key_t  (key_t),
    .stage_t(stage_t),
    .Entries(Entries),
    .Ports  (Ports),
    .SigW   (SigW)
  ) u_lookup (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req            (req),
    .port_sig       (port_sig),
    .req_ready      (req_ready),
    .live           (live),
    .entry_sig      (entry_sig),
    .killed_valid_q (killed_valid_q),
    .killed_index_q (killed_index_q),
    .key_write      (key_write),
    .key_write_index(key_write_index),
    .admit          (admit),
    .commit_valid_q (commit_valid_q),
    .commit_q       (commit_q),
    .update_valid_q (update_valid_q),
    .update_q       (update_q),
    .update_key_q   (update_key_q),
    .update_gone    (update_gone)
  );

  //--------------------------------------------------------------------------------------------
  // Admission. A lookup always goes ahead. An allocation goes ahead when a reserved free entry
  // is sure to be there in the update, or when every entry is live, in which case only the
  // entries freed in the update before or by the egress operations of the same cycle can
  // serve it, and the update picks those directly.

  logic candidate_available;
  index_t candidate_index;
  logic [CandidateCountW-1:0] candidate_count;
  logic update_allocates;
  logic commit_allocates;

  assign update_allocates = update_valid_q && update_q.op != TrkLookup;
  assign commit_allocates = commit_q.op != TrkLookup;

  assign admit = commit_valid_q
              && (!commit_allocates
               || candidate_count >= CandidateCountW'(2)
               || (candidate_count == CandidateCountW'(1) && !update_allocates)
               || (&live && !update_allocates));

  //--------------------------------------------------------------------------------------------
  // Update, egress part

  index_t [Ports-1:0] egr_index;
  logic [Ports-1:0][GenW-1:0] egr_generation;
  logic [Ports-1:0][Entries-1:0] egr_select;
  port_mask_t stamp;
  port_mask_t read;
  port_mask_t finish;
  port_mask_t stale;
  port_mask_t retire;
  port_mask_t read_hit;
  port_mask_t on_request;
  logic found;
  logic allocate;
  index_t allocate_index;
  index_t expired_index;

  gi_trk_egress #(
    .egr_t  (egr_t),
    .slot_t (slot_t),
    .Entries(Entries),
    .Ports  (Ports),
    .GenW   (GenW)
  ) u_egress (
    .clk           (clk),
    .rst_n         (rst_n),
    .egr_valid     (egr_valid),
    .egr           (egr),
    .slot_valid    (slot_valid),
    .slot          (slot),
    .live          (live),
    .generation    (generation),
    .matched       (matched),
    .port_done     (port_done),
    .slot_stamped  (slot_stamped),
    .slot_read     (slot_read),
    .request_index (commit_q.index),
    .allocate      (allocate),
    .allocate_index(allocate_index),
    .found         (found),
    .found_index   (update_q.index),
    .killed_valid_q(killed_valid_q),
    .age_index     (expired_index),
    .index         (egr_index),
    .handle_gen    (egr_generation),
    .entry_select  (egr_select),
    .stamp         (stamp),
    .read          (read),
    .finish        (finish),
    .stale         (stale),
    .retire        (retire),
    .read_hit      (read_hit),
    .on_request    (on_request)
  );

  //--------------------------------------------------------------------------------------------
  // Update, request part. It comes after the egress operations of its cycle, so a hit on an
  // entry they retire is a miss, and a full table can take an entry they free.

  logic   same_cycle_kill;
  logic   request_hit;
  logic   exact;
  logic   mark_ambiguous;
  logic   collision;
  logic   wants_entry;
  logic   any_retire;
  index_t retire_index;
  logic   freed_valid_q;
  index_t freed_index_q;
  logic   take_candidate;
  logic   refused_full;

  assign same_cycle_kill = |(retire & on_request);
  assign request_hit     = update_q.hit && !update_gone && !same_cycle_kill;
  assign exact           = request_hit && update_q.key_equal;
  assign found           = update_valid_q && update_q.op == TrkLookup && exact && !ambiguous[update_q.index];
  assign mark_ambiguous  = update_allocates && exact;
  assign collision       = update_allocates && request_hit && !update_q.key_equal;
  assign wants_entry     = update_allocates && !request_hit;

  logic [GenW-1:0] retire_generation;

  always_comb begin
    retire_index      = '0;
    retire_generation = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (retire[port]) begin
        retire_index      = egr_index[port];
        retire_generation = egr_generation[port];
      end
    end
  end

  assign any_retire = |retire;

  always_comb begin
    if (candidate_available) begin
      allocate_index = candidate_index;
    end else if (any_retire) begin
      allocate_index = retire_index;
    end else begin
      allocate_index = freed_index_q;
    end
  end

  assign allocate       = wants_entry && (candidate_available || any_retire || freed_valid_q);
  assign take_candidate = allocate && candidate_available;
  assign refused_full   = wants_entry && !allocate;

  // The entry taken, as a one-hot vector built from decodes that do not wait for the egress
  // outcome, which only selects among them
  logic [Entries-1:0] allocate_onehot;
  logic [Entries-1:0] head_onehot;
  logic [Entries-1:0] retire_onehot;
  logic [Entries-1:0] freed_onehot;

  always_comb begin
    logic retire_seen;
    retire_seen = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      head_onehot[entry]   = candidate_index == IndexW'(entry);
      freed_onehot[entry]  = freed_index_q == IndexW'(entry);
      retire_onehot[entry] = 1'b0;
    end
    for (int port = 0; port < Ports; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        retire_onehot[entry] = retire_onehot[entry] || (retire[port] && !retire_seen && egr_select[port][entry]);
      end
      retire_seen = retire_seen || retire[port];
    end
    if (!allocate) begin
      allocate_onehot = '0;
    end else if (candidate_available) begin
      allocate_onehot = head_onehot;
    end else if (any_retire) begin
      allocate_onehot = retire_onehot;
    end else begin
      allocate_onehot = freed_onehot;
    end
  end

  assign key_write       = allocate;
  assign key_write_index = allocate_index;

  // Generation of the entry taken, advanced by one incrementer for the whole table. A retiring
  // entry holds the generation of the handle that retires it, so the table is read only for a
  // reserved or freed entry, whose index comes from a register.
  index_t generation_source;
  logic [GenW-1:0] held_generation;
  logic [GenW-1:0] next_generation;

  assign generation_source = candidate_available ? candidate_index : freed_index_q;
  assign held_generation   = generation[generation_source];
  assign next_generation   = ((!candidate_available && any_retire) ? retire_generation : held_generation) + GenW'(1);

  gi_trk_free #(
    .Entries(Entries),
    .Depth  (CandidateDepth)
  ) u_free (
    .clk      (clk),
    .rst_n    (rst_n),
    .live     (live),
    .take     (take_candidate),
    .available(candidate_available),
    .index    (candidate_index),
    .count    (candidate_count)
  );

  // Aging comes last in its cycle
  logic expired;
  logic age_out;
  logic [Entries-1:0] egress_freed;
  logic [Entries-1:0] freed;

  gi_trk_age #(
    .Entries   (Entries),
    .TickCycles(AgeTickCycles),
    .CountW    (AgeCountW),
    .LimitW    (TrkAgeW)
  ) u_age (
    .clk          (clk),
    .rst_n        (rst_n),
    .limit        (cfg.age_limit),
    .allocated    (allocate_onehot),
    .expired      (expired),
    .expired_index(expired_index)
  );

  port_mask_t retire_at_expired;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      retire_at_expired[port] = retire[port] && egr_index[port] == expired_index;
    end
  end

  assign age_out = expired && live[expired_index] && !(|retire_at_expired);

  //--------------------------------------------------------------------------------------------
  // Entry state

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      egress_freed[entry] = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        egress_freed[entry] = egress_freed[entry] || (retire[port] && egr_select[port][entry]);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      freed[entry] = egress_freed[entry] || (age_out && expired_index == IndexW'(entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live         <= '0;
      generation   <= '0;
      matched      <= '0;
      ambiguous    <= '0;
      port_done    <= '0;
      slot_stamped <= '0;
      slot_read    <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        for (int port = 0; port < Ports; port++) begin
          if (egr_select[port][entry]) begin
            if (finish[port]) begin
              port_done[entry][port] <= 1'b1;
            end
            if (stamp[port]) begin
              slot_stamped[entry][port] <= 1'b1;
            end
            if (read[port]) begin
              slot_read[entry][port] <= 1'b1;
            end
          end
        end
        if (freed[entry]) begin
          live[entry] <= 1'b0;
        end
        if (found && update_q.index == IndexW'(entry)) begin
          matched[entry] <= 1'b1;
        end
        if (mark_ambiguous && update_q.index == IndexW'(entry)) begin
          ambiguous[entry] <= 1'b1;
        end
        if (allocate_onehot[entry]) begin
          live[entry]         <= 1'b1;
          generation[entry]   <= next_generation;
          matched[entry]      <= 1'b0;
          ambiguous[entry]    <= 1'b0;
          port_done[entry]    <= '0;
          slot_stamped[entry] <= '0;
          slot_read[entry]    <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (allocate_onehot[entry]) begin
        entry_sig[entry] <= update_q.sig;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_valid_q <= '0;
      freed_valid_q  <= 1'b0;
    end else begin
      killed_valid_q <= {age_out, retire};
      freed_valid_q  <= (any_retire || age_out) && !allocate;
    end
  end

  always_ff @(posedge clk) begin
    killed_index_q <= {expired_index, egr_index};
    freed_index_q  <= any_retire ? retire_index : expired_index;
  end

  //--------------------------------------------------------------------------------------------
  // Answers and counters

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt <= '0;
    end else begin
      cnt.alloc             <= allocate;
      cnt.refused_full      <= refused_full;
      cnt.refused_collision <= collision;
      cnt.ambiguous         <= mark_ambiguous;
      cnt.lookup_hit        <= found;
      cnt.lookup_miss       <= update_valid_q && update_q.op == TrkLookup && !found;
      cnt.stale             <= EventCountW'($countones(stale));
      cnt.retired           <= EventCountW'($countones(retire));
      cnt.aged              <= age_out;
    end
  end

  // The answer reads the generation a cycle after the update, when a new entry holds its own
  logic answer_valid_q;
  logic [PortSelW-1:0] answer_port_q;
  logic answer_handle_q;
  index_t answer_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      rsp_valid      <= '0;
    end else begin
      answer_valid_q <= update_valid_q;
      for (int port = 0; port < Ports; port++) begin
        rsp_valid[port] <= answer_valid_q && answer_port_q == PortSelW'(port);
      end
    end
  end

  // One answer register serves every port, because a port reads rsp only with its rsp_valid
  rsp_t answer;

  always_ff @(posedge clk) begin
    answer_port_q   <= update_q.port;
    answer_handle_q <= allocate || found;
    answer_index_q  <= allocate ? allocate_index : update_q.index;
    if (answer_valid_q) begin
      answer              <= '0;
      answer.handle_valid <= answer_handle_q;
      if (answer_handle_q) begin
        answer.handle.gen   <= generation[answer_index_q];
        answer.handle.index <= answer_index_q;
      end
    end
  end

  assign rsp = {Ports{answer}};

  // The live count follows the counters, one cycle behind the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_total <= '0;
    end else begin
      live_total <= live_total + LiveW'(cnt.alloc) - LiveW'(cnt.retired) - LiveW'(cnt.aged);
    end
  end

  assign live_count = live_total;

  // The rest of the commit stage is read by the proof
  logic unused_commit;
  assign unused_commit = ^commit_q;

  // The proof reads the design with SYNTHESIS defined, to drop the checks of the common
  // modules that it cannot parse, and FORMAL defined, to keep these.
`ifndef SYNTHESIS
  `define GI_TRK_CHECKS
`elsif FORMAL
  `define GI_TRK_CHECKS
`endif

`ifdef GI_TRK_CHECKS
  // Shadow of the key each entry was allocated for, and of the slots read with a hit
  key_t [Entries-1:0] shadow_key;
  port_mask_t [Entries-1:0] shadow_hit;
  logic [Entries-1:0] live_before;
  logic [Entries-1:0] freed_before;
  logic [Entries-1:0] allocated;
  logic [Entries-1:0] allocated_before;

  assign allocated = Entries'(allocate) << allocate_index;

  always_ff @(posedge clk) begin
    if (allocate) begin
      shadow_key[allocate_index] <= update_key_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_hit       <= '0;
      live_before      <= '0;
      freed_before     <= '0;
      allocated_before <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (read_hit[port]) begin
          shadow_hit[egr_index[port]][port] <= 1'b1;
        end
      end
      if (allocate) begin
        shadow_hit[allocate_index] <= '0;
      end
      live_before      <= live;
      freed_before     <= freed;
      allocated_before <= allocated;
    end
  end

  // What the entries hold for the request in the update, after the egress operations
  logic [Entries-1:0] live_after_egress;
  logic key_live;
  index_t key_entry;
  logic sig_taken;
  logic sig_taken_by_other;

  assign live_after_egress = live & ~egress_freed;

  always_comb begin
    key_live           = 1'b0;
    key_entry          = '0;
    sig_taken          = 1'b0;
    sig_taken_by_other = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (live_after_egress[entry] && signature(shadow_key[entry]) == signature(update_key_q)) begin
        sig_taken = 1'b1;
        if (shadow_key[entry] == update_key_q) begin
          key_live  = 1'b1;
          key_entry = IndexW'(entry);
        end else begin
          sig_taken_by_other = 1'b1;
        end
      end
    end
  end

  // Properties of the proof, one expression each

  // No loss: a live entry leaves only by retirement or aging, an entry comes live only by
  // allocation, an allocation never takes a live entry, and a live key is always found. The
  // entry properties take all entries in one vector, because the simulator spends its assertion
  // time per property and cycle, and a property for each of the 256 entries made these checks
  // the costliest of the design.
  p_live_held :
  assert property (@(posedge clk) disable iff (!rst_n) (live_before & ~live & ~freed_before) == '0);

  p_live_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (~live_before & live & ~allocated_before) == '0);

  p_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(allocate && live_after_egress[allocate_index]));

  p_lookup_finds :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(update_valid_q && update_q.op == TrkLookup && key_live && !ambiguous[key_entry]
      && !(found && update_q.index == key_entry)));

  // No duplication: a signature, and so a key, is live at most once, a lookup returns the
  // entry of exactly its key, and a slot gives one hit
  p_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !(allocate && sig_taken));

  p_found_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(found && !(live_after_egress[update_q.index] && shadow_key[update_q.index] == update_key_q)));

  for (genvar port = 0; port < Ports; port++) begin : g_port_checks
    p_slot_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_hit[port] && shadow_hit[egr_index[port]][port]));
  end

  // Refusals only where the rules give them
  p_ambiguous_real :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark_ambiguous && !key_live));

  p_collision_real :
  assert property (@(posedge clk) disable iff (!rst_n) !(collision && !sig_taken_by_other));

  p_full_real :
  assert property (@(posedge clk) disable iff (!rst_n) !(refused_full && !(&live_after_egress)));

  // The shared incrementer advances exactly the generation of the entry taken
  p_generation_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(allocate && next_generation != generation[allocate_index] + GenW'(1)));

`ifndef FORMAL
  // The same properties for simulation
  a_live_held :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(live & ~freed) & ~live) == '0);

  a_live_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(~live & ~allocated) & live) == '0);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !live_after_egress[allocate_index]);

  a_lookup_finds :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid_q && update_q.op == TrkLookup && key_live && !ambiguous[key_entry]
      |-> found && update_q.index == key_entry);

  a_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !sig_taken);

  a_found_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    found |-> live_after_egress[update_q.index] && shadow_key[update_q.index] == update_key_q);

  a_ambiguous_real :
  assert property (@(posedge clk) disable iff (!rst_n) mark_ambiguous |-> key_live);

  a_collision_real :
  assert property (@(posedge clk) disable iff (!rst_n) collision |-> sig_taken_by_other);

  a_full_real :
  assert property (@(posedge clk) disable iff (!rst_n) refused_full |-> &live_after_egress);

  a_generation_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    allocate |-> next_generation == generation[allocate_index] + GenW'(1));

  // Handshakes and answers
  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_ready_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  a_admitted_soon :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_q && !admit |-> ##[1:8] admit);

  a_live_total :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(live_total) == $countones(live_before));

  for (genvar port = 0; port < Ports; port++) begin : g_port_sva
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[port] && !req_ready[port] |=> req_valid[port] && $stable(
        req[port]
    ));

    a_request_op :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[port] |-> req[port].op == TrkAlloc || req[port].op == TrkLookup);

    a_answer :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[port] && req_ready[port] |-> ##3 rsp_valid[port]);

    a_answer_asked :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[port] |-> $past(req_ready[port], 3));
  end

  initial begin
    assert (TrkReadLatency == 2 && HandleIndexW >= IndexW)
    else $fatal(1, "gi_trk: the handle or the read latency does not fit the parameters");
  end
`endif
`endif
  `undef GI_TRK_CHECKS

endmodule
