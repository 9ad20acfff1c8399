// Ejection ready model for one node and class

module sp_ring_sink
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
#(
    parameter int STREAM = 0
) (
    input logic            clk,
    input logic            init,
    input longint unsigned seed,
    input int              ready_percent,
          sp_msg_if.sink   eject
);

  longint unsigned random_state;

  // Draw ready each cycle, so that 100 drains at full rate and 0 holds every message
  always @(posedge clk) begin
    if (init) begin
      random_state = seed_stream(seed, 100 + STREAM);
      eject.ready <= 1'b0;
    end else begin
      random_state = advance(random_state);
      eject.ready <= below(mix(random_state), 100) < ready_percent;
    end
  end

endmodule
