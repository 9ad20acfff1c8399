// Reset synchronizer test

module tb_sp_reset_sync;

  localparam int CYCLES = 2000;
  localparam int STAGES = 2;

  logic            clk;
  logic            rst_request;
  logic            rst;
  logic [STAGES:0] history;
  int              errors;
  int              resets;

  sp_reset_sync #(
      .STAGES(STAGES)
  ) u_sync (
      .clk        (clk),
      .rst_request(rst_request),
      .rst        (rst)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The reset follows the request, sampled at the edge, STAGES edges later
  always @(posedge clk) begin
    history <= {history[STAGES-1:0], rst_request};
  end

  initial begin
    errors      = 0;
    resets      = 0;
    rst_request = 1'b1;
    history     = '1;
    $display("lib_reset_sync: %0d cycles of random reset requests", CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= STAGES && rst != history[STAGES-1]) begin
        errors++;
        if (errors <= 10) begin
          $display("  cycle %0d: rst %b, expected %b", cycle, rst, history[STAGES-1]);
        end
      end
      resets += int'(rst);
      // Change the request away from the edges, as an asynchronous source would
      #($urandom_range(8) + 1);
      if ($urandom_range(9) == 0) begin
        rst_request = !rst_request;
      end
    end
    $display("  %0d cycles in reset, %0d mismatches", resets, errors);
    if (errors == 0) begin
      $display("PASS lib_reset_sync");
    end else begin
      $display("FAIL lib_reset_sync: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
