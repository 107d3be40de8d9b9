// Frame builder of one port. The whole frame is laid out as wires from the message fields and
// the port's addresses, and one beat of it is loaded into the output register at a time. The
// CRC runs over the beats as they are loaded, so the FCS goes straight into the last beat.

module gi_pdly_gen
  import gi_pkg::*;
  import gi_pdly_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Frame to send; the fields stay stable from the cycle after start until done
  input  logic                   start,
  input  gi_pdly_frame_t         frame,
  input  logic [ MacAddrW-1:0]   mac_addr,
  input  logic [ ClockIdW-1:0]   clock_id,
  input  logic [Ipv4AddrW-1:0]   ipv4_addr,
  input  logic [          15:0]  ipv4_checksum,
  output logic                   busy,
  output logic                   done,

  // Toward egress
  output logic                   gen_valid,
  output beat_t                  gen_beat,
  input  logic                   gen_ready,
  input  logic                   report_valid
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned LaidBytes = (2 ** BeatIndexW) * KeepW;
  localparam logic [CrcW-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam int unsigned ByteCountW = $clog2(KeepW + 1);
  localparam int unsigned L2Beats = (L2DataBytes + FrameFcsBytes + KeepW - 1) / KeepW;
  localparam int unsigned UdpBeats = (UdpDataBytes + FrameFcsBytes + KeepW - 1) / KeepW;
  localparam int unsigned L2Tail = L2DataBytes % KeepW;
  localparam int unsigned UdpTail = UdpDataBytes % KeepW;

  if ((L2Tail != 0 && L2Tail != KeepW - FrameFcsBytes) || (UdpTail != 0 && UdpTail != KeepW - FrameFcsBytes))
  begin : g_tail_check
    $error("frame lengths must leave the FCS in one beat");
  end

  localparam int unsigned IpBytes = 20;
  localparam int unsigned UdpBytes = 8;
  localparam logic [15:0] PortNumber = 16'(PortIndex + 1);
  localparam logic [47:0] L2Destination = 48'h0180_C200_000E;
  localparam logic [47:0] UdpDestination = 48'h0100_5E00_006B;
  localparam logic [31:0] GroupAddress = 32'hE000_006B;
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EventPort = 16'd319;
  localparam logic [15:0] GeneralPort = 16'd320;
  localparam logic [7:0] IpVersionLength = 8'h45;
  localparam logic [7:0] IpTtl = 8'd1;
  localparam logic [7:0] IpProtocolUdp = 8'd17;
  localparam logic [15:0] IpTotalLength = 16'(IpBytes + UdpBytes + PtpMessageBytes);
  localparam logic [15:0] UdpLength = 16'(UdpBytes + PtpMessageBytes);
  localparam logic [3:0] VersionPtp = 4'd2;
  localparam logic [7:0] ControlOther = 8'h05;
  localparam logic [7:0] IntervalUnset = 8'h7F;

  // Headers and message in wire order, first byte on the left
  logic [8*PtpMessageBytes-1:0] message;
  logic [8*L2DataBytes-1:0] l2_wire;
  logic [8*UdpDataBytes-1:0] udp_wire;
  logic [15:0] udp_port;

  assign message = {
    4'h0,
    frame.msg_type,
    4'h0,
    VersionPtp,
    16'(PtpMessageBytes),
    frame.domain_num,
    8'h00,
    6'd0,
    frame.two_step,
    9'd0,
    frame.cf,
    32'd0,
    clock_id,
    PortNumber,
    frame.seq_id,
    ControlOther,
    IntervalUnset,
    frame.body_ts,
    frame.req_port_id
  };

  assign l2_wire = {L2Destination, mac_addr, EtherTypePtp, message};

  assign udp_port = (frame.msg_type == MsgPdelayRespFollowUp) ? GeneralPort : EventPort;

  assign udp_wire = {
    UdpDestination,
    mac_addr,
    EtherTypeIpv4,
    IpVersionLength,
    8'h00,
    IpTotalLength,
    32'd0,
    IpTtl,
    IpProtocolUdp,
    ipv4_checksum,
    ipv4_addr,
    GroupAddress,
    udp_port,
    udp_port,
    UdpLength,
    16'd0,
    message
  };

  // Lane order, first byte in lane 0 of beat 0
  logic [LaidBytes-1:0][7:0] l2_bytes;
  logic [LaidBytes-1:0][7:0] udp_bytes;

  always_comb begin
    l2_bytes  = '0;
    udp_bytes = '0;
    for (int i = 0; i < L2DataBytes; i++) begin
      l2_bytes[i] = l2_wire[8*(L2DataBytes-1-i)+:8];
    end
    for (int i = 0; i < UdpDataBytes; i++) begin
      udp_bytes[i] = udp_wire[8*(UdpDataBytes-1-i)+:8];
    end
  end

  // Beat select. Up to two beats wait in a pair of slots ahead of the output register, each with
  // its byte count, so the CRC starts from flops alone. The select runs on registers alone and
  // never waits on gen_ready, because synthesis folds a handshake enable on these registers into
  // the index decode of the wide beat mux, where it meets a long path of high fan-out.
  localparam int unsigned Slots = 2;
  localparam int unsigned CountW = $clog2(Slots + 1);

  logic [BeatIndexW-1:0] index_q;
  logic [BeatIndexW-1:0] last_index;
  logic [ByteCountW-1:0] tail_bytes;
  logic [DataW-1:0] select_data;
  logic select_open_q;
  logic select;
  logic select_last;
  logic [Slots-1:0][DataW-1:0] slot_data_q;
  logic [Slots-1:0] slot_last_q;
  logic [Slots-1:0][ByteCountW-1:0] slot_bytes_q;
  logic write_slot_q;
  logic read_slot_q;
  logic [CountW-1:0] count_q;

  assign last_index  = frame.udp ? BeatIndexW'(UdpBeats - 1) : BeatIndexW'(L2Beats - 1);
  assign tail_bytes  = frame.udp ? ByteCountW'(UdpTail) : ByteCountW'(L2Tail);
  assign select_data = frame.udp ? udp_bytes[KeepW*index_q+:KeepW] : l2_bytes[KeepW*index_q+:KeepW];
  assign select      = select_open_q && (count_q != CountW'(Slots));
  assign select_last = (index_q == last_index);

  // CRC and FCS. Each slot has its own CRC step and FCS insertion, and read_slot_q only picks
  // one of the two finished beats in front of gen_beat and crc_q. We keep the slot choice out of
  // the CRC because synthesis otherwise folds read_slot_q into the FCS lanes through weak gates
  // of high fan-out at the head of the longest path.
  localparam int unsigned FcsLane = KeepW - FrameFcsBytes;

  logic [CrcW-1:0] crc_q;
  logic [Slots-1:0][CrcW-1:0] slot_crc;
  beat_t slot_beat[Slots];
  logic [CrcW-1:0] crc_next;
  beat_t load_beat;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    gi_crc32_step u_crc (
      .crc_in (crc_q),
      .data   (slot_data_q[slot]),
      .bytes  (slot_bytes_q[slot]),
      .crc_out(slot_crc[slot])
    );

    // Both frame lengths leave the FCS at lane 0 or lane 4 of the last beat, never across two beats
    always_comb begin
      slot_beat[slot].data = slot_data_q[slot];
      slot_beat[slot].keep = '1;
      slot_beat[slot].last = slot_last_q[slot];
      if (slot_last_q[slot] && slot_bytes_q[slot] == ByteCountW'(FcsLane)) begin
        slot_beat[slot].data[DataW-1:8*FcsLane] = ~slot_crc[slot];
      end else if (slot_last_q[slot]) begin
        slot_beat[slot].data = DataW'(~slot_crc[slot]);
        slot_beat[slot].keep = KeepW'((1 << FrameFcsBytes) - 1);
      end
    end
  end

  assign crc_next  = slot_crc[read_slot_q];
  assign load_beat = slot_beat[read_slot_q];

  // Frame control. The first two cycles after start select the first beat and then load the output.
  typedef enum logic [1:0] {
    FillNone,
    FillOutput,
    FillSelect
  } fill_e;

  fill_e fill_q;
  logic  taken;
  logic  last_taken;
  logic  advance;
  logic  first_taken_q;
  logic  reported_q;
  logic  sent_q;
  logic  reported;
  logic  sent;

  assign taken = gen_valid && gen_ready;
  assign last_taken = taken && gen_beat.last;
  assign advance = (fill_q == FillOutput) || (taken && !gen_beat.last);
  assign sent = sent_q || last_taken;
  assign reported = reported_q || report_valid;
  assign done = busy && (fill_q == FillNone) && sent && reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      fill_q        <= FillNone;
      gen_valid     <= 1'b0;
      gen_beat      <= '0;
      crc_q         <= CrcInit;
      first_taken_q <= 1'b0;
      sent_q        <= 1'b0;
      reported_q    <= 1'b0;
    end else begin
      if (start && !busy) begin
        busy          <= 1'b1;
        fill_q        <= FillSelect;
        crc_q         <= CrcInit;
        first_taken_q <= 1'b0;
        sent_q        <= 1'b0;
        reported_q    <= 1'b0;
      end else begin
        if (fill_q == FillSelect) begin
          fill_q <= FillOutput;
        end else if (fill_q == FillOutput) begin
          fill_q <= FillNone;
        end
        if (done) begin
          busy <= 1'b0;
        end
        first_taken_q <= first_taken_q || taken;
        sent_q        <= sent;
        reported_q    <= reported;
      end

      if (advance) begin
        gen_valid <= 1'b1;
        gen_beat  <= load_beat;
        crc_q     <= crc_next;
      end else if (last_taken) begin
        gen_valid <= 1'b0;
      end
    end
  end

  // Slot pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_open_q <= 1'b0;
      index_q       <= '0;
      slot_last_q   <= '0;
      slot_bytes_q  <= '0;
      write_slot_q  <= 1'b0;
      read_slot_q   <= 1'b0;
      count_q       <= '0;
    end else if (start && !busy) begin
      select_open_q <= 1'b1;
      index_q       <= '0;
      write_slot_q  <= 1'b0;
      read_slot_q   <= 1'b0;
      count_q       <= '0;
    end else begin
      if (select) begin
        slot_last_q[write_slot_q]  <= select_last;
        slot_bytes_q[write_slot_q] <= select_last ? tail_bytes : ByteCountW'(KeepW);
        select_open_q              <= !select_last;
        index_q                    <= select_last ? index_q : index_q + 1'b1;
        write_slot_q               <= !write_slot_q;
      end
      if (advance) begin
        read_slot_q <= !read_slot_q;
      end
      count_q <= count_q + CountW'(select) - CountW'(advance);
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      slot_data_q[write_slot_q] <= select_data;
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Previous values in flops, because the simulator's sampled values go wrong inside generate blocks
  logic busy_q;
  logic stalled_q;
  gi_pdly_frame_t frame_q;
  beat_t beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      busy_q    <= busy;
      stalled_q <= gen_valid && !gen_ready;
    end
  end

  always_ff @(posedge clk) begin
    frame_q <= frame;
    beat_q  <= gen_beat;
  end

  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && busy_q |-> frame == frame_q);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> gen_valid && gen_beat == beat_q);

  a_valid_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> busy);

  // One report per frame, never before its first beat has left
  a_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> busy && !reported_q);

  a_report_after_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> first_taken_q || taken);

  a_crc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q == FillOutput |-> crc_q == CrcInit);

  a_slot_filled :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> count_q != '0);

  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Slots));

  a_index_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> index_q <= last_index);
`endif

endmodule
