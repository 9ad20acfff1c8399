// Memory port test: same-line ordering

module tb_memport_order;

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
      .SEED   (11),
      .ERRORS (1'b0),
      .NAME   ("memport_order ring")
  ) u_ring (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  memport_bench #(
      .RING_EN(1'b0),
      .SEED   (12),
      .ERRORS (1'b0),
      .NAME   ("memport_order standalone")
  ) u_standalone (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    $display("memport_order: ring and standalone builds");
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL memport_order: watchdog after %0d cycles", CYCLE_LIMIT);
        $finish;
      end
    join_any
    if (errors[0] + errors[1] == 0) begin
      $display("PASS memport_order");
    end else begin
      $display("FAIL memport_order: %0d errors", errors[0] + errors[1]);
    end
    $finish;
  end

endmodule
