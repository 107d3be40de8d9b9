module gi_hdr_walk
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic         valid,
  input  beat_t        beat,
  output gi_hdr_info_t info
);
endmodule
