// SECDED bench for one data width

module secded_bench #(
    parameter int DATA_BITS = 64,
    parameter int WORDS = 40,
    parameter int DOUBLE_ERRORS = 4000
) (
    output logic done,
    output int   errors
);

  // Check bits: the first count whose odd-weight columns of weight three or more cover the data
  function automatic int binomial(int n, int k);
    int result = 1;
    for (int i = 0; i < k; i++) begin
      result = result * (n - i) / (i + 1);
    end
    return result;
  endfunction

  function automatic int reference_check_bits(int data_bits);
    for (int r = 2; r < 16; r++) begin
      int columns = 0;
      for (int w = 3; w <= r; w += 2) begin
        columns += binomial(r, w);
      end
      if (columns >= data_bits) begin
        return r;
      end
    end
    return 0;
  endfunction

  localparam int CHECK_BITS = reference_check_bits(DATA_BITS);
  localparam int CODE_BITS = DATA_BITS + CHECK_BITS;

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [CHECK_BITS-1:0] check_t;

  data_t  data;
  check_t check;
  data_t  read_data;
  check_t read_check;
  data_t  corrected_data;
  logic   single_error;
  logic   double_error;
  check_t syndrome;

  sp_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data (data),
      .check(check)
  );

  sp_secded_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_dec (
      .data          (read_data),
      .check         (read_check),
      .corrected_data(corrected_data),
      .single_error  (single_error),
      .double_error  (double_error),
      .syndrome      (syndrome)
  );

  // Reference parity-check matrix, columns sorted by weight and then by value
  check_t column[CODE_BITS];

  function automatic void build_columns();
    int index = 0;
    for (int w = 3; w <= CHECK_BITS; w += 2) begin
      for (int value = 0; value < (1 << CHECK_BITS); value++) begin
        if ($countones(value) == w && index < DATA_BITS) begin
          column[index] = check_t'(value);
          index++;
        end
      end
    end
    for (int i = 0; i < CHECK_BITS; i++) begin
      column[DATA_BITS+i] = check_t'(1) << i;
    end
  endfunction

  function automatic check_t reference_check(data_t value);
    check_t result = '0;
    for (int j = 0; j < DATA_BITS; j++) begin
      if (value[j]) begin
        result ^= column[j];
      end
    end
    return result;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < DATA_BITS; i++) begin
      value[i] = 1'($urandom);
    end
    return value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  width %0d: %s", DATA_BITS, message);
    end
  endtask

  // Decode a codeword with the given bits flipped and check the outcome
  task automatic decode(data_t value, int flips, int first, int second);
    logic [CODE_BITS-1:0] word;
    check_t expected_syndrome;
    word = {reference_check(value), value};
    expected_syndrome = '0;
    if (flips > 0) begin
      word[first] = !word[first];
      expected_syndrome ^= column[first];
    end
    if (flips > 1) begin
      word[second] = !word[second];
      expected_syndrome ^= column[second];
    end
    read_data  = word[DATA_BITS-1:0];
    read_check = word[CODE_BITS-1:DATA_BITS];
    #1;
    if (syndrome != expected_syndrome) begin
      fail($sformatf(
           "flips %0d at %0d,%0d: syndrome %h, expected %h",
           flips,
           first,
           second,
           syndrome,
           expected_syndrome
           ));
    end
    if (flips < 2 && corrected_data != value) begin
      fail($sformatf("flips %0d at %0d: data %h, expected %h", flips, first, corrected_data, value
           ));
    end
    if (single_error != (flips == 1) || double_error != (flips == 2)) begin
      fail($sformatf(
           "flips %0d at %0d,%0d: single %b double %b",
           flips,
           first,
           second,
           single_error,
           double_error
           ));
    end
  endtask

  initial begin
    int singles;
    int doubles;
    int first;
    int second;
    data_t value;
    singles = 0;
    doubles = 0;
    done = 1'b0;
    errors = 0;
    build_columns();
    #1;

    if ($bits(check) != CHECK_BITS) begin
      fail($sformatf("encoder has %0d check bits, expected %0d", $bits(check), CHECK_BITS));
    end

    // Encode and decode clean words
    for (int n = 0; n < WORDS; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
      #1;
      if (check != reference_check(data)) begin
        fail($sformatf("data %h: check %h, expected %h", data, check, reference_check(data)));
      end
      decode(data, 0, 0, 0);
    end

    // Flip every bit of every word
    for (int n = 0; n < WORDS; n++) begin
      value = random_data();
      for (int p = 0; p < CODE_BITS; p++) begin
        decode(value, 1, p, 0);
        singles++;
      end
    end

    // Flip random pairs of bits
    for (int n = 0; n < DOUBLE_ERRORS; n++) begin
      first  = $urandom_range(CODE_BITS - 1);
      second = $urandom_range(CODE_BITS - 2);
      if (second >= first) begin
        second++;
      end
      decode(random_data(), 2, first, second);
      doubles++;
    end

    $display("  width %0d: (%0d,%0d) code, %0d single and %0d double errors, %0d mismatches",
             DATA_BITS, CODE_BITS, DATA_BITS, singles, doubles, errors);
    done = 1'b1;
  end

endmodule
