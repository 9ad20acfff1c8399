// Simulation model of fakeregfile_32x46

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // Start with random contents
  initial begin
    for (int i = 0; i < 32; i++) begin
      for (int j = 0; j < 46; j += 32) begin
        mem[i] = (mem[i] << 32) | 46'($urandom);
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
