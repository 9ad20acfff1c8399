// RAM wrapper test

module tb_sp_ram;

  localparam int CYCLE_LIMIT = 200000;

`ifdef SP_ASAP7_MACROS
  localparam string TEST = "lib_ram_macros";
`else
  localparam string TEST = "lib_ram";
`endif

  localparam int BENCHES = 6;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

`ifdef SP_ASAP7_MACROS

  // Several rows and columns of macros, a forced macro, and arrays small enough for flops
  ram_sp_bench #(
      .DEPTH(4096),
      .WIDTH(144)
  ) u_sp_4096x144 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_bench #(
      .DEPTH(600),
      .WIDTH(70),
      .MACRO(sp_lib_pkg::FAKERAM7_128X64)
  ) u_sp_600x70 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_sp_bench #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_64x32 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1r1w_bench #(
      .DEPTH(256),
      .WIDTH(100)
  ) u_1r1w_256x100 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_1r1w_bench #(
      .DEPTH(40),
      .WIDTH(46),
      .MACRO(sp_lib_pkg::FAKEREGFILE_32X46)
  ) u_1r1w_40x46 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_1r1w_bench #(
      .DEPTH(32),
      .WIDTH(40)
  ) u_1r1w_32x40 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    $display("%s: tiles %0d, %0d and %0d", TEST, u_sp_4096x144.u_ram.gen_macros.TILE,
             u_sp_600x70.u_ram.gen_macros.TILE, u_1r1w_256x100.u_ram.gen_macros.TILE);
  end

`else

  ram_sp_bench #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_sp_256x64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_bench #(
      .DEPTH(100),
      .WIDTH(20)
  ) u_sp_100x20 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_sp_bench #(
      .DEPTH(2),
      .WIDTH(288)
  ) u_sp_2x288 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1r1w_bench #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_1r1w_64x64 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_1r1w_bench #(
      .DEPTH(48),
      .WIDTH(33)
  ) u_1r1w_48x33 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_1r1w_bench #(
      .DEPTH(4),
      .WIDTH(9)
  ) u_1r1w_4x9 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

`endif

  initial begin
    int total;
    total = 0;
    $display("%s: random traffic, sleep, shutdown and a read while asleep", TEST);
    fork
      wait (&done);
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL %s: watchdog after %0d cycles", TEST, CYCLE_LIMIT);
        $finish;
      end
    join_any
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS %s", TEST);
    end else begin
      $display("FAIL %s: %0d mismatches", TEST, total);
    end
    $finish;
  end

endmodule
