// Clock gate test

module tb_sp_clock_gate;

`ifdef SP_ASAP7_CELLS
  localparam string TEST = "lib_clock_gate_cell";
`else
  localparam string TEST = "lib_clock_gate";
`endif

  localparam int CYCLES = 5000;
  localparam int HALF_PERIOD = 5;

  logic clk;
  logic enable;
  logic test_enable;
  logic gated_clk;
  int   errors;

  sp_clock_gate u_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  %0t: %s", $time, message);
    end
  endtask

  // Flops on both clocks, to see that a gated flop samples values from before the edge
  logic [15:0] source;
  logic [15:0] captured;
  int          gated_edges;

  always_ff @(posedge clk) begin
    source <= source + 1'b1;
  end

  always_ff @(posedge gated_clk) begin
    captured <= source;
  end

  // The enable seen while the clock was low decides each edge
  logic        enable_at_low;
  int          expected_edges;
  logic        expect_capture;
  logic [15:0] expected_capture;
  time         clk_rise;

  always @(clk or enable or test_enable) begin
    if (!clk) begin
      enable_at_low = enable || test_enable;
    end
  end

  always @(posedge clk) begin
    clk_rise = $time;
    if (enable_at_low) begin
      expected_edges++;
      expect_capture   = 1'b1;
      expected_capture = source;
    end
  end

  always @(posedge gated_clk) begin
    gated_edges++;
    if ($time != clk_rise || !clk) begin
      fail("gated clock rose away from a clock edge");
    end
    if (!enable_at_low) begin
      fail("gated clock rose while disabled");
    end
  end

  always @(negedge gated_clk) begin
    if (clk) begin
      fail("gated clock fell while the clock was high");
    end
  end

  // Compare the gated flop after each edge
  always @(negedge clk) begin
    if (expect_capture && captured != expected_capture) begin
      fail($sformatf("gated flop took %h, expected %h", captured, expected_capture));
    end
    expect_capture = 1'b0;
  end

  // Move the enables at random times in both clock phases, never on an edge
  initial begin
    forever begin
      @(clk);
      #($urandom_range(HALF_PERIOD - 2) + 1);
      enable = ($urandom_range(2) != 0);
      if ($urandom_range(15) == 0) begin
        test_enable = !test_enable;
      end
    end
  end

  initial begin
    errors         = 0;
    gated_edges    = 0;
    expected_edges = 0;
    expect_capture = 1'b0;
    enable_at_low  = 1'b0;
    enable         = 1'b0;
    test_enable    = 1'b0;
    clk            = 1'b0;
    $display("%s: %0d cycles with enables moving in both phases", TEST, CYCLES);
    repeat (2 * CYCLES) #HALF_PERIOD clk = !clk;
    if (gated_edges != expected_edges) begin
      fail($sformatf("%0d gated edges, expected %0d", gated_edges, expected_edges));
    end
    $display("  %0d gated edges of %0d, %0d mismatches", gated_edges, CYCLES, errors);
    if (errors == 0) begin
      $display("PASS %s", TEST);
    end else begin
      $display("FAIL %s: %0d mismatches", TEST, errors);
    end
    $finish;
  end

endmodule
