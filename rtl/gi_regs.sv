// APB4 register block with one wait state. The request is captured in flops during the setup
// phase, so the access cycle decodes, reads and writes from flops alone, and pready, prdata and
// pslverr are registered for the cycle after. The configuration struct carries the register
// values, with the rate ratios and the frequency word switched to the servo's where software
// asks for them. Each port bank does the same for its link delay.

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
  input  logic [NumPorts-1:0]           link_up,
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
  localparam logic [AddrW-1:0] AddrStatus = AddrW'('h008);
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
  localparam logic [AddrW-1:0] AddrClockIdLo = AddrW'('h090);
  localparam logic [AddrW-1:0] AddrClockIdHi = AddrW'('h094);
  localparam logic [AddrW-1:0] AddrIpv4Addr = AddrW'('h098);
  localparam logic [AddrW-1:0] AddrTrkAgeLimit = AddrW'('h0A0);
  localparam logic [AddrW-1:0] AddrTrkLive = AddrW'('h0A4);
  localparam logic [AddrW-1:0] AddrServoCfg = AddrW'('h180);
  localparam logic [AddrW-1:0] AddrServoKa = AddrW'('h184);
  localparam logic [AddrW-1:0] AddrServoKb = AddrW'('h188);
  localparam logic [AddrW-1:0] AddrServoFreqLimit = AddrW'('h18C);
  localparam logic [AddrW-1:0] AddrServoOutlier = AddrW'('h190);
  localparam logic [AddrW-1:0] AddrServoOutlierRun = AddrW'('h194);
  localparam logic [AddrW-1:0] AddrServoStepThreshold = AddrW'('h198);
  localparam logic [AddrW-1:0] AddrServoPathDelay = AddrW'('h19C);
  localparam logic [AddrW-1:0] AddrServoOffset = AddrW'('h1A0);
  localparam logic [AddrW-1:0] AddrServoFreq = AddrW'('h1A4);

  // Register blocks, each a base address and the mask of the bits below it
  localparam logic [AddrW-1:0] CaptureBase = AddrW'('h060);
  localparam logic [AddrW-1:0] CaptureMask = AddrW'('h01F);
  localparam logic [AddrW-1:0] DomainBase = AddrW'('h100);
  localparam logic [AddrW-1:0] DomainMask = AddrW'('h03F);
  localparam logic [AddrW-1:0] RrMeasBase = AddrW'('h140);
  localparam logic [AddrW-1:0] RrMeasMask = AddrW'('h01F);

  // Field positions
  localparam int unsigned RegW = 32;
  localparam int unsigned StrbW = RegW / 8;
  localparam logic [RegW-1:0] IdValue = 32'h4750_5450;
  localparam int unsigned ParamsDomainsLsb = 8;
  localparam int unsigned ParamsRlLsb = 16;
  localparam int unsigned EpochLsb = 24;
  localparam int unsigned DomainUpstreamLsb = 8;
  localparam int unsigned DomainRrMeasuredBit = 12;
  localparam int unsigned DomainWindowLsb = 16;
  localparam int unsigned DomainValidBit = 31;
  localparam int unsigned MeasuredValidBit = 31;
  localparam int unsigned ServoEnableBit = 0;
  localparam int unsigned ServoDomainLsb = 1;
  localparam int unsigned ServoPathDelayBit = 3;
  localparam int unsigned SecHiW = SecW - RegW;
  localparam int unsigned RrHiW = RrW - RegW;
  localparam logic [RrW-1:0] RrOne = RrW'(1) << RrFracW;

  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegParams,
    RegStatus,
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
    RegClockIdLo,
    RegClockIdHi,
    RegIpv4Addr,
    RegTrkAgeLimit,
    RegTrkLive,
    RegDomainCfg,
    RegDomainRrLo,
    RegDomainRrHi,
    RegRrMeasLo,
    RegRrMeasHi,
    RegServoCfg,
    RegServoKa,
    RegServoKb,
    RegServoFreqLimit,
    RegServoOutlier,
    RegServoOutlierRun,
    RegServoStepThreshold,
    RegServoPathDelay,
    RegServoOffset,
    RegServoFreq,
    RegPort,
    RegCounter
  } reg_e;

  // APB request as seen in the setup phase
  typedef struct packed {
    logic write;
    logic [AddrW-1:0] addr;
    logic [RegW-1:0] data;
    logic [StrbW-1:0] strb;
  } request_t;

  request_t request;
  logic accepting;
  logic access;

  reg_e reg_sel;
  logic capture_index;
  logic [DomainIdxW-1:0] domain_index;

  logic read_only;
  logic step_invalid;
  logic error;
  logic write_ok;
  logic read_ok;
  logic [RegW-1:0] read_data;

  gi_domain_cfg_t [NumDomains-1:0] domain_reg;
  logic [NumDomains-1:0] rr_measured;
  gi_phc_cfg_t phc_reg;
  gi_trk_cfg_t trk_reg;
  gi_servo_cfg_t servo_reg;
  gi_node_cfg_t node_reg;
  logic [SecW-1:0] step_sec;
  logic [PhcNsW-1:0] step_ns;
  logic [FreqW-1:0] slew_word;
  logic [RegW-1:0] int_status;
  logic [RegW-1:0] int_enable;
  logic int_status_write;
  logic int_enable_write;
  logic command_step;
  logic command_slew;

  gi_phc_time_t snap_time;
  logic [EpochW-1:0] snap_epoch;
  logic [FrtW-1:0] snap_frt;
  gi_ts_t capture[2];
  gi_ts_t capture_snap[2];

  logic [NumPorts-1:0] port_hit;
  logic [NumPorts-1:0] port_read_only;
  logic [NumPorts-1:0][RegW-1:0] port_data;
  logic [RegW-1:0] port_read;
  gi_port_cfg_t [NumPorts-1:0] port_cfg;

  logic counter_hit;
  logic [RegW-1:0] counter_data;
  gi_parse_cnt_t [NumPorts-1:0] parse_event;
  gi_egress_cnt_t [NumPorts-1:0] egress_event;
  gi_patch_cnt_t [NumPorts-1:0] patch_event;
  gi_pdly_cnt_t [NumPorts-1:0] pdly_event;
  gi_trk_cnt_t trk_event;
  gi_servo_cnt_t servo_event;

  // Request and access cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
    end else if (psel) begin
      request <= '{write: pwrite, addr: paddr, data: pwdata, strb: pstrb};
    end
  end

  // No access is taken until the cycle after the reset releases, together with engine_ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  assign access = psel && penable && !pready && accepting;

  // Address decode
  always_comb begin
    reg_sel       = RegNone;
    capture_index = 1'b0;
    domain_index  = '0;

    case (request.addr)
      AddrId:                 reg_sel = RegId;
      AddrParams:             reg_sel = RegParams;
      AddrStatus:             reg_sel = RegStatus;
      AddrTimeSecLo:          reg_sel = RegTimeSecLo;
      AddrTimeSecHi:          reg_sel = RegTimeSecHi;
      AddrTimeNs:             reg_sel = RegTimeNs;
      AddrTimeFrac:           reg_sel = RegTimeFrac;
      AddrFrtLo:              reg_sel = RegFrtLo;
      AddrFrtHi:              reg_sel = RegFrtHi;
      AddrFreq:               reg_sel = RegFreq;
      AddrSlewWord:           reg_sel = RegSlewWord;
      AddrSlewCycles:         reg_sel = RegSlewCycles;
      AddrStepSecLo:          reg_sel = RegStepSecLo;
      AddrStepSecHi:          reg_sel = RegStepSecHi;
      AddrStepNs:             reg_sel = RegStepNs;
      AddrCmd:                reg_sel = RegCmd;
      AddrPpsWidth:           reg_sel = RegPpsWidth;
      AddrIntStatus:          reg_sel = RegIntStatus;
      AddrIntEnable:          reg_sel = RegIntEnable;
      AddrClockIdLo:          reg_sel = RegClockIdLo;
      AddrClockIdHi:          reg_sel = RegClockIdHi;
      AddrIpv4Addr:           reg_sel = RegIpv4Addr;
      AddrTrkAgeLimit:        reg_sel = RegTrkAgeLimit;
      AddrTrkLive:            reg_sel = RegTrkLive;
      AddrServoCfg:           reg_sel = RegServoCfg;
      AddrServoKa:            reg_sel = RegServoKa;
      AddrServoKb:            reg_sel = RegServoKb;
      AddrServoFreqLimit:     reg_sel = RegServoFreqLimit;
      AddrServoOutlier:       reg_sel = RegServoOutlier;
      AddrServoOutlierRun:    reg_sel = RegServoOutlierRun;
      AddrServoStepThreshold: reg_sel = RegServoStepThreshold;
      AddrServoPathDelay:     reg_sel = RegServoPathDelay;
      AddrServoOffset:        reg_sel = RegServoOffset;
      AddrServoFreq:          reg_sel = RegServoFreq;
      default:                reg_sel = RegNone;
    endcase

    if ((request.addr & ~CaptureMask) == CaptureBase) begin
      capture_index = request.addr[4];
      case (request.addr[3:0])
        4'h0:    reg_sel = RegCapSecLo;
        4'h4:    reg_sel = RegCapSecHi;
        4'h8:    reg_sel = RegCapNs;
        4'hC:    reg_sel = RegCapFrac;
        default: reg_sel = RegNone;
      endcase
    end

    if ((request.addr & ~DomainMask) == DomainBase) begin
      domain_index = request.addr[5:4];
      case (request.addr[3:0])
        4'h0:    reg_sel = RegDomainCfg;
        4'h4:    reg_sel = RegDomainRrLo;
        4'h8:    reg_sel = RegDomainRrHi;
        default: reg_sel = RegNone;
      endcase
    end

    if ((request.addr & ~RrMeasMask) == RrMeasBase) begin
      domain_index = request.addr[4:3];
      case (request.addr[2:0])
        3'h0:    reg_sel = RegRrMeasLo;
        3'h4:    reg_sel = RegRrMeasHi;
        default: reg_sel = RegNone;
      endcase
    end

    if (port_hit != '0) begin
      reg_sel = RegPort;
    end

    if (counter_hit) begin
      reg_sel = RegCounter;
    end
  end

  // Access checks
  assign read_only = (reg_sel inside {RegId, RegParams, RegStatus, RegTimeSecLo, RegTimeSecHi, RegTimeNs, RegTimeFrac,
                                      RegFrtLo, RegFrtHi, RegCapSecLo, RegCapSecHi, RegCapNs, RegCapFrac,
                                      RegTrkLive, RegRrMeasLo, RegRrMeasHi, RegServoOffset, RegServoFreq})
                   || ((port_hit & port_read_only) != '0);
  assign step_invalid = (reg_sel == RegCmd) && request.data[0] && (32'(step_ns) >= NsPerSecond);
  assign error = (reg_sel == RegNone) || (request.write && (read_only || (request.strb != '1) || step_invalid));
  assign write_ok = access && request.write && !error;
  assign read_ok = access && !request.write && !error;

  // Response, one cycle after the access cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= access;
      pslverr <= access && error;
      prdata  <= read_ok ? read_data : '0;
    end
  end

  // Read data
  always_comb begin
    port_read = '0;
    for (int p = 0; p < NumPorts; p++) begin
      port_read |= port_data[p];
    end
  end

  always_comb begin
    read_data = '0;
    case (reg_sel)
      RegId:                 read_data = IdValue;
      RegParams: begin
        read_data[PortW:0] = (PortW + 1)'(NumPorts);
        read_data[ParamsDomainsLsb+:4] = 4'(NumDomains);
        read_data[ParamsRlLsb+:8] = 8'(TxReadyLatency);
      end
      RegStatus:             read_data[NumPorts-1:0] = link_up;
      RegTimeSecLo:          read_data = phc_status.time_now.sec[RegW-1:0];
      RegTimeSecHi: begin
        read_data[SecHiW-1:0] = snap_time.sec[SecW-1:RegW];
        read_data[EpochLsb+:EpochW] = snap_epoch;
      end
      RegTimeNs:             read_data[PhcNsW-1:0] = snap_time.ns;
      RegTimeFrac:           read_data = snap_time.frac;
      RegFrtLo:              read_data = snap_frt[RegW-1:0];
      RegFrtHi:              read_data = snap_frt[2*RegW-1:RegW];
      RegFreq:               read_data = phc_reg.freq_word;
      RegSlewWord:           read_data = slew_word;
      RegSlewCycles:         read_data = phc_status.slew_remaining;
      RegStepSecLo:          read_data = step_sec[RegW-1:0];
      RegStepSecHi:          read_data[SecHiW-1:0] = step_sec[SecW-1:RegW];
      RegStepNs:             read_data[PhcNsW-1:0] = step_ns;
      RegPpsWidth:           read_data = phc_reg.pps_width;
      RegCapSecLo:           read_data = capture[capture_index].sec[RegW-1:0];
      RegCapSecHi: begin
        read_data[SecHiW-1:0] = capture_snap[capture_index].sec[SecW-1:RegW];
        read_data[EpochLsb+:EpochW] = capture_snap[capture_index].epoch;
      end
      RegCapNs:              read_data[PhcNsW-1:0] = capture_snap[capture_index].ns[PhcNsW-1:0];
      RegCapFrac:            read_data[TsFracW-1:0] = capture_snap[capture_index].frac;
      RegIntStatus:          read_data = int_status;
      RegIntEnable:          read_data = int_enable;
      RegClockIdLo:          read_data = node_reg.clock_id[RegW-1:0];
      RegClockIdHi:          read_data = node_reg.clock_id[ClockIdW-1:RegW];
      RegIpv4Addr:           read_data = node_reg.ipv4_addr;
      RegTrkAgeLimit:        read_data[TrkAgeW-1:0] = trk_reg.age_limit;
      RegTrkLive:            read_data[TrkCountW-1:0] = trk_live;
      RegDomainCfg: begin
        read_data[DomainNumW-1:0] = domain_reg[domain_index].number;
        read_data[DomainUpstreamLsb+:PortW] = domain_reg[domain_index].upstream_port;
        read_data[DomainRrMeasuredBit] = rr_measured[domain_index];
        read_data[DomainWindowLsb+:WindowW] = domain_reg[domain_index].rr_window;
        read_data[DomainValidBit] = domain_reg[domain_index].valid;
      end
      RegDomainRrLo:         read_data = domain_reg[domain_index].rr[RegW-1:0];
      RegDomainRrHi:         read_data[RrHiW-1:0] = domain_reg[domain_index].rr[RrW-1:RegW];
      RegRrMeasLo:           read_data = servo_status.rr[domain_index][RegW-1:0];
      RegRrMeasHi: begin
        read_data[RrHiW-1:0] = servo_status.rr[domain_index][RrW-1:RegW];
        read_data[MeasuredValidBit] = servo_status.rr_valid[domain_index];
      end
      RegServoCfg: begin
        read_data[ServoEnableBit] = servo_reg.enable;
        read_data[ServoDomainLsb+:DomainIdxW] = servo_reg.domain;
        read_data[ServoPathDelayBit] = servo_reg.path_delay_register;
      end
      RegServoKa:            read_data = servo_reg.ka;
      RegServoKb:            read_data = servo_reg.kb;
      RegServoFreqLimit:     read_data = servo_reg.freq_limit;
      RegServoOutlier:       read_data = servo_reg.outlier_threshold;
      RegServoOutlierRun:    read_data[RunW-1:0] = servo_reg.outlier_run;
      RegServoStepThreshold: read_data = servo_reg.step_threshold;
      RegServoPathDelay:     read_data = servo_reg.path_delay;
      RegServoOffset:        read_data = servo_status.offset;
      RegServoFreq:          read_data = servo_status.freq_word;
      RegPort:               read_data = port_read;
      RegCounter:            read_data = counter_data;
      default:               read_data = '0;
    endcase
  end

  // Configuration registers as written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_reg <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        domain_reg[d].rr <= RrOne;
      end
      rr_measured <= '0;
      phc_reg     <= '0;
      trk_reg     <= '0;
      servo_reg   <= '0;
      node_reg    <= '0;
      step_sec    <= '0;
      step_ns     <= '0;
      slew_word   <= '0;
    end else if (write_ok) begin
      case (reg_sel)
        RegFreq:               phc_reg.freq_word <= request.data;
        RegPpsWidth:           phc_reg.pps_width <= request.data;
        RegSlewWord:           slew_word <= request.data;
        RegStepSecLo:          step_sec[RegW-1:0] <= request.data;
        RegStepSecHi:          step_sec[SecW-1:RegW] <= request.data[SecHiW-1:0];
        RegStepNs:             step_ns <= request.data[PhcNsW-1:0];
        RegClockIdLo:          node_reg.clock_id[RegW-1:0] <= request.data;
        RegClockIdHi:          node_reg.clock_id[ClockIdW-1:RegW] <= request.data;
        RegIpv4Addr:           node_reg.ipv4_addr <= request.data;
        RegTrkAgeLimit:        trk_reg.age_limit <= request.data[TrkAgeW-1:0];
        RegDomainCfg: begin
          domain_reg[domain_index].number        <= request.data[DomainNumW-1:0];
          domain_reg[domain_index].upstream_port <= request.data[DomainUpstreamLsb+:PortW];
          domain_reg[domain_index].rr_window     <= request.data[DomainWindowLsb+:WindowW];
          domain_reg[domain_index].valid         <= request.data[DomainValidBit];
          rr_measured[domain_index]              <= request.data[DomainRrMeasuredBit];
        end
        RegDomainRrLo:         domain_reg[domain_index].rr[RegW-1:0] <= request.data;
        RegDomainRrHi:         domain_reg[domain_index].rr[RrW-1:RegW] <= request.data[RrHiW-1:0];
        RegServoCfg: begin
          servo_reg.enable              <= request.data[ServoEnableBit];
          servo_reg.domain              <= request.data[ServoDomainLsb+:DomainIdxW];
          servo_reg.path_delay_register <= request.data[ServoPathDelayBit];
        end
        RegServoKa:            servo_reg.ka <= request.data;
        RegServoKb:            servo_reg.kb <= request.data;
        RegServoFreqLimit:     servo_reg.freq_limit <= request.data;
        RegServoOutlier:       servo_reg.outlier_threshold <= request.data;
        RegServoOutlierRun:    servo_reg.outlier_run <= request.data[RunW-1:0];
        RegServoStepThreshold: servo_reg.step_threshold <= request.data;
        RegServoPathDelay:     servo_reg.path_delay <= request.data;
        default:               ;
      endcase
    end
  end

  // Values in force
  always_comb begin
    cfg.port  = port_cfg;
    cfg.trk   = trk_reg;
    cfg.servo = servo_reg;
    cfg.node  = node_reg;

    cfg.phc   = phc_reg;
    if (servo_reg.enable) begin
      cfg.phc.freq_word = servo_status.freq_word;
    end

    cfg.domain = domain_reg;
    for (int d = 0; d < NumDomains; d++) begin
      if (rr_measured[d] && servo_status.rr_valid[d]) begin
        cfg.domain[d].rr = servo_status.rr[d];
      end
    end
  end

  // PHC commands. We decode the two command writes from the bus in the setup phase, because the
  // full decode of the access cycle leaves too little time to steer the command registers. Both
  // addresses are outside every register window, so the short decode agrees with write_ok.
  logic step_request;
  logic slew_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_request <= 1'b0;
      slew_request <= 1'b0;
    end else if (psel) begin
      step_request <= pwrite && (paddr == AddrCmd) && pwdata[0] && (pstrb == '1);
      slew_request <= pwrite && (paddr == AddrSlewCycles) && (pstrb == '1);
    end
  end

  // A written step wins over a servo step in the same cycle, which is lost.
  assign command_step = access && step_request && (32'(step_ns) < NsPerSecond);
  assign command_slew = access && slew_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_cmd <= '0;
    end else begin
      phc_cmd.step <= command_step || servo_step.valid;
      phc_cmd.slew <= command_slew;
      if (command_step) begin
        phc_cmd.step_sec <= step_sec;
        phc_cmd.step_ns  <= step_ns;
      end else if (servo_step.valid) begin
        phc_cmd.step_sec <= servo_step.sec;
        phc_cmd.step_ns  <= servo_step.ns;
      end
      if (command_slew) begin
        phc_cmd.slew_word   <= slew_word;
        phc_cmd.slew_cycles <= request.data;
      end
    end
  end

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

  // Captures, each with a snapshot taken by the read of its seconds. A read of these registers is
  // never refused, so the snapshot skips the error decode, which is on the counters' critical path.
  for (genvar i = 0; i < 2; i++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture[i] <= '0;
      end else if (phc_status.capture_valid[i]) begin
        capture[i] <= gi_ts_t'(phc_status.capture[i]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_snap[i] <= '0;
      end else if (access && !request.write && (reg_sel == RegCapSecLo) && (capture_index == 1'(i))) begin
        capture_snap[i] <= capture[i];
      end
    end
  end

  // Interrupts
  assign int_status_write = write_ok && (reg_sel == RegIntStatus);
  assign int_enable_write = write_ok && (reg_sel == RegIntEnable);

  gi_regs_irq #(
    .RegW(RegW)
  ) u_irq (
    .clk          (clk),
    .rst_n        (rst_n),
    .pps          (phc_status.pps),
    .capture_valid(phc_status.capture_valid),
    .parse_event  (parse_event),
    .egress_event (egress_event),
    .patch_event  (patch_event),
    .pdly_event   (pdly_event),
    .trk_event    (trk_event),
    .servo_event  (servo_event),
    .status_write (int_status_write),
    .enable_write (int_enable_write),
    .data         (request.data),
    .status       (int_status),
    .enable       (int_enable),
    .irq          (irq)
  );

  // Port banks
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    gi_regs_port #(
      .PortIndex(p),
      .AddrW    (AddrW)
    ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .addr       (request.addr),
      .write      (write_ok),
      .data       (request.data),
      .pdly_status(pdly_status[p]),
      .hit        (port_hit[p]),
      .read_only  (port_read_only[p]),
      .read_data  (port_data[p]),
      .cfg        (port_cfg[p])
    );
  end

  // Counters. Every full-word write to a counter address is accepted, so the clear needs none of
  // the general error decode, which would put the address decode twice on the path to every counter.
  logic counter_clear;

  assign counter_clear = access && request.write && (request.strb == '1);

  gi_regs_counters #(
    .AddrW(AddrW)
  ) u_counters (
    .clk         (clk),
    .rst_n       (rst_n),
    .parse_cnt   (parse_cnt),
    .egress_cnt  (egress_cnt),
    .patch_cnt   (patch_cnt),
    .pdly_cnt    (pdly_cnt),
    .trk_cnt     (trk_cnt),
    .servo_cnt   (servo_cnt),
    .parse_event (parse_event),
    .egress_event(egress_event),
    .patch_event (patch_event),
    .pdly_event  (pdly_event),
    .trk_event   (trk_event),
    .servo_event (servo_event),
    .addr        (request.addr),
    .clear       (counter_clear),
    .hit         (counter_hit),
    .read_data   (counter_data)
  );

`ifndef SYNTHESIS
  initial begin
    assert (AddrW >= 12)
    else $fatal(1, "gi_regs needs AddrW >= 12");
  end

  a_counter_clear_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) counter_clear && counter_hit |-> write_ok);

  // Each check below looks one cycle back, so it starts only once a cycle out of reset has passed
  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // APB protocol
  logic [AddrW+1+RegW+StrbW-1:0] apb_request;
  assign apb_request = {paddr, pwrite, pwdata, pstrb};

  a_penable_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(psel && !penable) |-> psel && penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(psel && !pready) |-> $stable(apb_request));

  a_access_end :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(pready) |-> !penable);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access |-> {request.addr, request.write, request.data, request.strb} == apb_request);

  // Exactly one wait state
  a_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> pready == $past(access));

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready || pslverr |-> prdata == '0);

  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // Command pulses
  logic [SecW+PhcNsW-1:0] command_operands;
  logic [SecW+PhcNsW-1:0] written_operands;
  logic [SecW+PhcNsW-1:0] servo_operands;

  assign command_operands = {phc_cmd.step_sec, phc_cmd.step_ns};
  assign written_operands = {step_sec, step_ns};
  assign servo_operands   = {servo_step.sec, servo_step.ns};

  a_slew_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(phc_cmd.slew) |-> !phc_cmd.slew);

  a_step_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) phc_cmd.step |-> 32'(phc_cmd.step_ns) < NsPerSecond);

  // The command writes decoded in the setup phase are the writes of the full decode
  a_command_step_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_step == (write_ok && (reg_sel == RegCmd) && request.data[0]));

  a_command_slew_decode :
  assert property (@(posedge clk) disable iff (!rst_n) command_slew == (write_ok && (reg_sel == RegSlewCycles)));

  a_written_step_wins :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      command_step
  ) |-> phc_cmd.step && command_operands == $past(
      written_operands
  ));

  a_servo_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      servo_step.valid && !command_step
  ) |-> phc_cmd.step && command_operands == $past(
      servo_operands
  ));

`endif

endmodule
