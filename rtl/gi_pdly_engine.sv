// Shared arithmetic of peer delay. Ports hand in completed exchanges, and a round-robin picks
// one at a time. A job runs as a fixed sequence over a 72-bit accumulator that adds 24 bits a
// cycle, the digit-serial multiplier and the divider, and it ends by writing the port's
// meanLinkDelay, neighborRateRatio or ratio window. A job takes 63 cycles from its grant to the
// next grant, or 143 when it closes a ratio window.

module gi_pdly_engine
  import gi_pkg::*;
  import gi_pdly_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  gi_port_cfg_t    [NumPorts-1:0]       port_cfg,

  // Jobs
  input  logic            [NumPorts-1:0]       sample_req,
  input  gi_pdly_sample_t [NumPorts-1:0]       sample,
  output logic            [NumPorts-1:0]       sample_take,

  // Measurements
  input  logic            [NumPorts-1:0]       restart,
  output gi_pdly_status_t [NumPorts-1:0]       status,
  output logic            [NumPorts-1:0]       discard,
  output logic            [NumPorts-1:0]       exchange
);

  localparam int unsigned AccW = 72;
  localparam int unsigned AluChunks = 3;
  localparam int unsigned ChunkW = AccW / AluChunks;
  localparam int unsigned AluStepW = 2;
  localparam logic [AluStepW-1:0] AluOperands = 2'd0;
  localparam logic [AluStepW-1:0] AluLast = AluStepW'(AluChunks);
  localparam int unsigned DigitW = 12;
  localparam int unsigned MulDigits = 6;
  localparam int unsigned MulW = DigitW * MulDigits;
  localparam int unsigned MulCountW = $clog2(MulDigits + 1);
  localparam int unsigned IntervalLimitW = 40;
  localparam int unsigned SecDiffW = 21;
  localparam int unsigned NsDiffW = NsW + 1;
  localparam int unsigned ScaledW = RrW;
  localparam int unsigned TurnW = 51;
  localparam int unsigned RatioSpanW = 65;
  localparam int unsigned RatioNumW = RatioSpanW + RrFracW;
  localparam int unsigned SampleW = LinkDelayW + 1;
  localparam int unsigned DiffPartW = 8;
  localparam int unsigned DiffParts = LinkDelayW / DiffPartW;
  localparam int unsigned HalfW = LinkDelayW / 2;
  localparam int unsigned JobCycleLimit = 142;

  typedef enum logic [4:0] {
    EngIdle,
    EngLinkA,
    EngLinkSec,
    EngLinkNs,
    EngLinkScale,
    EngLinkSecNs,
    EngLinkTurn,
    EngLinkY1,
    EngLinkY2,
    EngLinkY3,
    EngLinkCheck,
    EngLinkAverage,
    EngWindow,
    EngRatioSec,
    EngRatioNs,
    EngRatioSecNs,
    EngRatioT3,
    EngRatioCf,
    EngRatioCfAnchor,
    EngRatioT4,
    EngRatioDivide,
    EngRatioDone
  } eng_state_e;

  eng_state_e state_q;
  logic phase_q;

  // Job selection
  logic [NumPorts-1:0] arb_req;
  logic [NumPorts-1:0] grant;
  logic [PortW-1:0] grant_port;

  assign arb_req = (state_q == EngIdle) ? sample_req : '0;

  gi_rr_arb #(
    .Width(NumPorts)
  ) u_arb (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (arb_req),
    .grant(grant)
  );

  assign sample_take = grant;

  always_comb begin
    grant_port = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (grant[port]) begin
        grant_port = PortW'(port);
      end
    end
  end

  // Per-port measurements
  logic [LinkDelayW-1:0] read_mean;
  logic read_first;
  logic [RrW-1:0] read_nrr;
  gi_pdly_anchor_t read_anchor;

  // Job registers
  logic [PortW-1:0] job_port_q;
  gi_pdly_sample_t job_q;
  logic [RrW-1:0] nrr_in_q;
  logic [LinkDelayW-1:0] mean_in_q;
  logic first_in_q;
  logic anchor_valid_in_q;
  logic [PortIdW-1:0] anchor_responder_in_q;
  logic [BodyTsW-1:0] anchor_t3_in_q;
  logic [CfW-1:0] anchor_cf_in_q;
  logic [FrtW-1:0] anchor_t4_in_q;
  logic [WindowW-1:0] count_in_q;
  logic [AvgShiftW-1:0] shift_q;
  logic [WindowW-1:0] window_q;
  logic restarted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_port_q <= '0;
    end else if (|grant) begin
      job_port_q <= grant_port;
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      job_q                 <= sample[grant_port];
      nrr_in_q              <= read_nrr;
      mean_in_q             <= read_mean;
      first_in_q            <= read_first;
      anchor_valid_in_q     <= read_anchor.valid;
      anchor_responder_in_q <= read_anchor.responder;
      anchor_t3_in_q        <= read_anchor.t3;
      anchor_cf_in_q        <= read_anchor.cf;
      anchor_t4_in_q        <= read_anchor.t4;
      count_in_q            <= read_anchor.count;
      shift_q               <= port_cfg[grant_port].pdly_avg_shift;
      window_q              <= port_cfg[grant_port].pdly_window;
    end
  end

  // A sample whose port restarts while it is worked on still counts, but the next sample must
  // still find the port restarted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (|grant) begin
      restarted_q <= restart[grant_port];
    end else if (restart[job_port_q]) begin
      restarted_q <= 1'b1;
    end
  end

  // Received timestamp halves
  logic [SecW-1:0] t2_sec;
  logic [SecW-1:0] t3_sec;
  logic [SecW-1:0] anchor_sec;
  logic [ NsW-1:0] t2_ns;
  logic [ NsW-1:0] t3_ns;
  logic [ NsW-1:0] anchor_ns;

  assign {t2_sec, t2_ns} = job_q.t2;
  assign {t3_sec, t3_ns} = job_q.t3;
  assign {anchor_sec, anchor_ns} = anchor_t3_in_q;

  // Accumulator
  logic [AccW-1:0] acc_q;
  logic [AccW-1:0] alu_x;
  logic [AccW-1:0] alu_y;
  logic alu_sub;
  logic alu_state;
  logic [AccW-1:0] x_q;
  logic [AccW-1:0] y_q;
  logic [AluStepW-1:0] step_q;
  logic carry_q;
  logic [ChunkW:0] chunk_sum;

  // Intermediate results
  logic [IntervalLimitW-1:0] a_q;
  logic a_ok_q;
  logic sec_ok_q;
  logic sec_neg_q;
  logic [SecDiffW-1:0] sec_mag_q;
  logic [NsDiffW-1:0] ns_diff_q;
  logic [ScaledW-1:0] scaled_q;
  logic [TurnW-1:0] turn_q;
  logic [RatioSpanW-1:0] span_q;
  logic span_ok_q;
  logic [LinkDelayW-1:0] diff_raw_q;
  logic [LinkDelayW-1:0] diff_zero_q;
  logic [DiffParts-1:0] diff_part_borrow_q;
  logic [HalfW:0] mean_low_q;
  logic [HalfW-1:0] shifted_high_q;
  logic ratio_ok_q;
  logic [RrW-1:0] ratio_q;

  always_comb begin
    alu_x = '0;
    alu_y = '0;
    alu_sub = 1'b1;
    alu_state = 1'b1;
    case (state_q)
      EngLinkA: begin
        alu_x = AccW'(job_q.t4);
        alu_y = AccW'(job_q.t1);
      end
      EngLinkSec: begin
        alu_x = AccW'(t3_sec);
        alu_y = AccW'(t2_sec);
      end
      EngLinkNs: begin
        alu_x = AccW'(t3_ns);
        alu_y = AccW'(t2_ns);
      end
      EngLinkTurn, EngRatioT3: begin
        alu_x   = AccW'($signed(ns_diff_q));
        alu_y   = AccW'(turn_q);
        alu_sub = sec_neg_q;
      end
      EngLinkY1: begin
        alu_x = AccW'(scaled_q);
        alu_y = acc_q << TsFracW;
      end
      EngLinkY2: begin
        alu_x = acc_q;
        alu_y = AccW'($signed(job_q.cf_resp));
      end
      EngLinkY3: begin
        alu_x = acc_q;
        alu_y = AccW'($signed(job_q.cf_follow_up));
      end
      EngRatioSec: begin
        alu_x = AccW'(t3_sec);
        alu_y = AccW'(anchor_sec);
      end
      EngRatioNs: begin
        alu_x = AccW'(t3_ns);
        alu_y = AccW'(anchor_ns);
      end
      EngRatioCf: begin
        alu_x   = acc_q << TsFracW;
        alu_y   = AccW'($signed(job_q.cf_follow_up));
        alu_sub = 1'b0;
      end
      EngRatioCfAnchor: begin
        alu_x = acc_q;
        alu_y = AccW'($signed(anchor_cf_in_q));
      end
      EngRatioT4: begin
        alu_x = AccW'(job_q.t4);
        alu_y = AccW'(anchor_t4_in_q);
      end
      default: begin
        alu_state = 1'b0;
      end
    endcase
  end

  // The operands are taken in the first cycle of an add and then shift down one chunk a
  // cycle, so each cycle adds one chunk and the carry waits in a flop.
  assign chunk_sum = {1'b0, x_q[ChunkW-1:0]} + {1'b0, y_q[ChunkW-1:0]} + (ChunkW + 1)'(carry_q);

  // Seconds differences in range, [-2^20, 2^20) for a sample and [-2^19, 2^19) for a ratio.
  // Outside them the result is out of its range whatever the other terms hold.
  logic sample_sec_fits;
  logic ratio_sec_fits;

  assign sample_sec_fits = (acc_q[AccW-1:SecDiffW-1] == '0) || (acc_q[AccW-1:SecDiffW-1] == '1);
  assign ratio_sec_fits  = (acc_q[AccW-1:SecDiffW-2] == '0) || (acc_q[AccW-1:SecDiffW-2] == '1);

  // Multiplier and divider
  logic mul_start;
  logic [MulW-1:0] mul_a;
  logic [MulW-1:0] mul_b;
  logic [MulCountW-1:0] mul_a_digits;
  logic [MulCountW-1:0] mul_b_digits;
  logic mul_busy;
  logic mul_done;
  logic [2*MulW-1:0] mul_product;

  function automatic logic [MulCountW-1:0] digits(input int unsigned width);
    return MulCountW'((width + DigitW - 1) / DigitW);
  endfunction

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    mul_a_digits = MulCountW'(1);
    mul_b_digits = MulCountW'(1);
    case (state_q)
      EngLinkScale: begin
        mul_a = MulW'(a_q);
        mul_b = MulW'(nrr_in_q);
        mul_a_digits = digits(IntervalLimitW);
        mul_b_digits = digits(RrW);
      end
      EngLinkSecNs, EngRatioSecNs: begin
        mul_a = MulW'(sec_mag_q);
        mul_b = MulW'(Billion);
        mul_a_digits = digits(SecDiffW);
        mul_b_digits = digits(SplitNsW);
      end
      default: ;
    endcase
  end

  assign mul_start = !phase_q && ((state_q == EngLinkScale) || (state_q == EngLinkSecNs) || (state_q == EngRatioSecNs));

  gi_pdly_mul #(
    .DigitW(DigitW),
    .Digits(MulDigits)
  ) u_mul (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (mul_start),
    .a       (mul_a),
    .a_digits(mul_a_digits),
    .b       (mul_b),
    .b_digits(mul_b_digits),
    .busy    (mul_busy),
    .done    (mul_done),
    .product (mul_product)
  );

  logic div_start;
  logic div_busy;
  logic div_done;
  logic div_overflow;
  logic [RrW-1:0] div_quotient;
  logic [FrtW-1:0] div_remainder;

  assign div_start = (state_q == EngRatioDivide) && !phase_q && sec_ok_q && span_ok_q;

  gi_div #(
    .NumW(RatioNumW),
    .DenW(FrtW),
    .QuoW(RrW)
  ) u_div (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (div_start),
    .numerator  ({span_q, RrFracW'(0)}),
    .denominator(acc_q[FrtW-1:0]),
    .busy       (div_busy),
    .done       (div_done),
    .overflow   (div_overflow),
    .quotient   (div_quotient),
    .remainder  (div_remainder)
  );

  // Sample, averager and window decisions
  logic y_ok;
  logic [LinkDelayW-1:0] sample_d;
  logic [SampleW-1:0] shifted;
  logic takes_part;
  logic same_responder;
  logic [WindowW:0] count_next;
  logic [WindowW:0] window_size;
  logic ratio_in_range;

  assign y_ok = (acc_q[AccW-1:LinkDelayW+1] == '0);
  assign sample_d = acc_q[LinkDelayW:1];

  // Averager. The sample's difference to the mean is subtracted in four parts side by side in
  // the check state, and the borrows between the parts are applied in the first average cycle,
  // where a borrow into a part flips its bits up to the lowest one set. The first average cycle
  // also adds the low half of the mean, and the second the high half. No add then spans more
  // than half the word, because one carry chain of 32 bits does not fit the clock.

  logic [LinkDelayW-1:0] diff_raw;
  logic [LinkDelayW-1:0] diff_zero;
  logic [DiffParts-1:0] diff_part_borrow;
  logic [DiffParts:0] diff_borrow;
  logic [SampleW-1:0] difference;
  logic [HalfW:0] mean_low;

  for (genvar part = 0; part < DiffParts; part++) begin : g_diff_part
    logic [DiffPartW:0] raw;

    assign raw = {1'b0, sample_d[part*DiffPartW+:DiffPartW]} - {1'b0, mean_in_q[part*DiffPartW+:DiffPartW]};
    assign diff_raw[part*DiffPartW+:DiffPartW] = raw[DiffPartW-1:0];
    assign diff_part_borrow[part] = raw[DiffPartW];

    for (genvar bit_index = 0; bit_index < DiffPartW; bit_index++) begin : g_bit
      assign diff_zero[part*DiffPartW+bit_index] = raw[bit_index:0] == '0;
    end
  end

  assign diff_borrow[0] = 1'b0;

  for (genvar part = 0; part < DiffParts; part++) begin : g_diff_borrow
    logic [DiffPartW-1:0] flip;

    assign flip = {diff_zero_q[part*DiffPartW+:DiffPartW-1], 1'b1} & {DiffPartW{diff_borrow[part]}};
    assign difference[part*DiffPartW+:DiffPartW] = diff_raw_q[part*DiffPartW+:DiffPartW] ^ flip;
    assign diff_borrow[part+1] = diff_part_borrow_q[part]
                              || (diff_borrow[part] && diff_zero_q[part*DiffPartW+DiffPartW-1]);
  end

  assign difference[LinkDelayW] = diff_borrow[DiffParts];
  assign shifted = $signed(difference) >>> shift_q;
  assign mean_low = {1'b0, mean_in_q[HalfW-1:0]} + {1'b0, shifted[HalfW-1:0]};

  assign takes_part = job_q.two_step && (job_q.t3 != '0);
  assign same_responder = anchor_valid_in_q && (job_q.responder == anchor_responder_in_q);
  assign count_next = {1'b0, count_in_q} + 1'b1;
  assign window_size = (window_q == '0) ? (WindowW + 1)'(1) : {1'b0, window_q};
  assign ratio_in_range = !div_overflow && (div_quotient[RrW-1:RrFracW+1] == '0)
                          && (div_quotient[RrFracW] != div_quotient[RrFracW-1]);

  // Updates of the port's measurements, applied below
  logic write_mean;
  logic [LinkDelayW-1:0] mean_value;
  logic write_nrr;
  logic write_anchor;
  logic write_count;
  logic discard_now;
  logic exchange_now;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EngIdle;
      phase_q <= 1'b0;
      step_q  <= AluOperands;
    end else begin
      case (state_q)
        EngIdle: begin
          phase_q <= 1'b0;
          if (|grant) begin
            state_q <= EngLinkA;
          end
        end

        EngLinkScale, EngLinkSecNs, EngRatioSecNs: begin
          phase_q <= 1'b1;
          if (mul_done) begin
            phase_q <= 1'b0;
            case (state_q)
              EngLinkScale: state_q <= EngLinkSecNs;
              EngLinkSecNs: state_q <= EngLinkTurn;
              default:      state_q <= EngRatioT3;
            endcase
          end
        end

        EngLinkCheck: begin
          if (!(a_ok_q && sec_ok_q && y_ok) || first_in_q) begin
            state_q <= EngWindow;
          end else begin
            state_q <= EngLinkAverage;
          end
        end

        EngLinkAverage: begin
          phase_q <= !phase_q;
          if (phase_q) begin
            state_q <= EngWindow;
          end
        end

        EngWindow: begin
          if (takes_part && same_responder && count_next >= window_size) begin
            state_q <= EngRatioSec;
          end else begin
            state_q <= EngIdle;
          end
        end

        EngRatioDivide: begin
          phase_q <= 1'b1;
          if (!phase_q && !div_start) begin
            phase_q <= 1'b0;
            state_q <= EngRatioDone;
          end else if (div_done) begin
            phase_q <= 1'b0;
            state_q <= EngRatioDone;
          end
        end

        EngRatioDone: state_q <= EngIdle;

        default: begin
          // Adds of one cycle for the operands and one for each chunk
          step_q <= (step_q == AluLast) ? AluOperands : step_q + 1'b1;
          if (step_q == AluLast) begin
            case (state_q)
              EngLinkA:         state_q <= EngLinkSec;
              EngLinkSec:       state_q <= EngLinkNs;
              EngLinkNs:        state_q <= EngLinkScale;
              EngLinkTurn:      state_q <= EngLinkY1;
              EngLinkY1:        state_q <= EngLinkY2;
              EngLinkY2:        state_q <= EngLinkY3;
              EngLinkY3:        state_q <= EngLinkCheck;
              EngRatioSec:      state_q <= EngRatioNs;
              EngRatioNs:       state_q <= EngRatioSecNs;
              EngRatioT3:       state_q <= EngRatioCf;
              EngRatioCf:       state_q <= EngRatioCfAnchor;
              EngRatioCfAnchor: state_q <= EngRatioT4;
              EngRatioT4:       state_q <= EngRatioDivide;
              default:          state_q <= EngIdle;
            endcase
          end
        end
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (alu_state) begin
      if (step_q == AluOperands) begin
        x_q     <= alu_x;
        y_q     <= alu_y ^ {AccW{alu_sub}};
        carry_q <= alu_sub;
      end else begin
        x_q     <= x_q >> ChunkW;
        y_q     <= y_q >> ChunkW;
        carry_q <= chunk_sum[ChunkW];
        acc_q   <= {chunk_sum[ChunkW-1:0], acc_q[AccW-1:ChunkW]};
      end
    end

    // The accumulator shifts while an add runs, so results are taken before its first chunk
    if (!phase_q && step_q == AluOperands) begin
      case (state_q)
        EngLinkSec: begin
          a_q    <= acc_q[IntervalLimitW-1:0];
          a_ok_q <= (acc_q[FrtW-1:IntervalLimitW] == '0);
        end
        EngLinkNs, EngRatioNs: begin
          sec_ok_q  <= (state_q == EngLinkNs) ? sample_sec_fits : ratio_sec_fits;
          sec_neg_q <= acc_q[AccW-1];
          sec_mag_q <= acc_q[AccW-1] ? -acc_q[SecDiffW-1:0] : acc_q[SecDiffW-1:0];
        end
        EngLinkScale, EngRatioSecNs: begin
          ns_diff_q <= acc_q[NsDiffW-1:0];
        end
        EngRatioT4: begin
          span_q    <= acc_q[RatioSpanW-1:0];
          span_ok_q <= (acc_q[AccW-1:RatioSpanW] == '0);
        end
        default: ;
      endcase
    end

    if (mul_done) begin
      case (state_q)
        EngLinkScale: scaled_q <= mul_product[RrFracW+:ScaledW];
        EngLinkSecNs, EngRatioSecNs: turn_q <= mul_product[TurnW-1:0];
        default: ;
      endcase
    end

    if (state_q == EngLinkCheck) begin
      diff_raw_q         <= diff_raw;
      diff_zero_q        <= diff_zero;
      diff_part_borrow_q <= diff_part_borrow;
    end
    if (state_q == EngLinkAverage && !phase_q) begin
      mean_low_q     <= mean_low;
      shifted_high_q <= shifted[LinkDelayW-1:HalfW];
    end

    if (state_q == EngRatioDivide) begin
      if (!phase_q && !div_start) begin
        ratio_ok_q <= 1'b0;
      end else if (div_done) begin
        ratio_ok_q <= ratio_in_range;
        ratio_q    <= div_quotient;
      end
    end
  end

  // Port updates
  logic [HalfW-1:0] mean_high;

  assign mean_high = HalfW'(({mean_in_q[LinkDelayW-1:HalfW], mean_low_q[HalfW]}
                             + {shifted_high_q, mean_low_q[HalfW]}) >> 1);

  always_comb begin
    write_mean = 1'b0;
    mean_value = sample_d;
    write_nrr = 1'b0;
    write_anchor = 1'b0;
    write_count = 1'b0;
    discard_now = 1'b0;
    exchange_now = 1'b0;
    case (state_q)
      EngLinkCheck: begin
        if (!(a_ok_q && sec_ok_q && y_ok)) begin
          discard_now = 1'b1;
        end else if (first_in_q) begin
          write_mean   = 1'b1;
          exchange_now = 1'b1;
        end
      end
      EngLinkAverage: begin
        write_mean   = phase_q;
        mean_value   = {mean_high, mean_low_q[HalfW-1:0]};
        exchange_now = phase_q;
      end
      EngWindow: begin
        if (takes_part && !same_responder) begin
          write_anchor = 1'b1;
        end else if (takes_part && count_next < window_size) begin
          write_count = 1'b1;
        end
      end
      EngRatioDone: begin
        write_anchor = 1'b1;
        write_nrr = ratio_ok_q;
        discard_now = !ratio_ok_q;
      end
      default: ;
    endcase
  end

  gi_pdly_anchor_t anchor_value;

  assign anchor_value = '{
          valid: 1'b1,
          responder: job_q.responder,
          t3: job_q.t3,
          cf: job_q.cf_follow_up,
          t4: job_q.t4,
          count: '0
      };

  gi_pdly_meas u_meas (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (restart),
    .read_port   (grant_port),
    .read_mean   (read_mean),
    .read_first  (read_first),
    .read_nrr    (read_nrr),
    .read_anchor (read_anchor),
    .write_port  (job_port_q),
    .write_mean  (write_mean),
    .keep_first  (restarted_q),
    .mean_value  (mean_value),
    .write_nrr   (write_nrr),
    .nrr_value   (ratio_q),
    .write_anchor(write_anchor),
    .anchor_value(anchor_value),
    .write_count (write_count),
    .count_value (count_next[WindowW-1:0]),
    .status      (status)
  );

  // Event pulses of the port whose job runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard  <= '0;
      exchange <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        discard[port]  <= discard_now && job_port_q == PortW'(port);
        exchange[port] <= exchange_now && job_port_q == PortW'(port);
      end
    end
  end

  // Outputs this unit has no use for
  logic unused_signals;

  assign unused_signals = ^{port_cfg, mul_busy, div_busy, div_remainder, mul_product[2*MulW-1:RrFracW+ScaledW], shifted[SampleW-1:LinkDelayW]};

`ifndef SYNTHESIS
  a_grant_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> state_q == EngIdle);

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_mul_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy);

  a_div_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  // The averaged value lies between the old mean and the sample
  a_mean_between :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_mean
                   |-> (mean_value >= mean_in_q && mean_value <= sample_d)
                    || (mean_value <= mean_in_q && mean_value >= sample_d));

  a_job_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != EngIdle |-> ##[1:JobCycleLimit] state_q == EngIdle);
`endif

endmodule
