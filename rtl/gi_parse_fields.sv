// PTP header fields of the frame passing the extract stage. Because a PTP header starts at
// 2 or 6 modulo 8, we join each beat with the one before into an eight-byte word of the
// header, and every field then sits at a fixed place in one of the first seven words. Checks
// that need only the first word are done as it is captured.

module gi_parse_fields
  import gi_pkg::*;
#(
  parameter int unsigned IndexW = 5
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  gi_domain_cfg_t [NumDomains-1:0]    domains,

  input  logic                               valid,
  input  logic [DataW-1:0]                   data,
  input  logic [IndexW-1:0]                  index,
  input  logic [7:0]                         ptp_offset,

  output logic [MsgTypeW-1:0]                msg_type,
  output logic                               version_bad,
  output logic                               type_bad,
  output logic                               length_short,
  output logic [16:0]                        length_end,
  output logic [DomainNumW-1:0]              domain_num,
  output logic                               domain_known,
  output logic [DomainIdxW-1:0]              domain_idx,
  output logic [FlagsW-1:0]                  flags,
  output logic [CfW-1:0]                     cf,
  output logic [PortIdW-1:0]                 src_port_id,
  output logic [SeqIdW-1:0]                  seq_id,
  output logic [BodyTsW-1:0]                 body_ts,
  output logic [PortIdW-1:0]                 req_port_id
);

  localparam int unsigned Words = 7;
  localparam logic [3:0] VersionPtp = 4'd2;
  localparam logic [7:0] FcsBytes = 8'd4;


  logic [DataW-1:0] prev_q;
  logic [7:0][7:0] word;
  logic [IndexW-1:0] block;
  logic [IndexW-1:0] word_index;
  logic hit;

  // Header word ending in this beat, header byte 8m+i in word[i]
  always_comb begin
    logic [7:0][7:0] current;
    logic [7:0][7:0] previous;
    current  = data;
    previous = prev_q;
    for (int lane = 0; lane < 8; lane++) begin
      if (ptp_offset[2]) begin
        word[lane] = (lane < 2) ? previous[lane+6] : current[lane-2];
      end else begin
        word[lane] = (lane < 6) ? previous[lane+2] : current[lane-6];
      end
    end
  end

  assign block = IndexW'(ptp_offset[7:3]);
  assign word_index = index - block - 1'b1;
  assign hit = valid && (index > block) && (word_index < IndexW'(Words));

  // First word checks
  logic [15:0] length;
  logic [7:0] length_min;
  logic known;
  logic [NumDomains-1:0] domain_match;

  assign length = {word[2], word[3]};

  always_comb begin
    length_min = ptp_min_length(word[0][3:0]);
    known = (length_min != '0);
    for (int entry = 0; entry < NumDomains; entry++) begin
      domain_match[entry] = domains[entry].valid && (domains[entry].number == word[4]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
      msg_type <= '0;
      version_bad <= 1'b0;
      type_bad <= 1'b0;
      length_short <= 1'b0;
      length_end <= '0;
      domain_num <= '0;
      domain_known <= 1'b0;
      domain_idx <= '0;
      flags <= '0;
      cf <= '0;
      src_port_id <= '0;
      seq_id <= '0;
      body_ts <= '0;
      req_port_id <= '0;
    end else begin
      if (valid) begin
        prev_q <= data;
      end
      if (hit) begin
        case (word_index)
          IndexW'(0): begin
            msg_type <= word[0][3:0];
            version_bad <= (word[1][3:0] != VersionPtp);
            type_bad <= !known;
            length_short <= (length < {8'd0, length_min});
            length_end <= {1'b0, length} + {9'd0, ptp_offset} + {9'd0, FcsBytes};
            domain_num <= word[4];
            domain_known <= (domain_match != '0);
            domain_idx <= '0;
            for (int entry = NumDomains - 1; entry >= 0; entry--) begin
              if (domain_match[entry]) begin
                domain_idx <= DomainIdxW'(entry);
              end
            end
            flags <= {word[6], word[7]};
          end
          IndexW'(1): begin
            cf <= {word[0], word[1], word[2], word[3], word[4], word[5], word[6], word[7]};
          end
          IndexW'(2): begin
            src_port_id[79:48] <= {word[4], word[5], word[6], word[7]};
          end
          IndexW'(3): begin
            src_port_id[47:0] <= {word[0], word[1], word[2], word[3], word[4], word[5]};
            seq_id <= {word[6], word[7]};
          end
          IndexW'(4): begin
            body_ts[79:32] <= {word[2], word[3], word[4], word[5], word[6], word[7]};
          end
          IndexW'(5): begin
            body_ts[31:0] <= {word[0], word[1], word[2], word[3]};
            req_port_id[79:48] <= {word[4], word[5], word[6], word[7]};
          end
          IndexW'(6): begin
            req_port_id[47:0] <= {word[0], word[1], word[2], word[3], word[4], word[5]};
          end
          default: ;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // A PTP header starts at 2 modulo 4, so only two joins are needed
  a_offset_phase :
  assert property (@(posedge clk) disable iff (!rst_n) hit && ptp_offset != '0 |-> ptp_offset[1:0] == 2'd2);
`endif

endmodule
