// Round-robin arbiter

module sp_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [N-1:0] request,
    input  logic         accept,
    output logic [N-1:0] grant
);

  // Requesters above the last accepted grant go first
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & priority_mask;
  assign masked_grant   = masked_request & (~masked_request + 1'b1);
  assign plain_grant    = request & (~request + 1'b1);
  assign grant          = (|masked_request) ? masked_grant : plain_grant;

  always_ff @(posedge clk) begin
    if (rst) begin
      priority_mask <= '1;
    end else if (accept && (|grant)) begin
      priority_mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
