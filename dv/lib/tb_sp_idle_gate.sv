// Idle-count clock gate test

module tb_sp_idle_gate;

  localparam int IDLE_BITS = 4;
  localparam int CYCLES = 20000;

  logic                 clk;
  logic                 rst;
  logic                 test_enable;
  logic                 active;
  logic [IDLE_BITS-1:0] idle_limit;
  logic                 gate_enable;
  logic                 gated_clk;
  int                   errors;
  int                   gated_edges;
  int                   expected_edges;

  sp_idle_gate #(
      .IDLE_BITS(IDLE_BITS)
  ) u_gate (
      .clk        (clk),
      .rst        (rst),
      .test_enable(test_enable),
      .active     (active),
      .idle_limit (idle_limit),
      .gate_enable(gate_enable),
      .gated_clk  (gated_clk)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge gated_clk) gated_edges++;

  // Model: cycles since the last active cycle, counted from reset as never active
  int since_active;

  always @(posedge clk) begin
    bit expected;
    expected = active || (since_active < int'(idle_limit));
    if (!rst && gate_enable !== expected) begin
      errors++;
      if (errors <= 10)
        $display(
            "  %0t: gate_enable %b, expected %b, %0d cycles idle, limit %0d",
            $time,
            gate_enable,
            expected,
            since_active,
            idle_limit
        );
    end
    if (expected || test_enable) expected_edges++;
    if (rst) since_active = 1 << IDLE_BITS;
    else if (active) since_active = 0;
    else if (since_active < (1 << IDLE_BITS)) since_active++;
  end

  initial begin
    errors = 0;
    gated_edges = 0;
    expected_edges = 0;
    since_active = 1 << IDLE_BITS;
    rst = 1'b1;
    test_enable = 1'b0;
    active = 1'b0;
    idle_limit = '0;
    void'($urandom(7));
    $display("lib_idle_gate: random activity against every limit");
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 500 == 0) idle_limit = IDLE_BITS'($urandom());
      active = ($urandom_range(19) == 0);
      test_enable = (cycle >= CYCLES - 100);
    end
    @(negedge clk);
    // The model counts the edges the gate lets through, so the two counts must match
    if (gated_edges != expected_edges)
      $display("  gated clock had %0d edges, expected %0d", gated_edges, expected_edges);
    if (errors == 0 && gated_edges == expected_edges) $display("PASS lib_idle_gate");
    else $display("FAIL lib_idle_gate: %0d mismatches", errors);
    $finish;
  end

endmodule
