// Measurements of every port: meanLinkDelay, neighborRateRatio and the ratio window anchor,
// read by the engine when it takes a port's job and written when the job ends.

module gi_pdly_meas
  import gi_pkg::*;
  import gi_pdly_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic            [NumPorts-1:0]       restart,

  // Read by the engine
  input  logic            [   PortW-1:0]       read_port,
  output logic            [LinkDelayW-1:0]     read_mean,
  output logic                                 read_first,
  output logic            [     RrW-1:0]       read_nrr,
  output gi_pdly_anchor_t                      read_anchor,

  // Written at the end of a job
  input  logic            [   PortW-1:0]       write_port,
  input  logic                                 write_mean,
  input  logic                                 keep_first,
  input  logic            [LinkDelayW-1:0]     mean_value,
  input  logic                                 write_nrr,
  input  logic            [     RrW-1:0]       nrr_value,
  input  logic                                 write_anchor,
  input  gi_pdly_anchor_t                      anchor_value,
  input  logic                                 write_count,
  input  logic            [ WindowW-1:0]       count_value,

  output gi_pdly_status_t [NumPorts-1:0]       status
);

  localparam logic [RrW-1:0] RrOne = RrW'(1) << RrFracW;

  logic [NumPorts-1:0][LinkDelayW-1:0] mean_q;
  logic [NumPorts-1:0] mean_valid_q;
  logic [NumPorts-1:0] first_q;
  logic [NumPorts-1:0][RrW-1:0] nrr_q;
  logic [NumPorts-1:0] nrr_valid_q;
  logic [NumPorts-1:0] anchor_valid_q;
  logic [NumPorts-1:0][WindowW-1:0] count_q;
  logic [NumPorts-1:0][PortIdW-1:0] anchor_responder_q;
  logic [NumPorts-1:0][BodyTsW-1:0] anchor_t3_q;
  logic [NumPorts-1:0][CfW-1:0] anchor_cf_q;
  logic [NumPorts-1:0][FrtW-1:0] anchor_t4_q;

  assign read_mean = mean_q[read_port];
  assign read_first = first_q[read_port];
  assign read_nrr = nrr_q[read_port];
  assign read_anchor = '{
          valid: anchor_valid_q[read_port],
          responder: anchor_responder_q[read_port],
          t3: anchor_t3_q[read_port],
          cf: anchor_cf_q[read_port],
          t4: anchor_t4_q[read_port],
          count: count_q[read_port]
      };

  for (genvar port = 0; port < NumPorts; port++) begin : g_status
    assign status[port] = '{
            link_delay_valid: mean_valid_q[port],
            link_delay: mean_q[port],
            nrr_valid: nrr_valid_q[port],
            nrr: nrr_q[port]
        };
  end

  // A restart wins over the end of a job on the same port, so the next sample starts afresh
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q         <= '0;
      mean_valid_q   <= '0;
      first_q        <= '1;
      nrr_q          <= {NumPorts{RrOne}};
      nrr_valid_q    <= '0;
      anchor_valid_q <= '0;
      count_q        <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (restart[port]) begin
          first_q[port] <= 1'b1;
        end else if (write_port == PortW'(port) && write_mean && !keep_first) begin
          first_q[port] <= 1'b0;
        end
        if (write_port == PortW'(port)) begin
          if (write_mean) begin
            mean_q[port]       <= mean_value;
            mean_valid_q[port] <= 1'b1;
          end
          if (write_nrr) begin
            nrr_q[port]       <= nrr_value;
            nrr_valid_q[port] <= 1'b1;
          end
          if (write_anchor) begin
            anchor_valid_q[port] <= 1'b1;
            count_q[port]        <= '0;
          end else if (write_count) begin
            count_q[port] <= count_value;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (write_anchor && write_port == PortW'(port)) begin
        anchor_responder_q[port] <= anchor_value.responder;
        anchor_t3_q[port]        <= anchor_value.t3;
        anchor_cf_q[port]        <= anchor_value.cf;
        anchor_t4_q[port]        <= anchor_value.t4;
      end
    end
  end

  // Fields the writer does not drive
  logic unused_anchor;

  assign unused_anchor = ^{anchor_value.valid, anchor_value.count};

`ifndef SYNTHESIS
  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_anchor && write_count));

  a_nrr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_nrr |-> nrr_value >= (RrOne >> 1) && nrr_value < RrOne + (RrOne >> 1));

  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    a_mean_zero_until_valid :
    assert property (@(posedge clk) disable iff (!rst_n) !mean_valid_q[port] |-> mean_q[port] == '0);

    a_nrr_one_until_valid :
    assert property (@(posedge clk) disable iff (!rst_n) !nrr_valid_q[port] |-> nrr_q[port] == RrOne);
  end
`endif

endmodule
