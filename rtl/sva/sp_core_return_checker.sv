// Core port return buffer checker

module sp_core_return_checker
  import sp_pkg::*;
#(
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  take_valid,
    input logic                  take_room,
    input logic                  local_request,
    input logic                  local_valid,
    input logic                  push,
    input logic                  pop,
    input logic [COUNT_BITS-1:0] count
);

  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  no_overflow :
  assert property (@(posedge clk) disable iff (rst) push |-> count != FULL_COUNT || pop)
  else $error("return buffer overflow");

  count_in_range :
  assert property (@(posedge clk) disable iff (rst) count <= FULL_COUNT)
  else $error("return buffer count %0d over depth %0d", count, DEPTH);

  take_with_room :
  assert property (@(posedge clk) disable iff (rst) take_valid |-> $past(take_room))
  else $error("line taken without room");

  one_write :
  assert property (@(posedge clk) disable iff (rst) !(take_valid && local_valid))
  else $error("crossbar line and error completion in one cycle");

  local_requested :
  assert property (@(posedge clk) disable iff (rst) local_valid |-> local_request)
  else $error("error completion written without a request");

`ifdef SP_COVER
  covergroup core_return_events_cg @(posedge clk iff !rst);
    return_buffer_full: coverpoint count == COUNT_BITS'(DEPTH) {bins hit = {1'b1};}
  endgroup

  core_return_events_cg core_return_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_core_return sp_core_return_checker #(.DEPTH(DEPTH)) u_sp_core_return_checker (.*);
`endif
