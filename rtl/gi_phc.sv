module gi_phc
  import gi_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  gi_phc_cfg_t       cfg,
  input  gi_phc_cmd_t       cmd,
  input  logic [1:0]        capture_in,
  output logic [FrtW-1:0]   frt_lead,
  output gi_time_hist_t     hist,
  output logic [CycleW-1:0] cycle_count,
  output gi_phc_status_t    status,
  output logic              pps_out
);
endmodule
