// Open clock gate for proofs

module sp_clock_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable,
    input  logic test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gated_clk
);

  // Pass the clock through, because a gated clock needs the slower
  // multiclock model. Each harness has a gate task that proves no register
  // behind the gate would change while the enable is low.
  assign gated_clk = clk;

endmodule
