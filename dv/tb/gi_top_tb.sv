// Flat per-port view of gi_top for the cocotb testbench

module gi_top_tb
  import gi_pkg::*;
#(
  parameter int unsigned RecordW = $bits(gi_ing_rec_t),
  parameter int unsigned MetaW   = $bits(gi_egr_meta_t)
) (
  input logic clk,
  input logic rst_n,
  input logic [NumPorts-1:0] mac_rx_tvalid,
  input logic [NumPorts*DataW-1:0] mac_rx_tdata,
  input logic [NumPorts*KeepW-1:0] mac_rx_tkeep,
  input logic [NumPorts-1:0] mac_rx_tlast,
  input logic [NumPorts-1:0] mac_rx_terror,
  input logic [NumPorts*CycleW-1:0] mac_rx_sof_cycle,
  input logic [NumPorts*SubnsW-1:0] mac_rx_sof_subns,
  output logic [NumPorts-1:0] mac_tx_tvalid,
  output logic [NumPorts*DataW-1:0] mac_tx_tdata,
  output logic [NumPorts*KeepW-1:0] mac_tx_tkeep,
  output logic [NumPorts-1:0] mac_tx_tlast,
  input logic [NumPorts-1:0] mac_tx_tready,
  input logic [NumPorts*SubnsW-1:0] mac_tx_slot_subns,
  output logic fab_rx0_tvalid,
  output logic [DataW-1:0] fab_rx0_tdata,
  output logic [KeepW-1:0] fab_rx0_tkeep,
  output logic fab_rx0_tlast,
  input logic fab_rx0_tready,
  output logic [RecordW-1:0] fab_rx0_tuser,
  output logic fab_rx1_tvalid,
  output logic [DataW-1:0] fab_rx1_tdata,
  output logic [KeepW-1:0] fab_rx1_tkeep,
  output logic fab_rx1_tlast,
  input logic fab_rx1_tready,
  output logic [RecordW-1:0] fab_rx1_tuser,
  output logic fab_rx2_tvalid,
  output logic [DataW-1:0] fab_rx2_tdata,
  output logic [KeepW-1:0] fab_rx2_tkeep,
  output logic fab_rx2_tlast,
  input logic fab_rx2_tready,
  output logic [RecordW-1:0] fab_rx2_tuser,
  output logic fab_rx3_tvalid,
  output logic [DataW-1:0] fab_rx3_tdata,
  output logic [KeepW-1:0] fab_rx3_tkeep,
  output logic fab_rx3_tlast,
  input logic fab_rx3_tready,
  output logic [RecordW-1:0] fab_rx3_tuser,
  output logic fab_rx4_tvalid,
  output logic [DataW-1:0] fab_rx4_tdata,
  output logic [KeepW-1:0] fab_rx4_tkeep,
  output logic fab_rx4_tlast,
  input logic fab_rx4_tready,
  output logic [RecordW-1:0] fab_rx4_tuser,
  output logic fab_rx5_tvalid,
  output logic [DataW-1:0] fab_rx5_tdata,
  output logic [KeepW-1:0] fab_rx5_tkeep,
  output logic fab_rx5_tlast,
  input logic fab_rx5_tready,
  output logic [RecordW-1:0] fab_rx5_tuser,
  output logic fab_rx6_tvalid,
  output logic [DataW-1:0] fab_rx6_tdata,
  output logic [KeepW-1:0] fab_rx6_tkeep,
  output logic fab_rx6_tlast,
  input logic fab_rx6_tready,
  output logic [RecordW-1:0] fab_rx6_tuser,
  output logic fab_rx7_tvalid,
  output logic [DataW-1:0] fab_rx7_tdata,
  output logic [KeepW-1:0] fab_rx7_tkeep,
  output logic fab_rx7_tlast,
  input logic fab_rx7_tready,
  output logic [RecordW-1:0] fab_rx7_tuser,
  input logic fab_tx0_tvalid,
  input logic [DataW-1:0] fab_tx0_tdata,
  input logic [KeepW-1:0] fab_tx0_tkeep,
  input logic fab_tx0_tlast,
  output logic fab_tx0_tready,
  input logic [MetaW:0] fab_tx0_tuser,
  input logic fab_tx1_tvalid,
  input logic [DataW-1:0] fab_tx1_tdata,
  input logic [KeepW-1:0] fab_tx1_tkeep,
  input logic fab_tx1_tlast,
  output logic fab_tx1_tready,
  input logic [MetaW:0] fab_tx1_tuser,
  input logic fab_tx2_tvalid,
  input logic [DataW-1:0] fab_tx2_tdata,
  input logic [KeepW-1:0] fab_tx2_tkeep,
  input logic fab_tx2_tlast,
  output logic fab_tx2_tready,
  input logic [MetaW:0] fab_tx2_tuser,
  input logic fab_tx3_tvalid,
  input logic [DataW-1:0] fab_tx3_tdata,
  input logic [KeepW-1:0] fab_tx3_tkeep,
  input logic fab_tx3_tlast,
  output logic fab_tx3_tready,
  input logic [MetaW:0] fab_tx3_tuser,
  input logic fab_tx4_tvalid,
  input logic [DataW-1:0] fab_tx4_tdata,
  input logic [KeepW-1:0] fab_tx4_tkeep,
  input logic fab_tx4_tlast,
  output logic fab_tx4_tready,
  input logic [MetaW:0] fab_tx4_tuser,
  input logic fab_tx5_tvalid,
  input logic [DataW-1:0] fab_tx5_tdata,
  input logic [KeepW-1:0] fab_tx5_tkeep,
  input logic fab_tx5_tlast,
  output logic fab_tx5_tready,
  input logic [MetaW:0] fab_tx5_tuser,
  input logic fab_tx6_tvalid,
  input logic [DataW-1:0] fab_tx6_tdata,
  input logic [KeepW-1:0] fab_tx6_tkeep,
  input logic fab_tx6_tlast,
  output logic fab_tx6_tready,
  input logic [MetaW:0] fab_tx6_tuser,
  input logic fab_tx7_tvalid,
  input logic [DataW-1:0] fab_tx7_tdata,
  input logic [KeepW-1:0] fab_tx7_tkeep,
  input logic fab_tx7_tlast,
  output logic fab_tx7_tready,
  input logic [MetaW:0] fab_tx7_tuser,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [11:0] paddr,
  input logic [31:0] pwdata,
  input logic [3:0] pstrb,
  input logic [2:0] pprot,
  output logic pready,
  output logic [31:0] prdata,
  output logic pslverr,
  input logic [NumPorts-1:0] link_up,
  output logic [CycleW-1:0] cycle_count,
  output logic engine_ready,
  output logic pps_out,
  input logic [1:0] capture_in,
  output logic irq
);

  logic [NumPorts-1:0] fab_rx_tvalid;
  logic [NumPorts-1:0][DataW-1:0] fab_rx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] fab_rx_tkeep;
  logic [NumPorts-1:0] fab_rx_tlast;
  logic [NumPorts-1:0] fab_rx_tready;
  gi_ing_rec_t [NumPorts-1:0] fab_rx_record;
  logic [NumPorts-1:0] fab_tx_tvalid;
  logic [NumPorts-1:0][DataW-1:0] fab_tx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] fab_tx_tkeep;
  logic [NumPorts-1:0] fab_tx_tlast;
  logic [NumPorts-1:0] fab_tx_tready;
  logic [NumPorts-1:0] fab_tx_meta_valid;
  gi_egr_meta_t [NumPorts-1:0] fab_tx_meta;
  logic [NumPorts-1:0][DataW-1:0] mac_tx_data;

  // Bytes outside tkeep and records away from a last beat are don't-care, so they are
  // cleared here to keep unknown values out of the Python models.
  function automatic logic [DataW-1:0] kept(input logic [DataW-1:0] data, input logic [KeepW-1:0] keep);
    for (int lane = 0; lane < KeepW; lane++) begin
      if (!keep[lane]) data[8*lane+:8] = '0;
    end
    return data;
  endfunction

  // Port 0
  assign fab_rx0_tvalid = fab_rx_tvalid[0];
  assign fab_rx0_tdata = kept(fab_rx_tdata[0], fab_rx_tkeep[0]);
  assign fab_rx0_tkeep = fab_rx_tkeep[0];
  assign fab_rx0_tlast = fab_rx_tlast[0];
  assign fab_rx_tready[0] = fab_rx0_tready;
  assign fab_rx0_tuser = fab_rx_tvalid[0] && fab_rx_tlast[0] ? fab_rx_record[0] : '0;
  assign fab_tx_tvalid[0] = fab_tx0_tvalid;
  assign fab_tx_tdata[0] = fab_tx0_tdata;
  assign fab_tx_tkeep[0] = fab_tx0_tkeep;
  assign fab_tx_tlast[0] = fab_tx0_tlast;
  assign fab_tx0_tready = fab_tx_tready[0];
  assign fab_tx_meta_valid[0] = fab_tx0_tuser[MetaW];
  assign fab_tx_meta[0] = fab_tx0_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*0+:DataW] = kept(mac_tx_data[0], mac_tx_tkeep[KeepW*0+:KeepW]);

  // Port 1
  assign fab_rx1_tvalid = fab_rx_tvalid[1];
  assign fab_rx1_tdata = kept(fab_rx_tdata[1], fab_rx_tkeep[1]);
  assign fab_rx1_tkeep = fab_rx_tkeep[1];
  assign fab_rx1_tlast = fab_rx_tlast[1];
  assign fab_rx_tready[1] = fab_rx1_tready;
  assign fab_rx1_tuser = fab_rx_tvalid[1] && fab_rx_tlast[1] ? fab_rx_record[1] : '0;
  assign fab_tx_tvalid[1] = fab_tx1_tvalid;
  assign fab_tx_tdata[1] = fab_tx1_tdata;
  assign fab_tx_tkeep[1] = fab_tx1_tkeep;
  assign fab_tx_tlast[1] = fab_tx1_tlast;
  assign fab_tx1_tready = fab_tx_tready[1];
  assign fab_tx_meta_valid[1] = fab_tx1_tuser[MetaW];
  assign fab_tx_meta[1] = fab_tx1_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*1+:DataW] = kept(mac_tx_data[1], mac_tx_tkeep[KeepW*1+:KeepW]);

  // Port 2
  assign fab_rx2_tvalid = fab_rx_tvalid[2];
  assign fab_rx2_tdata = kept(fab_rx_tdata[2], fab_rx_tkeep[2]);
  assign fab_rx2_tkeep = fab_rx_tkeep[2];
  assign fab_rx2_tlast = fab_rx_tlast[2];
  assign fab_rx_tready[2] = fab_rx2_tready;
  assign fab_rx2_tuser = fab_rx_tvalid[2] && fab_rx_tlast[2] ? fab_rx_record[2] : '0;
  assign fab_tx_tvalid[2] = fab_tx2_tvalid;
  assign fab_tx_tdata[2] = fab_tx2_tdata;
  assign fab_tx_tkeep[2] = fab_tx2_tkeep;
  assign fab_tx_tlast[2] = fab_tx2_tlast;
  assign fab_tx2_tready = fab_tx_tready[2];
  assign fab_tx_meta_valid[2] = fab_tx2_tuser[MetaW];
  assign fab_tx_meta[2] = fab_tx2_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*2+:DataW] = kept(mac_tx_data[2], mac_tx_tkeep[KeepW*2+:KeepW]);

  // Port 3
  assign fab_rx3_tvalid = fab_rx_tvalid[3];
  assign fab_rx3_tdata = kept(fab_rx_tdata[3], fab_rx_tkeep[3]);
  assign fab_rx3_tkeep = fab_rx_tkeep[3];
  assign fab_rx3_tlast = fab_rx_tlast[3];
  assign fab_rx_tready[3] = fab_rx3_tready;
  assign fab_rx3_tuser = fab_rx_tvalid[3] && fab_rx_tlast[3] ? fab_rx_record[3] : '0;
  assign fab_tx_tvalid[3] = fab_tx3_tvalid;
  assign fab_tx_tdata[3] = fab_tx3_tdata;
  assign fab_tx_tkeep[3] = fab_tx3_tkeep;
  assign fab_tx_tlast[3] = fab_tx3_tlast;
  assign fab_tx3_tready = fab_tx_tready[3];
  assign fab_tx_meta_valid[3] = fab_tx3_tuser[MetaW];
  assign fab_tx_meta[3] = fab_tx3_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*3+:DataW] = kept(mac_tx_data[3], mac_tx_tkeep[KeepW*3+:KeepW]);

  // Port 4
  assign fab_rx4_tvalid = fab_rx_tvalid[4];
  assign fab_rx4_tdata = kept(fab_rx_tdata[4], fab_rx_tkeep[4]);
  assign fab_rx4_tkeep = fab_rx_tkeep[4];
  assign fab_rx4_tlast = fab_rx_tlast[4];
  assign fab_rx_tready[4] = fab_rx4_tready;
  assign fab_rx4_tuser = fab_rx_tvalid[4] && fab_rx_tlast[4] ? fab_rx_record[4] : '0;
  assign fab_tx_tvalid[4] = fab_tx4_tvalid;
  assign fab_tx_tdata[4] = fab_tx4_tdata;
  assign fab_tx_tkeep[4] = fab_tx4_tkeep;
  assign fab_tx_tlast[4] = fab_tx4_tlast;
  assign fab_tx4_tready = fab_tx_tready[4];
  assign fab_tx_meta_valid[4] = fab_tx4_tuser[MetaW];
  assign fab_tx_meta[4] = fab_tx4_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*4+:DataW] = kept(mac_tx_data[4], mac_tx_tkeep[KeepW*4+:KeepW]);

  // Port 5
  assign fab_rx5_tvalid = fab_rx_tvalid[5];
  assign fab_rx5_tdata = kept(fab_rx_tdata[5], fab_rx_tkeep[5]);
  assign fab_rx5_tkeep = fab_rx_tkeep[5];
  assign fab_rx5_tlast = fab_rx_tlast[5];
  assign fab_rx_tready[5] = fab_rx5_tready;
  assign fab_rx5_tuser = fab_rx_tvalid[5] && fab_rx_tlast[5] ? fab_rx_record[5] : '0;
  assign fab_tx_tvalid[5] = fab_tx5_tvalid;
  assign fab_tx_tdata[5] = fab_tx5_tdata;
  assign fab_tx_tkeep[5] = fab_tx5_tkeep;
  assign fab_tx_tlast[5] = fab_tx5_tlast;
  assign fab_tx5_tready = fab_tx_tready[5];
  assign fab_tx_meta_valid[5] = fab_tx5_tuser[MetaW];
  assign fab_tx_meta[5] = fab_tx5_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*5+:DataW] = kept(mac_tx_data[5], mac_tx_tkeep[KeepW*5+:KeepW]);

  // Port 6
  assign fab_rx6_tvalid = fab_rx_tvalid[6];
  assign fab_rx6_tdata = kept(fab_rx_tdata[6], fab_rx_tkeep[6]);
  assign fab_rx6_tkeep = fab_rx_tkeep[6];
  assign fab_rx6_tlast = fab_rx_tlast[6];
  assign fab_rx_tready[6] = fab_rx6_tready;
  assign fab_rx6_tuser = fab_rx_tvalid[6] && fab_rx_tlast[6] ? fab_rx_record[6] : '0;
  assign fab_tx_tvalid[6] = fab_tx6_tvalid;
  assign fab_tx_tdata[6] = fab_tx6_tdata;
  assign fab_tx_tkeep[6] = fab_tx6_tkeep;
  assign fab_tx_tlast[6] = fab_tx6_tlast;
  assign fab_tx6_tready = fab_tx_tready[6];
  assign fab_tx_meta_valid[6] = fab_tx6_tuser[MetaW];
  assign fab_tx_meta[6] = fab_tx6_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*6+:DataW] = kept(mac_tx_data[6], mac_tx_tkeep[KeepW*6+:KeepW]);

  // Port 7
  assign fab_rx7_tvalid = fab_rx_tvalid[7];
  assign fab_rx7_tdata = kept(fab_rx_tdata[7], fab_rx_tkeep[7]);
  assign fab_rx7_tkeep = fab_rx_tkeep[7];
  assign fab_rx7_tlast = fab_rx_tlast[7];
  assign fab_rx_tready[7] = fab_rx7_tready;
  assign fab_rx7_tuser = fab_rx_tvalid[7] && fab_rx_tlast[7] ? fab_rx_record[7] : '0;
  assign fab_tx_tvalid[7] = fab_tx7_tvalid;
  assign fab_tx_tdata[7] = fab_tx7_tdata;
  assign fab_tx_tkeep[7] = fab_tx7_tkeep;
  assign fab_tx_tlast[7] = fab_tx7_tlast;
  assign fab_tx7_tready = fab_tx_tready[7];
  assign fab_tx_meta_valid[7] = fab_tx7_tuser[MetaW];
  assign fab_tx_meta[7] = fab_tx7_tuser[MetaW-1:0];
  assign mac_tx_tdata[DataW*7+:DataW] = kept(mac_tx_data[7], mac_tx_tkeep[KeepW*7+:KeepW]);

  gi_top u_top (
    .clk              (clk),
    .rst_n            (rst_n),
    .mac_rx_tvalid    (mac_rx_tvalid),
    .mac_rx_tdata     (mac_rx_tdata),
    .mac_rx_tkeep     (mac_rx_tkeep),
    .mac_rx_tlast     (mac_rx_tlast),
    .mac_rx_terror    (mac_rx_terror),
    .mac_rx_sof_cycle (mac_rx_sof_cycle),
    .mac_rx_sof_subns (mac_rx_sof_subns),
    .mac_tx_tvalid    (mac_tx_tvalid),
    .mac_tx_tdata     (mac_tx_data),
    .mac_tx_tkeep     (mac_tx_tkeep),
    .mac_tx_tlast     (mac_tx_tlast),
    .mac_tx_tready    (mac_tx_tready),
    .mac_tx_slot_subns(mac_tx_slot_subns),
    .fab_rx_tvalid    (fab_rx_tvalid),
    .fab_rx_tdata     (fab_rx_tdata),
    .fab_rx_tkeep     (fab_rx_tkeep),
    .fab_rx_tlast     (fab_rx_tlast),
    .fab_rx_tready    (fab_rx_tready),
    .fab_rx_record    (fab_rx_record),
    .fab_tx_tvalid    (fab_tx_tvalid),
    .fab_tx_tdata     (fab_tx_tdata),
    .fab_tx_tkeep     (fab_tx_tkeep),
    .fab_tx_tlast     (fab_tx_tlast),
    .fab_tx_tready    (fab_tx_tready),
    .fab_tx_meta_valid(fab_tx_meta_valid),
    .fab_tx_meta      (fab_tx_meta),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .pready           (pready),
    .prdata           (prdata),
    .pslverr          (pslverr),
    .link_up          (link_up),
    .cycle_count      (cycle_count),
    .engine_ready     (engine_ready),
    .pps_out          (pps_out),
    .capture_in       (capture_in),
    .irq              (irq)
  );

  // A random start state can leave the engine's synchronized reset low from time 0, and the flops behind it then
  // see no falling edge and keep their start values until the first clock edge in reset. Assertions are held off
  // until that edge has passed.
  logic reset_edge_seen = 1'b0;

  initial $assertoff;

  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  always @(negedge clk) if (reset_edge_seen) $asserton;

endmodule
