// Writeback buffer checker

module sp_wb_buffer_checker
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    localparam int BANKS = cfg_banks(SIZE),
    localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int ENTRIES = cfg_wb_entries(SIZE),
    localparam int COUNT_BITS = $clog2(ENTRIES + 1)
) (
    input logic                        clk,
    input logic                        rst,
    input logic       [     BANKS-1:0] push_valid,
    input logic       [     BANKS-1:0] push_grant,
    input line_addr_t                  push_selected_addr,
    input poison_t                     push_poison       [  BANKS],
    input logic       [   ENTRIES-1:0] entry_valid,
    input line_addr_t                  entry_addr        [ENTRIES],
    input logic       [ BANK_BITS-1:0] entry_bank        [ENTRIES],
    input logic       [   ENTRIES-1:0] oldest_entry,
    input logic       [   ENTRIES-1:0] send_entry,
    input logic       [   ENTRIES-1:0] taken_entries,
    input logic                        send_hold,
    input logic                        loaded,
    input logic                        take_read,
    input logic       [     BANKS-1:0] take_request,
    input logic       [     BANKS-1:0] take_allow,
    input logic       [     BANKS-1:0] take_valid,
    input logic       [     BANKS-1:0] held_take_valid,
    input logic       [     BANKS-1:0] take_hit,
    input logic       [   ENTRIES-1:0] allocate_entry,
    input poison_t                     take_poison,
    input logic       [     BANKS-1:0] done_valid,
    input logic                        wb_valid,
    input logic                        wb_ready,
    input msg_hdr_t                    wb_hdr,
    input line_data_t                  wb_data,
    input logic       [     BANKS-1:0] reserve_valid,
    input logic       [     BANKS-1:0] reserve_allow,
    input logic       [     BANKS-1:0] release_valid,
    input logic       [COUNT_BITS-1:0] held_count,
    input logic       [COUNT_BITS-1:0] reserved_count
);

  logic push_duplicate;
  logic entry_duplicate;
  int   freed_per_bank  [BANKS];
  int   freed_last      [BANKS];

  always_ff @(posedge clk) begin
    freed_last <= freed_per_bank;
  end

  always_comb begin
    push_duplicate  = 1'b0;
    entry_duplicate = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && entry_addr[e] == push_selected_addr) begin
        push_duplicate = 1'b1;
      end
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (entry_valid[e] && entry_valid[f] && entry_addr[e] == entry_addr[f]) begin
          entry_duplicate = 1'b1;
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      freed_per_bank[b] = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        if ((send_entry[e] || taken_entries[e]) && int'(entry_bank[e]) == b) begin
          freed_per_bank[b]++;
        end
      end
    end
  end

  // Pushes
  one_push :
  assert property (@(posedge clk) disable iff (rst) $onehot0(push_grant))
  else $error("writeback buffer took two pushes in one cycle");

  grant_with_valid :
  assert property (@(posedge clk) disable iff (rst) (push_grant & ~push_valid) == '0)
  else $error("writeback buffer granted a bank that was not pushing");

  no_duplicate_push :
  assert property (@(posedge clk) disable iff (rst) |push_grant |-> !push_duplicate)
  else $error("writeback buffer push of a line it already holds");

  no_duplicate_entries :
  assert property (@(posedge clk) disable iff (rst) !entry_duplicate)
  else $error("writeback buffer holds one line twice");

  // Reservations. A bank asks from a register, and a request made while not allowed is refused.
  reserve_taken_fit :
  assert property (@(posedge clk) disable iff (rst)
      int'(held_count) + int'(reserved_count) + $countones(
      reserve_valid & reserve_allow
  ) <= ENTRIES)
  else $error("writeback buffer took more reservations than it has free entries");

  push_reserved :
  assert property (@(posedge clk) disable iff (rst) |push_grant |-> reserved_count != '0)
  else $error("writeback buffer push without a reservation");

  release_reserved :
  assert property (@(posedge clk) disable iff (rst) $countones(
      release_valid
  ) <= int'(reserved_count) - ((|push_grant) ? 1 : 0))
  else $error("writeback buffer released more reservations than it holds");

  reserved_fit :
  assert property (@(posedge clk) disable iff (rst)
      int'(held_count) + int'(reserved_count) <= ENTRIES)
  else $error("writeback buffer reserved more entries than are free");

  // Take port
  one_allow :
  assert property (@(posedge clk) disable iff (rst) $onehot0(take_allow))
  else $error("writeback buffer allowed two banks to take in one cycle");

  allow_requested :
  assert property (@(posedge clk) disable iff (rst) (take_allow & ~$past(take_request)) == '0)
  else $error("writeback buffer allowed a take that no bank asked for");

  take_allowed :
  assert property (@(posedge clk) disable iff (rst) (take_valid & ~$past(take_allow)) == '0)
  else $error("bank took from the writeback buffer without being allowed");

  // Frees
  hit_with_take :
  assert property (@(posedge clk) disable iff (rst) (take_hit & ~held_take_valid) == '0)
  else $error("writeback buffer take hit without a take");

  take_not_sent :
  assert property (@(posedge clk) disable iff (rst) (taken_entries & send_entry) == '0)
  else $error("writeback buffer entry both taken and sent");

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    done_per_free :
    assert property (@(posedge clk) disable iff (rst) freed_last[b] == (done_valid[b] ? 1 : 0))
    else $error("bank %0d saw %0d entries freed", b, freed_last[b]);
  end

  // WB message
  oldest_only :
  assert property (@(posedge clk) disable iff (rst) $onehot0(oldest_entry))
  else $error("writeback buffer selected two entries to send");

  valid_with_entry :
  assert property (@(posedge clk) disable iff (rst) wb_valid |-> entry_valid != '0)
  else $error("writeback buffer sent with no entry");

  send_unless_empty :
  assert property (@(posedge clk) disable iff (rst) loaded && !send_hold |-> wb_valid)
  else $error("writeback buffer held back a WB without a reason");

  load_when_idle :
  assert property (@(posedge clk) disable iff (rst)
      entry_valid != '0 && !loaded && !take_read |=> loaded)
  else $error("writeback buffer did not read its oldest line");

  loaded_is_oldest :
  assert property (@(posedge clk) disable iff (rst) loaded |-> oldest_entry == $past(oldest_entry))
  else $error("writeback buffer offered a line that is not the oldest");

  wb_header :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> wb_hdr.msg_type == MSG_WB && wb_hdr.has_data && wb_hdr.wb_count == '0)
  else $error("writeback buffer WB header malformed");

  // A waiting WB changes only when a snoop takes a line
  wb_stable :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid && !wb_ready && !take_read |=> (wb_valid || send_hold) && $stable(
      wb_hdr
  ) && $stable(
      wb_data
  ))
  else $error("writeback buffer WB changed while waiting");

  // A held line leaves in its WB or its take with the poison it was pushed with
  poison_t               entry_poison     [ENTRIES];
  logic                  take_check;
  logic    [ENTRIES-1:0] take_check_entry;
  poison_t               sent_expected;
  poison_t               take_expected;

  always_comb begin
    sent_expected = '0;
    take_expected = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (send_entry[e]) begin
        sent_expected = entry_poison[e];
      end
      if (take_check_entry[e]) begin
        take_expected = entry_poison[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (push_grant[b] && allocate_entry[e]) begin
          entry_poison[e] <= push_poison[b];
        end
      end
    end
    take_check       <= !rst && take_read;
    take_check_entry <= taken_entries;
  end

  wb_poison_kept :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid && wb_ready |-> wb_hdr.poison == sent_expected)
  else
    $error(
        "WB of %h left with poison %b, pushed with %b", wb_hdr.addr, wb_hdr.poison, sent_expected
    );

  take_poison_kept :
  assert property (@(posedge clk) disable iff (rst) take_check |-> take_poison == take_expected)
  else $error("taken line left with poison %b, pushed with %b", take_poison, take_expected);

  // Count snoops that took an unsent WB, for the top-level tests
  logic [31:0] unsent_takes;

  always_ff @(posedge clk) begin
    if (rst) unsent_takes <= '0;
    else unsent_takes <= unsent_takes + $unsigned($countones(held_take_valid & take_hit));
  end

  unsent_taken :
  cover property (@(posedge clk) disable iff (rst) (held_take_valid & take_hit) != '0);

`ifdef SP_COVER
  covergroup wb_buffer_events_cg @(posedge clk iff !rst);
    entries_full: coverpoint &entry_valid {bins hit = {1'b1};}
    reservation_refused: coverpoint (reserve_valid & ~reserve_allow) != '0 {bins hit = {1'b1};}
    snoop_takes_entry: coverpoint (held_take_valid & take_hit) != '0 {bins hit = {1'b1};}
  endgroup

  wb_buffer_events_cg wb_buffer_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_wb_buffer sp_wb_buffer_checker #(
    .SIZE(SIZE)
) u_sp_wb_buffer_checker (
    .clk               (clk),
    .rst               (rst),
    .push_valid        (push_valid),
    .push_grant        (push_grant),
    .push_selected_addr(push_selected_addr),
    .push_poison       (push_poison),
    .entry_valid       (entry_valid),
    .entry_addr        (entry_addr),
    .entry_bank        (entry_bank),
    .oldest_entry      (oldest_entry),
    .send_entry        (send_entry),
    .taken_entries     (taken_entries),
    .send_hold         (send_hold),
    .loaded            (loaded),
    .take_read         (take_read),
    .take_request      (take_request),
    .take_allow        (take_allow),
    .take_valid        (take_valid),
    .held_take_valid   (held_take_valid),
    .take_hit          (take_hit),
    .allocate_entry    (allocate_entry),
    .take_poison       (read_word.poison),
    .done_valid        (done_valid),
    .wb_valid          (wb_out.valid),
    .wb_ready          (wb_out.ready),
    .wb_hdr            (wb_out.hdr),
    .wb_data           (wb_out.data),
    .reserve_valid     (reserve_valid),
    .reserve_allow     (reserve_allow),
    .release_valid     (release_valid),
    .held_count        (held_count),
    .reserved_count    (reserved_count)
);
`endif
