// Cache bank testbench definitions

package bank_tb_pkg;
  import sp_pkg::*;

  // The layout size is chosen at build time
`ifdef BANK_LAYOUT
  localparam size_e SIZE = SIZE_LAYOUT;
`else
  localparam size_e SIZE = SIZE_FULL;
`endif
  localparam int BANK = 1;
  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int TAG_BITS = LINE_ADDR_BITS - SET_BITS - BANK_BITS;

  // Private cache state of a line in a core model
  typedef enum int {
    CORE_I,
    CORE_S,
    CORE_E,
    CORE_M,
    CORE_WB
  } core_line_e;

  function automatic line_addr_t make_line(int set, int tag);
    line_addr_t addr;
    addr = '0;
    addr[LINE_ADDR_BITS-1-:TAG_BITS] = TAG_BITS'(tag);
    addr[BANK_BITS+:SET_BITS] = SET_BITS'(set);
    addr[BANK_BITS-1:0] = BANK_BITS'(BANK);
    return addr;
  endfunction

  function automatic int set_of_line(line_addr_t addr);
    return int'(addr[BANK_BITS+:SET_BITS]);
  endfunction

  // Memory contents before any write, a pattern of the address
  function automatic line_data_t initial_data(line_addr_t addr);
    line_data_t data;
    for (int i = 0; i < LINE_BITS / 64; i++) begin
      data[i*64+:64] = {24'h5a_0000 | 24'(i), addr};
    end
    return data;
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      data[i*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

endpackage
