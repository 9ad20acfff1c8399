// SECDED decoder

module sp_secded_dec #(
    parameter  int DATA_BITS  = 64,
    localparam int CHECK_BITS = sp_lib_pkg::secded_check_bits(DATA_BITS)
) (
    input  logic [ DATA_BITS-1:0] data,
    input  logic [CHECK_BITS-1:0] check,
    output logic [ DATA_BITS-1:0] corrected_data,
    output logic                  single_error,
    output logic                  double_error,
    output logic [CHECK_BITS-1:0] syndrome
);

  logic [CHECK_BITS-1:0] expected_check;
  logic [ DATA_BITS-1:0] flip;
  logic [CHECK_BITS-1:0] check_flip;

  sp_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ check;

  // Match the syndrome against every data column
  for (genvar j = 0; j < DATA_BITS; j++) begin : gen_flip
    localparam sp_lib_pkg::secded_column_t COLUMN = sp_lib_pkg::secded_column(CHECK_BITS, j);

    assign flip[j] = (syndrome == COLUMN[CHECK_BITS-1:0]);
  end

  // A syndrome of weight one is an error in that check bit
  for (genvar i = 0; i < CHECK_BITS; i++) begin : gen_check_flip
    assign check_flip[i] = (syndrome == (CHECK_BITS'(1) << i));
  end

  assign corrected_data = data ^ flip;

  // An odd syndrome that matches no column is three or more errors
  assign single_error   = (|flip) || (|check_flip);
  assign double_error   = (|syndrome) && !single_error;

endmodule
