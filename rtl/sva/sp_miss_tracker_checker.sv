// Miss tracker slice checker

module sp_miss_tracker_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,

    input tracker_t       [TRACKERS_PER_BANK-1:0] trackers,
    input tracker_mask_t                          tracker_complete,
    input tracker_mask_t                          snoop_block,
    input logic                                   pass_issue_valid,
    input tracker_index_t                         pass_issue_index,
    input logic                                   home_rsp_valid,
    input logic                                   data_claimed
);

  for (genvar t = 0; t < TRACKERS_PER_BANK; t++) begin : gen_tracker
    // A tracker finishes only after every reply, and with a held snoop only
    // after every acknowledgment too. It may finish in the decide stage of its
    // last pass, so the state that it leaves behind is checked.
    complete_clean :
    assert property (@(posedge clk) disable iff (rst)
        tracker_complete[t] |=> !trackers[t].busy && trackers[t].installed &&
        !trackers[t].pass_busy && (trackers[t].reply_pending == '0) &&
        ((trackers[t].ack_pending == '0) || !$past(
        snoop_block[t]
    )))
    else $error("tracker %0d completed early with replies or a held snoop open", t);

    // Merged readers only join read misses
    readers_of_reads :
    assert property (@(posedge clk) disable iff (rst) trackers[t].busy && !$onehot0(
        trackers[t].requesters
    ) |-> trackers[t].op == CORE_RD_SHARED)
    else $error("tracker %0d has several requesters for a unique request", t);

    owner_alone :
    assert property (@(posedge clk) disable iff (rst)
        trackers[t].busy && trackers[t].hit && trackers[t].dir.owner |->
        $onehot(
        trackers[t].dir.cores
    ))
    else $error("tracker %0d saved an owner with other core bits", t);
  end

  one_pass :
  assert property (@(posedge clk) disable iff (rst)
      pass_issue_valid |-> !trackers[pass_issue_index].pass_busy)
  else $error("second pass issued for tracker %0d", pass_issue_index);

  // Claimed Data stays at the input until the install pass takes it
  claim_held :
  assert property (@(posedge clk) disable iff (rst) data_claimed |-> home_rsp_valid)
  else $error("claimed Data left the input");

endmodule

`ifndef SYNTHESIS
bind sp_miss_tracker sp_miss_tracker_checker u_sp_miss_tracker_checker (
    .clk             (clk),
    .rst             (rst),
    .trackers        (trackers),
    .tracker_complete(tracker_complete),
    .snoop_block     (snoop_block),
    .pass_issue_valid(pass_issue_valid),
    .pass_issue_index(pass_issue_index),
    .home_rsp_valid  (home_rsp.valid),
    .data_claimed    (data_claimed)
);
`endif
