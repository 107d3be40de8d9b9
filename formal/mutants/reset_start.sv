// Reset in the first cycle of every trace, and the cycles since the last reset (saturating at 3)

module reset_start (
  input  logic       clk,
  input  logic       rst_n,
  output logic       started,
  output logic [1:0] since_reset
);

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
