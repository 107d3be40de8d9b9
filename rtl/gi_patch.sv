// Egress rewriter with a fixed latency of PatchLatency cycles. Stage 2 writes the correction
// into the correctionField lanes and clears the UDP checksum, stage 3 takes the CRC remainder of
// the difference between output and input bytes, and stage 4 folds it into the running CRC and
// adds that to the FCS lanes, so a frame that arrived with a bad FCS still leaves with a bad one.
// Correction results wait for their frame in a small in-order queue.

module gi_patch
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type ctl_t = gi_patch_ctl_t,
  parameter type rsp_t = gi_rtc_rsp_t
) (
  input  logic          clk,
  input  logic          rst_n,
  input  logic          in_valid,
  input  beat_t         in_beat,
  input  logic          ctl_valid,
  input  ctl_t          ctl,
  input  logic          rtc_rsp_valid,
  input  rsp_t          rtc_rsp,
  output logic          mac_valid,
  output beat_t         mac_beat,
  output gi_patch_cnt_t cnt
);

  localparam int unsigned LaneW = $clog2(KeepW);
  localparam int unsigned ByteCountW = $clog2(KeepW + 1);
  localparam int unsigned CrcW = 32;
  localparam int unsigned FcsLaneW = $bits(ctl.fcs_lane);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OweW = 2;

  typedef logic [KeepW-1:0][7:0] lanes_t;
  typedef logic [2**FcsLaneW-1:0][7:0] crc_bytes_t;


  // Stage 1, input register
  logic s1_valid;
  logic s1_first;
  beat_t s1_beat;
  ctl_t s1_ctl;
  logic [ByteCountW-1:0] s1_plain_bytes;
  logic frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_first   <= 1'b0;
      frame_open <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      if (in_valid) begin
        s1_first   <= !frame_open;
        frame_open <= !in_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_beat        <= in_beat;
      s1_ctl         <= ctl;
      s1_plain_bytes <= keep_bytes(in_beat.keep & ~ctl.fcs_mask);
    end
  end

  // Stage 2 registers
  logic s2_valid;
  logic s2_first;
  beat_t s2_beat;
  ctl_t s2_ctl;
  logic [ByteCountW-1:0] s2_plain_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_first <= s1_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_beat        <= s1_beat;
      s2_ctl         <= s1_ctl;
      s2_plain_bytes <= s1_plain_bytes;
    end
  end

  // Result queue
  logic rsp_mine;
  logic rsp_push;
  logic rsp_pop;
  logic rsp_full;
  logic rsp_empty;
  rsp_t rsp_head;
  logic [$clog2(QueueDepth + 1)-1:0] rsp_count;
  logic frame_done;
  logic rsp_bypass;
  logic owe_up;
  logic owe_down;
  logic [OweW-1:0] owe_count;

  assign rsp_mine   = rtc_rsp_valid && (rtc_rsp.port == PortW'(PortIndex)) && (rtc_rsp.kind != RtcResidence);
  assign frame_done = s2_valid && s2_beat.last && s2_ctl.rtc_pending;
  assign rsp_pop    = frame_done && !rsp_empty;

  // A frame that ends before its result arrives owes it, and the result is dropped on arrival.
  // Only a frame far shorter than any PTP message can do this.
  assign rsp_bypass = frame_done && rsp_empty && rsp_mine;
  assign owe_up     = frame_done && rsp_empty && !rsp_mine;
  assign owe_down   = rsp_mine && !rsp_bypass && (owe_count != '0);
  assign rsp_push   = rsp_mine && !rsp_bypass && !owe_down;

  gi_fifo #(
    .T    (rsp_t),
    .Depth(QueueDepth)
  ) u_rsp_queue (
    .clk  (clk),
    .rst_n(rst_n),
    .push (rsp_push),
    .wdata(rtc_rsp),
    .full (rsp_full),
    .pop  (rsp_pop),
    .rdata(rsp_head),
    .empty(rsp_empty),
    .count(rsp_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_count <= '0;
    end else if (owe_up) begin
      owe_count <= owe_count + 1'b1;
    end else if (owe_down) begin
      owe_count <= owe_count - 1'b1;
    end
  end

  // Correction write
  lanes_t s2_in_lanes;
  lanes_t s2_value_lanes;
  lanes_t s2_out_lanes;
  logic [CfW-1:0] s2_value;
  logic s2_touches;
  logic s2_write;
  logic s2_clear;
  logic s2_rtc_poison;
  logic s2_poison;
  logic s2_corrected;
  logic s2_saturated;
  logic frame_poison;
  logic frame_corrected;
  logic frame_saturated;

  assign s2_in_lanes = lanes_t'(s2_beat.data);
  assign s2_value = (s2_ctl.op == PatchFollowUp) ? s2_ctl.cf_value : rsp_head.value;
  assign s2_touches = |(s2_ctl.cf_mask | s2_ctl.csum_mask);

  // A poisoned frame keeps its correctionField but still loses its UDP checksum. A missing
  // result poisons the frame rather than letting it leave uncorrected.
  assign s2_write = ((s2_ctl.op == PatchCorrect) && !rsp_empty && !rsp_head.poison) || (s2_ctl.op == PatchFollowUp);
  assign s2_clear = (s2_ctl.op != PatchPass);
  assign s2_rtc_poison = (s2_ctl.op == PatchCorrect) && s2_touches && (rsp_empty || rsp_head.poison);

  always_comb begin
    for (int lane = 0; lane < KeepW; lane++) begin
      logic [LaneW-1:0] index;
      index = LaneW'(lane) - s2_ctl.cf_lane;
      s2_value_lanes[lane] = s2_value[CfW-1-8*index-:8];
    end
  end

  always_comb begin
    for (int lane = 0; lane < KeepW; lane++) begin
      if (s2_write && s2_ctl.cf_mask[lane]) begin
        s2_out_lanes[lane] = s2_value_lanes[lane];
      end else if (s2_clear && s2_ctl.csum_mask[lane]) begin
        s2_out_lanes[lane] = 8'h00;
      end else begin
        s2_out_lanes[lane] = s2_in_lanes[lane];
      end
    end
  end

  // Frame outcome
  assign s2_poison = (!s2_first && frame_poison) || s2_rtc_poison || (s2_ctl.op == PatchPoison);
  assign s2_corrected = (!s2_first && frame_corrected) || (s2_write && (|s2_ctl.cf_mask));
  assign s2_saturated = (!s2_first && frame_saturated)
                     || (s2_write && (|s2_ctl.cf_mask)
                         && ((s2_ctl.op == PatchCorrect) ? rsp_head.saturated : s2_ctl.saturated));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_poison    <= 1'b0;
      frame_corrected <= 1'b0;
      frame_saturated <= 1'b0;
    end else if (s2_valid) begin
      frame_poison    <= s2_poison;
      frame_corrected <= s2_corrected;
      frame_saturated <= s2_saturated;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt <= '0;
    end else begin
      cnt.corrected <= s2_valid && s2_beat.last && s2_corrected && !s2_poison;
      cnt.poisoned  <= s2_valid && s2_beat.last && s2_poison;
      cnt.saturated <= s2_valid && s2_beat.last && s2_saturated && !s2_poison;
    end
  end

  // Stage 3, CRC remainder of the difference
  logic s3_valid;
  logic s3_first;
  beat_t s3_beat;
  logic [DataW-1:0] s3_diff;
  logic [ByteCountW-1:0] s3_plain_bytes;
  logic s3_poison;
  logic [KeepW-1:0] s3_fcs_mask;
  logic [FcsLaneW-1:0] s3_fcs_lane;
  logic [CrcW-1:0] s3_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      if (s2_valid) begin
        s3_first <= s2_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_beat        <= s2_beat;
      s3_beat.data   <= DataW'(s2_out_lanes);
      s3_diff        <= DataW'(s2_out_lanes) ^ s2_beat.data;
      s3_plain_bytes <= s2_plain_bytes;
      s3_poison      <= s2_poison;
      s3_fcs_mask    <= s2_ctl.fcs_mask;
      s3_fcs_lane    <= s2_ctl.fcs_lane;
    end
  end

  gi_crc32_data u_crc_data (
    .data     (s3_diff),
    .bytes    (s3_plain_bytes),
    .remainder(s3_crc)
  );

  // Stage 4, running CRC and FCS update
  logic s4_valid;
  logic s4_first;
  beat_t s4_beat;
  logic [CrcW-1:0] s4_crc;
  logic [ByteCountW-1:0] s4_plain_bytes;
  logic s4_poison;
  logic [KeepW-1:0] s4_fcs_mask;
  logic [FcsLaneW-1:0] s4_fcs_lane;
  logic [CrcW-1:0] crc_run;
  logic [CrcW-1:0] crc_next;
  crc_bytes_t crc_next_bytes;
  lanes_t s4_in_lanes;
  lanes_t s4_out_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_first <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_first <= s3_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_beat        <= s3_beat;
      s4_crc         <= s3_crc;
      s4_plain_bytes <= s3_plain_bytes;
      s4_poison      <= s3_poison;
      s4_fcs_mask    <= s3_fcs_mask;
      s4_fcs_lane    <= s3_fcs_lane;
    end
  end

  // The difference CRC starts from zero, because the initial value cancels between the two
  // frames. Its value after the last plain byte is what must be added to the FCS.
  gi_crc32_fold u_crc_fold (
    .crc_in   (s4_first ? '0 : crc_run),
    .bytes    (s4_plain_bytes),
    .remainder(s4_crc),
    .crc_out  (crc_next)
  );

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      crc_run <= crc_next;
    end
  end

  assign s4_in_lanes = lanes_t'(s4_beat.data);
  assign crc_next_bytes = crc_next;

  // FCS byte 0 sits at fcs_lane modulo 4, so the low lane bits pick the CRC byte
  always_comb begin
    for (int lane = 0; lane < KeepW; lane++) begin
      logic [FcsLaneW-1:0] index;
      index = FcsLaneW'(lane) - s4_fcs_lane;
      if (s4_fcs_mask[lane]) begin
        s4_out_lanes[lane] = s4_in_lanes[lane] ^ crc_next_bytes[index] ^ {8{s4_poison}};
      end else begin
        s4_out_lanes[lane] = s4_in_lanes[lane];
      end
    end
  end

  // Stages 5 and 6
  logic  s5_valid;
  beat_t s5_beat;
  logic  s6_valid;
  beat_t s6_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_beat      <= s4_beat;
      s5_beat.data <= DataW'(s4_out_lanes);
    end
    if (s5_valid) begin
      s6_beat <= s5_beat;
    end
  end

  assign mac_valid = s6_valid;
  assign mac_beat  = s6_beat;

  logic unused_inputs;
  assign unused_inputs = ^{ctl_valid, rsp_count, rsp_head.port, rsp_head.kind};

`ifndef SYNTHESIS
  // The control word travels with every beat
  a_ctl_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid == in_valid);

  // Every one-step result is queued before its frame reaches the write stage
  a_result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid && (s2_ctl.op == PatchCorrect) && s2_touches |-> !rsp_empty);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> !rsp_full || rsp_pop);

  // Results arrive in frame order, so a debt means nothing is queued
  a_owe_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (owe_count != '0) |-> rsp_empty);

  a_owe_range :
  assert property (@(posedge clk) disable iff (!rst_n) owe_up |-> (owe_count != '1));

  a_write_lanes_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid |-> ((s2_ctl.cf_mask | s2_ctl.csum_mask | s2_ctl.fcs_mask)
                                 & ~s2_beat.keep) == '0);

  // Written lanes never meet the FCS. The first check takes the FCS lanes from the control
  // word, the second finds them again from the end of the frame, which may start in the beat
  // before the last one.
  localparam int unsigned FcsBytes = 4;

  logic [KeepW-1:0] s2_written;
  logic [KeepW-1:0] s2_prev_written;
  logic [ByteCountW-1:0] s2_bytes;
  logic [KeepW-1:0] s2_end_lanes;
  logic [KeepW-1:0] s2_prev_end_lanes;

  assign s2_written = (s2_write ? s2_ctl.cf_mask : '0) | (s2_clear ? s2_ctl.csum_mask : '0);
  assign s2_bytes = keep_bytes(s2_beat.keep);
  assign s2_end_lanes = s2_beat.last ? (s2_beat.keep & ~(s2_beat.keep >> FcsBytes)) : '0;
  assign s2_prev_end_lanes = (s2_beat.last && (32'(s2_bytes) < FcsBytes)) ? ({KeepW{1'b1}} << (FcsBytes + 32'(s2_bytes)))
                                                                         : '0;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s2_prev_written <= s2_written;
    end
  end

  a_write_clear_of_fcs :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> (s2_written & s2_ctl.fcs_mask) == '0);

  a_write_clear_of_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid |-> ((s2_written & s2_end_lanes) == '0)
                                && (s2_first || ((s2_prev_written & s2_prev_end_lanes) == '0)));

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##PatchLatency mac_valid);

  a_no_extra_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##PatchLatency !mac_valid);
`endif

endmodule
