// Snoop responder checker

module sp_snoop_responder_checker
  import sp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic respond,

    input logic     snoop_in_valid,
    input logic     snoop_in_ready,
    input logic     handler_valid,
    input logic     answer_valid,
    input state_e   answer_state,
    input logic     answer_has_data,
    input logic     snoop_rsp_valid,
    input logic     snoop_rsp_ready,
    input msg_hdr_t snoop_rsp_hdr
);

  closed_in_reset :
  assert property (@(posedge clk) rst |-> !snoop_in_ready && !snoop_rsp_valid)
  else $error("snoop port active during reset");

  // The handler sees no snoop while the cache cannot look it up
  handler_closed :
  assert property (@(posedge clk) disable iff (rst) respond |-> !handler_valid)
  else $error("snoop passed to a cache that cannot answer");

  answer_empty :
  assert property (@(posedge clk) disable iff (rst)
      answer_valid |-> (answer_state == STATE_I) && !answer_has_data)
  else $error("responder answer is not SnpRsp I without data");

  rsp_stable :
  assert property (@(posedge clk) disable iff (rst)
      snoop_rsp_valid && !snoop_rsp_ready |=> snoop_rsp_valid && $stable(
      snoop_rsp_hdr
  ))
  else $error("snoop answer changed before it was taken");

  // Count the snoops that the responder answers itself, for the top-level tests
  logic [31:0] own_answers;

  always_ff @(posedge clk) begin
    if (rst) own_answers <= '0;
    else if (snoop_in_valid && snoop_in_ready && respond) own_answers <= own_answers + 32'd1;
  end

  own_answer :
  cover property (@(posedge clk) disable iff (rst) snoop_in_valid && snoop_in_ready && respond);

endmodule

`ifndef SYNTHESIS
bind sp_snoop_responder sp_snoop_responder_checker u_sp_snoop_responder_checker (
    .clk            (clk),
    .rst            (rst),
    .respond        (respond),
    .snoop_in_valid (snoop_in.valid),
    .snoop_in_ready (snoop_in.ready),
    .handler_valid  (handler_snoop.valid),
    .answer_valid   (answer_valid),
    .answer_state   (answer_hdr.state),
    .answer_has_data(answer_hdr.has_data),
    .snoop_rsp_valid(snoop_rsp.valid),
    .snoop_rsp_ready(snoop_rsp.ready),
    .snoop_rsp_hdr  (snoop_rsp.hdr)
);
`endif
