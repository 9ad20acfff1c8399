// Always-on snoop responder

module sp_snoop_responder
  import sp_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,

    // The cache domain cannot answer while it is reset, initialized or off
    input logic cache_reset,
    input logic cache_ready,
    input logic cache_off,

    sp_msg_if.sink   snoop_in,
    sp_msg_if.source handler_snoop,
    sp_msg_if.sink   handler_rsp,
    sp_msg_if.source snoop_rsp,

    output err_report_t err
);

  logic     respond;
  logic     taken;
  logic     snoop_type;
  logic     answer_valid;
  msg_hdr_t answer_hdr;
  logic     answer_load;
  logic     answer_sent;
  logic     own_selected;
  logic     handler_held;

  assign respond = cache_reset || !cache_ready || cache_off;

  // Pass snoops to the handler while the cache can answer them
  assign handler_snoop.valid = !rst && !respond && snoop_in.valid;
  assign handler_snoop.hdr = snoop_in.hdr;
  assign handler_snoop.data = snoop_in.data;

  assign snoop_in.ready = !rst && (respond ? !answer_valid : handler_snoop.ready);
  assign taken = respond && snoop_in.valid && snoop_in.ready;
  assign snoop_type = (snoop_in.hdr.msg_type == MSG_SNP_SHARED) ||
      (snoop_in.hdr.msg_type == MSG_SNP_INV);
  assign answer_load = taken && snoop_type;

  // Drop any other message unanswered as a protocol error. While the handler
  // has the port, the bank reports it instead.
  always_comb begin
    err = '0;
    if (taken && !snoop_type) err = err_report(ERR_PROTOCOL, snoop_in.hdr.addr);
  end

  // Answer I for a cache that holds nothing
  always_ff @(posedge clk) begin
    if (rst) begin
      answer_valid <= 1'b0;
    end else if (answer_load) begin
      answer_valid <= 1'b1;
    end else if (answer_sent) begin
      answer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_load) begin
      answer_hdr          <= '0;
      answer_hdr.msg_type <= MSG_SNP_RSP;
      answer_hdr.src_node <= node_id;
      answer_hdr.dst_node <= snoop_in.hdr.src_node;
      answer_hdr.home_txn <= snoop_in.hdr.home_txn;
      answer_hdr.addr     <= snoop_in.hdr.addr;
      answer_hdr.state    <= STATE_I;
    end
  end

  // Own answers go ahead of the handler's, except that a handler answer already
  // offered and refused stays on the port until it is taken
  always_ff @(posedge clk) begin
    if (rst) handler_held <= 1'b0;
    else handler_held <= !own_selected && handler_rsp.valid && !snoop_rsp.ready;
  end

  assign own_selected      = answer_valid && !(handler_held && handler_rsp.valid);
  assign answer_sent       = own_selected && snoop_rsp.ready;
  assign snoop_rsp.valid   = !rst && (answer_valid || handler_rsp.valid);
  assign snoop_rsp.hdr     = own_selected ? answer_hdr : handler_rsp.hdr;
  assign snoop_rsp.data    = own_selected ? '0 : handler_rsp.data;
  assign handler_rsp.ready = !rst && !own_selected && snoop_rsp.ready;

endmodule
