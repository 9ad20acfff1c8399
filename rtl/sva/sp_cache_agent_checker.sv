// Cache agent checker

module sp_cache_agent_checker
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter int VICTIM_DEPTH = 4,
    localparam int BANKS = cfg_banks(SIZE),
    localparam int TRACKERS = cfg_trackers(SIZE)
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         rst_always_on,
    input logic       [    BANKS-1:0]                   request_grant,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input msg_hdr_t                                     req_hdr,
    // Answer taken, read by the cover groups
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                         rsp_in_valid,
    input logic                                         rsp_in_ready,
    input msg_hdr_t                                     rsp_in_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [    BANKS-1:0]                   bank_rsp_valid,
    input logic       [    BANKS-1:0]                   bank_rsp_ready,
    input msg_hdr_t   [    BANKS-1:0]                   bank_rsp_hdr,
    input logic                                         wb_in_ready,
    input logic                                         snoop_rsp_in_ready,
    input logic                                         rsp_out_valid,
    input logic                                         rsp_out_ready,
    input msg_hdr_t                                     rsp_out_hdr,
    input line_data_t                                   rsp_out_data,
    input logic                                         stream_push,
    input poison_t                                      stream_in_poison,
    input logic       [          1:0]                   stream_count,
    input logic       [NUM_NODES-1:0][VICTIM_DEPTH-1:0] queue_slot_valid,
    input logic       [          1:0]                   request_fifo_count,
    input logic                                         wb_accept,
    input node_id_t                                     wb_home,
    input wb_count_t  [NUM_NODES-1:0]                   wb_sent,
    input logic       [ TRACKERS-1:0]                   pending,
    input node_id_t                                     pending_home      [TRACKERS],
    input wb_count_t                                    pending_count     [TRACKERS]
);

  // Nothing moves while the logic behind a port is in reset
  quiet_in_reset :
  assert property (@(posedge clk) rst |-> request_grant == '0 && !req_valid && !rsp_in_ready)
  else $error("cache agent request or response port active in reset");

  quiet_in_always_on_reset :
  assert property (@(posedge clk)
      rst_always_on |-> !wb_in_ready && !snoop_rsp_in_ready && !rsp_out_valid)
  else $error("cache agent response stream active in reset");

  // Outputs hold until taken
  req_stable :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && !req_ready |=> req_valid && $stable(
      req_hdr
  ))
  else $error("cache agent request changed while waiting");

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    bank_rsp_stable :
    assert property (@(posedge clk) disable iff (rst)
        bank_rsp_valid[b] && !bank_rsp_ready[b] |=> bank_rsp_valid[b] && $stable(
        bank_rsp_hdr[b]
    ))
    else $error("cache agent response to bank %0d changed while waiting", b);
  end

  rsp_out_stable :
  assert property (@(posedge clk) disable iff (rst_always_on)
      rsp_out_valid && !rsp_out_ready |=> rsp_out_valid && $stable(
      rsp_out_hdr
  ) && $stable(
      rsp_out_data
  ))
  else $error("cache agent response stream changed while waiting");

  request_valid_when_held :
  assert property (@(posedge clk) disable iff (rst) req_valid == (request_fifo_count != '0))
  else $error("cache agent request valid disagrees with its queue count");

  stream_valid_when_held :
  assert property (@(posedge clk) disable iff (rst_always_on) rsp_out_valid == (stream_count != '0))
  else $error("cache agent response stream valid disagrees with its count");

  // Victim slots never name the requested line or one line twice
  victims_distinct :
  assert property (@(posedge clk) disable iff (rst)
      req_valid |->
      !(req_hdr.victim0.valid && req_hdr.victim0.addr == req_hdr.addr) &&
      !(req_hdr.victim1.valid && req_hdr.victim1.addr == req_hdr.addr) &&
      !(req_hdr.victim0.valid && req_hdr.victim1.valid &&
        req_hdr.victim0.addr == req_hdr.victim1.addr))
  else $error("cache agent request %h carries a repeated victim", req_hdr.addr);

  // Victim queues stay packed toward the oldest slot
  for (genvar h = 0; h < NUM_NODES; h++) begin : gen_home
    queue_packed :
    assert property (@(posedge clk) disable iff (rst)
        ((queue_slot_valid[h] + 1'b1) & queue_slot_valid[h]) == '0)
    else $error("victim queue %0d has a hole: %b", h, queue_slot_valid[h]);
  end

  // WBs and snoop answers leave the stream with the poison they came in with
  poison_t stream_poison[$];

  always @(posedge clk) begin
    if (rst_always_on) begin
      stream_poison.delete();
    end else begin
      if (rsp_out_valid && rsp_out_ready && stream_poison.size() != 0) begin
        stream_poison_kept :
        assert (rsp_out_hdr.poison == stream_poison[0])
        else
          $error(
              "%s of %h left with poison %b, came in with %b",
              rsp_out_hdr.msg_type.name(),
              rsp_out_hdr.addr,
              rsp_out_hdr.poison,
              stream_poison[0]
          );
        void'(stream_poison.pop_front());
      end
      if (stream_push) begin
        stream_poison.push_back(stream_in_poison);
      end
    end
  end

  // A WB never leads an unanswered request to its home by 128 or more
  localparam wb_count_t WINDOW_LIMIT = wb_count_t'((1 << (WB_COUNT_BITS - 1)) - 1);

  logic window_exceeded;

  always_comb begin
    window_exceeded = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (wb_accept && pending[t] && pending_home[t] == wb_home &&
          (wb_sent[wb_home] + 1'b1 - pending_count[t]) > WINDOW_LIMIT) begin
        window_exceeded = 1'b1;
      end
    end
  end

  wb_window :
  assert property (@(posedge clk) disable iff (rst || rst_always_on) !window_exceeded)
  else $error("WB to home %0d taken 128 or more ahead of an unanswered request", wb_home);

  // WBs to one home leave numbered one after another
  wb_count_t [NUM_NODES-1:0] last_number;
  logic      [NUM_NODES-1:0] number_seen;

  always @(posedge clk) begin
    if (rst_always_on) begin
      last_number <= '0;
      number_seen <= '0;
    end else if (rsp_out_valid && rsp_out_ready && rsp_out_hdr.msg_type == MSG_WB) begin
      wb_numbered :
      assert (!number_seen[rsp_out_hdr.dst_node] ||
              rsp_out_hdr.wb_count == last_number[rsp_out_hdr.dst_node] + 1'b1)
      else
        $error(
            "WB to home %0d numbered %0d after %0d",
            rsp_out_hdr.dst_node,
            rsp_out_hdr.wb_count,
            last_number[rsp_out_hdr.dst_node]
        );
      last_number[rsp_out_hdr.dst_node] <= rsp_out_hdr.wb_count;
      number_seen[rsp_out_hdr.dst_node] <= 1'b1;
    end
  end

`ifdef SP_COVER
  logic request_sent;
  logic answer_taken;

  assign request_sent = req_valid && req_ready;
  assign answer_taken = rsp_in_valid && rsp_in_ready;

  // Requester rows, by the message the cache agent sends or takes
  covergroup agent_rows_cg @(posedge clk iff !rst);
    t1_t2_t3_first_send: coverpoint req_hdr.msg_type iff (request_sent && req_hdr.retry_count == '0) {
      bins t1_read_shared = {MSG_RD_SHARED};
      bins t2_read_unique = {MSG_RD_UNIQUE};
      bins t3_upgrade = {MSG_UPGRADE};
    }
    t9_resend: coverpoint req_hdr.msg_type iff (request_sent && req_hdr.retry_count != '0) {
      bins read_shared = {MSG_RD_SHARED};
      bins read_unique = {MSG_RD_UNIQUE};
      bins upgrade = {MSG_UPGRADE};
    }
    t9_reserved_resend: coverpoint request_sent && req_hdr.reserved {bins hit = {1'b1};}
    answer: coverpoint rsp_in_hdr.msg_type iff (answer_taken) {
      bins t4_data = {MSG_DATA};
      bins t5_grant_e = {MSG_GRANT_E};
      bins t6_retry = {MSG_RETRY};
    }
    t8_failed: coverpoint answer_taken && rsp_in_hdr.msg_type == MSG_COMP && rsp_in_hdr.error {
      bins hit = {1'b1};
    }
    t4_granted: coverpoint rsp_in_hdr.state iff (answer_taken && rsp_in_hdr.msg_type == MSG_DATA) {
      bins shared = {STATE_S};
      bins exclusive = {STATE_E};
      bins modified = {STATE_M};
    }
  endgroup

  agent_rows_cg agent_rows = new();
`endif

`ifdef SP_COVER
  logic victim_queue_full;

  always_comb begin
    victim_queue_full = 1'b0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (&queue_slot_valid[n]) victim_queue_full = 1'b1;
    end
  end

  covergroup agent_queues_cg @(posedge clk iff !rst);
    victim_queue_full: coverpoint victim_queue_full {bins hit = {1'b1};}
    request_queue_full: coverpoint request_fifo_count == 2'd2 {bins hit = {1'b1};}
  endgroup

  agent_queues_cg agent_queues = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_cache_agent sp_cache_agent_checker #(
    .SIZE        (SIZE),
    .VICTIM_DEPTH(VICTIM_DEPTH)
) u_sp_cache_agent_checker (
    .clk               (clk),
    .rst               (rst),
    .rst_always_on     (rst_always_on),
    .request_grant     (request_grant),
    .req_valid         (req_out.valid),
    .req_ready         (req_out.ready),
    .req_hdr           (req_out.hdr),
    .rsp_in_valid      (rsp_in.valid),
    .rsp_in_ready      (rsp_in.ready),
    .rsp_in_hdr        (rsp_in.hdr),
    .bank_rsp_valid    (answer_valid),
    .bank_rsp_ready    (bank_rsp_ready),
    .bank_rsp_hdr      (bank_rsp_hdr),
    .wb_in_ready       (wb_in.ready),
    .snoop_rsp_in_ready(snoop_rsp_in.ready),
    .rsp_out_valid     (rsp_out.valid),
    .rsp_out_ready     (rsp_out.ready),
    .rsp_out_hdr       (rsp_out.hdr),
    .rsp_out_data      (rsp_out.data),
    .stream_push       (stream_push),
    .stream_in_poison  (wb_accept ? wb_in.hdr.poison : snoop_rsp_in.hdr.poison),
    .stream_count      (stream_count),
    .queue_slot_valid  (queue_slot_valid),
    .request_fifo_count(request_fifo_count),
    .wb_accept         (wb_accept),
    .wb_home           (wb_home),
    .wb_sent           (wb_sent),
    .pending           (u_window.pending),
    .pending_home      (u_window.pending_home),
    .pending_count     (u_window.pending_count)
);
`endif
