// Simulation model of fakeram7_64x28

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  logic [27:0] mem[64];

  // Start with random contents
  initial begin
    for (int i = 0; i < 64; i++) begin
      for (int j = 0; j < 28; j += 32) begin
        mem[i] = (mem[i] << 32) | 28'($urandom);
      end
    end
  end

  // Leave the output undefined after a write, and use plain always because the
  // initial fill writes the array too
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
