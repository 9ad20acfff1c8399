// Snoop filter overflow entries

module sp_snoop_filter_overflow
  import sp_pkg::*;
  import sp_home_pkg::*;
(
    input logic clk,
    input logic rst,

    // Op in the decision stage, and the lookup of the op a stage before it
    input filter_set_t set,
    input filter_tag_t tag,
    input logic        next_load,
    input filter_set_t next_set,
    input filter_tag_t next_tag,

    output logic                              hit,
    output logic          [OVERFLOW_BITS-1:0] hit_index,
    output filter_entry_t                     hit_entry,
    output logic                              oldest_valid,
    output logic          [OVERFLOW_BITS-1:0] oldest_index,
    output filter_entry_t                     oldest_entry,
    output logic                              free_valid,
    output logic          [OVERFLOW_BITS-1:0] free_index,

    // One write per op, to the bank of the looked-up set
    input logic                                write_valid,
    input logic            [OVERFLOW_BITS-1:0] write_index,
    input logic                                write_new,
    input overflow_entry_t                     write_entry
);

  logic          [FILTER_BANK_BITS-1:0]                    bank;

  // Per-bank lookup results
  logic          [    FILTER_BANKS-1:0]                    bank_hit;
  logic          [    FILTER_BANKS-1:0][OVERFLOW_BITS-1:0] bank_hit_index;
  filter_entry_t [    FILTER_BANKS-1:0]                    bank_hit_entry;
  logic          [    FILTER_BANKS-1:0]                    bank_oldest_valid;
  logic          [    FILTER_BANKS-1:0][OVERFLOW_BITS-1:0] bank_oldest_index;
  filter_entry_t [    FILTER_BANKS-1:0]                    bank_oldest_entry;
  logic          [    FILTER_BANKS-1:0]                    bank_free;
  logic          [    FILTER_BANKS-1:0][OVERFLOW_BITS-1:0] bank_free_index;

  assign bank = filter_bank(set);

  for (genvar b = 0; b < FILTER_BANKS; b++) begin : gen_bank
    overflow_entry_t [OVERFLOW_ENTRIES-1:0] entries;
    logic            [OVERFLOW_ENTRIES-1:0] same_set;
    logic            [OVERFLOW_ENTRIES-1:0] same_tag;
    logic            [OVERFLOW_ENTRIES-1:0] next_same_set;
    logic            [OVERFLOW_ENTRIES-1:0] next_same_tag;
    logic            [OVERFLOW_ENTRIES-1:0] insert;
    logic            [OVERFLOW_ENTRIES-1:0] oldest;
    logic                                   bank_write;

    assign bank_write = write_valid && (bank == FILTER_BANK_BITS'(b));

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int i = 0; i < OVERFLOW_ENTRIES; i++) begin
          entries[i].valid <= 1'b0;
        end
      end else if (bank_write) begin
        entries[write_index] <= write_entry;
      end
    end

    // Match the next op a stage early, against each entry as this cycle's write leaves it. A
    // written entry holds the set and tag of the op in the decision stage, or is cleared, so only
    // the choice of the entry and its valid bit come late in the cycle.
    logic write_same_set;
    logic write_same_tag;

    assign write_same_set = set == next_set;
    assign write_same_tag = tag == next_tag;

    for (genvar i = 0; i < OVERFLOW_ENTRIES; i++) begin : gen_entry
      logic written;

      assign written = bank_write && write_index == OVERFLOW_BITS'(i);
      assign next_same_set[i] = written ? (write_entry.valid && write_same_set) :
          (entries[i].valid && entries[i].set == next_set);
      assign next_same_tag[i] = written ? write_same_tag : (entries[i].entry.tag == next_tag);
      assign insert[i] = bank_write && write_new && (write_index == OVERFLOW_BITS'(i));
    end

    always_ff @(posedge clk) begin
      if (next_load) begin
        same_set <= next_same_set;
        same_tag <= next_same_tag;
      end
    end

    // Age order for moving the oldest entry of a set into a freed way
    sp_age_matrix #(
        .N(OVERFLOW_ENTRIES)
    ) u_age (
        .clk    (clk),
        .rst    (rst),
        .insert (insert),
        .request(same_set),
        .oldest (oldest)
    );

    // Lookup in this bank
    always_comb begin
      bank_hit[b] = 1'b0;
      bank_hit_index[b] = '0;
      bank_free[b] = 1'b0;
      bank_free_index[b] = '0;
      bank_oldest_index[b] = '0;
      for (int i = OVERFLOW_ENTRIES - 1; i >= 0; i--) begin
        if (same_set[i] && same_tag[i]) begin
          bank_hit[b] = 1'b1;
          bank_hit_index[b] = OVERFLOW_BITS'(i);
        end
        if (!entries[i].valid) begin
          bank_free[b] = 1'b1;
          bank_free_index[b] = OVERFLOW_BITS'(i);
        end
        if (oldest[i]) begin
          bank_oldest_index[b] = OVERFLOW_BITS'(i);
        end
      end
    end

    assign bank_hit_entry[b] = entries[bank_hit_index[b]].entry;
    assign bank_oldest_entry[b] = entries[bank_oldest_index[b]].entry;
    assign bank_oldest_valid[b] = |same_set;
  end

  // Results for the looked-up bank
  assign hit = bank_hit[bank];
  assign hit_index = bank_hit_index[bank];
  assign hit_entry = bank_hit_entry[bank];
  assign oldest_valid = bank_oldest_valid[bank];
  assign oldest_index = bank_oldest_index[bank];
  assign oldest_entry = bank_oldest_entry[bank];
  assign free_valid = bank_free[bank];
  assign free_index = bank_free_index[bank];

endmodule
