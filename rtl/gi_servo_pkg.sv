// Types and term programs shared by the servo and its arithmetic engine

package gi_servo_pkg;

  import gi_pkg::*;

  // Wide values are 96-bit signed in 2^-16 ns, handled as six 16-bit limbs
  localparam int unsigned LimbW = 16;
  localparam int unsigned Limbs = 6;
  localparam int unsigned LimbIdxW = 3;
  localparam int unsigned WideW = LimbW * Limbs;
  localparam int unsigned OperandW = LimbW + 1;
  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned AccW = 38;
  localparam int unsigned ColW = 3;
  localparam int unsigned StepW = 5;

  // Rate ratio division: a numerator below 2^65 shifted by the 40 fraction bits
  localparam int unsigned RateNumW = 65;
  localparam int unsigned DivNumW = RateNumW + RrFracW;
  localparam int unsigned DivDenW = FrtW;
  localparam int unsigned StepNsW = WideW - LimbW;

  localparam int unsigned PairQueueDepth = 2;
  localparam int unsigned TwoStepFlagBit = 9;

  // 10^9 as two limbs
  localparam logic [LimbW-1:0] GigaLow = 16'hCA00;
  localparam logic [LimbW-1:0] GigaHigh = 16'h3B9A;

  localparam logic Plus = 1'b0;
  localparam logic Minus = 1'b1;

  // Pair of one domain, as queued for the engine
  typedef struct packed {
    logic [SecW-1:0] origin_sec;
    logic [NsW-1:0] origin_ns;
    logic [CfW-1:0] cf_sync;
    logic [CfW-1:0] cf_follow_up;
    logic [FrtW-1:0] stamp;
    gi_ts_t local_stamp;
    logic restart;
    logic [WindowW-1:0] window;
  } gi_servo_pair_t;

  // Every value a term can read
  typedef struct packed {
    logic [SecW-1:0] origin_sec;
    logic [NsW-1:0] origin_ns;
    logic [CfW-1:0] cf_sync;
    logic [CfW-1:0] cf_follow_up;
    logic [WideW-1:0] origin;
    logic [WideW-1:0] origin_anchor;
    logic [FrtW-1:0] stamp;
    logic [FrtW-1:0] stamp_anchor;
    logic [SecW-1:0] local_sec;
    logic [NsW-1:0] local_ns;
    logic [TsFracW-1:0] local_frac;
    logic [LinkDelayW-1:0] path_delay;
    logic [WideW-1:0] offset;
    logic [WideW-1:0] base;
    logic [ThresholdW-1:0] threshold;
    logic [GainW-1:0] gain_a;
    logic [GainW-1:0] gain_b;
    logic [FreqW-1:0] freq;
    logic [ServoOffsetW-1:0] error;
    logic [ServoOffsetW-1:0] error_prev;
  } gi_servo_operand_t;

  typedef enum logic [2:0] {
    ProgOrigin = 3'd0,
    ProgRateNumerator = 3'd1,
    ProgRateDenominator = 3'd2,
    ProgOffset = 3'd3,
    ProgAbove = 3'd4,
    ProgBelow = 3'd5,
    ProgStep = 3'd6,
    ProgLoop = 3'd7
  } gi_servo_prog_e;

  typedef enum logic [4:0] {
    SrcZero,
    SrcOriginSec,
    SrcOriginNs,
    SrcCfSync,
    SrcCfFollowUp,
    SrcOrigin,
    SrcOriginAnchor,
    SrcStamp,
    SrcStampAnchor,
    SrcLocalSec,
    SrcLocalNs,
    SrcLocalFrac,
    SrcPathDelay,
    SrcOffset,
    SrcBase,
    SrcThreshold,
    SrcGainA,
    SrcGainB,
    SrcFreq
  } gi_servo_src_e;

  typedef enum logic [1:0] {
    MulOne,
    MulGiga,
    MulError,
    MulErrorPrev
  } gi_servo_mul_e;

  // One product or limb added into a column of 16-bit weight
  typedef struct packed {
    logic [ColW-1:0] col;
    logic neg;
    gi_servo_src_e src;
    logic [LimbIdxW-1:0] limb;
    gi_servo_mul_e mul;
    logic mul_limb;
  } gi_servo_term_t;

  function automatic gi_servo_term_t make_term(input logic [ColW-1:0] col, input logic neg, input gi_servo_src_e src,
                                               input logic [LimbIdxW-1:0] limb, input gi_servo_mul_e mul,
                                               input logic mul_limb);
    gi_servo_term_t term;
    term.col = col;
    term.neg = neg;
    term.src = src;
    term.limb = limb;
    term.mul = mul;
    term.mul_limb = mul_limb;
    return term;
  endfunction

  // Top limb of a source that is signed, or Limbs for an unsigned source
  function automatic logic [LimbIdxW-1:0] signed_limb(input gi_servo_src_e src);
    case (src)
      SrcCfSync, SrcCfFollowUp: return LimbIdxW'(3);
      SrcOrigin, SrcOriginAnchor, SrcOffset, SrcBase: return LimbIdxW'(5);
      SrcFreq: return LimbIdxW'(1);
      default: return LimbIdxW'(Limbs);
    endcase
  endfunction

  function automatic logic [StepW-1:0] program_last(input gi_servo_prog_e prog);
    case (prog)
      ProgOrigin, ProgOffset: return StepW'(16);
      ProgRateNumerator: return StepW'(11);
      ProgRateDenominator: return StepW'(7);
      ProgAbove, ProgBelow: return StepW'(13);
      ProgStep: return StepW'(5);
      default: return StepW'(11);
    endcase
  endfunction

  // Term programs. Times are in 2^-16 ns, so a nanosecond value starts at column 1.
  function automatic gi_servo_term_t program_term(input gi_servo_prog_e prog, input logic [StepW-1:0] step);
    gi_servo_term_t term;
    term = make_term(0, Plus, SrcZero, 0, MulOne, 0);
    case (prog)

      // t1 = (seconds * 10^9 + nanoseconds) * 2^16 + CF_sync + CF_follow_up
      ProgOrigin: begin
        case (step)
          5'd0: term = make_term(0, Plus, SrcCfSync, 0, MulOne, 0);
          5'd1: term = make_term(0, Plus, SrcCfFollowUp, 0, MulOne, 0);
          5'd2: term = make_term(1, Plus, SrcCfSync, 1, MulOne, 0);
          5'd3: term = make_term(1, Plus, SrcCfFollowUp, 1, MulOne, 0);
          5'd4: term = make_term(1, Plus, SrcOriginNs, 0, MulOne, 0);
          5'd5: term = make_term(1, Plus, SrcOriginSec, 0, MulGiga, 0);
          5'd6: term = make_term(2, Plus, SrcCfSync, 2, MulOne, 0);
          5'd7: term = make_term(2, Plus, SrcCfFollowUp, 2, MulOne, 0);
          5'd8: term = make_term(2, Plus, SrcOriginNs, 1, MulOne, 0);
          5'd9: term = make_term(2, Plus, SrcOriginSec, 0, MulGiga, 1);
          5'd10: term = make_term(2, Plus, SrcOriginSec, 1, MulGiga, 0);
          5'd11: term = make_term(3, Plus, SrcCfSync, 3, MulOne, 0);
          5'd12: term = make_term(3, Plus, SrcCfFollowUp, 3, MulOne, 0);
          5'd13: term = make_term(3, Plus, SrcOriginSec, 1, MulGiga, 1);
          5'd14: term = make_term(3, Plus, SrcOriginSec, 2, MulGiga, 0);
          5'd15: term = make_term(4, Plus, SrcOriginSec, 2, MulGiga, 1);
          default: term = make_term(5, Plus, SrcZero, 0, MulOne, 0);
        endcase
      end

      // t1 - t1 of the anchor
      ProgRateNumerator: begin
        term = make_term(
            ColW'(step[StepW-1:1]),
            step[0],
            step[0] ? SrcOriginAnchor : SrcOrigin,
            LimbIdxW'(step[StepW-1:1]),
            MulOne,
            0
        );
      end

      // T_in - T_in of the anchor, modulo 2^64
      ProgRateDenominator: begin
        term = make_term(ColW'(step[StepW-1:1]), step[0], step[0] ? SrcStampAnchor : SrcStamp,
                         LimbIdxW'(step[StepW-1:1]), MulOne, 0);
      end

      // t2 - t1 - pathDelay, t2 = (seconds * 10^9 + nanoseconds) * 2^16 + fraction
      ProgOffset: begin
        case (step)
          5'd0: term = make_term(0, Plus, SrcLocalFrac, 0, MulOne, 0);
          5'd1: term = make_term(0, Minus, SrcOrigin, 0, MulOne, 0);
          5'd2: term = make_term(0, Minus, SrcPathDelay, 0, MulOne, 0);
          5'd3: term = make_term(1, Plus, SrcLocalNs, 0, MulOne, 0);
          5'd4: term = make_term(1, Plus, SrcLocalSec, 0, MulGiga, 0);
          5'd5: term = make_term(1, Minus, SrcOrigin, 1, MulOne, 0);
          5'd6: term = make_term(1, Minus, SrcPathDelay, 1, MulOne, 0);
          5'd7: term = make_term(2, Plus, SrcLocalNs, 1, MulOne, 0);
          5'd8: term = make_term(2, Plus, SrcLocalSec, 0, MulGiga, 1);
          5'd9: term = make_term(2, Plus, SrcLocalSec, 1, MulGiga, 0);
          5'd10: term = make_term(2, Minus, SrcOrigin, 2, MulOne, 0);
          5'd11: term = make_term(3, Plus, SrcLocalSec, 1, MulGiga, 1);
          5'd12: term = make_term(3, Plus, SrcLocalSec, 2, MulGiga, 0);
          5'd13: term = make_term(3, Minus, SrcOrigin, 3, MulOne, 0);
          5'd14: term = make_term(4, Plus, SrcLocalSec, 2, MulGiga, 1);
          5'd15: term = make_term(4, Minus, SrcOrigin, 4, MulOne, 0);
          default: term = make_term(5, Minus, SrcOrigin, 5, MulOne, 0);
        endcase
      end

      // threshold * 2^16 - (offset - base), negative when the difference lies above the threshold
      ProgAbove, ProgBelow: begin
        case (step)
          5'd0: term = make_term(0, Minus, SrcOffset, 0, MulOne, 0);
          5'd1: term = make_term(0, Plus, SrcBase, 0, MulOne, 0);
          5'd2: term = make_term(1, Plus, SrcThreshold, 0, MulOne, 0);
          5'd3: term = make_term(1, Minus, SrcOffset, 1, MulOne, 0);
          5'd4: term = make_term(1, Plus, SrcBase, 1, MulOne, 0);
          5'd5: term = make_term(2, Plus, SrcThreshold, 1, MulOne, 0);
          5'd6: term = make_term(2, Minus, SrcOffset, 2, MulOne, 0);
          5'd7: term = make_term(2, Plus, SrcBase, 2, MulOne, 0);
          5'd8: term = make_term(3, Minus, SrcOffset, 3, MulOne, 0);
          5'd9: term = make_term(3, Plus, SrcBase, 3, MulOne, 0);
          5'd10: term = make_term(4, Minus, SrcOffset, 4, MulOne, 0);
          5'd11: term = make_term(4, Plus, SrcBase, 4, MulOne, 0);
          5'd12: term = make_term(5, Minus, SrcOffset, 5, MulOne, 0);
          default: term = make_term(5, Plus, SrcBase, 5, MulOne, 0);
        endcase
        // The mirror, (offset - base) + threshold * 2^16, is negative below minus the threshold
        if (prog == ProgBelow && term.src != SrcThreshold) begin
          term.neg = !term.neg;
        end
      end

      // -offset, whose limbs 1 to 5 are floor(-offset / 2^16)
      ProgStep: begin
        term = make_term(ColW'(step), Minus, SrcOffset, LimbIdxW'(step), MulOne, 0);
      end

      // a * x[k] - b * x[k-1] + y[k-1] * 2^16, whose limbs 1 to 4 are the new y before the clamp
      default: begin
        case (step)
          5'd0: term = make_term(0, Plus, SrcGainA, 0, MulError, 0);
          5'd1: term = make_term(0, Minus, SrcGainB, 0, MulErrorPrev, 0);
          5'd2: term = make_term(1, Plus, SrcGainA, 0, MulError, 1);
          5'd3: term = make_term(1, Plus, SrcGainA, 1, MulError, 0);
          5'd4: term = make_term(1, Minus, SrcGainB, 0, MulErrorPrev, 1);
          5'd5: term = make_term(1, Minus, SrcGainB, 1, MulErrorPrev, 0);
          5'd6: term = make_term(1, Plus, SrcFreq, 0, MulOne, 0);
          5'd7: term = make_term(2, Plus, SrcGainA, 1, MulError, 1);
          5'd8: term = make_term(2, Minus, SrcGainB, 1, MulErrorPrev, 1);
          5'd9: term = make_term(2, Plus, SrcFreq, 1, MulOne, 0);
          5'd10: term = make_term(3, Plus, SrcZero, 0, MulOne, 0);
          default: term = make_term(4, Plus, SrcZero, 0, MulOne, 0);
        endcase
      end
    endcase
    return term;
  endfunction

endpackage
