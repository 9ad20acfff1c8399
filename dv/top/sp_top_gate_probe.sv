// Idle-count clock gate probe

module sp_top_gate_probe
  import sp_top_tb_pkg::*;
#(
    parameter int IDLE_BITS = 4,
    parameter string KIND = "gate",
    parameter int NODE = 0,
    parameter int INDEX = 0
) (
    input logic clk,
    input logic rst,
    input logic active,
    input logic gate_enable,
    input int   idle_limit,
    input bit   check_on,

    output int closes,
    output int idle_open_cycles,
    output int mismatches
);

  localparam int NEVER_ACTIVE = 1 << IDLE_BITS;

  // Clock edges since the last active one, counted on the gate's own clock
  int since_active;
  bit was_open;

  initial begin
    since_active = NEVER_ACTIVE;
    was_open = 0;
    closes = 0;
    idle_open_cycles = 0;
    mismatches = 0;
  end

  always @(posedge clk) begin
    bit expected;
    expected = active === 1'b1 || since_active < idle_limit;

    // Compare the enable with the written idle count
    if (rst !== 1'b1 && check_on) begin
      if (gate_enable !== expected) begin
        mismatches++;
        if (mismatches <= 4)
          tb_error($sformatf(
                   "node %0d %s %0d: gate_enable %b, expected %b after %0d idle cycles at an idle count of %0d",
                   NODE,
                   KIND,
                   INDEX,
                   gate_enable,
                   expected,
                   since_active,
                   idle_limit
                   ));
      end
      if (active !== 1'b1 && gate_enable === 1'b1) idle_open_cycles++;
      if (was_open && gate_enable === 1'b0) closes++;
    end
    was_open = gate_enable === 1'b1;

    if (rst === 1'b1) since_active = NEVER_ACTIVE;
    else if (active === 1'b1) since_active = 0;
    else if (since_active < NEVER_ACTIVE) since_active++;
  end

endmodule
