// Tag, directory and replacement arrays of one bank

module sp_tag_pipe_array
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    // Set indices are sized for the full cache and tag words for the widest
    // tag, so the layout size leaves their upper bits unread
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic sleep,
    input logic shutdown,
    input logic [WAY_GROUPS-1:0] group_sleep,

    // Read of one set, tag and directory together
    input logic read_valid,
    input set_t read_set,

    // Tag writes share the read port, so they go in a slot of their own
    input way_mask_t tag_write_mask,
    input set_t      tag_write_set,
    input tag_word_t tag_write_word,

    // Directory and replacement writes
    input logic      [WAY_GROUPS-1:0] dir_write_groups,
    input set_t                       dir_write_set,
    input dir_t      [      WAYS-1:0] dir_write_words,
    input way_mask_t                  dir_write_uncorrectable,
    input logic                       plru_write,
    input set_t                       plru_write_set,
    input plru_t                      plru_write_bits,

    // Decoded words, the cycle after the read
    output tag_word_t [WAYS-1:0] tag_raw,
    output tag_word_t [WAYS-1:0] tag_corrected,
    output way_mask_t            tag_single,
    output way_mask_t            tag_double,
    output dir_t      [WAYS-1:0] dir_corrected,
    output way_mask_t            dir_single,
    output way_mask_t            dir_double,
    output plru_t                plru_bits
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SETS = cfg_sets(SIZE);
  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int TAG_BITS = cfg_tag_bits(SIZE);
  localparam int TAG_DATA_BITS = TAG_BITS + 1;
  localparam int TAG_CHECK_BITS = sp_lib_pkg::secded_check_bits(TAG_DATA_BITS);
  localparam int TAG_WORD_BITS = TAG_DATA_BITS + TAG_CHECK_BITS;
  localparam int GROUP_WORD_BITS = WAY_GROUP_WAYS * DIR_WORD_BITS;

  // A word kept uncorrectable is stored with two check bits inverted. The
  // syndrome then has weight two, which no single error gives.
  localparam logic [DIR_CHECK_BITS-1:0] DIR_FAILED_FLIP = DIR_CHECK_BITS'(2'b11);

  // Tag RAM per way, so a fill or an invalidation writes one way without
  // reading the others first
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar w = 0; w < WAYS; w++) begin : gen_way
    logic [TAG_WORD_BITS-1:0] rdata;
    logic [TAG_DATA_BITS-1:0] corrected;

    sp_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(TAG_WORD_BITS)
    ) u_tag (
        .clk     (clk),
        .en      ((read_valid && !group_sleep[w/WAY_GROUP_WAYS]) || tag_write_mask[w]),
        .we      (tag_write_mask[w]),
        .addr    (tag_write_mask[w] ? tag_write_set[SET_BITS-1:0] : read_set[SET_BITS-1:0]),
        .wdata   (tag_write_word[TAG_WORD_BITS-1:0]),
        .rdata   (rdata),
        .sleep   (sleep || group_sleep[w/WAY_GROUP_WAYS]),
        .shutdown(shutdown)
    );

    sp_secded_dec #(
        .DATA_BITS(TAG_DATA_BITS)
    ) u_dec (
        .data          (rdata[TAG_DATA_BITS-1:0]),
        .check         (rdata[TAG_WORD_BITS-1:TAG_DATA_BITS]),
        .corrected_data(corrected),
        .single_error  (tag_single[w]),
        .double_error  (tag_double[w]),
        .syndrome      ()
    );

    assign tag_raw[w]       = tag_word_t'(rdata);
    assign tag_corrected[w] = tag_word_t'({rdata[TAG_WORD_BITS-1:TAG_DATA_BITS], corrected});
  end

  // Directory RAM per way group, written whole from the word read in the
  // same pass, with each way's own check bits
  for (genvar g = 0; g < WAY_GROUPS; g++) begin : gen_group
    logic [GROUP_WORD_BITS-1:0] rdata;
    logic [GROUP_WORD_BITS-1:0] wdata;

    for (genvar i = 0; i < WAY_GROUP_WAYS; i++) begin : gen_group_way
      localparam int WAY = g * WAY_GROUP_WAYS + i;

      logic [DIR_CHECK_BITS-1:0] write_check;
      logic [      DIR_BITS-1:0] corrected;

      sp_secded_enc #(
          .DATA_BITS(DIR_BITS)
      ) u_enc (
          .data (dir_write_words[WAY]),
          .check(write_check)
      );

      assign wdata[i*DIR_WORD_BITS+:DIR_WORD_BITS] = {
        dir_write_uncorrectable[WAY] ? (write_check ^ DIR_FAILED_FLIP) : write_check,
        dir_write_words[WAY]
      };

      sp_secded_dec #(
          .DATA_BITS(DIR_BITS)
      ) u_dec (
          .data          (rdata[i*DIR_WORD_BITS+:DIR_BITS]),
          .check         (rdata[i*DIR_WORD_BITS+DIR_BITS+:DIR_CHECK_BITS]),
          .corrected_data(corrected),
          .single_error  (dir_single[WAY]),
          .double_error  (dir_double[WAY]),
          .syndrome      ()
      );

      assign dir_corrected[WAY] = dir_t'(corrected);
    end

    sp_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(GROUP_WORD_BITS)
    ) u_dir (
        .clk     (clk),
        .ren     (read_valid && !group_sleep[g]),
        .raddr   (read_set[SET_BITS-1:0]),
        .rdata   (rdata),
        .wen     (dir_write_groups[g]),
        .waddr   (dir_write_set[SET_BITS-1:0]),
        .wdata   (wdata),
        .sleep   (sleep || group_sleep[g]),
        .shutdown(shutdown)
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // Replacement bits
  sp_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(PLRU_BITS)
  ) u_plru (
      .clk     (clk),
      .ren     (read_valid),
      .raddr   (read_set[SET_BITS-1:0]),
      .rdata   (plru_bits),
      .wen     (plru_write),
      .waddr   (plru_write_set[SET_BITS-1:0]),
      .wdata   (plru_write_bits),
      .sleep   (sleep),
      .shutdown(shutdown)
  );

endmodule
