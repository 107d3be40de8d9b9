// Level synchronizer for an asynchronous input, a chain of Stages flops

module gi_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk,
  input  logic rst_n,
  input  logic d,
  output logic q
);

  logic [Stages-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= Stages'({stage, d});
    end
  end

  assign q = stage[Stages-1];

endmodule
