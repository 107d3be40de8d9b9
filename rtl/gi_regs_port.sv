// Registers of one port: mode, calibration and peer delay. The bank decodes its own two
// address windows, and its link delay in force is the register or the measured meanLinkDelay.
// Peer delay reports a link delay of 0 until the first exchange and a ratio of exactly 1.0
// until the first measurement, so both pass through here unchanged.

module gi_regs_port
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter int unsigned AddrW = 12
) (
  input  logic            clk,
  input  logic            rst_n,
  input  logic [AddrW-1:0] addr,
  input  logic            write,
  input  logic [31:0]     data,
  input  gi_pdly_status_t pdly_status,
  output logic            hit,
  output logic            read_only,
  output logic [31:0]     read_data,
  output gi_port_cfg_t    cfg
);

  localparam int unsigned RegW = 32;
  localparam logic [AddrW-1:0] WindowMask = AddrW'('h01F);
  localparam logic [AddrW-1:0] ModeBase = AddrW'('h200 + 'h20 * PortIndex);
  localparam logic [AddrW-1:0] PdlyBase = AddrW'('h300 + 'h20 * PortIndex);

  // Field positions
  localparam int unsigned P2pBit = 0;
  localparam int unsigned TwoStepBit = 1;
  localparam int unsigned LdMeasuredBit = 2;
  localparam int unsigned PdlyEnableBit = 0;
  localparam int unsigned PdlyUdpBit = 1;
  localparam int unsigned PdlyShiftLsb = 4;
  localparam int unsigned PdlyWindowLsb = 8;
  localparam int unsigned LinkDelayValidBit = 30;
  localparam int unsigned NrrValidBit = 31;
  localparam int unsigned RrHiW = RrW - RegW;
  localparam int unsigned MacHiW = MacAddrW - RegW;

  typedef enum logic [3:0] {
    PortNone,
    PortMode,
    PortRxLatency,
    PortTxLatency,
    PortAsymmetry,
    PortLinkDelay,
    PortPdlyCfg,
    PortPdlyInterval,
    PortPdlyTimeout,
    PortMacAddrLo,
    PortMacAddrHi,
    PortMeanLinkDelay,
    PortNrrLo,
    PortNrrHi
  } port_reg_e;

  port_reg_e sel;
  gi_port_cfg_t stored;
  logic ld_measured;

  // Address decode
  always_comb begin
    sel = PortNone;
    if ((addr & ~WindowMask) == ModeBase) begin
      case (addr[4:0])
        5'h00:   sel = PortMode;
        5'h04:   sel = PortRxLatency;
        5'h08:   sel = PortTxLatency;
        5'h0C:   sel = PortAsymmetry;
        5'h10:   sel = PortLinkDelay;
        default: sel = PortNone;
      endcase
    end
    if ((addr & ~WindowMask) == PdlyBase) begin
      case (addr[4:0])
        5'h00:   sel = PortPdlyCfg;
        5'h04:   sel = PortPdlyInterval;
        5'h08:   sel = PortPdlyTimeout;
        5'h0C:   sel = PortMacAddrLo;
        5'h10:   sel = PortMacAddrHi;
        5'h14:   sel = PortMeanLinkDelay;
        5'h18:   sel = PortNrrLo;
        5'h1C:   sel = PortNrrHi;
        default: sel = PortNone;
      endcase
    end
  end

  assign hit = (sel != PortNone);
  assign read_only = sel inside {PortMeanLinkDelay, PortNrrLo, PortNrrHi};

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored      <= '0;
      ld_measured <= 1'b0;
    end else if (write) begin
      case (sel)
        PortMode: begin
          stored.p2p                <= data[P2pBit];
          stored.two_step_responder <= data[TwoStepBit];
          ld_measured               <= data[LdMeasuredBit];
        end
        PortRxLatency:    stored.rx_latency <= data;
        PortTxLatency:    stored.tx_latency <= data;
        PortAsymmetry:    stored.asymmetry <= data;
        PortLinkDelay:    stored.link_delay <= data;
        PortPdlyCfg: begin
          stored.pdly_enable    <= data[PdlyEnableBit];
          stored.pdly_udp       <= data[PdlyUdpBit];
          stored.pdly_avg_shift <= data[PdlyShiftLsb+:AvgShiftW];
          stored.pdly_window    <= data[PdlyWindowLsb+:WindowW];
        end
        PortPdlyInterval: stored.pdly_interval <= data;
        PortPdlyTimeout:  stored.pdly_timeout <= data;
        PortMacAddrLo:    stored.mac_addr[RegW-1:0] <= data;
        PortMacAddrHi:    stored.mac_addr[MacAddrW-1:RegW] <= data[MacHiW-1:0];
        default:          ;
      endcase
    end
  end

  // Link delay in force
  always_comb begin
    cfg = stored;
    if (ld_measured) begin
      cfg.link_delay = pdly_status.link_delay;
    end
  end

  // Read
  always_comb begin
    read_data = '0;
    case (sel)
      PortMode: begin
        read_data[P2pBit]        = stored.p2p;
        read_data[TwoStepBit]    = stored.two_step_responder;
        read_data[LdMeasuredBit] = ld_measured;
      end
      PortRxLatency:     read_data = stored.rx_latency;
      PortTxLatency:     read_data = stored.tx_latency;
      PortAsymmetry:     read_data = stored.asymmetry;
      PortLinkDelay:     read_data = stored.link_delay;
      PortPdlyCfg: begin
        read_data[PdlyEnableBit]           = stored.pdly_enable;
        read_data[PdlyUdpBit]              = stored.pdly_udp;
        read_data[PdlyShiftLsb+:AvgShiftW] = stored.pdly_avg_shift;
        read_data[PdlyWindowLsb+:WindowW]  = stored.pdly_window;
      end
      PortPdlyInterval:  read_data = stored.pdly_interval;
      PortPdlyTimeout:   read_data = stored.pdly_timeout;
      PortMacAddrLo:     read_data = stored.mac_addr[RegW-1:0];
      PortMacAddrHi:     read_data[MacHiW-1:0] = stored.mac_addr[MacAddrW-1:RegW];
      PortMeanLinkDelay: read_data = pdly_status.link_delay;
      PortNrrLo:         read_data = pdly_status.nrr[RegW-1:0];
      PortNrrHi: begin
        read_data[RrHiW-1:0]         = pdly_status.nrr[RrW-1:RegW];
        read_data[LinkDelayValidBit] = pdly_status.link_delay_valid;
        read_data[NrrValidBit]       = pdly_status.nrr_valid;
      end
      default:           read_data = '0;
    endcase
  end

`ifndef SYNTHESIS
  localparam logic [RrW-1:0] RrOne = RrW'(1) << RrFracW;

  a_write_hits :
  assert property (@(posedge clk) disable iff (!rst_n) write && hit |-> !read_only);

  // Values that pass through before the first measurement
  a_link_delay_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !pdly_status.link_delay_valid |-> pdly_status.link_delay == '0);

  a_nrr_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !pdly_status.nrr_valid |-> pdly_status.nrr == RrOne);
`endif

endmodule
