// Clock gate

module sp_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef SP_ASAP7_CELLS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );

`else

  // Latch the enable while the clock is low so the gated clock never glitches
  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latch;

`endif

endmodule
