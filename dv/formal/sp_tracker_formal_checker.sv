// Miss tracker match checker

module sp_tracker_formal_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic           duplicate_line,
    input logic           alloc_valid,
    input tracker_index_t alloc_index,
    input tracker_mask_t  tracker_busy,
    input tracker_mask_t  holds_alloc,
    input logic           compare_lookup,
    input tracker_mask_t  compare_match,
    input tracker_mask_t  holds_compare,
    input logic           decide_lookup,
    input tracker_mask_t  decide_match,
    input tracker_mask_t  holds_decide,
    input logic           merge_valid,
    input tracker_index_t merge_index,
    input logic           merge_holds,
    input logic           open_installed,
    input tracker_mask_t  entry_write,
    input tracker_mask_t  entry_change,
    input logic           array_stray
);

  // One busy tracker per line
  tracker_unique :
  assert property (@(posedge clk) disable iff (rst) !duplicate_line)
  else $error("two busy trackers hold one line");

  alloc_fresh :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> !tracker_busy[alloc_index] && (holds_alloc == '0))
  else $error("tracker %0d allocated while busy or for a line already held", alloc_index);

  // Match vectors
  compare_exact :
  assert property (@(posedge clk) disable iff (rst)
      compare_lookup |-> compare_match == holds_compare)
  else $error("compare match %h, trackers holding the line %h", compare_match, holds_compare);

  decide_current :
  assert property (@(posedge clk) disable iff (rst)
      decide_lookup |-> (holds_decide & ~decide_match) == '0)
  else $error("decide stage misses trackers %h that hold its line", holds_decide & ~decide_match);

  // Merges
  merge_into_match :
  assert property (@(posedge clk) disable iff (rst) merge_valid |-> merge_holds && !alloc_valid)
  else $error("merge into tracker %0d, which does not hold the line", merge_index);

  open_not_installed :
  assert property (@(posedge clk) disable iff (rst) !open_installed)
  else $error("a tracker takes merges after installing its line");

  // Entry clock gates
  entry_gate :
  assert property (@(posedge clk) disable iff (rst) (entry_change & ~entry_write) == '0)
  else $error("trackers %h change with their clock gate closed", entry_change & ~entry_write);

  // The proofs assume this of the tag array, and here the real array must show it
  array_in_own_way :
  assert property (@(posedge clk) disable iff (rst) !array_stray)
  else $error("tag array holds a busy tracker's line outside the tracker's way");

endmodule

bind sp_tracker_formal sp_tracker_formal_checker u_sp_tracker_formal_checker (
    .clk           (clk),
    .rst           (rst),
    .duplicate_line(duplicate_line),
    .alloc_valid   (alloc_valid),
    .alloc_index   (alloc_index),
    .tracker_busy  (tracker_busy),
    .holds_alloc   (holds_alloc),
    .compare_lookup(compare_lookup),
    .compare_match (compare_match),
    .holds_compare (holds_compare),
    .decide_lookup (decide_lookup),
    .decide_match  (decide_match),
    .holds_decide  (holds_decide),
    .merge_valid   (merge_valid),
    .merge_index   (merge_index),
    .merge_holds   (merge_holds),
    .open_installed(open_installed),
    .entry_write   (entry_write),
    .entry_change  (entry_change),
    .array_stray   (array_stray)
);
