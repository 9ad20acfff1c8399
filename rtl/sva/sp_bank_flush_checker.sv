// Flush walker checker

module sp_bank_flush_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                       flush_req,
    input logic                       flush_busy,
    input logic      [WAY_GROUPS-1:0] group_sleep,
    input logic                       pass_request,
    input logic                       pass_issue,
    input logic                       pass_clear,
    input logic                       visit_valid,
    input way_mask_t                  walk_ways,
    input way_mask_t                  disabled_ways,
    input logic      [           1:0] in_flight
);

  function automatic way_mask_t asleep_ways(logic [WAY_GROUPS-1:0] groups);
    way_mask_t mask;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      mask[g*WAY_GROUP_WAYS+:WAY_GROUP_WAYS] = {WAY_GROUP_WAYS{groups[g]}};
    end
    return mask;
  endfunction

  busy_after_request :
  assert property (@(posedge clk) disable iff (rst) flush_req |=> flush_busy)
  else $error("flush_busy low after flush_req");

  issue_on_request :
  assert property (@(posedge clk) disable iff (rst) pass_issue |-> pass_request)
  else $error("walker pass issued without a request");

  passes_in_flight :
  assert property (@(posedge clk) disable iff (rst) visit_valid |-> (in_flight != '0))
  else $error("walker pass decided that was never issued");

  // A clear writes the tags of its groups, which must be awake
  clear_awake :
  assert property (@(posedge clk) disable iff (rst)
      pass_issue && pass_clear |-> (walk_ways & asleep_ways(
      group_sleep
  )) == '0)
  else $error("clear pass for a sleeping group");

  // A group may sleep only once it is out of service
  sleep_disabled :
  assert property (@(posedge clk) disable iff (rst) (asleep_ways(
      group_sleep
  ) & ~disabled_ways) == '0)
  else $error("group asleep while in service");

endmodule

`ifndef SYNTHESIS
bind sp_bank_flush sp_bank_flush_checker u_sp_bank_flush_checker (
    .clk          (clk),
    .rst          (rst),
    .flush_req    (flush_req),
    .flush_busy   (flush_busy),
    .group_sleep  (group_sleep),
    .pass_request (pass_request),
    .pass_issue   (pass_issue),
    .pass_clear   (pass_clear),
    .visit_valid  (visit_valid),
    .walk_ways    (walk_ways),
    .disabled_ways(disabled_ways),
    .in_flight    (in_flight)
);
`endif
