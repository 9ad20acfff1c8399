// Cache bank data array

module sp_data_array
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic gated_clk,
    input logic rst,
    sp_data_array_if.array port
);

  localparam int SETS = cfg_sets(SIZE);
  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int GROUP_BITS = $clog2(WAY_GROUPS);
  localparam int GROUP_WAY_BITS = $clog2(WAY_GROUP_WAYS);
  localparam int ROWS = SETS * WAY_GROUP_WAYS;
  localparam int ROW_ADDR_BITS = SET_BITS + GROUP_WAY_BITS;

  // Each beat is four (72,64) SECDED words
  localparam int WORD_DATA_BITS = 64;
  localparam int WORD_CHECK_BITS = sp_lib_pkg::secded_check_bits(WORD_DATA_BITS);
  localparam int WORD_BITS = WORD_DATA_BITS + WORD_CHECK_BITS;
  localparam int WORDS_PER_BEAT = BEAT_BITS / WORD_DATA_BITS;
  localparam int BEAT_STORE_BITS = WORDS_PER_BEAT * WORD_BITS;
  localparam int ROW_BITS = BEATS_PER_LINE * BEAT_STORE_BITS;

  // A poisoned beat stores every check bit inverted. The all-ones syndrome has
  // even weight, so it decodes as uncorrectable, and only 8 of the 2556 bit pairs
  // of a word give it, so a stored poison is told apart from a new error.
  localparam logic [WORD_CHECK_BITS-1:0] POISON_CHECK_FLIP = '1;

  typedef logic [WORD_CHECK_BITS-1:0] check_t;

  // Register the request per way group
  // Each group's macros take their controls and address from flops of their own, so no net
  // reaches every macro. The write lands one cycle later than the request.
  logic       [   GROUP_BITS-1:0] request_group;
  logic       [ROW_ADDR_BITS-1:0] request_row;
  logic       [   WAY_GROUPS-1:0] group_enable;
  logic       [   WAY_GROUPS-1:0] group_write;
  logic       [   WAY_GROUPS-1:0] group_asleep;
  logic       [ROW_ADDR_BITS-1:0] group_row     [WAY_GROUPS];
  line_data_t                     write_data;
  poison_t                        write_poison;
  logic       [     ROW_BITS-1:0] write_row;

  assign request_group = port.request_way[WAY_BITS-1:GROUP_WAY_BITS];
  assign request_row   = {port.request_set[SET_BITS-1:0], port.request_way[GROUP_WAY_BITS-1:0]};

  for (genvar group = 0; group < WAY_GROUPS; group++) begin : gen_request
    logic selected;

    assign selected = port.request_valid && (request_group == GROUP_BITS'(group));

    always_ff @(posedge gated_clk) begin
      if (rst) begin
        group_enable[group] <= 1'b0;
        group_write[group]  <= 1'b0;
        group_row[group]    <= '0;
      end else begin
        group_enable[group] <= selected;
        group_write[group]  <= selected && port.request_write;
        if (selected) begin
          group_row[group] <= request_row;
        end
      end
    end
  end

  // Register the sleep requests on the free-running clock
  // The bank raises its idle sleep long after its clock gate has closed. While the gate is open
  // these flops load at the same edge as the request flops, so a group's macros never see an
  // access and a sleep in one cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      group_asleep <= '0;
    end else begin
      group_asleep <= port.group_sleep;
    end
  end

  // Load the write data every cycle
  // An enable here would put one select net on every data flop.
  always_ff @(posedge gated_clk) begin
    write_data   <= port.request_data;
    write_poison <= port.request_poison;
  end

  // Encode the write row
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : gen_encode_beat
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_encode_word
      localparam int DATA_LSB = beat * BEAT_BITS + word * WORD_DATA_BITS;
      localparam int STORE_LSB = beat * BEAT_STORE_BITS + word * WORD_BITS;

      check_t check;

      sp_secded_enc #(
          .DATA_BITS(WORD_DATA_BITS)
      ) u_enc (
          .data (write_data[DATA_LSB+:WORD_DATA_BITS]),
          .check(check)
      );

      assign write_row[STORE_LSB+:WORD_DATA_BITS] = write_data[DATA_LSB+:WORD_DATA_BITS];
      assign write_row[STORE_LSB+WORD_DATA_BITS+:WORD_CHECK_BITS] =
          write_poison[beat] ? (check ^ POISON_CHECK_FLIP) : check;
    end
  end

  // Way group macros
  // Each group registers its own macro outputs, so the way select and the decode start from
  // flops in the next cycle instead of from macros spread over the whole bank.
  logic [ROW_BITS-1:0] group_held[WAY_GROUPS];
  logic [WAY_GROUPS-1:0] group_read;
  logic [WAY_GROUPS-1:0] group_macro_read;

  for (genvar group = 0; group < WAY_GROUPS; group++) begin : gen_group
    logic                enable;
    logic [ROW_BITS-1:0] rdata;

    // Drop an access that meets a reset
    assign enable = group_enable[group] && !rst;
    assign group_read[group] = enable && !group_write[group];

    sp_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(ROW_BITS)
    ) u_ram (
        .clk     (gated_clk),
        .en      (enable && !port.shutdown),
        .we      (group_write[group]),
        .addr    (group_row[group]),
        .wdata   (write_row),
        .rdata   (rdata),
        .sleep   (group_asleep[group]),
        .shutdown(port.shutdown)
    );

    // Hold the row read by this group
    always_ff @(posedge gated_clk) begin
      if (rst) begin
        group_macro_read[group] <= 1'b0;
      end else begin
        group_macro_read[group] <= group_read[group];
      end
    end

    always_ff @(posedge gated_clk) begin
      if (group_macro_read[group]) begin
        group_held[group] <= rdata;
      end
    end
  end

  // Track the read through the macro and hold cycles
  logic                  held_valid;
  logic [GROUP_BITS-1:0] held_group;
  logic [GROUP_BITS-1:0] macro_group;

  always_comb begin
    macro_group = '0;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      if (group_macro_read[g]) begin
        macro_group = GROUP_BITS'(g);
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    if (rst) begin
      held_valid <= 1'b0;
      held_group <= '0;
    end else begin
      held_valid <= |group_macro_read;
      if (|group_macro_read) begin
        held_group <= macro_group;
      end
    end
  end

  // Decode the row read from the macros
  logic       [      ROW_BITS-1:0]                     read_row;
  line_data_t                                          decoded_data;
  poison_t                                             decoded_poison;
  logic                                                decoded_corrected;
  logic                                                decoded_uncorrected;

  logic       [BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] word_single;
  logic       [BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] word_double;
  logic       [BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] word_marked;

  assign read_row = group_held[held_group];

  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : gen_decode_beat
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_decode_word
      localparam int DATA_LSB = beat * BEAT_BITS + word * WORD_DATA_BITS;
      localparam int STORE_LSB = beat * BEAT_STORE_BITS + word * WORD_BITS;

      check_t syndrome;

      sp_secded_dec #(
          .DATA_BITS(WORD_DATA_BITS)
      ) u_dec (
          .data          (read_row[STORE_LSB+:WORD_DATA_BITS]),
          .check         (read_row[STORE_LSB+WORD_DATA_BITS+:WORD_CHECK_BITS]),
          .corrected_data(decoded_data[DATA_LSB+:WORD_DATA_BITS]),
          .single_error  (word_single[beat][word]),
          .double_error  (word_double[beat][word]),
          .syndrome      (syndrome)
      );

      assign word_marked[beat][word] = (syndrome == POISON_CHECK_FLIP);
    end

    assign decoded_poison[beat] = |word_double[beat];
  end

  // Report new errors only, so a stored poison is not counted again
  assign decoded_corrected     = |word_single;
  assign decoded_uncorrected   = |(word_double & ~word_marked);

  // Corrected read data
  assign port.read_valid       = held_valid;
  assign port.read_data        = held_valid ? decoded_data : '0;
  assign port.read_poison      = held_valid ? decoded_poison : '0;
  assign port.read_corrected   = held_valid && decoded_corrected;
  assign port.read_uncorrected = held_valid && decoded_uncorrected;

endmodule
