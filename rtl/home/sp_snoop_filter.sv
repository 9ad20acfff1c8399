// Snoop filter array

module sp_snoop_filter
  import sp_pkg::*;
  import sp_home_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,

    // Row read, data in the next cycle
    input logic        read_valid,
    input filter_set_t read_set,

    output filter_row_t                   row,
    output logic        [FILTER_WAYS-1:0] row_single,
    output logic        [FILTER_WAYS-1:0] row_double,

    // Row write
    input logic        write_valid,
    input filter_set_t write_set,
    input filter_row_t write_row,

    // Every row written empty after reset, and the same a cycle ahead
    output logic ready,
    output logic ready_next
);

  localparam int TAG_BITS = filter_tag_bits(SIZE);
  localparam int DATA_BITS = TAG_BITS + NUM_NODES + 1 + NODE_BITS;
  localparam int CHECK_BITS = sp_lib_pkg::secded_check_bits(DATA_BITS);
  localparam int CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam int ROWS = filter_rows(SIZE);
  localparam int ROW_BITS = $clog2(ROWS);
  localparam int WIDTH = FILTER_WAYS * CODE_BITS;

  typedef logic [DATA_BITS-1:0] entry_bits_t;
  typedef logic [CODE_BITS-1:0] code_t;
  typedef logic [ROW_BITS-1:0] row_index_t;

  // Reset walker
  row_index_t init_row;
  logic       init_active;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_row    <= '0;
      init_active <= 1'b1;
    end else if (init_active) begin
      init_row <= init_row + 1'b1;
      if (init_row == row_index_t'(ROWS - 1)) begin
        init_active <= 1'b0;
      end
    end
  end

  assign ready = !init_active;
  assign ready_next = !init_active || (init_row == row_index_t'(ROWS - 1));

  // Encode the row to write
  logic [WIDTH-1:0] write_code;

  for (genvar way = 0; way < FILTER_WAYS; way++) begin : gen_encode
    entry_bits_t                  bits;
    logic        [CHECK_BITS-1:0] check;

    assign bits = {
      write_row[way].tag[TAG_BITS-1:0],
      write_row[way].present,
      write_row[way].owned,
      write_row[way].owner
    };

    sp_secded_enc #(
        .DATA_BITS(DATA_BITS)
    ) u_enc (
        .data (bits),
        .check(check)
    );

    assign write_code[way*CODE_BITS+:CODE_BITS] = {check, bits};
  end

  // Banks by set
  logic [FILTER_BANKS-1:0][WIDTH-1:0] bank_rdata;
  logic [FILTER_BANK_BITS-1:0] read_bank_q;

  for (genvar bank = 0; bank < FILTER_BANKS; bank++) begin : gen_bank
    logic       bank_read;
    logic       bank_write;
    row_index_t bank_addr;

    assign bank_read  = read_valid && (filter_bank(read_set) == FILTER_BANK_BITS'(bank));
    assign bank_write = write_valid && (filter_bank(write_set) == FILTER_BANK_BITS'(bank));

    always_comb begin
      if (init_active) begin
        bank_addr = init_row;
      end else if (bank_write) begin
        bank_addr = row_index_t'(write_set >> FILTER_BANK_BITS);
      end else begin
        bank_addr = row_index_t'(read_set >> FILTER_BANK_BITS);
      end
    end

    sp_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk     (clk),
        .en      (init_active || bank_read || bank_write),
        .we      (init_active || bank_write),
        .addr    (bank_addr),
        .wdata   (init_active ? '0 : write_code),
        .rdata   (bank_rdata[bank]),
        .sleep   (1'b0),
        .shutdown(1'b0)
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_bank_q <= '0;
    end else if (read_valid) begin
      read_bank_q <= filter_bank(read_set);
    end
  end

  // Correct every way of the row read
  for (genvar way = 0; way < FILTER_WAYS; way++) begin : gen_decode
    code_t                        code;
    entry_bits_t                  corrected;
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [CHECK_BITS-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    assign code = bank_rdata[read_bank_q][way*CODE_BITS+:CODE_BITS];

    sp_secded_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec (
        .data          (code[DATA_BITS-1:0]),
        .check         (code[CODE_BITS-1:DATA_BITS]),
        .corrected_data(corrected),
        .single_error  (row_single[way]),
        .double_error  (row_double[way]),
        .syndrome      (syndrome)
    );

    always_comb begin
      row[way]         = '0;
      row[way].tag     = filter_tag_t'(corrected[DATA_BITS-1-:TAG_BITS]);
      row[way].present = corrected[NODE_BITS+1+:NUM_NODES];
      row[way].owned   = corrected[NODE_BITS];
      row[way].owner   = corrected[NODE_BITS-1:0];
    end
  end

endmodule
