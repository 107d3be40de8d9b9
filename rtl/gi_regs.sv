// APB4 register block. Every access completes in its first access cycle, so pready is high
// whenever the block is out of reset. Configuration lives in registers that drive gi_cfg_t
// directly, PHC commands leave as registered one-cycle pulses, and the per-port event counters
// saturate and clear on write.

module gi_regs
  import gi_pkg::*;
#(
  parameter int unsigned AddrW = 12
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          psel,
  input  logic                          penable,
  input  logic                          pwrite,
  input  logic [AddrW-1:0]              paddr,
  input  logic [31:0]                   pwdata,
  input  logic [3:0]                    pstrb,
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and not checked
  input  logic [2:0]                    pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          pready,
  output logic [31:0]                   prdata,
  output logic                          pslverr,
  output gi_cfg_t                       cfg,
  output gi_phc_cmd_t                   phc_cmd,
  input  gi_phc_status_t                phc_status,
  input  gi_pdly_status_t [NumPorts-1:0] pdly_status,
  input  gi_servo_status_t              servo_status,
  input  gi_servo_step_t                servo_step,
  input  logic [TrkCountW-1:0]          trk_live,
  input  gi_parse_cnt_t [NumPorts-1:0]  parse_cnt,
  input  gi_egress_cnt_t [NumPorts-1:0] egress_cnt,
  input  gi_patch_cnt_t [NumPorts-1:0]  patch_cnt,
  input  gi_pdly_cnt_t [NumPorts-1:0]   pdly_cnt,
  input  gi_trk_cnt_t                   trk_cnt,
  input  gi_servo_cnt_t                 servo_cnt,
  output logic                          irq
);

  // Register addresses
  localparam logic [AddrW-1:0] AddrId = AddrW'('h000);
  localparam logic [AddrW-1:0] AddrParams = AddrW'('h004);
  localparam logic [AddrW-1:0] AddrTimeSecLo = AddrW'('h010);
  localparam logic [AddrW-1:0] AddrTimeSecHi = AddrW'('h014);
  localparam logic [AddrW-1:0] AddrTimeNs = AddrW'('h018);
  localparam logic [AddrW-1:0] AddrTimeFrac = AddrW'('h01C);
  localparam logic [AddrW-1:0] AddrFrtLo = AddrW'('h020);
  localparam logic [AddrW-1:0] AddrFrtHi = AddrW'('h024);
  localparam logic [AddrW-1:0] AddrFreq = AddrW'('h030);
  localparam logic [AddrW-1:0] AddrSlewWord = AddrW'('h034);
  localparam logic [AddrW-1:0] AddrSlewCycles = AddrW'('h038);
  localparam logic [AddrW-1:0] AddrStepSecLo = AddrW'('h040);
  localparam logic [AddrW-1:0] AddrStepSecHi = AddrW'('h044);
  localparam logic [AddrW-1:0] AddrStepNs = AddrW'('h048);
  localparam logic [AddrW-1:0] AddrCmd = AddrW'('h04C);
  localparam logic [AddrW-1:0] AddrPpsWidth = AddrW'('h050);
  localparam logic [AddrW-1:0] AddrIntStatus = AddrW'('h080);
  localparam logic [AddrW-1:0] AddrIntEnable = AddrW'('h084);

  // Register blocks, each a base address and the mask of the bits below it
  localparam logic [AddrW-1:0] CaptureBase = AddrW'('h060);
  localparam logic [AddrW-1:0] CaptureMask = AddrW'('h01F);
  localparam logic [AddrW-1:0] DomainBase = AddrW'('h100);
  localparam logic [AddrW-1:0] DomainMask = AddrW'('h03F);
  localparam logic [AddrW-1:0] PortBase = AddrW'('h200);
  localparam logic [AddrW-1:0] PortMask = AddrW'('h0FF);
  localparam logic [AddrW-1:0] CounterBase = AddrW'('h400);
  localparam logic [AddrW-1:0] CounterMask = AddrW'('h3FF);

  // Field positions
  localparam int unsigned RegW = 32;
  localparam int unsigned StrbW = RegW / 8;
  localparam logic [RegW-1:0] IdValue = 32'h4750_5450;
  localparam int unsigned ParamsDomainsLsb = 8;
  localparam int unsigned ParamsRlLsb = 16;
  localparam int unsigned EpochLsb = 24;
  localparam int unsigned DomainValidBit = 31;
  localparam int unsigned SecHiW = SecW - RegW;
  localparam int unsigned RrHiW = RrW - RegW;
  localparam logic [RrW-1:0] RrOne = RrW'(1) << RrFracW;

  // Interrupt bits
  localparam int unsigned IntW = 3;
  localparam int unsigned IntPps = 0;
  localparam int unsigned IntCapture = 1;

  // Counters, in register order
  localparam int unsigned CounterW = 32;
  localparam int unsigned NumCounters = 17;
  localparam int unsigned CounterIdxW = 5;

  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegParams,
    RegTimeSecLo,
    RegTimeSecHi,
    RegTimeNs,
    RegTimeFrac,
    RegFrtLo,
    RegFrtHi,
    RegFreq,
    RegSlewWord,
    RegSlewCycles,
    RegStepSecLo,
    RegStepSecHi,
    RegStepNs,
    RegCmd,
    RegPpsWidth,
    RegCapSecLo,
    RegCapSecHi,
    RegCapNs,
    RegCapFrac,
    RegIntStatus,
    RegIntEnable,
    RegDomainCfg,
    RegDomainRrLo,
    RegDomainRrHi,
    RegPortMode,
    RegRxLatency,
    RegTxLatency,
    RegAsymmetry,
    RegLinkDelay,
    RegCounter
  } reg_e;

  reg_e reg_sel;
  logic capture_index;
  logic [DomainIdxW-1:0] domain_index;
  logic [PortW-1:0] port_index;
  logic [PortW-1:0] counter_port;
  logic [CounterIdxW-1:0] counter_index;

  logic access;
  logic read_only;
  logic step_invalid;
  logic error;
  logic write_ok;
  logic read_ok;
  logic [RegW-1:0] read_data;

  logic [SecW-1:0] step_sec;
  logic [PhcNsW-1:0] step_ns;
  logic [FreqW-1:0] slew_word;
  logic [IntW-1:0] int_status;
  logic [IntW-1:0] int_enable;
  logic [IntW-1:0] int_set;

  gi_phc_time_t snap_time;
  logic [EpochW-1:0] snap_epoch;
  logic [FrtW-1:0] snap_frt;
  gi_ts_t capture[2];

  logic [NumCounters-1:0] counter_event[NumPorts];
  logic [NumCounters-1:0] counter_event_q[NumPorts];
  logic [CounterW-1:0] counter[NumPorts][NumCounters];

  // Address decode
  always_comb begin
    reg_sel       = RegNone;
    capture_index = 1'b0;
    domain_index  = '0;
    port_index    = '0;
    counter_port  = '0;
    counter_index = '0;

    case (paddr)
      AddrId:         reg_sel = RegId;
      AddrParams:     reg_sel = RegParams;
      AddrTimeSecLo:  reg_sel = RegTimeSecLo;
      AddrTimeSecHi:  reg_sel = RegTimeSecHi;
      AddrTimeNs:     reg_sel = RegTimeNs;
      AddrTimeFrac:   reg_sel = RegTimeFrac;
      AddrFrtLo:      reg_sel = RegFrtLo;
      AddrFrtHi:      reg_sel = RegFrtHi;
      AddrFreq:       reg_sel = RegFreq;
      AddrSlewWord:   reg_sel = RegSlewWord;
      AddrSlewCycles: reg_sel = RegSlewCycles;
      AddrStepSecLo:  reg_sel = RegStepSecLo;
      AddrStepSecHi:  reg_sel = RegStepSecHi;
      AddrStepNs:     reg_sel = RegStepNs;
      AddrCmd:        reg_sel = RegCmd;
      AddrPpsWidth:   reg_sel = RegPpsWidth;
      AddrIntStatus:  reg_sel = RegIntStatus;
      AddrIntEnable:  reg_sel = RegIntEnable;
      default:        reg_sel = RegNone;
    endcase

    if ((paddr & ~CaptureMask) == CaptureBase) begin
      capture_index = paddr[4];
      case (paddr[3:0])
        4'h0:    reg_sel = RegCapSecLo;
        4'h4:    reg_sel = RegCapSecHi;
        4'h8:    reg_sel = RegCapNs;
        4'hC:    reg_sel = RegCapFrac;
        default: reg_sel = RegNone;
      endcase
    end

    if ((paddr & ~DomainMask) == DomainBase) begin
      domain_index = paddr[5:4];
      case (paddr[3:0])
        4'h0:    reg_sel = RegDomainCfg;
        4'h4:    reg_sel = RegDomainRrLo;
        4'h8:    reg_sel = RegDomainRrHi;
        default: reg_sel = RegNone;
      endcase
    end

    if ((paddr & ~PortMask) == PortBase) begin
      port_index = paddr[7:5];
      case (paddr[4:0])
        5'h00:   reg_sel = RegPortMode;
        5'h04:   reg_sel = RegRxLatency;
        5'h08:   reg_sel = RegTxLatency;
        5'h0C:   reg_sel = RegAsymmetry;
        5'h10:   reg_sel = RegLinkDelay;
        default: reg_sel = RegNone;
      endcase
    end

    if ((paddr & ~CounterMask) == CounterBase) begin
      counter_port  = paddr[9:7];
      counter_index = paddr[6:2];
      if (paddr[1:0] == 2'b00 && 32'(counter_index) < NumCounters) begin
        reg_sel = RegCounter;
      end
    end
  end

  // Access checks
  assign access = psel && penable && pready;
  assign read_only = reg_sel inside {RegId, RegParams, RegTimeSecLo, RegTimeSecHi, RegTimeNs,
                                     RegTimeFrac, RegFrtLo, RegFrtHi, RegCapSecLo, RegCapSecHi,
                                     RegCapNs, RegCapFrac};
  assign step_invalid = (reg_sel == RegCmd) && pwdata[0] && (32'(step_ns) >= NsPerSecond);
  assign error = (reg_sel == RegNone) || (pwrite && (read_only || (pstrb != 4'hF) || step_invalid));
  assign write_ok = access && pwrite && !error;
  assign read_ok = access && !pwrite && !error;

  assign pslverr = access && error;
  assign prdata = read_ok ? read_data : '0;

  // pready is a flop so that it rises together with engine_ready, one cycle after the reset releases.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
    end else begin
      pready <= 1'b1;
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    case (reg_sel)
      RegId:         read_data = IdValue;
      RegParams: begin
        read_data[PortW:0] = (PortW + 1)'(NumPorts);
        read_data[ParamsDomainsLsb+:4] = 4'(NumDomains);
        read_data[ParamsRlLsb+:8] = 8'(TxReadyLatency);
      end
      RegTimeSecLo:  read_data = phc_status.time_now.sec[RegW-1:0];
      RegTimeSecHi: begin
        read_data[SecHiW-1:0] = snap_time.sec[SecW-1:RegW];
        read_data[EpochLsb+:EpochW] = snap_epoch;
      end
      RegTimeNs:     read_data[PhcNsW-1:0] = snap_time.ns;
      RegTimeFrac:   read_data = snap_time.frac;
      RegFrtLo:      read_data = snap_frt[RegW-1:0];
      RegFrtHi:      read_data = snap_frt[2*RegW-1:RegW];
      RegFreq:       read_data = cfg.phc.freq_word;
      RegSlewWord:   read_data = slew_word;
      RegSlewCycles: read_data = phc_status.slew_remaining;
      RegStepSecLo:  read_data = step_sec[RegW-1:0];
      RegStepSecHi:  read_data[SecHiW-1:0] = step_sec[SecW-1:RegW];
      RegStepNs:     read_data[PhcNsW-1:0] = step_ns;
      RegPpsWidth:   read_data = cfg.phc.pps_width;
      RegCapSecLo:   read_data = capture[capture_index].sec[RegW-1:0];
      RegCapSecHi: begin
        read_data[SecHiW-1:0] = capture[capture_index].sec[SecW-1:RegW];
        read_data[EpochLsb+:EpochW] = capture[capture_index].epoch;
      end
      RegCapNs:      read_data[PhcNsW-1:0] = capture[capture_index].ns[PhcNsW-1:0];
      RegCapFrac:    read_data[TsFracW-1:0] = capture[capture_index].frac;
      RegIntStatus:  read_data[IntW-1:0] = int_status;
      RegIntEnable:  read_data[IntW-1:0] = int_enable;
      RegDomainCfg: begin
        read_data[DomainNumW-1:0] = cfg.domain[domain_index].number;
        read_data[DomainValidBit] = cfg.domain[domain_index].valid;
      end
      RegDomainRrLo: read_data = cfg.domain[domain_index].rr[RegW-1:0];
      RegDomainRrHi: read_data[RrHiW-1:0] = cfg.domain[domain_index].rr[RrW-1:RegW];
      RegPortMode: begin
        read_data[0] = cfg.port[port_index].p2p;
        read_data[1] = cfg.port[port_index].two_step_responder;
      end
      RegRxLatency:  read_data = cfg.port[port_index].rx_latency;
      RegTxLatency:  read_data = cfg.port[port_index].tx_latency;
      RegAsymmetry:  read_data = cfg.port[port_index].asymmetry;
      RegLinkDelay:  read_data = cfg.port[port_index].link_delay;
      RegCounter: begin
        for (int i = 0; i < NumCounters; i++) begin
          if (32'(counter_index) == i) begin
            read_data = counter[counter_port][i];
          end
        end
      end
      default:       read_data = '0;
    endcase
  end

  // Configuration and command operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        cfg.domain[d].rr <= RrOne;
      end
      step_sec   <= '0;
      step_ns    <= '0;
      slew_word  <= '0;
      int_enable <= '0;
    end else if (write_ok) begin
      case (reg_sel)
        RegFreq:       cfg.phc.freq_word <= pwdata;
        RegPpsWidth:   cfg.phc.pps_width <= pwdata;
        RegSlewWord:   slew_word <= pwdata;
        RegStepSecLo:  step_sec[RegW-1:0] <= pwdata;
        RegStepSecHi:  step_sec[SecW-1:RegW] <= pwdata[SecHiW-1:0];
        RegStepNs:     step_ns <= pwdata[PhcNsW-1:0];
        RegIntEnable:  int_enable <= pwdata[IntW-1:0];
        RegDomainCfg: begin
          cfg.domain[domain_index].number <= pwdata[DomainNumW-1:0];
          cfg.domain[domain_index].valid  <= pwdata[DomainValidBit];
        end
        RegDomainRrLo: cfg.domain[domain_index].rr[RegW-1:0] <= pwdata;
        RegDomainRrHi: cfg.domain[domain_index].rr[RrW-1:RegW] <= pwdata[RrHiW-1:0];
        RegPortMode: begin
          cfg.port[port_index].p2p                <= pwdata[0];
          cfg.port[port_index].two_step_responder <= pwdata[1];
        end
        RegRxLatency:  cfg.port[port_index].rx_latency <= pwdata;
        RegTxLatency:  cfg.port[port_index].tx_latency <= pwdata;
        RegAsymmetry:  cfg.port[port_index].asymmetry <= pwdata;
        RegLinkDelay:  cfg.port[port_index].link_delay <= pwdata;
        default:       ;
      endcase
    end
  end

  // PHC commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_cmd.step        <= 1'b0;
      phc_cmd.slew        <= 1'b0;
      phc_cmd.slew_word   <= '0;
      phc_cmd.slew_cycles <= '0;
    end else begin
      phc_cmd.step <= write_ok && (reg_sel == RegCmd) && pwdata[0];
      phc_cmd.slew <= write_ok && (reg_sel == RegSlewCycles);
      if (write_ok && (reg_sel == RegSlewCycles)) begin
        phc_cmd.slew_word   <= slew_word;
        phc_cmd.slew_cycles <= pwdata;
      end
    end
  end

  // The step operands cannot change in the cycle of a step command, so they go out as held.
  assign phc_cmd.step_sec = step_sec;
  assign phc_cmd.step_ns  = step_ns;

  // Time snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_time  <= '0;
      snap_epoch <= '0;
      snap_frt   <= '0;
    end else if (read_ok && (reg_sel == RegTimeSecLo)) begin
      snap_time  <= phc_status.time_now;
      snap_epoch <= phc_status.epoch;
      snap_frt   <= phc_status.frt_now;
    end
  end

  // Captures
  for (genvar i = 0; i < 2; i++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture[i] <= '0;
      end else if (phc_status.capture_valid[i]) begin
        capture[i] <= gi_ts_t'(phc_status.capture[i]);
      end
    end
  end

  // Interrupts
  always_comb begin
    int_set                = '0;
    int_set[IntPps]        = phc_status.pps;
    int_set[IntCapture+:2] = phc_status.capture_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      irq        <= 1'b0;
    end else begin
      if (write_ok && (reg_sel == RegIntStatus)) begin
        int_status <= (int_status & ~pwdata[IntW-1:0]) | int_set;
      end else begin
        int_status <= int_status | int_set;
      end
      irq <= |(int_status & int_enable);
    end
  end

  // Counter events, registered once because they come from every port
  for (genvar p = 0; p < NumPorts; p++) begin : g_counter_event
    assign counter_event[p] = {
      patch_cnt[p].saturated,
      patch_cnt[p].poisoned,
      patch_cnt[p].corrected,
      egress_cnt[p].two_step_unhandled,
      egress_cnt[p].metadata_missing,
      egress_cnt[p].header_mismatch,
      egress_cnt[p].fabric_underrun,
      egress_cnt[p].link_down_discard,
      egress_cnt[p].launched,
      parse_cnt[p].stamp_missing,
      parse_cnt[p].overflow,
      parse_cnt[p].unknown_domain,
      parse_cnt[p].fcs_error,
      parse_cnt[p].mac_error,
      parse_cnt[p].malformed,
      parse_cnt[p].truncated,
      parse_cnt[p].ptp_frame
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_event_q[p] <= '0;
      end else begin
        counter_event_q[p] <= counter_event[p];
      end
    end
  end

  // Saturating counters. A clear and an increment in the same cycle leave 1.
  for (genvar p = 0; p < NumPorts; p++) begin : g_counter_port
    for (genvar i = 0; i < NumCounters; i++) begin : g_counter
      logic clear;

      assign clear = write_ok && (reg_sel == RegCounter) && (32'(counter_port) == p) && (32'(counter_index) == i);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[p][i] <= '0;
        end else if (clear) begin
          counter[p][i] <= CounterW'(counter_event_q[p][i]);
        end else if (counter_event_q[p][i] && (counter[p][i] != '1)) begin
          counter[p][i] <= counter[p][i] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (AddrW >= 12)
    else $fatal(1, "gi_regs needs AddrW >= 12");
  end

  // APB protocol
  a_penable_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  logic [AddrW+1+RegW+StrbW-1:0] request;
  assign request = {paddr, pwrite, pwdata, pstrb};

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(request));

  a_access_end :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !penable);

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !read_ok |-> prdata == '0);

  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // Command pulses
  a_step_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) phc_cmd.step |=> !phc_cmd.step);

  a_slew_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) phc_cmd.slew |=> !phc_cmd.slew);

  a_step_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) phc_cmd.step |-> 32'(phc_cmd.step_ns) < NsPerSecond);

  // Interrupts
  a_int_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) int_set != '0 |=> (int_status & $past(
      int_set
  )) == $past(
      int_set
  ));

  a_int_clear :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok && (reg_sel == RegIntStatus) |=> (int_status & $past(
      pwdata[IntW-1:0] & ~int_set
  )) == '0);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |($past(int_status & int_enable)));
`endif

endmodule
