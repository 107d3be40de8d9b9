// Hardware clock and free-running time base. We run a lead counter
// TxReadyLatency cycles ahead of the published time, so the slot granted now
// has its stamp ready, and a delay line gives the published time, the history,
// PPS and the capture stamps. The lead counter is cut into pieces that each run
// a cycle behind the one below, so that every add is short, and the pieces meet
// again in the delay line.

module gi_phc
  import gi_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  gi_phc_cfg_t       cfg,
  input  gi_phc_cmd_t       cmd,
  input  logic [1:0]        capture_in,
  output logic [FrtW-1:0]   frt_lead,
  output gi_time_hist_t     hist,
  output logic [CycleW-1:0] cycle_count,
  output gi_phc_status_t    status,
  output logic              pps_out
);

  localparam int unsigned LeadDepth = TxReadyLatency;
  localparam int unsigned CaptureAge = 2;
  localparam int unsigned CaptureN = 2;

  // Split of the nanoseconds; 2^FineNsW divides 10^9
  localparam int unsigned FineNsW = 8;
  localparam int unsigned FineSumW = FineNsW + 2;
  localparam int unsigned CoarseW = PhcNsW - FineNsW;
  localparam int unsigned CoarseSumW = CoarseW + 1;
  localparam logic [CoarseSumW:0] OneWrap = (CoarseSumW + 1)'(NsPerSecond >> FineNsW);
  localparam logic [CoarseSumW:0] TwoWraps = 2 * OneWrap;
  localparam int unsigned HalfFracW = PhcFracW / 2;
  localparam int unsigned SecHalfW = SecW / 2;

  // Delay line stage where the pieces of the lead counter meet
  localparam int unsigned Aligned = 4;

  // FRT counters are split where a carry comes at most every hundred cycles
  localparam int unsigned FrtLowW = 40;
  localparam int unsigned FrtHighW = FrtCountW - FrtLowW;
  localparam int unsigned FrtStampShift = FrtCountW - FrtW;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [PhcNsW-1:0] ns;
    logic [PhcFracW-1:0] frac;
    logic [EpochW-1:0] epoch;
  } lead_t;

  // Time after a number of nominal cycles from zero, for reset values
  function automatic logic [PhcNsW+PhcFracW-1:0] nominal_total(int unsigned cycles);
    return (PhcNsW + PhcFracW)'(cycles) * {IncNs, IncFrac};
  endfunction

  function automatic lead_t nominal_time(int unsigned cycles);
    nominal_time.sec = '0;
    nominal_time.ns = PhcNsW'(nominal_total(cycles) >> PhcFracW);
    nominal_time.frac = PhcFracW'(nominal_total(cycles));
    nominal_time.epoch = '0;
  endfunction

  function automatic logic [HalfFracW-1:0] nominal_frac_low(int unsigned cycles);
    return HalfFracW'(nominal_total(cycles));
  endfunction

  function automatic logic [HalfFracW-1:0] nominal_frac_high(int unsigned cycles);
    return HalfFracW'(nominal_total(cycles) >> HalfFracW);
  endfunction

  function automatic logic [PhcNsW-1:0] nominal_ns(int unsigned cycles);
    return PhcNsW'(nominal_total(cycles) >> PhcFracW);
  endfunction

  // Carry out of the lower (half 0) or upper half of the fraction in the nominal step
  // from the time of a number of cycles
  function automatic logic [1:0] nominal_carry(int unsigned cycles, int unsigned half);
    logic [HalfFracW+1:0] low;
    logic [HalfFracW+1:0] high;
    low = (HalfFracW + 2)'(nominal_frac_low(cycles)) + (HalfFracW + 2)'(IncFrac[HalfFracW-1:0]);
    high = (HalfFracW + 2)'(nominal_frac_high(cycles)) + (HalfFracW + 2)'(IncFrac[PhcFracW-1:HalfFracW]) +
        (low >> HalfFracW);
    return 2'(((half == 0) ? low : high) >> HalfFracW);
  endfunction

  // Carry of the fine nanoseconds in the nominal step from the time of a number of cycles
  function automatic logic [1:0] nominal_fine_carry(int unsigned cycles);
    logic [FineSumW-1:0] sum;
    sum = FineSumW'(FineNsW'(nominal_ns(cycles))) + FineSumW'(IncNs) + FineSumW'(nominal_carry(cycles, 1));
    return 2'(sum >> FineNsW);
  endfunction

  function automatic gi_ts_t to_stamp(lead_t value);
    to_stamp.sec = value.sec;
    to_stamp.ns = NsW'(value.ns);
    to_stamp.frac = value.frac[PhcFracW-1-:TsFracW];
    to_stamp.epoch = value.epoch;
  endfunction

  // Time starts with cycle 0, the first cycle out of reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Cycle counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else if (running) begin
      cycle_count <= cycle_count + CycleW'(1);
    end
  end

  // Free-running time, lead and published
  localparam int unsigned FrtLead = 0;
  localparam int unsigned FrtPublished = 1;

  logic [1:0][FrtCountW-1:0] frt_count;

  for (genvar which = 0; which < 2; which++) begin : g_frt
    localparam logic [FrtCountW-1:0] Start = (which == FrtLead) ? FrtCountW'(LeadDepth) * FrtInc : '0;

    logic [FrtLowW-1:0] low;
    logic [FrtHighW-1:0] high;
    logic [FrtHighW-1:0] high_plus_one;
    logic [FrtLowW:0] low_sum;

    assign low_sum = {1'b0, low} + {1'b0, FrtInc[FrtLowW-1:0]};

    // high_plus_one trails a carry by a cycle, which is safe because carries
    // are about a hundred cycles apart.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low           <= Start[FrtLowW-1:0];
        high          <= Start[FrtCountW-1:FrtLowW];
        high_plus_one <= Start[FrtCountW-1:FrtLowW] + FrtHighW'(1);
      end else begin
        high_plus_one <= high + FrtHighW'(1);
        if (running) begin
          low <= low_sum[FrtLowW-1:0];
          if (low_sum[FrtLowW]) begin
            high <= high_plus_one;
          end
        end
      end
    end

    assign frt_count[which] = {high, low};
  end

  logic [FrtW-1:0] frt_published;

  assign frt_lead = frt_count[FrtLead][FrtCountW-1:FrtStampShift];
  assign frt_published = frt_count[FrtPublished][FrtCountW-1:FrtStampShift];

  // Slew. The word counts from the cycle of the command, and the register
  // holds the cycles that remain after the current one.
  logic [FreqW-1:0] slew_word;
  logic [SlewCyclesW-1:0] slew_remaining;
  logic slewing;
  logic slew_now;
  logic [FreqW-1:0] slew_word_now;

  assign slew_now = cmd.slew ? (cmd.slew_cycles != '0) : slewing;
  assign slew_word_now = cmd.slew ? cmd.slew_word : slew_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_word      <= '0;
      slew_remaining <= '0;
      slewing        <= 1'b0;
    end else if (cmd.slew) begin
      slew_word      <= cmd.slew_word;
      slew_remaining <= (cmd.slew_cycles == '0) ? '0 : cmd.slew_cycles - 1;
      slewing        <= cmd.slew_cycles > 1;
    end else if (slewing && running) begin
      slew_remaining <= slew_remaining - 1;
      slewing        <= slew_remaining != 1;
    end
  end

  // Lead counter. We add the time in six pieces, each a cycle behind the one below
  // it and fed that piece's carry from a register, so no carry runs further than one
  // piece in a cycle: the fraction in two halves, the nanoseconds in a fine and a
  // coarse part, and the seconds in two halves. The inputs are delayed to meet their
  // piece, and the pieces are delayed again to meet at stage Aligned of the delay line.
  logic step;
  logic [FreqW-1:0] slew_add;
  logic [FineSumW-1:0] ns_term;

  assign step = cmd.step && running;
  assign slew_add = slew_now ? slew_word_now : '0;

  // Nanoseconds of the increment. Negative words borrow from them.
  assign ns_term = FineSumW'(IncNs) + (step ? FineSumW'(cmd.step_ns[FineNsW-1:0]) : '0)
                 - FineSumW'(cfg.freq_word[FreqW-1]) - FineSumW'(slew_add[FreqW-1]);

  // Inputs delayed to their pieces. The step's coarse part goes in with one and two
  // wraps already taken off.
  logic [HalfFracW-1:0] freq_high_q;
  logic [HalfFracW-1:0] slew_high_q;
  logic [1:0][FineSumW-1:0] ns_term_q;
  logic [1:0][CoarseW-1:0] step_coarse_line;
  logic [2:0][CoarseSumW:0] step_coarse_q;
  logic [3:0][SecHalfW-1:0] step_sec_low_q;
  logic [4:0][SecHalfW-1:0] step_sec_high_q;
  logic [4:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_high_q <= '0;
      slew_high_q <= '0;
      ns_term_q <= {2{FineSumW'(IncNs)}};
      step_coarse_line <= '0;
      step_coarse_q <= {-TwoWraps, -OneWrap, (CoarseSumW + 1)'(0)};
      step_sec_low_q <= '0;
      step_sec_high_q <= '0;
      step_q <= '0;
    end else if (running) begin
      freq_high_q <= cfg.freq_word[PhcFracW-1:HalfFracW];
      slew_high_q <= slew_add[PhcFracW-1:HalfFracW];
      ns_term_q <= {ns_term_q[0], ns_term};
      step_coarse_line <= {step_coarse_line[0], step ? cmd.step_ns[PhcNsW-1:FineNsW] : '0};
      step_coarse_q[0] <= {2'b00, step_coarse_line[1]};
      step_coarse_q[1] <= {2'b00, step_coarse_line[1]} - OneWrap;
      step_coarse_q[2] <= {2'b00, step_coarse_line[1]} - TwoWraps;
      step_sec_low_q <= {step_sec_low_q[2:0], step ? cmd.step_sec[SecHalfW-1:0] : '0};
      step_sec_high_q <= {step_sec_high_q[3:0], step ? cmd.step_sec[SecW-1:SecHalfW] : '0};
      step_q <= {step_q[3:0], step};
    end
  end

  // Pieces 0 and 1, the halves of the fraction
  logic [HalfFracW-1:0] frac_low;
  logic [HalfFracW+1:0] frac_low_sum;
  logic [1:0] frac_low_carry_q;
  logic [HalfFracW-1:0] frac_high;
  logic [HalfFracW+1:0] frac_high_sum;
  logic [1:0] frac_high_carry_q;

  assign frac_low_sum = (HalfFracW + 2)'(frac_low) + (HalfFracW + 2)'(IncFrac[HalfFracW-1:0])
                      + (HalfFracW + 2)'(cfg.freq_word[HalfFracW-1:0]) + (HalfFracW + 2)'(slew_add[HalfFracW-1:0]);
  assign frac_high_sum = (HalfFracW + 2)'(frac_high) + (HalfFracW + 2)'(IncFrac[PhcFracW-1:HalfFracW])
                       + (HalfFracW + 2)'(freq_high_q) + (HalfFracW + 2)'(slew_high_q)
                       + (HalfFracW + 2)'(frac_low_carry_q);

  // Piece 2, the fine nanoseconds. They carry 0, 1 or 2 units of 256 ns.
  logic [FineNsW-1:0] fine;
  logic [FineSumW-1:0] fine_sum;
  logic [1:0] fine_carry_q;

  assign fine_sum = FineSumW'(fine) + ns_term_q[1] + FineSumW'(frac_high_carry_q);

  // Piece 3, the coarse nanoseconds. Each wrap count has its own add, and the sign
  // of the result picks the one in range.
  logic [CoarseW-1:0] coarse;
  logic [2:0][CoarseSumW:0] coarse_total;
  logic [1:0] wrap;
  logic [CoarseW-1:0] coarse_next;
  logic [1:0] wrap_q;

  for (genvar wraps = 0; wraps < 3; wraps++) begin : g_coarse
    assign coarse_total[wraps] = {2'b00, coarse} + step_coarse_q[wraps] + (CoarseSumW + 1)'(fine_carry_q);
  end

  always_comb begin
    if (!coarse_total[2][CoarseSumW]) begin
      wrap = 2'd2;
      coarse_next = coarse_total[2][CoarseW-1:0];
    end else if (!coarse_total[1][CoarseSumW]) begin
      wrap = 2'd1;
      coarse_next = coarse_total[1][CoarseW-1:0];
    end else begin
      wrap = 2'd0;
      coarse_next = coarse_total[0][CoarseW-1:0];
    end
  end

  // Pieces 4 and 5, the halves of the seconds, and the step epoch
  logic [SecHalfW-1:0] sec_low;
  logic [SecHalfW+1:0] sec_low_sum;
  logic [1:0] sec_low_carry_q;
  logic [SecHalfW-1:0] sec_high;
  logic [EpochW-1:0] epoch;

  assign sec_low_sum = (SecHalfW + 2)'(sec_low) + (SecHalfW + 2)'(step_sec_low_q[3]) + (SecHalfW + 2)'(wrap_q);

  // Lead update. Each piece starts from its part of the nominal time of its own lag,
  // and each carry register from the carry of the nominal step before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_low <= nominal_frac_low(LeadDepth);
      frac_low_carry_q <= nominal_carry(LeadDepth - 1, 0);
      frac_high <= nominal_frac_high(LeadDepth - 1);
      frac_high_carry_q <= nominal_carry(LeadDepth - 2, 1);
      fine <= FineNsW'(nominal_ns(LeadDepth - 2));
      fine_carry_q <= nominal_fine_carry(LeadDepth - 3);
      coarse <= CoarseW'(nominal_ns(LeadDepth - 3) >> FineNsW);
      wrap_q <= '0;
      sec_low <= '0;
      sec_low_carry_q <= '0;
      sec_high <= '0;
      epoch <= '0;
    end else if (running) begin
      frac_low <= frac_low_sum[HalfFracW-1:0];
      frac_low_carry_q <= frac_low_sum[HalfFracW+1:HalfFracW];
      frac_high <= frac_high_sum[HalfFracW-1:0];
      frac_high_carry_q <= frac_high_sum[HalfFracW+1:HalfFracW];
      fine <= fine_sum[FineNsW-1:0];
      fine_carry_q <= fine_sum[FineSumW-1:FineNsW];
      coarse <= coarse_next;
      wrap_q <= wrap;
      sec_low <= sec_low_sum[SecHalfW-1:0];
      sec_low_carry_q <= sec_low_sum[SecHalfW+1:SecHalfW];
      sec_high <= sec_high + step_sec_high_q[4] + SecHalfW'(sec_low_carry_q);
      if (step_q[4]) begin
        epoch <= epoch + EpochW'(1);
      end
    end
  end

  // Pieces delayed to meet
  logic [4:0][HalfFracW-1:0] frac_low_line;
  logic [3:0][HalfFracW-1:0] frac_high_line;
  logic [2:0][FineNsW-1:0] fine_line;
  logic [1:0][CoarseW-1:0] coarse_line;
  logic [SecHalfW-1:0] sec_low_line;
  lead_t aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int delay = 0; delay < 5; delay++) begin
        frac_low_line[delay] <= nominal_frac_low(LeadDepth - 1 - delay);
      end
      for (int delay = 0; delay < 4; delay++) begin
        frac_high_line[delay] <= nominal_frac_high(LeadDepth - 2 - delay);
      end
      for (int delay = 0; delay < 3; delay++) begin
        fine_line[delay] <= FineNsW'(nominal_ns(LeadDepth - 3 - delay));
      end
      for (int delay = 0; delay < 2; delay++) begin
        coarse_line[delay] <= CoarseW'(nominal_ns(LeadDepth - 4 - delay) >> FineNsW);
      end
      sec_low_line <= '0;
    end else if (running) begin
      frac_low_line <= {frac_low_line[3:0], frac_low};
      frac_high_line <= {frac_high_line[2:0], frac_high};
      fine_line <= {fine_line[1:0], fine};
      coarse_line <= {coarse_line[0], coarse};
      sec_low_line <= sec_low;
    end
  end

  assign aligned = '{
          sec: {sec_high, sec_low_line},
          ns: {coarse_line[1], fine_line[2]},
          frac: {frac_high_line[3], frac_low_line[4]},
          epoch: epoch
      };

  // Delay line to the published time
  lead_t [LeadDepth-1:Aligned+1] lead_line;
  lead_t published;

  for (genvar stage = Aligned + 1; stage < LeadDepth; stage++) begin : g_lead_line
    lead_t previous;

    if (stage == Aligned + 1) begin : g_first
      assign previous = aligned;
    end else begin : g_later
      assign previous = lead_line[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lead_line[stage] <= nominal_time(LeadDepth - 1 - stage);
      end else if (running) begin
        lead_line[stage] <= previous;
      end
    end
  end

  assign published = lead_line[LeadDepth-1];

  // History of published times
  gi_ts_t [HistoryDepth-1:1] phc_history;
  logic [HistoryDepth-1:1][FrtW-1:0] frt_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_history <= '0;
      frt_history <= '0;
    end else if (running) begin
      phc_history <= {phc_history[HistoryDepth-2:1], to_stamp(published)};
      frt_history <= {frt_history[HistoryDepth-2:1], frt_published};
    end
  end

  assign hist.cycle = cycle_count;
  assign hist.frt   = {frt_history, frt_published};
  assign hist.phc   = {phc_history, to_stamp(published)};

  // PPS rises in the first published cycle of a new seconds value. The seconds compare is made a
  // cycle early, one stage further up the line when it moves, so the edge leaves a flop.
  logic pps_edge;
  logic sec_change;
  logic [PpsWidthW-1:0] pps_remaining;
  logic pps_pulse;

  assign pps_edge = running && sec_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_change <= 1'b0;
    end else if (running) begin
      sec_change <= (lead_line[LeadDepth-3].sec != lead_line[LeadDepth-2].sec);
    end else begin
      sec_change <= (lead_line[LeadDepth-2].sec != published.sec);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_out       <= 1'b0;
      pps_remaining <= '0;
      pps_pulse     <= 1'b0;
    end else begin
      pps_pulse <= pps_edge;
      if (pps_edge) begin
        pps_out       <= 1'b1;
        pps_remaining <= (cfg.pps_width == '0) ? '0 : cfg.pps_width - 1;
      end else if (pps_remaining != '0) begin
        pps_remaining <= pps_remaining - 1;
      end else begin
        pps_out <= 1'b0;
      end
    end
  end

  // Captures carry the published time of the cycle in which the input rose,
  // which the synchronizer shows two cycles later
  logic   [CaptureN-1:0] capture_level;
  logic   [CaptureN-1:0] capture_level_q;
  logic   [CaptureN-1:0] capture_valid;
  gi_ts_t [CaptureN-1:0] capture_stamp;

  // Edges count only once the synchronizer and the previous level hold samples taken after the
  // reset. A pin held high through the reset would otherwise show a rising edge.
  logic   [CaptureAge:0] capture_armed;
  logic                  capture_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_armed <= '0;
    end else begin
      capture_armed <= {capture_armed[CaptureAge-1:0], 1'b1};
    end
  end

  assign capture_ready = capture_armed[CaptureAge];

  for (genvar index = 0; index < CaptureN; index++) begin : g_capture
    gi_sync #(
      .Stages(CaptureAge)
    ) u_capture_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (capture_in[index]),
      .q    (capture_level[index])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_level_q[index] <= 1'b0;
        capture_valid[index]   <= 1'b0;
        capture_stamp[index]   <= '0;
      end else begin
        capture_level_q[index] <= capture_level[index];
        capture_valid[index]   <= capture_ready && capture_level[index] && !capture_level_q[index];
        if (capture_ready && capture_level[index] && !capture_level_q[index]) begin
          capture_stamp[index] <= phc_history[CaptureAge];
        end
      end
    end
  end

  // Status
  assign status.time_now = '{sec: published.sec, ns: published.ns, frac: published.frac};
  assign status.epoch = published.epoch;
  assign status.frt_now = frt_published;
  assign status.slew_remaining = slew_remaining;
  assign status.pps = pps_pulse;
  assign status.capture_valid = capture_valid;
  assign status.capture = capture_stamp;

`ifndef SYNTHESIS
  lead_t published_previous;
  gi_ts_t [HistoryDepth-1:0] phc_history_previous;
  logic [HistoryDepth-1:0][FrtW-1:0] frt_history_previous;
  logic [FrtCountW-1:0] frt_previous;
  logic [CycleW-1:0] cycle_previous;
  logic [EpochW-1:0] epoch_previous;
  logic step_previous;
  logic running_previous;

  always_ff @(posedge clk) begin
    published_previous   <= published;
    phc_history_previous <= hist.phc;
    frt_history_previous <= hist.frt;
    frt_previous         <= frt_count[FrtPublished];
    cycle_previous       <= cycle_count;
    epoch_previous       <= epoch;
    step_previous        <= step_q[4];
    running_previous     <= running;
  end

  logic advancing;
  logic [SecW-1:0] sec_step;
  logic subsecond_forward;
  logic history_shifted;

  assign advancing = running && running_previous;
  assign sec_step = published.sec - published_previous.sec;
  assign subsecond_forward = {published.ns, published.frac} > {published_previous.ns, published_previous.frac};

  always_comb begin
    history_shifted = 1'b1;
    for (int age = 1; age < HistoryDepth; age++) begin
      if (hist.phc[age] != phc_history_previous[age-1] || hist.frt[age] != frt_history_previous[age-1]) begin
        history_shifted = 1'b0;
      end
    end
  end

  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(published.ns) < NsPerSecond && 32'({coarse, fine_line[0]}) < NsPerSecond);

  a_carry_range :
  assert property (@(posedge clk) disable iff (!rst_n) fine_carry_q != 2'd3 && wrap != 2'd3);

  // The published time never runs backward unless a step changed the epoch
  a_forward_unless_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    advancing && published.epoch == published_previous.epoch
    |-> sec_step == SecW'(1) || (sec_step == '0 && subsecond_forward));

  a_step_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) advancing |-> epoch == epoch_previous + EpochW'(step_previous));

  a_history_shift :
  assert property (@(posedge clk) disable iff (!rst_n) advancing |-> history_shifted);

  a_frt_advance :
  assert property (@(posedge clk) disable iff (!rst_n) advancing |-> frt_count[FrtPublished] == frt_previous + FrtInc);

  a_frt_lead_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
    frt_count[FrtLead] - frt_count[FrtPublished] == FrtCountW'(LeadDepth) * FrtInc);

  a_cycle_advance :
  assert property (@(posedge clk) disable iff (!rst_n) advancing |-> cycle_count == cycle_previous + CycleW'(1));

  a_slew_count :
  assert property (@(posedge clk) disable iff (!rst_n) slewing == (slew_remaining != '0));

  a_pps_rise :
  assert property (@(posedge clk) disable iff (!rst_n) status.pps |-> pps_out);

  a_capture_armed :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid != '0 |-> $past(capture_ready));
`endif

endmodule
