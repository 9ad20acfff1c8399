// Die-to-die link delay

module sp_top_link_model
  import sp_top_tb_pkg::*;
(
    input  logic         clk,
    input  int           delay,
    input  link_bundle_t upstream,
    output link_bundle_t downstream
);

  link_bundle_t stage[MAX_LINK_DELAY];

  // Shift the whole bundle, so every signal sees the same delay
  always_ff @(posedge clk) begin
    stage[0] <= upstream;
    for (int i = 1; i < MAX_LINK_DELAY; i++) stage[i] <= stage[i-1];
  end

  assign downstream = stage[delay-1];

endmodule
