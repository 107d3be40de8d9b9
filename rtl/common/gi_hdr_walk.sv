// Header walker for lane-0 aligned frames. It finds the EtherType behind up to two VLAN tags,
// checks an IPv4 header (checksum, fragment fields, protocol) and the UDP destination port,
// and reports where the PTP header starts. Fields of the IPv4 header are read from a
// two-beat window, so the walk keeps pace with one beat per cycle. The header checksum is
// kept in carry-save form modulo 0xFFFF, so no carry runs across a beat, and the words it
// takes from a beat are chosen when the beat before it is taken.

module gi_hdr_walk
  import gi_pkg::*;
#(
  parameter type beat_t   = gi_beat_t,
  parameter bit  LateTake = 1'b0
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic         valid,
  input  beat_t        beat,
  output gi_hdr_info_t info
);

  localparam int unsigned IndexW = 5;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned WordsPerBeat = DataW / 16;
  localparam int unsigned SumRows = 2 + 2 * WordsPerBeat;
  localparam logic [15:0] TpidCustomer = 16'h8100;
  localparam logic [15:0] TpidService = 16'h88A8;
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] FragmentMask = 16'h3FFF;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [15:0] PortEvent = 16'd319;
  localparam logic [15:0] PortGeneral = 16'd320;
  localparam logic [OffsetW-1:0] MacHeaderBytes = 8'd14;
  localparam logic [OffsetW-1:0] IpMinHeaderBytes = 8'd20;
  localparam logic [OffsetW-1:0] UdpHeaderBytes = 8'd8;
  localparam logic [OffsetW-1:0] FcsBytes = 8'd4;
  localparam logic [OffsetW-1:0] IpFlagsByte = 8'd6;
  localparam logic [OffsetW-1:0] IpProtocolByte = 8'd9;
  localparam logic [OffsetW-1:0] UdpDstPortByte = 8'd2;
  localparam logic [OffsetW-1:0] UdpChecksumByte = 8'd6;
  localparam logic [3:0] IpVersion4 = 4'd4;
  localparam logic [3:0] IpMinIhl = 4'd5;

  // Walk state
  typedef struct packed {
    // Frame position
    logic first;
    logic ended;
    logic [IndexW-1:0] index;
    logic [OffsetW-1:0] bytes;
    logic [DataW-1:0] prev;

    // Ethernet header
    logic [1:0] tags;
    logic eth_done;
    logic l2;
    logic ipv4;

    // IPv4 and UDP headers
    logic ip_started;
    logic version_ok;
    logic fragment;
    logic [7:0] protocol;
    logic [1:0][15:0] checksum;
    logic sum_done;
    logic [WordsPerBeat-1:0] word_mask;
    logic [WordsPerBeat-1:0] prev_mask;
    logic [OffsetW-1:0] udp_offset;
    logic port_seen;
    logic [15:0] port;

    // Reported offsets
    logic [OffsetW-1:0] ptp_offset;
    logic [OffsetW-1:0] udp_csum_offset;
  } state_t;

  localparam state_t StateReset = '{first: 1'b1, default: '0};

  state_t state;
  state_t advanced_q;
  logic load;
  logic take;
  logic first_beat;
  logic [IndexW-1:0] index;
  logic [OffsetW-1:0] beat_bytes;
  logic [OffsetW-1:0] payload_offset;

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == TpidCustomer) || (value == TpidService);
  endfunction

  // Bytes at an absolute offset, from this beat or the one before
  function automatic logic in_window(input logic [IndexW-1:0] block, input logic [IndexW-1:0] beat_index);
    return ({1'b0, block} == {1'b0, beat_index}) || ({1'b0, block} + 1'b1 == {1'b0, beat_index});
  endfunction

  function automatic logic [7:0] window_byte(input logic [OffsetW-1:0] offset, input logic [IndexW-1:0] beat_index,
                                             input logic [DataW-1:0] current, input logic [DataW-1:0] previous);
    if (offset[OffsetW-1:3] == beat_index) begin
      return current[8*offset[2:0]+:8];
    end
    return previous[8*offset[2:0]+:8];
  endfunction

  function automatic logic [15:0] word_of(input logic [DataW-1:0] data, input int unsigned word);
    return {data[16*word+:8], data[16*word+8+:8]};
  endfunction

  // 3:2 compressor modulo 0xFFFF, the carry out of bit 15 wraps around to bit 0
  function automatic logic [1:0][15:0] compress(input logic [15:0] x, input logic [15:0] y, input logic [15:0] z);
    logic [15:0] carry;
    carry = (x & y) | (x & z) | (y & z);
    return {{carry[14:0], carry[15]}, x ^ y ^ z};
  endfunction

  // Rows left after a number of 3:2 levels, and the levels down to two rows
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = SumRows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    for (int unsigned count = SumRows; count > 2; count = count - count / 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned SumLevels = tree_levels();

  assign take = valid;
  assign first_beat = state.first;
  assign index = first_beat ? '0 : state.index;
  assign payload_offset = MacHeaderBytes + {4'd0, state.tags, 2'b00};

  always_comb begin
    beat_bytes = '0;
    for (int lane = 0; lane < KeepW; lane++) begin
      beat_bytes = beat_bytes + OffsetW'(beat.keep[lane]);
    end
  end

  // Ethernet header, decided from the current beat
  logic eth_step;
  logic [1:0] tags_next;
  logic eth_done_next;
  logic [15:0] ether_type;
  logic [OffsetW-1:0] payload_offset_next;

  always_comb begin
    eth_step = 1'b0;
    tags_next = state.tags;
    eth_done_next = state.eth_done;
    ether_type = '0;
    if (!first_beat && !state.eth_done) begin
      if (index == IndexW'(1)) begin
        eth_step = 1'b1;
        if (is_tpid(word_of(beat.data, 2))) begin
          tags_next = 2'd1;
        end else begin
          eth_done_next = 1'b1;
          ether_type = word_of(beat.data, 2);
        end
      end else if (index == IndexW'(2) && state.tags == 2'd1) begin
        eth_step = 1'b1;
        eth_done_next = 1'b1;
        if (is_tpid(word_of(beat.data, 0))) begin
          tags_next  = 2'd2;
          ether_type = word_of(beat.data, 2);
        end else begin
          ether_type = word_of(beat.data, 0);
        end
      end
    end
    payload_offset_next = MacHeaderBytes + {4'd0, tags_next, 2'b00};
  end

  // IPv4 header and UDP port, read from the two-beat window
  logic ip_step;
  logic [7:0] version_byte;
  logic [OffsetW-1:0] flags_offset;
  logic [OffsetW-1:0] protocol_offset;
  logic [OffsetW-1:0] port_offset;
  logic flags_seen;
  logic [15:0] flags_word;
  logic protocol_seen;
  logic [7:0] protocol_byte;
  logic port_seen;
  logic [15:0] port_word;
  logic [3:0] ihl;
  logic [OffsetW-1:0] udp_offset_next;
  logic [OffsetW-1:0] beat_offset;

  assign ip_step = !first_beat && state.eth_done && state.ipv4;
  assign beat_offset = {index, 3'b000};

  always_comb begin
    version_byte = window_byte(payload_offset, index, beat.data, state.prev);
    flags_offset = payload_offset + IpFlagsByte;
    protocol_offset = payload_offset + IpProtocolByte;
    port_offset = state.udp_offset + UdpDstPortByte;
    flags_seen = in_window(flags_offset[OffsetW-1:3], index);
    flags_word = {
      window_byte(flags_offset, index, beat.data, state.prev),
      window_byte(flags_offset + 8'd1, index, beat.data, state.prev)
    };
    protocol_seen = in_window(protocol_offset[OffsetW-1:3], index);
    protocol_byte = window_byte(protocol_offset, index, beat.data, state.prev);
    port_seen = in_window(port_offset[OffsetW-1:3], index);
    port_word = {
      window_byte(port_offset, index, beat.data, state.prev),
      window_byte(port_offset + 8'd1, index, beat.data, state.prev)
    };
    ihl = version_byte[3:0];
    udp_offset_next = payload_offset + {2'b00, ihl, 2'b00};
  end

  // Header words of the next beat, from the state this beat leaves behind. Until IHL is known
  // every word of the window lies in the first 20 header bytes, and the words of the beat
  // before count only in the first beat of the header.
  logic [IndexW-1:0] index_after;
  logic [1:0] tags_after;
  logic ip_started_after;
  logic [OffsetW-1:0] udp_offset_after;
  logic [OffsetW-1:0] payload_after;
  logic [OffsetW-1:0] header_end_after;
  logic [OffsetW-1:0] beat_offset_after;
  logic [WordsPerBeat-1:0] word_mask_next;
  logic [WordsPerBeat-1:0] prev_mask_next;

  always_comb begin
    index_after = (index == '1) ? index : index + 1'b1;
    tags_after = first_beat ? '0 : (eth_step ? tags_next : state.tags);
    ip_started_after = !first_beat && (ip_step || state.ip_started);
    udp_offset_after = state.udp_offset;
    if (first_beat) begin
      udp_offset_after = '0;
    end else if (ip_step && !state.ip_started) begin
      udp_offset_after = udp_offset_next;
    end
    payload_after = MacHeaderBytes + {4'd0, tags_after, 2'b00};
    header_end_after = ip_started_after ? udp_offset_after : payload_after + IpMinHeaderBytes;
    beat_offset_after = {index_after, 3'b000};
    for (int word = 0; word < WordsPerBeat; word++) begin
      word_mask_next[word] = beat_offset_after + OffsetW'(2 * word) >= payload_after
                          && beat_offset_after + OffsetW'(2 * word) < header_end_after;
      prev_mask_next[word] = !ip_started_after && beat_offset_after - 8'd8 + OffsetW'(2 * word) >= payload_after;
    end
  end

  // Checksum of the IPv4 header, the running rows and the words of this beat
  logic [SumRows-1:0][15:0] sum_in;
  logic [SumLevels:0][SumRows-1:0][15:0] sum_row;

  always_comb begin
    sum_in[0] = state.ip_started ? state.checksum[0] : '0;
    sum_in[1] = state.ip_started ? state.checksum[1] : '0;
    for (int word = 0; word < WordsPerBeat; word++) begin
      sum_in[2+word] = state.word_mask[word] ? word_of(beat.data, word) : '0;
      sum_in[2+WordsPerBeat+word] = state.prev_mask[word] ? word_of(state.prev, word) : '0;
    end
  end

  assign sum_row[0] = sum_in;

  for (genvar level = 0; level < SumLevels; level++) begin : g_sum_level
    localparam int unsigned Count = rows_after(level);
    localparam int unsigned Groups = Count / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      assign sum_row[level+1][2*group+:2] = compress(
          sum_row[level][3*group], sum_row[level][3*group+1], sum_row[level][3*group+2]
      );
    end

    for (genvar rest = 3 * Groups; rest < Count; rest++) begin : g_pass
      assign sum_row[level+1][rest-Groups] = sum_row[level][rest];
    end

    for (genvar spare = Count - Groups; spare < SumRows; spare++) begin : g_spare
      assign sum_row[level+1][spare] = '0;
    end
  end

  // State registers. By default the state loads with each beat taken. With LateTake the state
  // after the beat on the input loads in every cycle, and valid chooses between it and the state
  // before one cycle later. The state and the info are then the same in every cycle, but valid
  // drives a single flop instead of the enables and next-state logic of the whole walk.
  if (LateTake) begin : g_late_take
    logic   taken_q;
    state_t held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q <= 1'b0;
        held_q  <= StateReset;
      end else begin
        taken_q <= take;
        held_q  <= state;
      end
    end

    assign load  = 1'b1;
    assign state = taken_q ? advanced_q : held_q;
  end else begin : g_take
    assign load  = take;
    assign state = advanced_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advanced_q <= StateReset;
    end else if (load) begin
      advanced_q <= state;
      advanced_q.first <= beat.last;
      advanced_q.ended <= beat.last;
      advanced_q.index <= index_after;
      advanced_q.prev <= beat.data;
      advanced_q.word_mask <= word_mask_next;
      advanced_q.prev_mask <= prev_mask_next;
      if (first_beat) begin
        advanced_q.bytes <= beat_bytes;
      end else if (state.bytes > 8'(255 - KeepW)) begin
        advanced_q.bytes <= 8'd255;
      end else begin
        advanced_q.bytes <= state.bytes + beat_bytes;
      end

      if (first_beat) begin
        advanced_q.tags <= '0;
        advanced_q.eth_done <= 1'b0;
        advanced_q.l2 <= 1'b0;
        advanced_q.ipv4 <= 1'b0;
        advanced_q.ip_started <= 1'b0;
        advanced_q.version_ok <= 1'b0;
        advanced_q.fragment <= 1'b0;
        advanced_q.protocol <= '0;
        advanced_q.checksum <= '0;
        advanced_q.sum_done <= 1'b0;
        advanced_q.udp_offset <= '0;
        advanced_q.port_seen <= 1'b0;
        advanced_q.port <= '0;
        advanced_q.ptp_offset <= '0;
        advanced_q.udp_csum_offset <= '0;
      end else begin
        if (eth_step) begin
          advanced_q.tags <= tags_next;
          advanced_q.eth_done <= eth_done_next;
          advanced_q.l2 <= eth_done_next && (ether_type == EtherTypePtp);
          advanced_q.ipv4 <= eth_done_next && (ether_type == EtherTypeIpv4);
          if (eth_done_next && ether_type == EtherTypePtp) begin
            advanced_q.ptp_offset <= payload_offset_next;
          end
        end

        if (ip_step) begin
          advanced_q.ip_started <= 1'b1;
          advanced_q.checksum   <= sum_row[SumLevels][1:0];
          if (!state.ip_started) begin
            advanced_q.version_ok <= (version_byte[7:4] == IpVersion4) && (ihl >= IpMinIhl);
            advanced_q.udp_offset <= udp_offset_next;
            advanced_q.udp_csum_offset <= udp_offset_next + UdpChecksumByte;
            advanced_q.ptp_offset <= udp_offset_next + UdpHeaderBytes;
          end
          if (state.ip_started && state.udp_offset <= beat_offset + 8'd8) begin
            advanced_q.sum_done <= 1'b1;
          end
          if (flags_seen) begin
            advanced_q.fragment <= (flags_word & FragmentMask) != '0;
          end
          if (protocol_seen) begin
            advanced_q.protocol <= protocol_byte;
          end
          if (state.ip_started && port_seen) begin
            advanced_q.port_seen <= 1'b1;
            advanced_q.port <= port_word;
          end
        end
      end
    end
  end

  // Verdict
  logic reached;
  logic [OffsetW-1:0] need_end;
  logic verdict_ptp;
  logic verdict_udp;
  logic verdict_ip_error;
  logic [1:0][15:0] rows;
  logic sum_ok;
  logic present;
  logic settled;

  // A correct header sums to 0 modulo 0xFFFF, so its two rows add up to 0, 0xFFFF or 0x1FFFE.
  // A header of zeros would pass too, but it fails the version check first.
  assign rows   = state.checksum;
  assign sum_ok = ((rows[0] ^ rows[1]) == '1) || ((rows[0] == rows[1]) && ((rows[0] == '0) || (rows[0] == '1)));

  always_comb begin
    reached = 1'b0;
    need_end = payload_offset;
    verdict_ptp = 1'b0;
    verdict_udp = 1'b0;
    verdict_ip_error = 1'b0;
    if (state.eth_done && !state.ipv4) begin
      reached = 1'b1;
      verdict_ptp = state.l2;
    end else if (state.eth_done && state.ip_started) begin
      if (!state.version_ok) begin
        reached = 1'b1;
        need_end = payload_offset + IpMinHeaderBytes;
        verdict_ip_error = 1'b1;
      end else if (state.sum_done) begin
        need_end = state.udp_offset;
        if (!sum_ok || state.fragment) begin
          reached = 1'b1;
          verdict_ip_error = 1'b1;
        end else if (state.protocol != ProtocolUdp) begin
          reached = 1'b1;
        end else if (state.port_seen) begin
          reached = 1'b1;
          need_end = state.udp_offset + UdpHeaderBytes;
          verdict_udp = (state.port == PortEvent) || (state.port == PortGeneral);
          verdict_ptp = verdict_udp;
        end
      end
    end
  end

  assign present = reached && (state.bytes >= need_end + FcsBytes);
  assign settled = state.ended || present;

  // The offsets and tags hold from the moment they are known, and the verdicts are final once
  // done rises. done can rise before the last beat, but only once the bytes the walk used are
  // known to lie before the FCS. Everything holds until the next first beat is taken.
  always_comb begin
    info = '0;
    info.done = settled;
    info.truncated = state.ended && !present;
    info.ptp = settled && present && verdict_ptp;
    info.udp = settled && present && verdict_udp;
    info.event_port = settled && present && verdict_udp && (state.port == PortEvent);
    info.ip_error = settled && present && verdict_ip_error;
    info.vlan_tags = state.tags;
    info.ptp_offset = state.ptp_offset;
    info.udp_csum_offset = state.udp_csum_offset;
  end

`ifndef SYNTHESIS
  a_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) state.ended |-> info.done);

  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) info.done && !take |=> info.done);

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({info.ptp, info.ip_error, info.truncated}));

  a_ptp_offset_phase :
  assert property (@(posedge clk) disable iff (!rst_n) info.ptp |-> info.ptp_offset[1:0] == 2'd2);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) take && !beat.last |-> beat.keep == '1);
`endif

endmodule
