// Bank response queue checker

module sp_bank_rsp_queue_checker
  import sp_bank_pkg::*;
#(
    localparam int COUNT_BITS = $clog2(RSP_QUEUE_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  enqueue,
    input logic                  pop,
    input logic [COUNT_BITS-1:0] count
);

  // The decide stage reserves a place for every line it starts
  no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      enqueue && !pop |-> count < COUNT_BITS'(RSP_QUEUE_DEPTH))
  else $error("bank response queue overflow");

  bounded :
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_BITS'(RSP_QUEUE_DEPTH))
  else $error("bank response queue count out of range");

`ifdef SP_COVER
  covergroup bank_rsp_queue_events_cg @(posedge clk iff !rst);
    response_queue_full: coverpoint count == COUNT_BITS'(RSP_QUEUE_DEPTH) {bins hit = {1'b1};}
  endgroup

  bank_rsp_queue_events_cg bank_rsp_queue_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_bank_rsp_queue sp_bank_rsp_queue_checker u_sp_bank_rsp_queue_checker (
    .clk    (clk),
    .rst    (rst),
    .enqueue(enqueue),
    .pop    (pop),
    .count  (count)
);
`endif
