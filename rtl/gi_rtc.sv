// Correction pipeline shared by the eight egress ports. One request is granted
// per cycle by round robin, its residence is scaled by the rate ratio as
// R + R * (rr - 1), and the whole sum is kept exact until a single round half
// to even at 2^-16 ns and a saturation to signed 64 bits. Every result leaves
// exactly RtcLatency cycles after its grant, with the port it belongs to.

module gi_rtc
  import gi_pkg::*;
#(
  parameter type req_t = gi_rtc_req_t,
  parameter type rsp_t = gi_rtc_rsp_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic [NumPorts-1:0] req_valid,
  input  req_t [NumPorts-1:0] req,
  output logic [NumPorts-1:0] req_grant,
  output logic                rsp_valid,
  output rsp_t                rsp
);

  localparam int unsigned ResidenceW = ResidenceLimitW;
  localparam int unsigned StampHighW = FrtW - ResidenceW;
  localparam int unsigned RateOffsetW = RrFracW;
  localparam int unsigned SumW = CfW + 2;
  localparam int unsigned TotalW = SumW + RrFracW;
  localparam int unsigned PartW = 22;
  localparam int unsigned TopW = SumW - 2 * PartW;
  localparam int unsigned RoundBit = RrFracW - 1;
  localparam int unsigned CarryW = (ResidenceW > RrFracW) ? ResidenceW : RrFracW;
  localparam int unsigned CarryLevels = $clog2(CarryW);
  localparam int unsigned AddendN = 3;

  // Pipeline stage numbers, counted in cycles after the grant
  localparam int unsigned StageOperands = 2;
  localparam int unsigned StageTop = 7;

  typedef struct packed {
    logic valid;
    logic [PortW-1:0] port;
    gi_rtc_kind_e kind;
    logic poison;
  } control_t;

  // Arbitration and request mux
  logic [NumPorts-1:0] grant;
  logic [$bits(req_t)-1:0] granted_bits;
  logic [PortW-1:0] granted_port;

  gi_rr_arb #(
    .Width(NumPorts)
  ) u_arb (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req_valid),
    .grant(grant)
  );

  assign req_grant = grant;

  always_comb begin
    granted_bits = '0;
    granted_port = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (grant[port]) begin
        granted_bits = granted_bits | req[port];
        granted_port = granted_port | PortW'(port);
      end
    end
  end

  // Stage 1: granted request
  logic request_valid_q;
  logic [PortW-1:0] request_port_q;
  req_t request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    request_q      <= req_t'(granted_bits);
    request_port_q <= granted_port;
  end

  // Carry into every bit of an add, and out of its top, from the generate and propagate
  // of each bit. The adds of stages 2 and 5 are written as this Kogge-Stone prefix rather
  // than with an operator, because synthesis otherwise builds them as ripple chains whose
  // length changes with the seed. Every carry then passes CarryLevels gates.
  function automatic logic [CarryW:0] carries(input logic [CarryW-1:0] generate_bits,
                                              input logic [CarryW-1:0] propagate_bits);
    logic [CarryLevels:0][CarryW-1:0] group_generate;
    logic [CarryLevels:0][CarryW-1:0] group_propagate;

    group_generate[0]  = generate_bits;
    group_propagate[0] = propagate_bits;
    for (int level = 0; level < CarryLevels; level++) begin
      for (int bit_index = 0; bit_index < CarryW; bit_index++) begin
        if (bit_index >= (1 << level)) begin
          group_generate[level+1][bit_index] = group_generate[level][bit_index]
              || (group_propagate[level][bit_index] && group_generate[level][bit_index-(1<<level)]);
          group_propagate[level+1][bit_index] = group_propagate[level][bit_index]
              && group_propagate[level][bit_index-(1<<level)];
        end else begin
          group_generate[level+1][bit_index]  = group_generate[level][bit_index];
          group_propagate[level+1][bit_index] = group_propagate[level][bit_index];
        end
      end
    end
    return {group_generate[CarryLevels], 1'b0};
  endfunction

  // Stage 2: residence, limits and operands
  logic [ResidenceW:0] residence_low;
  logic [StampHighW-1:0] eg_high;
  logic [StampHighW-1:0] in_high;
  logic rate_ok;
  logic [RateOffsetW-1:0] rate_offset;
  logic kind_one_step;
  logic kind_residence;
  logic kind_turnaround;
  logic poison;

  logic [ResidenceW-1:0] eg_low;
  logic [ResidenceW-1:0] in_low;
  logic [CarryW:0] residence_borrow;

  assign eg_low = request_q.eg_stamp[ResidenceW-1:0];
  assign in_low = request_q.in_stamp[ResidenceW-1:0];

  // A bit borrows when it is 0 against a 1, and passes a borrow on when both are equal
  assign residence_borrow = carries(~eg_low & in_low, ~(eg_low ^ in_low));
  assign residence_low = {residence_borrow[ResidenceW], eg_low ^ in_low ^ residence_borrow[ResidenceW-1:0]};

  assign eg_high = request_q.eg_stamp[FrtW-1:ResidenceW];
  assign in_high = request_q.in_stamp[FrtW-1:ResidenceW];

  // R lies in [0, 2^40) exactly when its upper 24 bits are zero, that is when
  // the upper stamp halves differ by the borrow out of the lower subtraction.
  // Both compares run beside the subtraction, and the borrow selects one of
  // them in the next stage.
  logic [1:0] high_equal;

  assign high_equal = {eg_high == in_high + StampHighW'(1), eg_high == in_high};

  // rr must lie in [2^39, 3 * 2^39), so its top three bits read 001 or 010,
  // and rr - 1 then fits a signed 40-bit word by flipping bit 40 into the sign.
  assign rate_ok = (request_q.rr[RrW-1:RrFracW-1] == 3'b001) || (request_q.rr[RrW-1:RrFracW-1] == 3'b010);
  assign rate_offset = {~request_q.rr[RrFracW], request_q.rr[RrFracW-2:0]};

  assign kind_one_step = request_q.kind == RtcOneStep;
  assign kind_residence = request_q.kind == RtcResidence;
  assign kind_turnaround = request_q.kind == RtcTurnaround;

  assign poison = !request_q.in_stamp_valid
               || !(kind_one_step || kind_residence || kind_turnaround)
               || (!kind_turnaround && !rate_ok);

  control_t [StageTop:StageOperands] control_q;
  logic [ResidenceW-1:0] residence_q;
  logic [RateOffsetW-1:0] rate_offset_q;
  logic [CfW-1:0] cf_q;
  logic [LinkDelayW-1:0] link_delay_q;
  logic residence_borrow_q;
  logic [1:0] high_equal_q;

  always_ff @(posedge clk) begin
    residence_borrow_q <= residence_low[ResidenceW];
    high_equal_q       <= high_equal;
    residence_q        <= residence_low[ResidenceW-1:0];
    rate_offset_q      <= kind_turnaround ? '0 : rate_offset;
    cf_q               <= request_q.cf_in;
    link_delay_q       <= request_q.link_delay;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q[StageOperands].valid <= 1'b0;
    end else begin
      control_q[StageOperands].valid <= request_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    control_q[StageOperands].port   <= request_port_q;
    control_q[StageOperands].kind   <= request_q.kind;
    control_q[StageOperands].poison <= poison;
  end

  // Control follows the data. The poison of stage StageOperands leaves out the
  // residence range, which joins it on the way to the next stage.
  logic operands_poison;

  assign operands_poison = control_q[StageOperands].poison || !high_equal_q[residence_borrow_q];

  for (genvar stage = StageOperands + 1; stage <= StageTop; stage++) begin : g_control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_q[stage].valid <= 1'b0;
      end else begin
        control_q[stage].valid <= control_q[stage-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      control_q[stage].port   <= control_q[stage-1].port;
      control_q[stage].kind   <= control_q[stage-1].kind;
      control_q[stage].poison <= (stage == StageOperands + 1) ? operands_poison : control_q[stage-1].poison;
    end
  end

  // Stages 3 and 4: R * (rr - 1) + (cf_in + R + link delay) * 2^40 in carry-save form
  logic [AddendN-1:0][TotalW-1:0] addend;
  logic [TotalW-1:0] tree_sum;
  logic [TotalW-1:0] tree_carry;

  // A poisoned request runs with zero operands, so its result is cf_in. The operands
  // are dropped here, a stage after the poison is known, to keep the poison off the
  // paths into the multiplier.
  logic operands_residence;
  logic operands_one_step;

  assign operands_residence = control_q[StageOperands].kind == RtcResidence;
  assign operands_one_step = control_q[StageOperands].kind == RtcOneStep;

  assign addend[0] = (operands_residence && !operands_poison) ? '0 : {SumW'($signed(cf_q)), RrFracW'(0)};
  assign addend[1] = operands_poison ? '0 : {SumW'(residence_q), RrFracW'(0)};
  assign addend[2] = (operands_one_step && !operands_poison) ? {SumW'(link_delay_q), RrFracW'(0)} : '0;

  gi_rtc_mul #(
    .MultiplicandW(ResidenceW),
    .MultiplierW  (RateOffsetW),
    .AddendN      (AddendN),
    .SumW         (TotalW)
  ) u_mul (
    .clk         (clk),
    .multiplicand(residence_q),
    .multiplier  (rate_offset_q),
    .clear       (operands_poison),
    .addend      (addend),
    .sum         (tree_sum),
    .carry       (tree_carry)
  );

  // Stage 5: fraction below 2^-16 ns and the rounding decision
  logic [RrFracW:0] low;
  logic odd;
  logic round_up;
  logic low_carry_q;
  logic round_up_q;
  logic [SumW-1:0] sum_high_q;
  logic [SumW-1:0] carry_high_q;

  logic [RrFracW-1:0] fraction_sum;
  logic [RrFracW-1:0] fraction_carry;
  logic [CarryW:0] low_carry;

  assign fraction_sum = tree_sum[RrFracW-1:0];
  assign fraction_carry = tree_carry[RrFracW-1:0];
  assign low_carry = carries(fraction_sum & fraction_carry, fraction_sum ^ fraction_carry);
  assign low = {low_carry[RrFracW], fraction_sum ^ fraction_carry ^ low_carry[RrFracW-1:0]};

  assign odd = tree_sum[RrFracW] ^ tree_carry[RrFracW] ^ low[RrFracW];
  assign round_up = low[RoundBit] && (|low[RoundBit-1:0] || odd);

  always_ff @(posedge clk) begin
    low_carry_q  <= low[RrFracW];
    round_up_q   <= round_up;
    sum_high_q   <= tree_sum[TotalW-1:RrFracW];
    carry_high_q <= tree_carry[TotalW-1:RrFracW];
  end

  // Stage 6: the integer sum in three parts, the upper two for a carry of 0 and 1 from
  // the part below. The carry out of the fraction and the rounding increment go in by
  // one 3:2 level, so every add has two operands. A part with a carry takes it below
  // its lowest bit, so that it shares no partial sum with the other.
  function automatic logic [PartW:0] add_part(input logic [PartW-1:0] a, input logic [PartW-1:0] b,
                                              input logic carry_in);
    return (PartW + 1)'(({1'b0, a, carry_in} + {1'b0, b, carry_in}) >> 1);
  endfunction

  logic [SumW-1:0] increment;
  logic [SumW-1:0] sum_folded;
  logic [SumW-1:0] carry_folded;
  logic [PartW:0] low_part_q;
  logic [1:0][PartW:0] mid_part_q;
  logic [1:0][TopW-1:0] top_part_q;

  assign increment = SumW'(low_carry_q) + SumW'(round_up_q);
  assign sum_folded = sum_high_q ^ carry_high_q ^ increment;
  assign carry_folded = ((sum_high_q & carry_high_q) | (sum_high_q & increment) | (carry_high_q & increment)) << 1;

  always_ff @(posedge clk) begin
    low_part_q <= add_part(sum_folded[PartW-1:0], carry_folded[PartW-1:0], 1'b0);
    for (int carry = 0; carry < 2; carry++) begin
      mid_part_q[carry] <= add_part(sum_folded[2*PartW-1:PartW], carry_folded[2*PartW-1:PartW], 1'(carry));
      top_part_q[carry] <= TopW'(({sum_folded[SumW-1:2*PartW], 1'(carry)} + {carry_folded[SumW-1:2*PartW], 1'(carry)})
                                 >> 1);
    end
  end

  // Stage 7: the upper parts picked by the carries
  logic [ PartW:0] mid_part;
  logic [SumW-1:0] total_q;

  assign mid_part = mid_part_q[low_part_q[PartW]];

  always_ff @(posedge clk) begin
    total_q <= {top_part_q[mid_part[PartW]], mid_part[PartW-1:0], low_part_q[PartW-1:0]};
  end

  // Stage 8: saturation
  logic overflow;

  assign overflow = !(&total_q[SumW-1:CfW-1] || !(|total_q[SumW-1:CfW-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= control_q[StageTop].valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp.port      <= control_q[StageTop].port;
    rsp.kind      <= control_q[StageTop].kind;
    rsp.poison    <= control_q[StageTop].poison;
    rsp.saturated <= overflow;
    if (!overflow) begin
      rsp.value <= total_q[CfW-1:0];
    end else if (total_q[SumW-1]) begin
      rsp.value <= {1'b1, (CfW - 1)'(0)};
    end else begin
      rsp.value <= {1'b0, {(CfW - 1) {1'b1}}};
    end
  end

`ifndef SYNTHESIS
  logic [PortW-1:0] grant_index;

  always_comb begin
    grant_index = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (grant[port]) begin
        grant_index = PortW'(port);
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req_grant & ~req_valid) == '0);

  for (genvar port = 0; port < NumPorts; port++) begin : g_request_held
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[port] && !req_grant[port] |=> req_valid[port] && $stable(
        req[port]
    ));
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) |req_grant |-> ##RtcLatency rsp_valid && rsp.port == $past(
      grant_index, RtcLatency
  ));

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(|req_grant, RtcLatency));

  a_poison_unsaturated :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.poison |-> !rsp.saturated);
`endif

endmodule
