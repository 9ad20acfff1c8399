// Register file macro select

module sp_ram_1r1w_macro #(
    parameter int MACRO = 0,
    localparam int DEPTH = sp_lib_pkg::RAM_1R1W_DEPTH[MACRO],
    localparam int WIDTH = sp_lib_pkg::RAM_1R1W_WIDTH[MACRO],
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ren,
    input  logic [ADDR_BITS-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 wen,
    input  logic [ADDR_BITS-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  case (MACRO)
    sp_lib_pkg::FAKEREGFILE_128X64: begin : gen_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ('1)
      );
    end
    sp_lib_pkg::FAKEREGFILE_64X64: begin : gen_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ('1)
      );
    end
    sp_lib_pkg::FAKEREGFILE_32X46: begin : gen_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ('1)
      );
    end
    default:
    begin : gen_unknown
      $error("sp_ram_1r1w_macro: unknown macro %0d", MACRO);
    end
  endcase

endmodule
