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
  input  logic [2:0]                    pprot,
  output logic                          pready,
  output logic [31:0]                   prdata,
  output logic                          pslverr,
  output gi_cfg_t                       cfg,
  output gi_phc_cmd_t                   phc_cmd,
  input  gi_phc_status_t                phc_status,
  input  gi_parse_cnt_t [NumPorts-1:0]  parse_cnt,
  input  gi_egress_cnt_t [NumPorts-1:0] egress_cnt,
  input  gi_patch_cnt_t [NumPorts-1:0]  patch_cnt,
  output logic                          irq
);
endmodule
