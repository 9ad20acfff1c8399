// SECDED encoder

module sp_secded_enc #(
    parameter  int DATA_BITS  = 64,
    localparam int CHECK_BITS = sp_lib_pkg::secded_check_bits(DATA_BITS)
) (
    input  logic [ DATA_BITS-1:0] data,
    output logic [CHECK_BITS-1:0] check
);

  for (genvar i = 0; i < CHECK_BITS; i++) begin : gen_check
    localparam sp_lib_pkg::secded_row_t ROW = sp_lib_pkg::secded_row(DATA_BITS, CHECK_BITS, i);

    assign check[i] = ^(data & ROW[DATA_BITS-1:0]);
  end

endmodule
