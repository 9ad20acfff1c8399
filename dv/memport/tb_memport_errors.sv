// Memory port test: read and write errors

module tb_memport_errors;

  localparam int CYCLE_LIMIT = 200000;

  logic       clk;
  logic [1:0] done;
  int         errors[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  memport_bench #(
      .RING_EN(1'b1),
      .SEED   (21),
      .ERRORS (1'b1),
      .NAME   ("memport_errors ring")
  ) u_ring (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  memport_bench #(
      .RING_EN(1'b0),
      .SEED   (22),
      .ERRORS (1'b1),
      .NAME   ("memport_errors standalone")
  ) u_standalone (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    $display("memport_errors: ring and standalone builds");
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL memport_errors: watchdog after %0d cycles", CYCLE_LIMIT);
        $finish;
      end
    join_any
    if (errors[0] + errors[1] == 0) begin
      $display("PASS memport_errors");
    end else begin
      $display("FAIL memport_errors: %0d errors", errors[0] + errors[1]);
    end
    $finish;
  end

endmodule
