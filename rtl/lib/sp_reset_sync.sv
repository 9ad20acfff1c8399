// Reset synchronizer

module sp_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_request,
    output logic rst
);

  // These flops are the reset, so they take no reset of their own
  logic [STAGES-1:0] stage;

  always_ff @(posedge clk) begin
    stage <= {stage[STAGES-2:0], rst_request};
  end

  assign rst = stage[STAGES-1];

endmodule
