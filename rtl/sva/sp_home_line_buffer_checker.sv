// Home line buffer checker

module sp_home_line_buffer_checker
  import sp_home_pkg::*;
#(
    parameter int TRACKERS = 64
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          fill_valid,
    input logic                          fill_write,
    input tracker_index_t                fill_index,
    input logic                          request_valid,
    input logic                          request_in_ready,
    input logic                          response_valid,
    input logic                          response_held,
    input logic           [TRACKERS-1:0] pending,
    input logic                          read_valid,
    input tracker_index_t                read_index
);

  function automatic logic is_pending(logic [TRACKERS-1:0] lines, tracker_index_t index);
    for (int i = 0; i < TRACKERS; i++) begin
      if (index == TRACKER_BITS'(i)) begin
        return lines[i];
      end
    end
    return 1'b0;
  endfunction

  // Room for every line, which the ingress hold guarantees for I/O writes
  request_room :
  assert property (@(posedge clk) disable iff (rst) request_valid |-> request_in_ready)
  else $error("line buffer: I/O write line pushed while its queue is full");

  response_room :
  assert property (@(posedge clk) disable iff (rst) response_valid |-> !response_held)
  else $error("line buffer: response line pushed while one is held");

  // A line is read only after its own write, and memory data never lands behind a held line
  no_pending_read :
  assert property (@(posedge clk) disable iff (rst) read_valid |-> !is_pending(pending, read_index))
  else $error("line buffer: tracker %0d read before its line was written", read_index);

  no_fill_behind_pending :
  assert property (@(posedge clk) disable iff (rst) fill_valid && fill_write |-> !is_pending(
      pending, fill_index
  ))
  else $error("line buffer: memory data for tracker %0d ahead of a held line", fill_index);

endmodule

`ifndef SYNTHESIS
bind sp_home_line_buffer sp_home_line_buffer_checker #(
    .TRACKERS(TRACKERS)
) u_sp_home_line_buffer_checker (.*);
`endif
