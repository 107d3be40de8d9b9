// Hardware clock and free-running time base. We run a lead counter
// TxReadyLatency cycles ahead of the published time, so the slot granted now
// has its stamp ready, and a delay line gives the published time, the history,
// PPS and the capture stamps. The nanoseconds are split into a fine part (the
// low 8 bits with the fraction) and a coarse part, so the per-cycle add stays
// 42 bits wide and the coarse part and the seconds only select among
// candidates formed beside it.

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
  localparam int unsigned FineW = FineNsW + PhcFracW;
  localparam int unsigned FineSumW = FineW + 2;
  localparam int unsigned CoarseW = PhcNsW - FineNsW;
  localparam int unsigned CoarseSumW = CoarseW + 1;
  localparam logic [CoarseSumW-1:0] CoarseWrap = CoarseSumW'(NsPerSecond >> FineNsW);
  localparam int unsigned SecHalfW = SecW / 2;
  localparam logic [FineSumW-1:0] NominalIncrement = FineSumW'({IncNs, IncFrac});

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
  function automatic lead_t nominal_time(int unsigned cycles);
    logic [PhcNsW+PhcFracW-1:0] total;
    total = (PhcNsW + PhcFracW)'(cycles) * {IncNs, IncFrac};
    nominal_time.sec = '0;
    nominal_time.ns = total[PhcFracW+:PhcNsW];
    nominal_time.frac = total[PhcFracW-1:0];
    nominal_time.epoch = '0;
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

  // Lead counter state
  logic [FineW-1:0] fine;
  logic [CoarseW-1:0] coarse;
  logic [SecW-1:0] sec;
  logic [SecW-1:0] sec_plus_one;
  logic [EpochW-1:0] epoch;
  lead_t lead;

  assign lead = '{sec: sec, ns: {coarse, fine[FineW-1-:FineNsW]}, frac: fine[PhcFracW-1:0], epoch: epoch};

  // Step operands, zero without a step
  logic step;
  logic [FineNsW-1:0] step_fine;
  logic [CoarseW-1:0] step_coarse;
  logic [SecW-1:0] step_sec;

  assign step = cmd.step && running;
  assign step_fine = step ? cmd.step_ns[FineNsW-1:0] : '0;
  assign step_coarse = step ? cmd.step_ns[PhcNsW-1:FineNsW] : '0;
  assign step_sec = step ? cmd.step_sec : '0;

  // Fine part: increment, frequency word, slew and the step's low ns bits.
  // The carry out is 0, 1 or 2 units of 256 ns.
  logic [FineSumW-1:0] freq_term;
  logic [FineSumW-1:0] slew_term;
  logic [FineSumW-1:0] step_term;
  logic [FineSumW-1:0] fine_sum;
  logic [1:0] fine_carry;

  assign freq_term  = FineSumW'($signed(cfg.freq_word));
  assign slew_term  = slew_now ? FineSumW'($signed(slew_word_now)) : '0;
  assign step_term  = {2'b00, step_fine, {PhcFracW{1'b0}}};
  assign fine_sum   = FineSumW'(fine) + NominalIncrement + freq_term + slew_term + step_term;
  assign fine_carry = fine_sum[FineSumW-1:FineW];

  // Coarse candidates for each fine carry, with the seconds they wrap
  logic [2:0][CoarseW-1:0] coarse_candidate;
  logic [2:0][1:0] wrap_candidate;

  for (genvar carry = 0; carry < 3; carry++) begin : g_coarse
    logic [CoarseSumW-1:0] total;

    assign total = CoarseSumW'(coarse) + CoarseSumW'(step_coarse) + CoarseSumW'(carry);

    always_comb begin
      if (total >= 2 * CoarseWrap) begin
        wrap_candidate[carry]   = 2'd2;
        coarse_candidate[carry] = CoarseW'(total - 2 * CoarseWrap);
      end else if (total >= CoarseWrap) begin
        wrap_candidate[carry]   = 2'd1;
        coarse_candidate[carry] = CoarseW'(total - CoarseWrap);
      end else begin
        wrap_candidate[carry]   = 2'd0;
        coarse_candidate[carry] = CoarseW'(total);
      end
    end
  end

  logic [1:0] wrap;
  logic [CoarseW-1:0] coarse_next;

  always_comb begin
    case (fine_carry)
      2'd0: begin
        wrap = wrap_candidate[0];
        coarse_next = coarse_candidate[0];
      end
      2'd1: begin
        wrap = wrap_candidate[1];
        coarse_next = coarse_candidate[1];
      end
      default: begin
        wrap = wrap_candidate[2];
        coarse_next = coarse_candidate[2];
      end
    endcase
  end

  // Seconds candidates sec + step_sec + 0..3, in two halves. The lower half
  // can carry 0, 1 or 2. Without a step candidate 1 is the precomputed
  // sec + 1 for the following cycle.
  logic [3:0][SecW-1:0] sec_candidate;
  logic [2:0][SecHalfW-1:0] sec_high_sum;

  for (genvar carry = 0; carry < 3; carry++) begin : g_sec_high
    assign sec_high_sum[carry] = sec[SecW-1:SecHalfW] + step_sec[SecW-1:SecHalfW] + SecHalfW'(carry);
  end

  for (genvar extra = 0; extra < 4; extra++) begin : g_sec
    logic [SecHalfW+1:0] low_sum;
    logic [SecHalfW-1:0] high;

    assign low_sum = (SecHalfW + 2)'(sec[SecHalfW-1:0]) + (SecHalfW + 2)'(step_sec[SecHalfW-1:0])
                   + (SecHalfW + 2)'(extra);

    always_comb begin
      case (low_sum[SecHalfW+1:SecHalfW])
        2'd0: high = sec_high_sum[0];
        2'd1: high = sec_high_sum[1];
        default: high = sec_high_sum[2];
      endcase
    end

    assign sec_candidate[extra] = {high, low_sum[SecHalfW-1:0]};
  end

  // Lead update. The seconds take the precomputed sec + 1 on a wrap and
  // recompute it one cycle later; two wraps are always far apart. A step
  // loads both from the candidates instead, so a wrap right after it is safe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {sec, coarse, fine} <= {nominal_time(LeadDepth).sec, nominal_time(LeadDepth).ns, nominal_time(LeadDepth).frac};
      sec_plus_one <= SecW'(1);
      epoch <= '0;
    end else if (running) begin
      fine   <= fine_sum[FineW-1:0];
      coarse <= coarse_next;
      if (step) begin
        sec <= sec_candidate[wrap];
        sec_plus_one <= sec_candidate[wrap+2'd1];
        epoch <= epoch + EpochW'(1);
      end else begin
        if (wrap != 2'd0) begin
          sec <= sec_plus_one;
        end
        sec_plus_one <= sec_candidate[1];
      end
    end
  end

  // Delay line to the published time
  lead_t [LeadDepth-1:0] lead_line;
  lead_t published;

  for (genvar stage = 0; stage < LeadDepth; stage++) begin : g_lead_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lead_line[stage] <= nominal_time(LeadDepth - 1 - stage);
      end else if (running) begin
        lead_line[stage] <= (stage == 0) ? lead : lead_line[stage-1];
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

  // PPS rises in the first published cycle of a new seconds value
  logic pps_edge;
  logic [PpsWidthW-1:0] pps_remaining;
  logic pps_pulse;

  assign pps_edge = running && (lead_line[LeadDepth-2].sec != published.sec);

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
    step_previous        <= step;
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
  assert property (@(posedge clk) disable iff (!rst_n) 32'(published.ns) < NsPerSecond && 32'(lead.ns) < NsPerSecond);

  a_carry_range :
  assert property (@(posedge clk) disable iff (!rst_n) fine_carry != 2'd3 && wrap != 2'd3);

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
