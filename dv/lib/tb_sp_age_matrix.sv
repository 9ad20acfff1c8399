// Age matrix test

module tb_sp_age_matrix;

  localparam int CYCLE_LIMIT = 100000;
  localparam int BENCHES = 3;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  age_bench #(
      .N(2)
  ) u_bench_2 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  age_bench #(
      .N(8)
  ) u_bench_8 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  age_bench #(
      .N(16)
  ) u_bench_16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    total = 0;
    $display("lib_age_matrix: sizes 2, 8 and 16");
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL lib_age_matrix: watchdog after %0d cycles", CYCLE_LIMIT);
        $finish;
      end
    join_any
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS lib_age_matrix");
    end else begin
      $display("FAIL lib_age_matrix: %0d mismatches", total);
    end
    $finish;
  end

endmodule
