// Round-robin arbiter test

module tb_sp_rr_arb;

  localparam int CYCLE_LIMIT = 100000;
  localparam int BENCHES = 4;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  arb_bench #(
      .N(1)
  ) u_bench_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  arb_bench #(
      .N(3)
  ) u_bench_3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  arb_bench #(
      .N(8)
  ) u_bench_8 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  arb_bench #(
      .N(13)
  ) u_bench_13 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    total = 0;
    $display("lib_rr_arb: widths 1, 3, 8 and 13");
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL lib_rr_arb: watchdog after %0d cycles", CYCLE_LIMIT);
        $finish;
      end
    join_any
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS lib_rr_arb");
    end else begin
      $display("FAIL lib_rr_arb: %0d mismatches", total);
    end
    $finish;
  end

endmodule
