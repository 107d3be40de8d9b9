// Servo. Each domain's Syncs and Follow_Ups from its upstream port become pairs, and one engine
// works through the pairs in turn. For every pair it forms t1 and advances the domain's rate
// ratio window. For the slave domain it then forms the offset and applies the epoch, step,
// outlier and PI rules in that order. Sums and products go through the term engine and divisions
// through the shared divider, so a pair takes between about 25 and 330 cycles.

module gi_servo
  import gi_pkg::*;
  import gi_servo_pkg::*;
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

  typedef enum logic [3:0] {
    StIdle,
    StOrigin,
    StRateNumerator,
    StRateDenominator,
    StRateDivide,
    StServo,
    StOffset,
    StStepAbove,
    StStepBelow,
    StStepSize,
    StStepDivide,
    StOutlierAbove,
    StOutlierBelow,
    StAccept,
    StLoop,
    StClamp
  } state_e;

  localparam int unsigned LoopW = 2 * FreqW;
  localparam int unsigned CountW = WindowW + 1;
  localparam logic [DivDenW-1:0] Giga = DivDenW'(NsPerSecond);
  localparam logic [PhcNsW-1:0] NsLast = PhcNsW'(NsPerSecond - 1);
  localparam logic [FreqW-1:0] FreqMax = {1'b0, {(FreqW - 1) {1'b1}}};
  localparam int unsigned NarrowW = ServoOffsetW + 3;
  localparam logic [ServoOffsetW-1:0] OffsetMax = {1'b0, {(ServoOffsetW - 1) {1'b1}}};
  localparam logic [ServoOffsetW-1:0] OffsetMin = {1'b1, {(ServoOffsetW - 1) {1'b0}}};

  // A step the servo commands reaches the published epoch this many cycles after its pulse,
  // exactly as a step written in that cycle would
  localparam int unsigned StepLatency = 2 + TxReadyLatency;
  localparam int unsigned StepTimerW = $clog2(StepLatency + 1);

  // Pairs of every domain
  logic [NumDomains-1:0] pair_valid;
  gi_servo_pair_t [NumDomains-1:0] pair;
  logic [NumDomains-1:0] pair_pop;
  logic [NumDomains-1:0] lost;

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_intake
    gi_servo_intake #(
      .DomainIndex(domain),
      .evt_t      (evt_t)
    ) u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .domain_cfg(cfg.domain[domain]),
      .evt_valid (evt_valid),
      .evt       (evt),
      .pair_valid(pair_valid[domain]),
      .pair      (pair[domain]),
      .pair_pop  (pair_pop[domain]),
      .lost      (lost[domain])
    );
  end

  // Next pair, domains in turn
  state_e state;
  state_e state_next;
  logic [NumDomains-1:0] grant;

  gi_rr_arb #(
    .Width(NumDomains)
  ) u_arb (
    .clk  (clk),
    .rst_n(rst_n),
    .req  ((state == StIdle) ? pair_valid : '0),
    .grant(grant)
  );

  assign pair_pop = grant;

  gi_servo_pair_t granted_pair;
  logic [DomainIdxW-1:0] granted_domain;

  always_comb begin
    granted_pair   = '0;
    granted_domain = '0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      if (grant[domain]) begin
        granted_pair   = granted_pair | pair[domain];
        granted_domain = granted_domain | DomainIdxW'(domain);
      end
    end
  end

  gi_servo_pair_t job;
  logic [DomainIdxW-1:0] job_domain;

  always_ff @(posedge clk) begin
    if (|grant) begin
      job <= granted_pair;
    end
  end

  // Engine and divider
  logic mac_start;
  gi_servo_prog_e mac_prog;
  gi_servo_operand_t operand;
  logic mac_busy;
  logic mac_done;
  logic [Limbs-1:0][LimbW-1:0] mac_limbs;
  logic [WideW-1:0] mac_result;
  logic mac_negative;

  gi_servo_mac u_mac (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (mac_start),
    .prog    (mac_prog),
    .operand (operand),
    .busy    (mac_busy),
    .done    (mac_done),
    .result  (mac_limbs),
    .negative(mac_negative)
  );

  assign mac_result = mac_limbs;

  logic div_start;
  logic [DivNumW-1:0] div_numerator;
  logic [DivDenW-1:0] div_denominator;
  logic div_busy;
  logic div_done;
  logic div_overflow;
  logic [DivNumW-1:0] quotient;
  logic [DivDenW-1:0] remainder;

  gi_div #(
    .NumW(DivNumW),
    .DenW(DivDenW)
  ) u_div (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (div_start),
    .numerator  (div_numerator),
    .denominator(div_denominator),
    .busy       (div_busy),
    .done       (div_done),
    .overflow   (div_overflow),
    .quotient   (quotient),
    .remainder  (remainder)
  );

  // Working values
  logic [WideW-1:0] origin;
  logic [RateNumW-1:0] rate_numerator;
  logic numerator_ok;
  logic [WideW-1:0] offset;
  logic [WideW-1:0] offset_prev;
  logic above;
  logic step_negative;
  logic [LoopW-1:0] loop_sum;
  logic [ServoOffsetW-1:0] error;

  // Rate windows
  logic [NumDomains-1:0][WideW-1:0] origin_anchor;
  logic [NumDomains-1:0][FrtW-1:0] stamp_anchor;
  logic [NumDomains-1:0][WindowW-1:0] window_count;
  logic [NumDomains-1:0][RrW-1:0] rr;
  logic [NumDomains-1:0] rr_valid;
  logic [CountW-1:0] window_length;
  logic window_full;
  logic rate_in_range;

  assign window_length = (job.window == '0) ? CountW'(1) : CountW'(job.window);
  assign window_full   = (CountW'(window_count[job_domain]) + CountW'(1) >= window_length);
  assign rate_in_range = (quotient[DivNumW-1:RrFracW+1] == '0) && (quotient[RrFracW] != quotient[RrFracW-1]);

  // Loop state
  logic [FreqW-1:0] freq;
  logic [ServoOffsetW-1:0] error_prev;
  logic accepted;
  logic [RunW-1:0] reject_run;
  logic step_wait;
  logic [StepTimerW-1:0] step_timer;
  logic [EpochW-1:0] epoch_q;
  logic epoch_changed;
  logic restart_seen;
  logic servo_job;
  logic stale;
  logic step_check;
  logic outlier_check;
  logic compare_outlier;
  logic [LinkDelayW-1:0] path_delay;

  assign servo_job = cfg.servo.enable && (job_domain == cfg.servo.domain);
  assign stale = (job.local_stamp.epoch != epoch) || step_wait;
  assign step_wait = (step_timer != '0);
  assign epoch_changed = (epoch != epoch_q);
  assign step_check = (cfg.servo.step_threshold != '0);
  assign outlier_check = (cfg.servo.outlier_threshold != '0) && accepted && (reject_run < cfg.servo.outlier_run);
  assign compare_outlier = (state == StOutlierAbove) || (state == StOutlierBelow);

  // Registered to keep the two table lookups off the engine's operand path
  always_ff @(posedge clk) begin
    path_delay <= cfg.servo.path_delay_register ? cfg.servo.path_delay
                                                : cfg.port[cfg.domain[job_domain].upstream_port].link_delay;
  end

  always_comb begin
    operand.origin_sec    = job.origin_sec;
    operand.origin_ns     = job.origin_ns;
    operand.cf_sync       = job.cf_sync;
    operand.cf_follow_up  = job.cf_follow_up;
    operand.origin        = origin;
    operand.origin_anchor = origin_anchor[job_domain];
    operand.stamp         = job.stamp;
    operand.stamp_anchor  = stamp_anchor[job_domain];
    operand.local_sec     = job.local_stamp.sec;
    operand.local_ns      = job.local_stamp.ns;
    operand.local_frac    = job.local_stamp.frac;
    operand.path_delay    = path_delay;
    operand.offset        = offset;
    operand.base          = compare_outlier ? offset_prev : '0;
    operand.threshold     = compare_outlier ? cfg.servo.outlier_threshold : cfg.servo.step_threshold;
    operand.gain_a        = cfg.servo.ka;
    operand.gain_b        = cfg.servo.kb;
    operand.freq          = freq;
    operand.error         = error;
    operand.error_prev    = error_prev;
  end

  // Step size, floor(-offset / 2^16) ns, divided as its magnitude less one when negative
  logic [StepNsW-1:0] step_ns;
  logic [StepNsW-1:0] step_magnitude;

  assign step_ns = mac_result[WideW-1:LimbW];
  assign step_magnitude = step_ns[StepNsW-1] ? ~step_ns : step_ns;

  always_comb begin
    if (state == StStepSize) begin
      div_numerator   = DivNumW'(step_magnitude);
      div_denominator = Giga;
    end else begin
      div_numerator   = {rate_numerator, {RrFracW{1'b0}}};
      div_denominator = mac_result[DivDenW-1:0];
    end
  end

  // Sequence
  always_comb begin
    state_next = state;
    mac_start  = 1'b0;
    mac_prog   = ProgOrigin;
    div_start  = 1'b0;
    case (state)
      StIdle: begin
        if (|grant) begin
          mac_start  = 1'b1;
          state_next = StOrigin;
        end
      end
      StOrigin: begin
        if (mac_done) begin
          if (!job.restart && window_full) begin
            mac_start  = 1'b1;
            mac_prog   = ProgRateNumerator;
            state_next = StRateNumerator;
          end else begin
            state_next = StServo;
          end
        end
      end
      StRateNumerator: begin
        if (mac_done) begin
          mac_start  = 1'b1;
          mac_prog   = ProgRateDenominator;
          state_next = StRateDenominator;
        end
      end
      StRateDenominator: begin
        if (mac_done) begin
          div_start  = numerator_ok;
          state_next = numerator_ok ? StRateDivide : StServo;
        end
      end
      StRateDivide: begin
        if (div_done) begin
          state_next = StServo;
        end
      end
      StServo: begin
        if (servo_job && !stale) begin
          mac_start  = 1'b1;
          mac_prog   = ProgOffset;
          state_next = StOffset;
        end else begin
          state_next = StIdle;
        end
      end
      StOffset, StStepBelow: begin
        if (mac_done) begin
          if (state == StOffset && step_check) begin
            mac_start  = 1'b1;
            mac_prog   = ProgAbove;
            state_next = StStepAbove;
          end else if (state == StStepBelow && (above || mac_negative)) begin
            mac_start  = 1'b1;
            mac_prog   = ProgStep;
            state_next = StStepSize;
          end else if (outlier_check) begin
            mac_start  = 1'b1;
            mac_prog   = ProgAbove;
            state_next = StOutlierAbove;
          end else begin
            state_next = StAccept;
          end
        end
      end
      StStepAbove, StOutlierAbove: begin
        if (mac_done) begin
          mac_start  = 1'b1;
          mac_prog   = ProgBelow;
          state_next = (state == StStepAbove) ? StStepBelow : StOutlierBelow;
        end
      end
      StStepSize: begin
        if (mac_done) begin
          div_start  = 1'b1;
          state_next = StStepDivide;
        end
      end
      StStepDivide: begin
        if (div_done) begin
          state_next = StIdle;
        end
      end
      StOutlierBelow: begin
        if (mac_done) begin
          state_next = (above || mac_negative) ? StIdle : StAccept;
        end
      end
      StAccept: begin
        mac_start  = 1'b1;
        mac_prog   = ProgLoop;
        state_next = StLoop;
      end
      StLoop: begin
        if (mac_done) begin
          state_next = StClamp;
        end
      end
      default: begin
        state_next = StIdle;
      end
    endcase
  end

  // Loop output and its clamp
  logic [FreqW-1:0] limit;
  logic loop_fits;
  logic loop_high;
  logic loop_low;
  logic [FreqW-1:0] freq_next;

  assign limit = cfg.servo.freq_limit[FreqW-1] ? FreqMax : cfg.servo.freq_limit;
  assign loop_fits = (loop_sum[LoopW-1:FreqW-1] == '0) || (loop_sum[LoopW-1:FreqW-1] == '1);

  // A value below -limit is one at or below ~limit, which needs no negation
  assign loop_high = loop_fits ? ($signed(loop_sum[FreqW-1:0]) > $signed(limit)) : !loop_sum[LoopW-1];
  assign loop_low = loop_fits ? ($signed(loop_sum[FreqW-1:0]) <= $signed(~limit)) : loop_sum[LoopW-1];
  assign freq_next = loop_high ? limit : loop_low ? (~limit + 1'b1) : loop_sum[FreqW-1:0];

  // Offset limited to 32 bits, and its negation
  function automatic logic [ServoOffsetW-1:0] saturate(input logic [WideW-1:0] value);
    if (value[WideW-1:ServoOffsetW-1] == '0 || value[WideW-1:ServoOffsetW-1] == '1) begin
      return value[ServoOffsetW-1:0];
    end
    return value[WideW-1] ? OffsetMin : OffsetMax;
  endfunction

  function automatic logic [ServoOffsetW-1:0] negate_saturate(input logic [WideW-1:0] value);
    logic [NarrowW-1:0] negated;
    if (value[WideW-1:NarrowW-2] != '0 && value[WideW-1:NarrowW-2] != '1) begin
      return value[WideW-1] ? OffsetMax : OffsetMin;
    end
    negated = -value[NarrowW-1:0];
    if (negated[NarrowW-1:ServoOffsetW-1] == '0 || negated[NarrowW-1:ServoOffsetW-1] == '1) begin
      return negated[ServoOffsetW-1:0];
    end
    return negated[NarrowW-1] ? OffsetMin : OffsetMax;
  endfunction

  // Working values, loaded as each program ends
  always_ff @(posedge clk) begin
    case (state)
      StOrigin: begin
        if (mac_done) begin
          origin <= mac_result;
          if (job.restart) begin
            origin_anchor[job_domain] <= mac_result;
            stamp_anchor[job_domain]  <= job.stamp;
          end
        end
      end
      StRateNumerator: begin
        if (mac_done) begin
          rate_numerator <= mac_result[RateNumW-1:0];
          numerator_ok   <= !mac_negative && (mac_result[WideW-1:RateNumW] == '0) && (mac_result != '0);
        end
      end
      StRateDenominator: begin
        if (mac_done) begin
          origin_anchor[job_domain] <= origin;
          stamp_anchor[job_domain]  <= job.stamp;
        end
      end
      StOffset: begin
        if (mac_done) begin
          offset <= mac_result;
        end
      end
      StStepAbove, StOutlierAbove: begin
        if (mac_done) begin
          above <= mac_negative;
        end
      end
      StStepSize: begin
        if (mac_done) begin
          step_negative <= step_ns[StepNsW-1];
        end
      end
      StAccept: begin
        error <= negate_saturate(offset);
      end
      StLoop: begin
        if (mac_done) begin
          loop_sum <= mac_result[LimbW+:LoopW];
        end
      end
      StClamp: begin
        offset_prev <= offset;
      end
      default: begin
      end
    endcase
  end

  // Control, loop state and outputs
  logic step_issue;
  logic reject;

  assign step_issue = (state == StStepDivide) && div_done && cfg.servo.enable;
  assign reject = (state == StOutlierBelow) && mac_done && (above || mac_negative);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= StIdle;
      job_domain    <= '0;
      window_count  <= '0;
      rr            <= '0;
      rr_valid      <= '0;
      freq          <= '0;
      error_prev    <= '0;
      accepted      <= 1'b0;
      reject_run    <= '0;
      step_timer    <= '0;
      epoch_q       <= '0;
      restart_seen  <= 1'b0;
      status.offset <= '0;
      step          <= '0;
      cnt           <= '0;
    end else begin
      state      <= state_next;
      step.valid <= 1'b0;
      cnt        <= '0;

      if (|grant) begin
        job_domain <= granted_domain;
      end

      // Rate window
      if (state == StOrigin && mac_done) begin
        if (job.restart) begin
          window_count[job_domain] <= '0;
        end else if (!window_full) begin
          window_count[job_domain] <= window_count[job_domain] + WindowW'(1);
        end
      end
      if (state == StRateDenominator && mac_done) begin
        window_count[job_domain] <= '0;
      end
      if (state == StRateDivide && div_done && rate_in_range) begin
        rr[job_domain]       <= quotient[RrW-1:0];
        rr_valid[job_domain] <= 1'b1;
      end

      // Epoch rule
      if (state == StServo && servo_job && stale) begin
        cnt.pair_discarded <= 1'b1;
      end
      if (state == StOffset && mac_done) begin
        status.offset <= saturate(mac_result);
      end

      // Step rule. Pairs are held off for the fixed time the step takes to reach the published
      // epoch, not until the epoch changes, because a written step may land first or take the
      // servo's place.
      if (step_issue) begin
        step.valid <= 1'b1;
        step.sec   <= step_negative ? ~quotient[SecW-1:0] : quotient[SecW-1:0];
        step.ns    <= step_negative ? NsLast - remainder[PhcNsW-1:0] : remainder[PhcNsW-1:0];
        cnt.step   <= 1'b1;
        accepted   <= 1'b0;
        error_prev <= '0;
        reject_run <= '0;
        step_timer <= StepTimerW'(StepLatency);
      end else if (step_wait) begin
        step_timer <= step_timer - StepTimerW'(1);
      end

      // Outlier rule
      if (reject) begin
        reject_run  <= reject_run + RunW'(1);
        cnt.outlier <= 1'b1;
      end

      // Accepted sample. One that was under way when the epoch changed still moves y, and the
      // loop then starts afresh as if the change had come just after it.
      if (state == StClamp) begin
        freq        <= freq_next;
        error_prev  <= restart_seen ? '0 : error;
        accepted    <= !restart_seen;
        reject_run  <= '0;
        cnt.sample  <= 1'b1;
        cnt.clamped <= loop_high || loop_low;
      end

      // Any change of the step epoch starts the loop again, whoever stepped the clock
      epoch_q <= epoch;
      if (epoch_changed) begin
        error_prev <= '0;
        accepted   <= 1'b0;
        reject_run <= '0;
      end
      if (|grant) begin
        restart_seen <= 1'b0;
      end else if (epoch_changed) begin
        restart_seen <= 1'b1;
      end

      // A disabled servo holds its loop at the start
      if (!cfg.servo.enable) begin
        freq       <= '0;
        error_prev <= '0;
        accepted   <= 1'b0;
        reject_run <= '0;
      end

      cnt.evt_overflow <= EventCountW'(lost[0]) + EventCountW'(lost[1]) + EventCountW'(lost[2]) + EventCountW'(lost[3]);
    end
  end

  // Configuration and divider bits the servo has no use for
  logic unused_signals;

  assign unused_signals = ^{cfg.phc, cfg.trk, cfg.node, remainder[DivDenW-1:PhcNsW], div_overflow};

  assign status.rr = rr;
  assign status.rr_valid = rr_valid;
  assign status.freq_word = freq;

`ifndef SYNTHESIS
  logic clamp_check_q;
  logic [FreqW-1:0] limit_q;
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_check_q <= 1'b0;
      limit_q       <= '0;
      idle_q        <= 1'b1;
    end else begin
      clamp_check_q <= (state == StClamp) && cfg.servo.enable;
      limit_q       <= limit;
      idle_q        <= (state == StIdle);
    end
  end

  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) |pair_pop |-> state == StIdle);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_mac_free :
  assert property (@(posedge clk) disable iff (!rst_n) mac_start |-> !mac_busy);

  a_div_free :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  a_step_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step.valid |=> !step.valid);

  a_step_ns :
  assert property (@(posedge clk) disable iff (!rst_n) step.valid |-> 32'(step.ns) < NsPerSecond);

  a_freq_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg.servo.enable |=> freq == '0);

  logic freq_in_limit;

  assign freq_in_limit = ($signed(freq) <= $signed(limit_q)) && ($signed(freq) >= -$signed(limit_q));

  a_freq_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_check_q |-> freq_in_limit);

  // The servo's own step lands on the published epoch when its wait ends
  a_step_lands :
  assert property (@(posedge clk) disable iff (!rst_n) step_timer == StepTimerW'(1) |=> epoch_changed);

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_rr_check
    a_rr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rr_valid[domain] |-> rr[domain] >= RrW'(1) << (RrFracW - 1)
                                          && rr[domain] < RrW'(3) << (RrFracW - 1));
  end

  // Every pair finishes, the longest through a rate division and a step division
  localparam int unsigned PairCycleLimit = 2 * (DivNumW + 2) + 8 * 24;

  a_pair_finishes :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q && state != StIdle |-> ##[1:PairCycleLimit] state == StIdle);
`endif

endmodule
