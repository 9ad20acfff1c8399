// Node writeback buffer

module sp_wb_buffer
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,
    input node_id_t node_id,
    input logic ring_enable,
    input logic ram_shutdown,
    sp_wb_if.buffer bank_wb[cfg_banks(SIZE)],
    sp_msg_if.source wb_out
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int ENTRIES = cfg_wb_entries(SIZE);
  localparam int PORT_ENTRIES = FULL_WB_ENTRIES;
  localparam int COUNT_BITS = $clog2(ENTRIES + 1);
  localparam int INDEX_BITS = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [INDEX_BITS-1:0] index_t;

  typedef struct packed {
    poison_t    poison;
    line_data_t data;
  } line_word_t;

  function automatic index_t index_of(entry_mask_t mask);
    index_t index;
    index = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (mask[e]) begin
        index |= index_t'(e);
      end
    end
    return index;
  endfunction

  // Entry state, searched by the banks and kept in flops
  entry_mask_t             entry_valid;
  line_addr_t              entry_addr      [ENTRIES];
  bank_t                   entry_bank      [ENTRIES];

  // Bank ports as flat arrays
  logic        [BANKS-1:0] push_valid;
  line_addr_t              push_addr       [  BANKS];
  line_data_t              push_data       [  BANKS];
  poison_t                 push_poison     [  BANKS];
  logic        [BANKS-1:0] take_request;
  logic        [BANKS-1:0] take_allow;
  logic        [BANKS-1:0] take_valid;
  line_addr_t              take_addr       [  BANKS];
  logic        [BANKS-1:0] take_hit;
  logic        [BANKS-1:0] held_take_valid;
  line_addr_t              held_take_addr  [  BANKS];
  entry_mask_t             take_match      [  BANKS];
  logic        [BANKS-1:0] done_valid;
  line_addr_t              done_addr       [  BANKS];
  logic        [BANKS-1:0] reserve_valid;
  logic        [BANKS-1:0] release_valid;
  logic        [BANKS-1:0] reserve_allow;

  // Choose the lowest free entry for a push
  entry_mask_t             free_entries;
  entry_mask_t             allocate_entry;
  logic                    any_free;

  assign free_entries   = ~entry_valid;
  assign allocate_entry = free_entries & (~free_entries + 1'b1);
  assign any_free       = |free_entries;

  // Take one push per cycle, round robin over the banks
  logic       [BANKS-1:0] push_grant;
  logic                   push_accept;
  bank_t                  push_bank;
  line_addr_t             push_selected_addr;
  line_data_t             push_selected_data;
  poison_t                push_selected_poison;

  sp_rr_arb #(
      .N(BANKS)
  ) u_push_arb (
      .clk    (clk),
      .rst    (rst),
      .request(push_valid & {BANKS{any_free && !rst}}),
      .accept (push_accept),
      .grant  (push_grant)
  );

  assign push_accept = |push_grant;

  always_comb begin
    push_bank            = '0;
    push_selected_addr   = '0;
    push_selected_data   = '0;
    push_selected_poison = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (push_grant[b]) begin
        push_bank            = bank_t'(b);
        push_selected_addr   = push_addr[b];
        push_selected_data   = push_data[b];
        push_selected_poison = push_poison[b];
      end
    end
  end

  // Send the oldest entry
  entry_mask_t oldest_entry;
  bank_t       send_bank;
  line_addr_t  send_addr;
  logic        send_hold;
  logic        send_fire;

  // Line RAM
  logic        read_enable;
  index_t      read_index;
  line_word_t  read_word;
  logic        write_enable;
  index_t      write_index;
  line_word_t  write_word;

  sp_age_matrix #(
      .N(ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst    (rst),
      .insert (push_accept ? allocate_entry : '0),
      .request(entry_valid),
      .oldest (oldest_entry)
  );

  always_comb begin
    send_bank = '0;
    send_addr = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (oldest_entry[e]) begin
        send_bank = entry_bank[e];
        send_addr = entry_addr[e];
      end
    end
  end

  // Register the snoop takes
  // A take acts one cycle after the bank asks, so no path runs from one bank's take to
  // another bank's outputs.
  always_ff @(posedge clk) begin
    if (rst) begin
      held_take_valid <= '0;
    end else begin
      held_take_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (take_valid[b]) begin
        held_take_addr[b] <= take_addr[b];
      end
    end
  end

  // Match snoop takes against the entries that their own bank pushed
  for (genvar b = 0; b < BANKS; b++) begin : gen_take_match
    for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
      assign take_match[b][e] = held_take_valid[b] && entry_valid[e] &&
          (entry_bank[e] == bank_t'(b)) && (entry_addr[e] == held_take_addr[b]);
    end
  end

  // Hold the WB for a cycle when its bank takes any entry
  // A take of the oldest entry wins over its send, so the take result never waits for
  // wb_out.ready, and a bank never sees two entries freed in one cycle.
  always_comb begin
    send_hold = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if ((send_bank == bank_t'(b)) && |take_match[b]) begin
        send_hold = 1'b1;
      end
    end
  end

  // The oldest line is offered once the RAM output holds it. It stays the oldest until it is
  // freed, and any take read overwrites the output, so both end the load.
  logic loaded;
  logic take_read;
  logic send_read;

  assign send_read = !take_read && !loaded && (|entry_valid) && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      loaded <= 1'b0;
    end else begin
      loaded <= !take_read && (loaded ? !send_fire : send_read);
    end
  end

  assign wb_out.valid = loaded && !send_hold && !rst;
  assign send_fire    = wb_out.valid && wb_out.ready;

  // WB header
  always_comb begin
    wb_out.hdr          = '0;
    wb_out.hdr.msg_type = MSG_WB;
    wb_out.hdr.src_node = node_id;
    wb_out.hdr.dst_node = ring_enable ? home_of(send_addr) : node_id;
    wb_out.hdr.addr     = send_addr;
    wb_out.hdr.poison   = read_word.poison;
    wb_out.hdr.has_data = 1'b1;
  end

  assign wb_out.data = read_word.data;

  // Free sent and taken entries
  entry_mask_t send_entry;
  entry_mask_t taken_entries;

  assign send_entry = send_fire ? oldest_entry : '0;

  always_comb begin
    taken_entries = '0;
    for (int b = 0; b < BANKS; b++) begin
      take_hit[b] = |take_match[b] && !rst;
      if (take_hit[b]) begin
        taken_entries |= take_match[b];
      end
    end
  end

  assign take_read = |take_hit;

  // Allow one bank a cycle to take, so a take never waits for the read port
  logic [BANKS-1:0] take_grant;

  sp_rr_arb #(
      .N(BANKS)
  ) u_take_arb (
      .clk    (clk),
      .rst    (rst),
      .request(take_request),
      .accept (1'b1),
      .grant  (take_grant)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      take_allow <= '0;
    end else begin
      take_allow <= take_grant;
    end
  end

  // Freed entries wake the banks
  // The wake is registered, so it reaches a bank in the cycle in which the entry is gone from
  // entry_valid, and wb_out.ready has no path to a bank.
  always_ff @(posedge clk) begin
    if (rst) begin
      done_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        done_valid[b] <= take_hit[b] || (send_fire && (send_bank == bank_t'(b)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      done_addr[b] <= take_hit[b] ? held_take_addr[b] : send_addr;
    end
  end

  // Reservations. Every push uses one, so a line that a bank has reserved
  // for never waits for the ring to free an entry. Free entries beyond the
  // reservations are offered to the banks in turn, one bank more per entry.
  count_t held_count;
  count_t reserved_count;
  count_t room;
  bank_t  reserve_turn;
  count_t reserve_taken;
  count_t release_taken;

  always_comb begin
    held_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      held_count = held_count + count_t'(entry_valid[e]);
    end
    room = count_t'(ENTRIES) - held_count - reserved_count;
  end

  for (genvar b = 0; b < BANKS; b++) begin : gen_allow
    bank_t rank;
    assign rank = bank_t'(b) - reserve_turn;
    assign reserve_allow[b] = !rst && (count_t'(rank) < room);
  end

  always_comb begin
    reserve_taken = '0;
    release_taken = '0;
    for (int b = 0; b < BANKS; b++) begin
      reserve_taken = reserve_taken + count_t'(reserve_valid[b] && reserve_allow[b]);
      release_taken = release_taken + count_t'(release_valid[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reserved_count <= '0;
      reserve_turn   <= '0;
    end else begin
      reserved_count <= reserved_count + reserve_taken - release_taken - count_t'(push_accept);
      reserve_turn   <= reserve_turn + 1'b1;
    end
  end

  // Entry valid bits
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= (entry_valid & ~send_entry & ~taken_entries) |
          (push_accept ? allocate_entry : '0);
    end
  end

  // Entry addresses
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (push_accept && allocate_entry[e]) begin
        entry_addr[e] <= push_selected_addr;
        entry_bank[e] <= push_bank;
      end
    end
  end

  // Write pushed lines, read taken or oldest lines
  assign write_enable      = push_accept;
  assign write_index       = index_of(allocate_entry);
  assign write_word.poison = push_selected_poison;
  assign write_word.data   = push_selected_data;
  assign read_enable       = take_read || send_read;
  assign read_index        = take_read ? index_of(taken_entries) : index_of(oldest_entry);

  sp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(line_word_t))
  ) u_lines (
      .clk     (clk),
      .ren     (read_enable),
      .raddr   (read_index),
      .rdata   (read_word),
      .wen     (write_enable),
      .waddr   (write_index),
      .wdata   (write_word),
      .sleep   (1'b0),
      .shutdown(ram_shutdown)
  );

  // Bank ports
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign push_valid[b]            = bank_wb[b].push_valid;
    assign push_addr[b]             = bank_wb[b].push_addr;
    assign push_data[b]             = bank_wb[b].push_data;
    assign push_poison[b]           = bank_wb[b].push_poison;
    assign take_valid[b]            = bank_wb[b].take_valid;
    assign take_addr[b]             = bank_wb[b].take_addr;
    assign take_request[b]          = bank_wb[b].take_request && !rst;
    assign reserve_valid[b]         = bank_wb[b].reserve_valid;
    assign release_valid[b]         = bank_wb[b].release_valid;

    assign bank_wb[b].push_ready    = push_grant[b];
    assign bank_wb[b].reserve_allow = reserve_allow[b];
    assign bank_wb[b].done_valid    = done_valid[b] && !rst;
    assign bank_wb[b].done_addr     = done_addr[b];
    assign bank_wb[b].take_hit      = take_hit[b];
    assign bank_wb[b].take_allow    = take_allow[b] && !rst;
    assign bank_wb[b].take_data     = read_word.data;
    assign bank_wb[b].take_poison   = read_word.poison;

    for (genvar e = 0; e < PORT_ENTRIES; e++) begin : gen_entry
      if (e < ENTRIES) begin : gen_used
        assign bank_wb[b].entry_valid[e] = entry_valid[e];
        assign bank_wb[b].entry_addr[e]  = entry_addr[e];
      end else begin : gen_unused
        assign bank_wb[b].entry_valid[e] = 1'b0;
        assign bank_wb[b].entry_addr[e]  = '0;
      end
    end
  end

endmodule
