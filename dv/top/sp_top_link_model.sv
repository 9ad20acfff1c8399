// Die-to-die link delay

module sp_top_link_model
  import sp_top_tb_pkg::*;
  import sp_top_fault_pkg::*;
(
    input  logic         clk,
    input  int           delay,
    input  link_bundle_t upstream,
    output link_bundle_t downstream
);

  // Start the stages empty, because the simulator's random reset would otherwise put flits on the
  // link before the stops leave reset, and a stray one that is not last would leave the fault
  // hook below waiting for the end of a message that never comes
  link_bundle_t stage[MAX_LINK_DELAY] = '{default: link_bundle_t'('0)};

  // Shift the whole bundle, so every signal sees the same delay
  always_ff @(posedge clk) begin
    stage[0] <= upstream;
    for (int i = 1; i < MAX_LINK_DELAY; i++) stage[i] <= stage[i-1];
  end

  // Faults of the error tests, decided between clock edges
  string name;
  bit wake_forced;
  bit flit_forced;
  bit credit_masked;
  bit in_message = 1'b0;

  initial name = $sformatf("%m");

  always @(posedge clk) begin
    if (downstream.valid) in_message = !downstream.last;
  end

  // Raise wake one cycle ahead of the injected flit, as a ring stop does
  always @(negedge clk) begin
    flit_forced   = 1'b0;
    credit_masked = 1'b0;
    if (link_inject_pending && name == link_inject_name) begin
      if (wake_forced && !stage[delay-1].valid && !in_message) begin
        flit_forced = 1'b1;
        link_inject_pending = 0;
      end
      wake_forced = 1'b1;
    end else begin
      wake_forced = 1'b0;
    end
    if (link_swallow_pending && name == link_swallow_name &&
        stage[delay-1].credit[link_swallow_class]) begin
      credit_masked = 1'b1;
      link_swallow_pending = 0;
    end
  end

  always_comb begin
    downstream = stage[delay-1];
    if (wake_forced) downstream.wake = 1'b1;
    if (flit_forced) begin
      downstream.flit = link_inject_flit;
      downstream.valid = 1'b1;
      downstream.flit_class = link_inject_class;
      downstream.last = 1'b1;
    end
    if (credit_masked) downstream.credit[link_swallow_class] = 1'b0;
  end

endmodule
