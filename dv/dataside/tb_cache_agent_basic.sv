// Cache agent test

module tb_cache_agent_basic;

  import sp_pkg::*;

  localparam string TEST = "cache_agent_basic";
  localparam int CYCLE_LIMIT = 100000;
  localparam int BENCHES = 2;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  cache_agent_bench #(
      .SIZE(SIZE_FULL),
      .NAME("full"),
      .SEED(21)
  ) u_full (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  cache_agent_bench #(
      .SIZE(SIZE_LAYOUT),
      .NAME("layout"),
      .SEED(22)
  ) u_layout (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    int total;
    total = 0;
    $display("%s: both cache sizes", TEST);
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL %s: watchdog after %0d cycles", TEST, CYCLE_LIMIT);
        $finish;
      end
    join_any
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS %s", TEST);
    end else begin
      $display("FAIL %s: %0d mismatches", TEST, total);
    end
    $finish;
  end

endmodule
