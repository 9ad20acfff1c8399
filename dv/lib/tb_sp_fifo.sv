// FIFO test

module tb_sp_fifo;

  localparam int CYCLE_LIMIT = 100000;
  localparam int BENCHES = 4;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fifo_bench #(
      .DEPTH(1)
  ) u_bench_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_bench #(
      .DEPTH(2)
  ) u_bench_2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_bench #(
      .DEPTH(5)
  ) u_bench_5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  fifo_bench #(
      .DEPTH(16),
      .WIDTH(70)
  ) u_bench_16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    total = 0;
    $display("lib_fifo: depths 1, 2, 5 and 16");
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL lib_fifo: watchdog after %0d cycles", CYCLE_LIMIT);
        $finish;
      end
    join_any
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS lib_fifo");
    end else begin
      $display("FAIL lib_fifo: %0d mismatches", total);
    end
    $finish;
  end

endmodule
