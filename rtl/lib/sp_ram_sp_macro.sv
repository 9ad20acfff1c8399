// Single-port RAM macro select

module sp_ram_sp_macro #(
    parameter int MACRO = 0,
    localparam int DEPTH = sp_lib_pkg::RAM_SP_DEPTH[MACRO],
    localparam int WIDTH = sp_lib_pkg::RAM_SP_WIDTH[MACRO],
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  case (MACRO)
    sp_lib_pkg::FAKERAM7_256X256: begin : gen_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM_256X128: begin : gen_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM_256X64: begin : gen_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_256X34: begin : gen_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_256X32: begin : gen_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_2048X39: begin : gen_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_128X64: begin : gen_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_64X256: begin : gen_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_64X28: begin : gen_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_64X25: begin : gen_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    sp_lib_pkg::FAKERAM7_64X21: begin : gen_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : gen_unknown
      $error("sp_ram_sp_macro: unknown macro %0d", MACRO);
    end
  endcase

endmodule
