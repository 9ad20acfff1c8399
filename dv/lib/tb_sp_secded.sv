// SECDED encoder and decoder test

module tb_sp_secded;

  localparam int WIDTHS = 3;

  logic [WIDTHS-1:0] done;
  int                errors[WIDTHS];

  secded_bench #(
      .DATA_BITS(64)
  ) u_bench_64 (
      .done  (done[0]),
      .errors(errors[0])
  );

  secded_bench #(
      .DATA_BITS(36)
  ) u_bench_36 (
      .done  (done[1]),
      .errors(errors[1])
  );

  secded_bench #(
      .DATA_BITS(20)
  ) u_bench_20 (
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    total = 0;
    $display("lib_secded: widths 64, 36 and 20");
    wait (&done);
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS lib_secded");
    end else begin
      $display("FAIL lib_secded: %0d mismatches", total);
    end
    $finish;
  end

endmodule
