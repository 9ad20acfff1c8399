// Snoop responder checker

module sp_snoop_responder_checker
  import sp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic respond,

    input logic       snoop_in_valid,
    input logic       snoop_in_ready,
    input msg_type_e  snoop_in_type,
    input line_addr_t snoop_in_addr,
    input logic       handler_valid,
    input logic       answer_valid,
    input state_e     answer_state,
    input logic       answer_has_data,
    input logic       snoop_rsp_valid,
    input logic       snoop_rsp_ready,
    input msg_hdr_t   snoop_rsp_hdr,

    input err_report_t err
);

  logic own_taken;
  logic is_snoop;

  assign own_taken = snoop_in_valid && snoop_in_ready && respond;
  assign is_snoop  = snoop_in_type inside {MSG_SNP_SHARED, MSG_SNP_INV};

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

  // Every other message taken while responding is reported once, with its line
  protocol_reported :
  assert property (@(posedge clk) disable iff (rst)
      own_taken && !is_snoop |-> err.valid && (err.kind == ERR_PROTOCOL) &&
      (err.addr == snoop_in_addr) && (err.more == '0))
  else $error("message other than a snoop taken without a protocol error");

  report_only_when_taken :
  assert property (@(posedge clk) err.valid |-> !rst && own_taken && !is_snoop)
  else $error("protocol error reported with no message dropped");

  dropped_unanswered :
  assert property (@(posedge clk) disable iff (rst) own_taken && !is_snoop |=> !answer_valid)
  else $error("responder answered a message that is not a snoop");

  // Count the snoops that the responder answers itself, for the top-level tests
  logic [31:0] own_answers;

  always_ff @(posedge clk) begin
    if (rst) own_answers <= '0;
    else if (own_taken && is_snoop) own_answers <= own_answers + 32'd1;
  end

  own_answer :
  cover property (@(posedge clk) disable iff (rst) own_taken && is_snoop);

  own_protocol_error :
  cover property (@(posedge clk) disable iff (rst) own_taken && !is_snoop);

endmodule

`ifndef SYNTHESIS
bind sp_snoop_responder sp_snoop_responder_checker u_sp_snoop_responder_checker (
    .clk            (clk),
    .rst            (rst),
    .respond        (respond),
    .snoop_in_valid (snoop_in.valid),
    .snoop_in_ready (snoop_in.ready),
    .snoop_in_type  (snoop_in.hdr.msg_type),
    .snoop_in_addr  (snoop_in.hdr.addr),
    .handler_valid  (handler_snoop.valid),
    .answer_valid   (answer_valid),
    .answer_state   (answer_hdr.state),
    .answer_has_data(answer_hdr.has_data),
    .snoop_rsp_valid(snoop_rsp.valid),
    .snoop_rsp_ready(snoop_rsp.ready),
    .snoop_rsp_hdr  (snoop_rsp.hdr),
    .err            (err)
);
`endif
