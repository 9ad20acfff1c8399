// Simulation model of fakeram7_128x64

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  // Start with random contents
  initial begin
    for (int i = 0; i < 128; i++) begin
      for (int j = 0; j < 64; j += 32) begin
        mem[i] = (mem[i] << 32) | 64'($urandom);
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
