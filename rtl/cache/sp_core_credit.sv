// Core port credit return

module sp_core_credit #(
    parameter int CREDITS = 4,
    parameter int RELEASE_MAX = 1,
    localparam int COUNT_BITS = $clog2(CREDITS + 1),
    localparam int RELEASE_BITS = $clog2(RELEASE_MAX + 1)
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    active_next,
    input  logic                    hold,
    input  logic [RELEASE_BITS-1:0] release_count,
    output logic                    credit
);

  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(CREDITS);

  logic [COUNT_BITS-1:0] owed;
  logic                  send;

  assign send = (owed != '0) && !hold;

  // Start from the full grant whenever the port is inactive
  always_ff @(posedge clk) begin
    if (rst || !active_next) begin
      owed   <= FULL_COUNT;
      credit <= 1'b0;
    end else begin
      owed   <= owed - COUNT_BITS'(send) + COUNT_BITS'(release_count);
      credit <= send;
    end
  end

endmodule
