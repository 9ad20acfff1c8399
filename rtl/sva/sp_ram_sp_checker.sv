// Single-port RAM checker

module sp_ram_sp_checker (
    input logic clk,
    input logic en,
    input logic sleep,
    input logic shutdown
);

  // Skip the first edge, before any reset has reached the controlling flops
  bit armed;
  int unsigned asleep_accesses;

  initial begin
    armed = 1'b0;
    asleep_accesses = 0;
  end

  always @(posedge clk) begin
    armed <= 1'b1;
  end

  no_access_asleep :
  assert property (@(posedge clk) armed |-> !(en && (sleep || shutdown)))
  else begin
    asleep_accesses++;
    $error("RAM accessed while asleep or shut down");
  end

endmodule

`ifndef SYNTHESIS
bind sp_ram_sp sp_ram_sp_checker u_sp_ram_sp_checker (.*);
`endif
