// Simulation model of fakeregfile_64x64

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  // Start with random contents
  initial begin
    for (int i = 0; i < 64; i++) begin
      for (int j = 0; j < 64; j += 32) begin
        mem[i] = (mem[i] << 32) | 64'($urandom);
      end
    end
  end

  // A read of the address being written returns the old data, and plain always
  // blocks are used because the initial fill writes the array too
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
