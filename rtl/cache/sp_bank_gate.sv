// Cache bank clock gate and sleep control

module sp_bank_gate
  import sp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic test_enable,

    // Each unit reads its own settings
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic busy,
    input  logic wake,
    output logic gate_enable,
    output logic gated_clk,
    output logic sleep
);

  localparam int IDLE_BITS = $bits(cfg.sleep_idle);
  localparam logic [IDLE_BITS-1:0] IDLE_MAX = '1;

  logic                 active;
  logic [IDLE_BITS-1:0] idle_count;

  // Incoming traffic opens the gate in the cycle it arrives
  assign active = rst || busy || wake;

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_count <= '0;
    end else if (active) begin
      idle_count <= '0;
    end else if (idle_count != IDLE_MAX) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  assign gate_enable = active || (idle_count < IDLE_BITS'(cfg.gate_idle));
  assign sleep       = !active && (idle_count >= cfg.sleep_idle);

  sp_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

endmodule
