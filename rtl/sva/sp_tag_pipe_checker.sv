// Tag pipeline checker

module sp_tag_pipe_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,

    input pipe_op_t op_r,
    input pipe_op_t op_c,
    input pipe_op_t op_d,

    input way_mask_t match_ways,


    input tracker_mask_t                          tracker_busy,
    input line_addr_t     [TRACKERS_PER_BANK-1:0] tracker_addr,
    input way_t           [TRACKERS_PER_BANK-1:0] tracker_way,
    input logic                                   alloc_valid,
    input tracker_index_t                         alloc_index,
    input logic                                   merge_valid,
    input tracker_index_t                         merge_index,
    input tracker_mask_t                          tracker_mergeable,

    input logic                   queue_insert_valid,
    input logic [CQ_INDEX_BITS:0] queue_free_count,

    input logic victim_reserve,
    input logic victim_free,

    input logic                             writeback_match,
    input logic       [FULL_WB_ENTRIES-1:0] wb_entry_valid,
    input line_addr_t [FULL_WB_ENTRIES-1:0] wb_entry_addr,
    input logic       [                1:0] victim_hold_valid,
    input line_addr_t [                1:0] victim_hold_addr,

    input logic walk_valid,

    input logic finish_pass,
    input logic snoop_room
);

  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);

  // Only the kind and line of each operation are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_set(pipe_op_t first, pipe_op_t second);
    return first.valid && second.valid && (first.kind != PASS_REPLY) &&
        (second.kind != PASS_REPLY) &&
        (first.addr[BANK_BITS+:SET_BITS] == second.addr[BANK_BITS+:SET_BITS]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operations on one set never overlap between read and decide
  set_order :
  assert property (@(posedge clk) disable iff (rst) !same_set(
      op_r, op_c
  ) && !same_set(
      op_r, op_d
  ) && !same_set(
      op_c, op_d
  ))
  else $error("two operations on one set between read and decide");

  one_hit :
  assert property (@(posedge clk) disable iff (rst)
      op_c.valid && (op_c.kind == PASS_LOOKUP) |-> $onehot0(
      match_ways
  ))
  else $error("line hits in two ways");

  nothing_during_walk :
  assert property (@(posedge clk) disable iff (rst) walk_valid |-> !op_r.valid)
  else $error("operation issued while the walker runs");

  // Trackers
  alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !tracker_busy[alloc_index])
  else $error("tracker %0d allocated while busy", alloc_index);

  // A merge follows the compare stage's view, because a failed request may
  // close the tracker in between and still answers the merged reader
  tracker_mask_t mergeable_seen;

  always_ff @(posedge clk) begin
    mergeable_seen <= tracker_mergeable;
  end

  merge_open :
  assert property (@(posedge clk) disable iff (rst) merge_valid |-> mergeable_seen[merge_index])
  else $error("read merged into tracker %0d that takes no merges", merge_index);

  for (genvar i = 0; i < TRACKERS_PER_BANK; i++) begin : gen_first
    for (genvar j = i + 1; j < TRACKERS_PER_BANK; j++) begin : gen_second
      distinct_ways :
      assert property (@(posedge clk) disable iff (rst)
          tracker_busy[i] && tracker_busy[j] |->
          (tracker_addr[i] != tracker_addr[j]) &&
          ((tracker_addr[i][BANK_BITS+:SET_BITS] != tracker_addr[j][BANK_BITS+:SET_BITS]) ||
           (tracker_way[i] != tracker_way[j])))
      else $error("trackers %0d and %0d hold one line or one way", i, j);
    end
  end

  // Reserved room
  queue_room :
  assert property (@(posedge clk) disable iff (rst) queue_insert_valid |-> queue_free_count != '0)
  else $error("conflict queue insert while full");

  victim_room :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_free)
  else $error("victim register reserved while taken");

  // The answer slot kept for the snoop worker is still free when its finish pass decides
  finish_room :
  assert property (@(posedge clk) disable iff (rst) finish_pass |-> snoop_room)
  else $error("snoop finish pass found no answer slot");

  // The writeback match registered in the compare stage agrees with the entries and the victim
  // register as they stand in the decide stage
  logic writeback_now;

  always_comb begin
    writeback_now = 1'b0;
    for (int e = 0; e < FULL_WB_ENTRIES; e++) begin
      if (wb_entry_valid[e] && (wb_entry_addr[e] == op_d.addr)) begin
        writeback_now = 1'b1;
      end
    end
    for (int h = 0; h < 2; h++) begin
      if (victim_hold_valid[h] && (victim_hold_addr[h] == op_d.addr)) begin
        writeback_now = 1'b1;
      end
    end
  end

  writeback_early :
  assert property (@(posedge clk) disable iff (rst) op_d.valid |-> writeback_match == writeback_now)
  else $error("registered writeback match differs from the entries");

endmodule

`ifndef SYNTHESIS
bind sp_tag_pipe sp_tag_pipe_checker #(
    .SIZE(SIZE)
) u_sp_tag_pipe_checker (
    .clk               (clk),
    .rst               (rst),
    .op_r              (op_r),
    .op_c              (op_c),
    .op_d              (op_d),
    .match_ways        (u_compare.match_ways),
    .tracker_busy      (tracker_busy),
    .tracker_addr      (tracker_addr),
    .tracker_way       (tracker_way),
    .alloc_valid       (alloc_valid),
    .alloc_index       (alloc_index),
    .merge_valid       (merge_valid),
    .merge_index       (merge_index),
    .tracker_mergeable (tracker_mergeable),
    .queue_insert_valid(queue_insert_valid),
    .queue_free_count  (queue_free_count),
    .victim_reserve    (victim_reserve),
    .victim_free       (victim_free),
    .writeback_match   (writeback_match),
    .wb_entry_valid    (wb_entry_valid),
    .wb_entry_addr     (wb_entry_addr),
    .victim_hold_valid (victim_hold_valid),
    .victim_hold_addr  (victim_hold_addr),
    .walk_valid        (walk_valid),
    .finish_pass       (is_finish),
    .snoop_room        (snoop_room)
);
`endif
