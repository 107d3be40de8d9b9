// Checks of the hardware clock at its ports, bound into gi_phc in simulation and instantiated
// by the formal harness. The published time of one cycle must follow from that of the cycle
// before and from the frequency word, slew and step in force TxReadyLatency cycles earlier.

module gi_phc_props
  import gi_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input gi_phc_cfg_t       cfg,
  input gi_phc_cmd_t       cmd,
  input gi_phc_status_t    status
);

  localparam int unsigned InputDelay = TxReadyLatency + 1;
  localparam int unsigned SubW = PhcNsW + PhcFracW + 2;
  localparam logic [SubW-1:0] Second = SubW'(NsPerSecond) << PhcFracW;
  localparam logic [SubW-1:0] Increment = {IncNs, IncFrac};

  typedef struct packed {
    logic [FreqW-1:0] freq_word;
    logic [FreqW-1:0] slew_word;
    logic step;
    logic [SecW-1:0] step_sec;
    logic [PhcNsW-1:0] step_ns;
  } input_t;

  // Time starts with the first cycle out of reset
  logic running;
  logic advancing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      advancing <= 1'b0;
    end else begin
      running   <= 1'b1;
      advancing <= running;
    end
  end

  // Slew in force, as the specification counts it
  logic [SlewCyclesW-1:0] slew_left;
  logic [FreqW-1:0] slew_word;
  logic slew_now;
  logic [FreqW-1:0] slew_word_now;

  assign slew_now = cmd.slew ? cmd.slew_cycles != '0 : slew_left != '0;
  assign slew_word_now = cmd.slew ? cmd.slew_word : slew_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_left <= '0;
      slew_word <= '0;
    end else if (cmd.slew) begin
      slew_left <= (cmd.slew_cycles == '0) ? '0 : cmd.slew_cycles - 1'b1;
      slew_word <= cmd.slew_word;
    end else if (slew_left != '0 && running) begin
      slew_left <= slew_left - 1'b1;
    end
  end

  // Inputs of each cycle, kept until they reach the published time
  input_t input_now;
  input_t [InputDelay-1:0] input_line;
  input_t applied;

  always_comb begin
    input_now.freq_word = running ? cfg.freq_word : '0;
    input_now.slew_word = (running && slew_now) ? slew_word_now : '0;
    input_now.step = running && cmd.step;
    input_now.step_sec = cmd.step_sec;
    input_now.step_ns = cmd.step_ns;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_line <= '0;
    end else begin
      input_line <= {input_line[InputDelay-2:0], input_now};
    end
  end

  assign applied = input_line[InputDelay-1];

  // Expected published time from the one of the cycle before
  gi_phc_time_t previous;
  logic [EpochW-1:0] previous_epoch;
  logic [SubW-1:0] subsecond;
  logic [1:0] carry;
  gi_phc_time_t expected;
  logic [EpochW-1:0] expected_epoch;

  always_ff @(posedge clk) begin
    previous       <= status.time_now;
    previous_epoch <= status.epoch;
  end

  always_comb begin
    subsecond = SubW'({previous.ns, previous.frac}) + Increment + SubW'($signed(applied.freq_word))
              + SubW'($signed(applied.slew_word)) + (applied.step ? SubW'({applied.step_ns, PhcFracW'(0)}) : '0);
    if (subsecond >= 2 * Second) begin
      carry = 2'd2;
    end else if (subsecond >= Second) begin
      carry = 2'd1;
    end else begin
      carry = 2'd0;
    end
    subsecond = subsecond - SubW'(carry) * Second;
    expected.ns = PhcNsW'(subsecond >> PhcFracW);
    expected.frac = PhcFracW'(subsecond);
    expected.sec = previous.sec + (applied.step ? applied.step_sec : '0) + SecW'(carry);
    expected_epoch = previous_epoch + EpochW'(applied.step);
  end

`ifdef FORMAL
  a_ns_range :
  assert property (@(posedge clk) !rst_n || 32'(status.time_now.ns) < NsPerSecond);

  a_subsecond :
  assert property (@(posedge clk) !advancing || {status.time_now.ns, status.time_now.frac}
                                  == {expected.ns, expected.frac});

  a_seconds_carry :
  assert property (@(posedge clk) !advancing || status.time_now.sec == expected.sec);

  a_step_epoch :
  assert property (@(posedge clk) !advancing || status.epoch == expected_epoch);

  a_slew_left :
  assert property (@(posedge clk) !rst_n || status.slew_remaining == slew_left);

  // Reachability
  always_comb begin
    if (advancing) begin
      cover (carry == 2'd1 && !applied.step);
      cover (carry == 2'd2);
      cover (applied.step && applied.slew_word != '0 && carry == 2'd1);
      cover (applied.step && $signed(applied.step_sec) < 0 && $signed(applied.slew_word) < 0);
    end
  end
`else
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(status.time_now.ns) < NsPerSecond);

  a_subsecond :
  assert property (@(posedge clk) disable iff (!rst_n)
    running |=> {status.time_now.ns, status.time_now.frac} == {expected.ns, expected.frac});

  a_seconds_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    running |=> status.time_now.sec == $past(status.time_now.sec) + (applied.step ? applied.step_sec : '0)
                                       + SecW'(carry));

  a_step_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    running |=> status.epoch == $past(status.epoch) + EpochW'(applied.step));

  a_slew_left :
  assert property (@(posedge clk) disable iff (!rst_n) status.slew_remaining == slew_left);

  c_step_meets_slew :
  cover property (@(posedge clk) disable iff (!rst_n) running && cmd.step && cmd.slew);
`endif

endmodule
