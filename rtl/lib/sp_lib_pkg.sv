// Library helper functions

package sp_lib_pkg;

  localparam int SECDED_MAX_DATA_BITS = 512;
  localparam int SECDED_MAX_CHECK_BITS = 11;

  typedef logic [SECDED_MAX_DATA_BITS-1:0] secded_row_t;
  typedef logic [SECDED_MAX_CHECK_BITS-1:0] secded_column_t;

  function automatic int popcount(int unsigned value);
    int count = 0;
    for (int i = 0; i < 32; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  // Hsiao code columns are the odd-weight vectors of weight three or more
  function automatic int secded_column_count(int check_bits);
    int count = 0;
    for (int value = 0; value < (1 << check_bits); value++) begin
      if (popcount(value) >= 3 && popcount(value) % 2 == 1) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int secded_check_bits(int data_bits);
    for (int check_bits = 4; check_bits <= SECDED_MAX_CHECK_BITS; check_bits++) begin
      if (secded_column_count(check_bits) >= data_bits) begin
        return check_bits;
      end
    end
    return SECDED_MAX_CHECK_BITS;
  endfunction

  // Data bit j takes the j-th column in order of weight, then of value
  function automatic secded_column_t secded_column(int check_bits, int data_bit);
    int index = 0;
    for (int weight = 3; weight <= check_bits; weight += 2) begin
      for (int value = 0; value < (1 << check_bits); value++) begin
        if (popcount(value) == weight) begin
          if (index == data_bit) begin
            return secded_column_t'(value);
          end
          index++;
        end
      end
    end
    return '0;
  endfunction

  // Data bits covered by one check bit
  function automatic secded_row_t secded_row(int data_bits, int check_bits, int check_bit);
    secded_row_t row = '0;
    int index = 0;
    for (int weight = 3; weight <= check_bits; weight += 2) begin
      for (int value = 0; value < (1 << check_bits); value++) begin
        if (popcount(value) == weight && index < data_bits) begin
          row[index] = ((value >> check_bit) & 1) != 0;
          index++;
        end
      end
    end
    return row;
  endfunction

  // Arrays up to this size are left to synthesis as flops
  localparam int FLOP_RAM_BITS = 4096;

  // ASAP7 single-port RAM macros
  typedef enum int {
    FAKERAM7_256X256,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM7_256X34,
    FAKERAM7_256X32,
    FAKERAM7_2048X39,
    FAKERAM7_128X64,
    FAKERAM7_64X256,
    FAKERAM7_64X28,
    FAKERAM7_64X25,
    FAKERAM7_64X21
  } ram_sp_macro_e;

  localparam int RAM_SP_MACROS = 11;

  localparam int RAM_SP_DEPTH[RAM_SP_MACROS] = '{
      256,
      256,
      256,
      256,
      256,
      2048,
      128,
      64,
      64,
      64,
      64
  };
  localparam int RAM_SP_WIDTH[RAM_SP_MACROS] = '{256, 128, 64, 34, 32, 39, 64, 256, 28, 25, 21};

  // Macro area in 0.01 um2 units, with a 2 um placement halo on each side
  localparam longint RAM_SP_AREA[RAM_SP_MACROS] = '{
      327800,
      182336,
      95312,
      59478,
      56856,
      415070,
      53043,
      189230,
      18630,
      17110,
      14455
  };

  // ASAP7 1R1W register file macros
  typedef enum int {
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46
  } ram_1r1w_macro_e;

  localparam int RAM_1R1W_MACROS = 3;

  localparam int RAM_1R1W_DEPTH[RAM_1R1W_MACROS] = '{128, 64, 32};
  localparam int RAM_1R1W_WIDTH[RAM_1R1W_MACROS] = '{64, 64, 46};
  localparam longint RAM_1R1W_AREA[RAM_1R1W_MACROS] = '{46474, 39552, 20966};

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Pick the macro whose tiling of the array takes the least area
  function automatic int ram_sp_macro(int depth, int width);
    int best = 0;
    longint best_area = 0;
    for (int m = 0; m < RAM_SP_MACROS; m++) begin
      longint area;
      area = longint'(ceil_div(depth, RAM_SP_DEPTH[m])) *
          longint'(ceil_div(width, RAM_SP_WIDTH[m])) * RAM_SP_AREA[m];
      if (m == 0 || area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int ram_1r1w_macro(int depth, int width);
    int best = 0;
    longint best_area = 0;
    for (int m = 0; m < RAM_1R1W_MACROS; m++) begin
      longint area;
      area = longint'(ceil_div(depth, RAM_1R1W_DEPTH[m])) *
          longint'(ceil_div(width, RAM_1R1W_WIDTH[m])) * RAM_1R1W_AREA[m];
      if (m == 0 || area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
