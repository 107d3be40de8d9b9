// Formal harness of the tracker at a reduced size

module gi_trk_formal
  import gi_pkg::*;
  import gi_trk_formal_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input gi_trk_cfg_t                   cfg,
  input logic        [FormalPorts-1:0] req_valid,
  input formal_req_t [FormalPorts-1:0] req,
  input logic        [FormalPorts-1:0] egr_valid,
  input formal_egr_t [FormalPorts-1:0] egr
);

  localparam int unsigned Entries = FormalEntries;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned SigW = $bits(formal_key_t) - $bits(req[0].key.src_port_id) + FormalHashW;
  localparam int unsigned Stages = 6;
  localparam int unsigned CandidateDepth = 2;

  logic [FormalPorts-1:0] req_ready;
  logic [FormalPorts-1:0] rsp_valid;
  formal_rsp_t [FormalPorts-1:0] rsp;
  logic [FormalPorts-1:0] slot_valid;
  formal_slot_t [FormalPorts-1:0] slot;
  logic [TrkCountW-1:0] live_count;
  gi_trk_cnt_t cnt;

  gi_trk #(
    .req_t         (formal_req_t),
    .rsp_t         (formal_rsp_t),
    .egr_t         (formal_egr_t),
    .slot_t        (formal_slot_t),
    .Entries       (Entries),
    .Ports         (FormalPorts),
    .HashW         (FormalHashW),
    .AgeTickCycles (Entries),
    .AgeCountW     (2),
    .CandidateDepth(CandidateDepth)
  ) u_trk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .req_valid (req_valid),
    .req       (req),
    .req_ready (req_ready),
    .rsp_valid (rsp_valid),
    .rsp       (rsp),
    .egr_valid (egr_valid),
    .egr       (egr),
    .slot_valid(slot_valid),
    .slot      (slot),
    .live_count(live_count),
    .cnt       (cnt)
  );

  //--------------------------------------------------------------------------------------------
  // Environment

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started == rst_n);
  end

  // A request is held until it is taken, and every operation is one the unit knows
  logic [FormalPorts-1:0] waiting_q;
  formal_req_t [FormalPorts-1:0] held_q;

  always_ff @(posedge clk) begin
    waiting_q <= rst_n ? (req_valid & ~req_ready) : '0;
    held_q    <= req;
  end

  for (genvar port = 0; port < FormalPorts; port++) begin : g_port
    always_comb begin
      assume (!waiting_q[port] || (req_valid[port] && req[port] == held_q[port]));
      assume (req[port].op == TrkAlloc || req[port].op == TrkLookup);
      assume (egr[port].op == TrkEgrStamp || egr[port].op == TrkEgrRead || egr[port].op == TrkEgrRelease);
    end
  end

  //--------------------------------------------------------------------------------------------
  // Cases the proof must be able to reach, so that the environment is not too tight

  always_comb begin
    if (rst_n) begin
      cover (u_trk.found);
      cover (u_trk.mark_ambiguous);
      cover (u_trk.collision);
      cover (u_trk.refused_full);
      cover (|u_trk.read_hit);
      cover (u_trk.age_out);
      cover (u_trk.allocate && !u_trk.candidate_available && u_trk.any_retire);
      cover (u_trk.allocate && !u_trk.candidate_available && !u_trk.any_retire);
      cover (u_trk.update_valid_q && u_trk.update_q.hit && u_trk.same_cycle_kill);
      cover (u_trk.commit_valid_q && !u_trk.admit);
    end
  end

  //--------------------------------------------------------------------------------------------
  // Lemmas for the induction. They tie the shadow keys, the signatures, the key RAM, the free
  // FIFO and every request in flight to each other, which the properties need from any state.

  typedef logic [SigW-1:0] sig_t;
  typedef logic [IndexW-1:0] index_t;

  function automatic sig_t signature(input formal_key_t key);
    return {key.kind, key.domain_num, key.port, key.seq_id, key.src_port_id[3:2] ^ key.src_port_id[1:0]};
  endfunction

  function automatic logic killed(input index_t entry);
    logic hit;
    hit = 1'b0;
    for (int slot_index = 0; slot_index <= FormalPorts; slot_index++) begin
      hit = hit | (u_trk.killed_valid_q[slot_index] && u_trk.killed_index_q[slot_index] == entry);
    end
    return hit;
  endfunction

  // Stages in order: compare, encode, fetch, confirm, commit, update
  logic [Stages-1:0] stage_valid;
  sig_t [Stages-1:0] stage_sig;
  formal_key_t [Stages-1:0] stage_key;
  logic [Stages-1:0] stage_hit;
  index_t [Stages-1:0] stage_index;
  logic [Stages-1:0] stage_key_equal;

  assign stage_valid = {
    u_trk.update_valid_q,
    u_trk.commit_valid_q,
    u_trk.u_lookup.confirm_valid_q,
    u_trk.u_lookup.fetch_valid_q,
    u_trk.u_lookup.encode_valid_q,
    u_trk.u_lookup.compare_valid_q
  };
  assign stage_sig = {
    u_trk.update_q.sig,
    u_trk.commit_q.sig,
    u_trk.u_lookup.confirm_q.sig,
    u_trk.u_lookup.fetch_q.sig,
    u_trk.u_lookup.encode_q.sig,
    u_trk.u_lookup.compare_q.sig
  };
  logic [Stages-2:0][$clog2(FormalPorts)-1:0] stage_port;

  assign stage_port = {
    u_trk.commit_q.port,
    u_trk.u_lookup.confirm_q.port,
    u_trk.u_lookup.fetch_q.port,
    u_trk.u_lookup.encode_q.port,
    u_trk.u_lookup.compare_q.port
  };

  // A request before its handshake has its key at its port, the update stage a copy
  always_comb begin
    for (int stage = 0; stage < Stages - 1; stage++) begin
      stage_key[stage] = req[stage_port[stage]].key;
    end
    stage_key[Stages-1] = u_trk.u_lookup.update_key_q;
  end
  assign stage_hit = {
    u_trk.update_q.hit,
    u_trk.commit_q.hit,
    u_trk.u_lookup.confirm_q.hit,
    u_trk.u_lookup.fetch_q.hit,
    u_trk.u_lookup.encode_q.hit && |u_trk.u_lookup.encode_match_q,
    1'b0
  };
  assign stage_index = {
    u_trk.update_q.index,
    u_trk.commit_q.index,
    u_trk.u_lookup.confirm_q.index,
    u_trk.u_lookup.fetch_q.index,
    u_trk.u_lookup.encode_index,
    2'd0
  };
  assign stage_key_equal = {u_trk.update_q.key_equal, u_trk.commit_q.key_equal, 4'd0};

  // Key RAM, free FIFO and its pointers
  formal_key_t [Entries-1:0] stored_key;
  logic [Entries-1:0] lowest;
  index_t [CandidateDepth-1:0] candidate;
  logic [CandidateDepth-1:0] candidate_held;

  assign lowest = u_trk.u_free.lowest_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_key
    assign stored_key[entry] = u_trk.u_lookup.u_key.g_flops.mem[entry];
  end

  for (genvar position = 0; position < CandidateDepth; position++) begin : g_candidate
    assign candidate[position] = u_trk.u_free.u_fifo.g_flops.entry[u_trk.u_free.u_fifo.g_flops.rd_ptr+1'(position)];
    assign candidate_held[position] = 32'(u_trk.candidate_count) > position;
  end

  always_comb begin
    if (rst_n) begin
      // Entries
      for (int entry = 0; entry < Entries; entry++) begin
        if (u_trk.live[entry]) begin
          assert (u_trk.entry_sig[entry] == signature(u_trk.shadow_key[entry]));
          assert (stored_key[entry] == u_trk.shadow_key[entry]);
          assert (!u_trk.u_free.reserved[entry]);
          for (int other = entry + 1; other < Entries; other++) begin
            assert (!u_trk.live[other] || u_trk.entry_sig[other] != u_trk.entry_sig[entry]);
          end
        end
        assert ((u_trk.shadow_hit[entry] & ~u_trk.slot_read[entry]) == '0);
      end

      // Free FIFO: exactly the reserved entries, none of them live
      assert (32'(u_trk.candidate_count) <= CandidateDepth);
      assert (u_trk.u_free.u_fifo.g_flops.wr_ptr == u_trk.u_free.u_fifo.g_flops.rd_ptr + 1'(u_trk.candidate_count));
      assert ($countones(u_trk.u_free.reserved) == 32'(u_trk.candidate_count));
      for (int position = 0; position < CandidateDepth; position++) begin
        if (candidate_held[position]) begin
          assert (u_trk.u_free.reserved[candidate[position]]);
        end
      end
      for (int entry = 0; entry < Entries; entry++) begin
        if (u_trk.u_free.reserved[entry]) begin
          assert ((candidate_held[0] && candidate[0] == index_t'(entry))
               || (candidate_held[1] && candidate[1] == index_t'(entry)));
        end
      end

      // The entry freed in the last update is free and not about to be reserved
      if (u_trk.freed_valid_q) begin
        assert (!u_trk.live[u_trk.freed_index_q]);
        assert (!u_trk.u_free.reserved[u_trk.freed_index_q]);
        assert (!lowest[u_trk.freed_index_q]);
      end

      // An allocation in the update without a reserved entry meets a full table
      if (u_trk.update_valid_q && u_trk.update_q.op != TrkLookup && !u_trk.candidate_available
          && !u_trk.freed_valid_q) begin
        assert (&u_trk.live);
      end

      // Requests in flight: one per signature, each with its own signature, and a hit that
      // names the one live entry of that signature until the entry is freed
      for (int stage = 0; stage < Stages - 1; stage++) begin
        if (stage_valid[stage]) begin
          assert (u_trk.u_lookup.in_flight[stage_port[stage]] && waiting_q[stage_port[stage]]);
        end
      end
      for (int stage = 0; stage < Stages; stage++) begin
        if (stage_valid[stage]) begin
          assert (stage_sig[stage] == signature(stage_key[stage]));
          for (int later = stage + 1; later < Stages; later++) begin
            assert (!stage_valid[later] || stage_sig[later] != stage_sig[stage]);
          end
          for (int entry = 0; entry < Entries; entry++) begin
            if (stage > 0 && u_trk.live[entry] && u_trk.entry_sig[entry] == stage_sig[stage]) begin
              assert (stage_hit[stage] && stage_index[stage] == index_t'(entry) && !killed(index_t'(entry)));
            end
          end
          if (stage > 0 && stage_hit[stage] && !killed(stage_index[stage])) begin
            assert (u_trk.live[stage_index[stage]] && u_trk.entry_sig[stage_index[stage]] == stage_sig[stage]);
          end
          if (stage > 0 && stage_hit[stage] && !killed(stage_index[stage]) && stage >= 4) begin
            assert (stage_key_equal[stage] == (u_trk.shadow_key[stage_index[stage]] == stage_key[stage]));
          end
        end
      end

      // The encode stage holds at most one match, and the key RAM output serves the confirm stage
      assert ((u_trk.u_lookup.encode_match_q & (u_trk.u_lookup.encode_match_q - 1'b1)) == '0);
      if (u_trk.u_lookup.confirm_valid_q && u_trk.u_lookup.confirm_q.hit
          && !killed(u_trk.u_lookup.confirm_q.index)) begin
        assert (u_trk.u_lookup.stored_key == stored_key[u_trk.u_lookup.confirm_q.index]);
      end
      for (int port = 0; port < FormalPorts; port++) begin
        assert (u_trk.u_egress.on_request_q[port] == (u_trk.u_egress.egr_q[port].handle.index == u_trk.update_q.index));
      end

      // The egress side reads the entries a cycle early and merges the last update, which must
      // give what the entries hold now
      for (int port = 0; port < FormalPorts; port++) begin
        assert (u_trk.u_egress.handle_live[port] == (u_trk.live[u_trk.egr_index[port]]
            && u_trk.generation[u_trk.egr_index[port]] == u_trk.u_egress.egr_q[port].handle.gen));
        assert (u_trk.u_egress.entry_matched[port] == u_trk.matched[u_trk.egr_index[port]]);
        assert (u_trk.u_egress.entry_done[port] == u_trk.port_done[u_trk.egr_index[port]]);
        assert (u_trk.u_egress.entry_stamped[port] == u_trk.slot_stamped[u_trk.egr_index[port]][port]);
        assert (u_trk.u_egress.entry_read[port] == u_trk.slot_read[u_trk.egr_index[port]][port]);
        assert (u_trk.egr_select[port] == Entries'(1) << u_trk.egr_index[port]);
      end
    end
  end

endmodule
