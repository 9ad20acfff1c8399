// Ring output priority checker

module sp_output_formal_checker
  import sp_pkg::*;
#(
    parameter int INJECT_BOUND = 33,
    localparam int AGE_BITS = $clog2(INJECT_BOUND + 2)
) (
    input logic clk,
    input logic rst,

    // Headers picked this cycle, by source and class
    input logic [NUM_CLASSES-1:0] pass_header,
    input logic [NUM_CLASSES-1:0] inject_header,
    input logic                   pick_pass,
    input logic                   pick_inject,
    input logic                   sending,

    // Messages that may go, and injections that waited
    input logic [NUM_CLASSES-1:0] pass_may_go,
    input logic [NUM_CLASSES-1:0] waited_may_go,
    input logic [NUM_CLASSES-1:0] inject_may_go,
    input logic [NUM_CLASSES-1:0] patient,
    input logic [NUM_CLASSES-1:0] pass_waiting,

    // Waits of the queue heads
    input logic                                 link_was_down,
    input logic [NUM_CLASSES-1:0][AGE_BITS-1:0] head_age
);

  ring_first :
  assert property (@(posedge clk) disable iff (rst)
      (inject_header != '0) |-> (waited_may_go != '0) || (pass_may_go == '0))
  else $error("injection picked ahead of a passing message");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    queued_first :
    assert property (@(posedge clk) disable iff (rst)
        inject_header[c] && !patient[c] |-> !pass_waiting[c])
    else $error("class %0d injection picked while a passing message is queued", c);

    waited_holds_pass :
    assert property (@(posedge clk) disable iff (rst) pass_header[c] |-> !patient[c])
    else $error("class %0d passing message picked ahead of a waited injection", c);

    inject_bound :
    assert property (@(posedge clk) disable iff (rst || link_was_down)
        head_age[c] <= AGE_BITS'(INJECT_BOUND))
    else $error("class %0d injection waited %0d cycles", c, head_age[c]);
  end

  no_idle_boundary :
  assert property (@(posedge clk) disable iff (rst)
      !sending && ((pass_may_go | waited_may_go | inject_may_go) != '0) |->
      pick_pass || pick_inject)
  else $error("output idle at a boundary with a message that may go");

endmodule

bind sp_output_formal sp_output_formal_checker #(
    .INJECT_BOUND(INJECT_BOUND)
) u_sp_output_formal_checker (
    .clk          (clk),
    .rst          (rst),
    .pass_header  (pass_header),
    .inject_header(inject_header),
    .pick_pass    (pick_pass),
    .pick_inject  (pick_inject),
    .sending      (sending),
    .pass_may_go  (pass_may_go),
    .waited_may_go(waited_may_go),
    .inject_may_go(inject_may_go),
    .patient      (patient),
    .pass_waiting (pass_waiting),
    .link_was_down(link_was_down),
    .head_age     (head_age)
);
