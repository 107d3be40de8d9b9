// Two engines whose MAC ports are linked by the testbench, for peer delay between them

module gi_pair_tb
  import gi_pkg::*;
(
  input logic a_clk,
  input logic a_rst_n,
  input logic [NumPorts-1:0] a_mac_rx_tvalid,
  input logic [NumPorts*DataW-1:0] a_mac_rx_tdata,
  input logic [NumPorts*KeepW-1:0] a_mac_rx_tkeep,
  input logic [NumPorts-1:0] a_mac_rx_tlast,
  input logic [NumPorts-1:0] a_mac_rx_terror,
  input logic [NumPorts*CycleW-1:0] a_mac_rx_sof_cycle,
  input logic [NumPorts*SubnsW-1:0] a_mac_rx_sof_subns,
  output logic [NumPorts-1:0] a_mac_tx_tvalid,
  output logic [NumPorts*DataW-1:0] a_mac_tx_tdata,
  output logic [NumPorts*KeepW-1:0] a_mac_tx_tkeep,
  output logic [NumPorts-1:0] a_mac_tx_tlast,
  input logic [NumPorts-1:0] a_mac_tx_tready,
  input logic [NumPorts*SubnsW-1:0] a_mac_tx_slot_subns,
  input logic a_psel,
  input logic a_penable,
  input logic a_pwrite,
  input logic [11:0] a_paddr,
  input logic [31:0] a_pwdata,
  input logic [3:0] a_pstrb,
  input logic [2:0] a_pprot,
  output logic a_pready,
  output logic [31:0] a_prdata,
  output logic a_pslverr,
  input logic [NumPorts-1:0] a_link_up,
  output logic [CycleW-1:0] a_cycle_count,
  output logic a_engine_ready,
  output logic a_pps_out,
  input logic [1:0] a_capture_in,
  output logic a_irq,
  input logic b_clk,
  input logic b_rst_n,
  input logic [NumPorts-1:0] b_mac_rx_tvalid,
  input logic [NumPorts*DataW-1:0] b_mac_rx_tdata,
  input logic [NumPorts*KeepW-1:0] b_mac_rx_tkeep,
  input logic [NumPorts-1:0] b_mac_rx_tlast,
  input logic [NumPorts-1:0] b_mac_rx_terror,
  input logic [NumPorts*CycleW-1:0] b_mac_rx_sof_cycle,
  input logic [NumPorts*SubnsW-1:0] b_mac_rx_sof_subns,
  output logic [NumPorts-1:0] b_mac_tx_tvalid,
  output logic [NumPorts*DataW-1:0] b_mac_tx_tdata,
  output logic [NumPorts*KeepW-1:0] b_mac_tx_tkeep,
  output logic [NumPorts-1:0] b_mac_tx_tlast,
  input logic [NumPorts-1:0] b_mac_tx_tready,
  input logic [NumPorts*SubnsW-1:0] b_mac_tx_slot_subns,
  input logic b_psel,
  input logic b_penable,
  input logic b_pwrite,
  input logic [11:0] b_paddr,
  input logic [31:0] b_pwdata,
  input logic [3:0] b_pstrb,
  input logic [2:0] b_pprot,
  output logic b_pready,
  output logic [31:0] b_prdata,
  output logic b_pslverr,
  input logic [NumPorts-1:0] b_link_up,
  output logic [CycleW-1:0] b_cycle_count,
  output logic b_engine_ready,
  output logic b_pps_out,
  input logic [1:0] b_capture_in,
  output logic b_irq
);

  // Bytes outside tkeep are don't-care, so they are cleared to keep unknown values out of the Python models
  function automatic logic [NumPorts*DataW-1:0] kept(input logic [NumPorts*DataW-1:0] data,
                                                     input logic [NumPorts*KeepW-1:0] keep);
    for (int lane = 0; lane < NumPorts * KeepW; lane++) begin
      if (!keep[lane]) data[8*lane+:8] = '0;
    end
    return data;
  endfunction

  // Each engine's clock is held low until its input has fallen once. The simulator may start a clock input
  // high at time 0 and report a rising edge there, before the testbench has asserted any reset.
  logic a_clk_run = 1'b0;
  logic b_clk_run = 1'b0;
  logic a_engine_clk;
  logic b_engine_clk;

  always_ff @(negedge a_clk) a_clk_run <= 1'b1;
  always_ff @(negedge b_clk) b_clk_run <= 1'b1;

  assign a_engine_clk = a_clk & a_clk_run;
  assign b_engine_clk = b_clk & b_clk_run;

  // Engine A, its fabric side idle and always ready
  gi_egr_meta_t [NumPorts-1:0] a_fab_tx_meta;
  gi_ing_rec_t [NumPorts-1:0] a_fab_rx_record;
  logic [NumPorts-1:0] a_fab_rx_tvalid;
  logic [NumPorts-1:0][DataW-1:0] a_fab_rx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] a_fab_rx_tkeep;
  logic [NumPorts-1:0] a_fab_rx_tlast;
  logic [NumPorts-1:0] a_fab_tx_tready;
  logic [NumPorts*DataW-1:0] a_mac_tx_data;

  assign a_fab_tx_meta  = '0;
  assign a_mac_tx_tdata = kept(a_mac_tx_data, a_mac_tx_tkeep);

  gi_top u_a (
    .clk              (a_engine_clk),
    .rst_n            (a_rst_n),
    .mac_rx_tvalid    (a_mac_rx_tvalid),
    .mac_rx_tdata     (a_mac_rx_tdata),
    .mac_rx_tkeep     (a_mac_rx_tkeep),
    .mac_rx_tlast     (a_mac_rx_tlast),
    .mac_rx_terror    (a_mac_rx_terror),
    .mac_rx_sof_cycle (a_mac_rx_sof_cycle),
    .mac_rx_sof_subns (a_mac_rx_sof_subns),
    .mac_tx_tvalid    (a_mac_tx_tvalid),
    .mac_tx_tdata     (a_mac_tx_data),
    .mac_tx_tkeep     (a_mac_tx_tkeep),
    .mac_tx_tlast     (a_mac_tx_tlast),
    .mac_tx_tready    (a_mac_tx_tready),
    .mac_tx_slot_subns(a_mac_tx_slot_subns),
    .fab_rx_tvalid    (a_fab_rx_tvalid),
    .fab_rx_tdata     (a_fab_rx_tdata),
    .fab_rx_tkeep     (a_fab_rx_tkeep),
    .fab_rx_tlast     (a_fab_rx_tlast),
    .fab_rx_tready    ('1),
    .fab_rx_record    (a_fab_rx_record),
    .fab_tx_tvalid    ('0),
    .fab_tx_tdata     ('0),
    .fab_tx_tkeep     ('0),
    .fab_tx_tlast     ('0),
    .fab_tx_tready    (a_fab_tx_tready),
    .fab_tx_meta_valid('0),
    .fab_tx_meta      (a_fab_tx_meta),
    .psel             (a_psel),
    .penable          (a_penable),
    .pwrite           (a_pwrite),
    .paddr            (a_paddr),
    .pwdata           (a_pwdata),
    .pstrb            (a_pstrb),
    .pprot            (a_pprot),
    .pready           (a_pready),
    .prdata           (a_prdata),
    .pslverr          (a_pslverr),
    .link_up          (a_link_up),
    .cycle_count      (a_cycle_count),
    .engine_ready     (a_engine_ready),
    .pps_out          (a_pps_out),
    .capture_in       (a_capture_in),
    .irq              (a_irq)
  );

  // Engine B, its fabric side idle and always ready
  gi_egr_meta_t [NumPorts-1:0] b_fab_tx_meta;
  gi_ing_rec_t [NumPorts-1:0] b_fab_rx_record;
  logic [NumPorts-1:0] b_fab_rx_tvalid;
  logic [NumPorts-1:0][DataW-1:0] b_fab_rx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] b_fab_rx_tkeep;
  logic [NumPorts-1:0] b_fab_rx_tlast;
  logic [NumPorts-1:0] b_fab_tx_tready;
  logic [NumPorts*DataW-1:0] b_mac_tx_data;

  assign b_fab_tx_meta  = '0;
  assign b_mac_tx_tdata = kept(b_mac_tx_data, b_mac_tx_tkeep);

  gi_top u_b (
    .clk              (b_engine_clk),
    .rst_n            (b_rst_n),
    .mac_rx_tvalid    (b_mac_rx_tvalid),
    .mac_rx_tdata     (b_mac_rx_tdata),
    .mac_rx_tkeep     (b_mac_rx_tkeep),
    .mac_rx_tlast     (b_mac_rx_tlast),
    .mac_rx_terror    (b_mac_rx_terror),
    .mac_rx_sof_cycle (b_mac_rx_sof_cycle),
    .mac_rx_sof_subns (b_mac_rx_sof_subns),
    .mac_tx_tvalid    (b_mac_tx_tvalid),
    .mac_tx_tdata     (b_mac_tx_data),
    .mac_tx_tkeep     (b_mac_tx_tkeep),
    .mac_tx_tlast     (b_mac_tx_tlast),
    .mac_tx_tready    (b_mac_tx_tready),
    .mac_tx_slot_subns(b_mac_tx_slot_subns),
    .fab_rx_tvalid    (b_fab_rx_tvalid),
    .fab_rx_tdata     (b_fab_rx_tdata),
    .fab_rx_tkeep     (b_fab_rx_tkeep),
    .fab_rx_tlast     (b_fab_rx_tlast),
    .fab_rx_tready    ('1),
    .fab_rx_record    (b_fab_rx_record),
    .fab_tx_tvalid    ('0),
    .fab_tx_tdata     ('0),
    .fab_tx_tkeep     ('0),
    .fab_tx_tlast     ('0),
    .fab_tx_tready    (b_fab_tx_tready),
    .fab_tx_meta_valid('0),
    .fab_tx_meta      (b_fab_tx_meta),
    .psel             (b_psel),
    .penable          (b_penable),
    .pwrite           (b_pwrite),
    .paddr            (b_paddr),
    .pwdata           (b_pwdata),
    .pstrb            (b_pstrb),
    .pprot            (b_pprot),
    .pready           (b_pready),
    .prdata           (b_prdata),
    .pslverr          (b_pslverr),
    .link_up          (b_link_up),
    .cycle_count      (b_cycle_count),
    .engine_ready     (b_engine_ready),
    .pps_out          (b_pps_out),
    .capture_in       (b_capture_in),
    .irq              (b_irq)
  );

  // A random start state can leave an engine's synchronized reset low from time 0, and the flops behind it then
  // see no falling edge and keep their start values until the first clock edge in reset. Assertions are held off
  // until both engines have passed that edge.
  logic a_reset_edge_seen = 1'b0;
  logic b_reset_edge_seen = 1'b0;

  initial $assertoff;

  always @(posedge a_engine_clk) if (!a_rst_n) a_reset_edge_seen <= 1'b1;

  always @(posedge b_engine_clk) if (!b_rst_n) b_reset_edge_seen <= 1'b1;

  always @(negedge a_engine_clk) if (a_reset_edge_seen && b_reset_edge_seen) $asserton;

endmodule
