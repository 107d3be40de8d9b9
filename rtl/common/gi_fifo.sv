// First-word fall-through FIFO. Up to SmallDepth entries it is a flop array read through
// a mux. Deeper FIFOs keep their entries in gi_ram_1r1w and prefetch the head into a
// two-entry output stage, so rdata always comes from a flop and a push into an idle
// FIFO is visible in the next cycle. That path costs three words of registers beyond the
// entries (the RAM's read register and the stage), more than a mux of up to eight entries
// costs in time.

module gi_fifo #(
  parameter type T = logic [7:0],
  parameter int unsigned Depth = 16,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              push,
  input  T                  wdata,
  output logic              full,
  input  logic              pop,
  output T                  rdata,
  output logic              empty,
  output logic [CountW-1:0] count
);

  localparam int unsigned SmallDepth = 8;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned StageDepth = 2;

  logic push_accept;
  logic pop_accept;

  assign push_accept = push && (!full || pop);
  assign pop_accept  = pop && !empty;

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + CountW'(push_accept) - CountW'(pop_accept);
    end
  end

  assign full = (count == CountW'(Depth));

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  if (Depth <= SmallDepth) begin : g_flops

    T entry[Depth];
    logic [PtrW-1:0] wr_ptr;
    logic [PtrW-1:0] rd_ptr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push_accept) begin
          wr_ptr <= next_ptr(wr_ptr);
        end
        if (pop_accept) begin
          rd_ptr <= next_ptr(rd_ptr);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_accept) begin
        entry[wr_ptr] <= wdata;
      end
    end

    // Read mux over the entries that exist, so a depth below a power of two has no read past the end
    always_comb begin
      rdata = entry[0];
      for (int index = 1; index < Depth; index++) begin
        if (32'(rd_ptr) == index) begin
          rdata = entry[index];
        end
      end
    end
    assign empty = (count == '0);

  end else begin : g_ram

    logic [PtrW-1:0] wr_ptr;
    logic [PtrW-1:0] rd_ptr;
    logic [CountW-1:0] ram_count;
    logic read_pending;
    logic [1:0] stage_count;
    T stage[StageDepth];
    T stage_next[StageDepth];
    logic stage_level;
    logic bypass_slot;
    T ram_rdata;

    logic [1:0] committed;
    logic room_after_pop;
    logic read_issue;
    logic bypass;
    logic ram_write;
    logic ram_enable;

    // Stage entries plus the read in flight, after this cycle's pop
    assign committed      = stage_count + 2'(read_pending) - 2'(pop_accept);
    assign room_after_pop = (committed < 2'(StageDepth));

    // A push skips the RAM while it holds nothing, landing behind any read in flight.
    assign read_issue     = room_after_pop && (ram_count != '0);
    assign bypass         = push_accept && room_after_pop && (ram_count == '0);
    assign ram_write      = push_accept && !bypass;

    // We write wdata into the slot at wr_ptr in every cycle and let only ram_write advance the
    // pointer. The slot is free, because the output stage keeps two entries out of the RAM, so the
    // late push decision stays off the write enable of every word.
    assign ram_enable     = 1'b1;

    gi_ram_1r1w #(
      .T    (T),
      .Depth(Depth)
    ) u_ram (
      .clk  (clk),
      .we   (ram_enable),
      .waddr(wr_ptr),
      .wdata(wdata),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr       <= '0;
        rd_ptr       <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
        stage_count  <= '0;
      end else begin
        if (ram_write) begin
          wr_ptr <= next_ptr(wr_ptr);
        end
        if (read_issue) begin
          rd_ptr <= next_ptr(rd_ptr);
        end
        ram_count    <= ram_count + CountW'(ram_write) - CountW'(read_issue);
        read_pending <= read_issue;
        stage_count  <= stage_count + 2'(read_pending) + 2'(bypass) - 2'(pop_accept);
      end
    end

    // Output stage, head in entry 0
    always_comb begin
      stage_next[0] = pop_accept ? stage[1] : stage[0];
      stage_next[1] = stage[1];
      stage_level   = stage_count[0] ^ pop_accept;
      bypass_slot   = stage_level | read_pending;

      if (read_pending) begin
        stage_next[stage_level] = ram_rdata;
      end
      if (bypass) begin
        stage_next[bypass_slot] = wdata;
      end
    end

    always_ff @(posedge clk) begin
      stage <= stage_next;
    end

    assign rdata = stage[0];
    assign empty = (stage_count == '0);

`ifndef SYNTHESIS
    a_ram_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) <= Depth);

    a_stage_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_count) <= StageDepth);

    // The stage is never starved while the RAM holds entries
    a_stage_fed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (ram_count != '0) |-> (32'(stage_count) + 32'(read_pending) == StageDepth));

    // The slot at wr_ptr holds no entry, so the write in every cycle overwrites nothing
    a_write_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) < Depth);

    // The register file macros leave a read of the word being written undefined
    a_no_read_of_write :
    assert property (@(posedge clk) disable iff (!rst_n) ram_enable && read_issue |-> wr_ptr != rd_ptr);
`endif

  end

`ifndef SYNTHESIS
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push || pop);

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth);

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  // Entries leave unchanged and in order, checked against a plain ring of the same depth
  T model[Depth];
  logic [PtrW-1:0] model_wr_ptr;
  logic [PtrW-1:0] model_rd_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_ptr <= '0;
      model_rd_ptr <= '0;
    end else begin
      if (push_accept) begin
        model[model_wr_ptr] <= wdata;
        model_wr_ptr        <= next_ptr(model_wr_ptr);
      end
      if (pop_accept) begin
        model_rd_ptr <= next_ptr(model_rd_ptr);
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> rdata == model[model_rd_ptr]);
`endif

endmodule
