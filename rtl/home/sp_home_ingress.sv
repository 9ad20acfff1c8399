// Home request ingress and pipeline entry

module sp_home_ingress
  import sp_pkg::*;
  import sp_home_pkg::*;
#(
    parameter bit    RING_EN = 1'b1,
    parameter size_e SIZE    = SIZE_FULL
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,
    input logic     ready,
    input logic     ready_next,

    // Requests from the router, whose header holds fields of other messages too
    input  logic       req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_hdr_t   req_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_data_t req_data,
    output logic       req_ready,

    // Room for every Retry the pipeline may still send
    input answer_count_t answer_count,

    // Ops ahead in the pipeline, seen by kind and line
    /* verilator lint_off UNUSEDSIGNAL */
    input home_op_t s1,
    input home_op_t s2,
    input home_op_t s3,
    /* verilator lint_on UNUSEDSIGNAL */

    // Writeback slot and completion ops
    input  logic           slot_valid,
    input  slot_index_t    slot_index,
    input  line_addr_t     slot_addr,
    input  node_id_t       slot_node,
    output logic           slot_take,
    input  logic           complete_valid,
    input  tracker_index_t complete_index,
    input  line_addr_t     complete_addr,
    output logic           complete_take,

    // A writeback held back by an op for its line
    input logic wb_waiting,

    output home_op_t   issue,
    output line_data_t issue_data,

    output logic       drop_valid,
    output line_addr_t drop_addr,

    output logic busy
);

  typedef struct packed {
    line_addr_t addr;
    node_id_t   node;
    home_req_t  req;
    victim_t    victim0;
    victim_t    victim1;
  } ingress_t;

  typedef struct packed {
    ingress_t   request;
    line_data_t data;
  } queued_t;

  ingress_t         held;
  line_data_t       held_data;
  logic             held_valid;
  logic             legal;
  logic             accept;
  logic             is_request;
  logic             push;
  logic             pop;
  logic             victim0_done;
  logic             victim1_done;
  queued_t          queue_in;
  logic       [1:0] queue_count;
  logic       [1:0] queue_count_next;
  logic             ready_q;

  // Requests each agent may send
  always_comb begin
    if (req_hdr.requester.io) begin
      legal = (req_hdr.msg_type == MSG_RD_ONCE) || (req_hdr.msg_type == MSG_WR_FULL) ||
          (req_hdr.msg_type == MSG_WR_PTL);
    end else begin
      legal = (req_hdr.msg_type == MSG_RD_SHARED) || (req_hdr.msg_type == MSG_RD_UNIQUE) ||
          (req_hdr.msg_type == MSG_UPGRADE);
    end
  end

  assign is_request = msg_class(req_hdr.msg_type) == CLASS_REQ;

  // A victim of another home or of the standalone build is ignored
  function automatic logic own_victim(victim_t victim, node_id_t home);
    return RING_EN && victim.valid && (home_of(victim.addr) == home);
  endfunction

  // Stall behind an op of the same set, or the read of a bank the op two ahead writes
  function automatic logic stalled(line_addr_t addr);
    filter_set_t set;
    set = filter_set(addr, SIZE);
    return (s1.valid && filter_set(
        s1.addr, SIZE
    ) == set) || (s2.valid && filter_set(
        s2.addr, SIZE
    ) == set) || (s3.valid && (filter_bank(
        filter_set(s3.addr, SIZE)
    ) == filter_bank(
        set
    )));
  endfunction

  // Next op of the held request: victims, then the request itself
  home_op_t held_op;
  logic     held_is_request;

  always_comb begin
    held_op = '0;
    held_op.valid = held_valid;
    held_op.node = held.node;
    held_op.req = held.req;
    held_is_request = 1'b0;
    if (held.victim0.valid && !victim0_done) begin
      held_op.kind = OP_VICTIM;
      held_op.addr = held.victim0.addr;
    end else if (held.victim1.valid && !victim1_done) begin
      held_op.kind = OP_VICTIM;
      held_op.addr = held.victim1.addr;
    end else begin
      held_op.kind = OP_REQUEST;
      held_op.addr = held.addr;
      held_is_request = 1'b1;
    end
  end

  // Pick the op for the read stage
  logic held_take;

  always_comb begin
    issue = '0;
    slot_take = 1'b0;
    complete_take = 1'b0;
    held_take = 1'b0;
    if (ready) begin
      if (slot_valid && !stalled(slot_addr)) begin
        slot_take   = 1'b1;
        issue.valid = 1'b1;
        issue.kind  = OP_WB;
        issue.addr  = slot_addr;
        issue.node  = slot_node;
        issue.slot  = slot_index;
      end else if (complete_valid && !stalled(complete_addr)) begin
        complete_take = 1'b1;
        issue.valid = 1'b1;
        issue.kind = OP_COMPLETE;
        issue.addr = complete_addr;
        issue.tracker = complete_index;
      end else if (held_valid && !wb_waiting && !stalled(held_op.addr)) begin
        held_take = 1'b1;
        issue = held_op;
      end
    end
  end

  assign issue_data = held_data;
  assign busy = held_valid;

  // Requests in flight that may still need a Retry slot
  answer_count_t in_flight;

  always_comb begin
    in_flight = answer_count + answer_count_t'(queue_count);
    if (s1.valid && s1.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
    if (s2.valid && s2.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
    if (s3.valid && s3.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
    if (push) in_flight = in_flight + 1'b1;
  end

  // Decide ready a cycle ahead from the queue and Retry room. Requests leaving the pipeline
  // count only from the next cycle, which leaves the bound safe.
  assign pop = held_take && held_is_request;
  assign queue_count_next = queue_count + 2'(push) - 2'(pop);

  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next && (queue_count_next < 2'd2) &&
          (in_flight < answer_count_t'(RETRY_SLOTS));
    end
  end

  assign req_ready = ready_q && !rst;
  assign accept = req_valid && req_ready;
  assign push = accept && is_request;

  // Messages of another class are dropped and logged
  assign drop_valid = accept && !is_request;
  assign drop_addr = req_hdr.addr;

  // Decode the request into the queue
  always_comb begin
    queue_in = '0;
    queue_in.request.addr = req_hdr.addr;
    queue_in.request.node = req_hdr.src_node;
    queue_in.request.req.msg_type = req_hdr.msg_type;
    queue_in.request.req.requester = req_hdr.requester;
    queue_in.request.req.txn = req_hdr.txn;
    queue_in.request.req.wb_count = req_hdr.wb_count;
    queue_in.request.req.retry_count = req_hdr.retry_count;
    queue_in.request.req.byte_mask = req_hdr.byte_mask;
    queue_in.request.req.poison = req_hdr.poison;
    queue_in.request.req.legal = legal;
    queue_in.request.victim0.valid = !req_hdr.requester.io && own_victim(req_hdr.victim0, node_id);
    queue_in.request.victim0.addr = req_hdr.victim0.addr;
    queue_in.request.victim1.valid = !req_hdr.requester.io && own_victim(req_hdr.victim1, node_id);
    queue_in.request.victim1.addr = req_hdr.victim1.addr;
    queue_in.data = req_data;
  end

  // Accepted requests, whose head issues its ops. The queue's own ready is never lower than the
  // registered one.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  queued_t queue_out;

  sp_fifo #(
      .DEPTH (2),
      .data_t(queued_t)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(held_valid),
      .out_ready(pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  assign held = queue_out.request;
  assign held_data = queue_out.data;

  // Victim operations of the head request
  always_ff @(posedge clk) begin
    if (rst) begin
      victim0_done <= 1'b0;
      victim1_done <= 1'b0;
    end else if (pop) begin
      victim0_done <= 1'b0;
      victim1_done <= 1'b0;
    end else if (held_take) begin
      if (held.victim0.valid && !victim0_done) begin
        victim0_done <= 1'b1;
      end else begin
        victim1_done <= 1'b1;
      end
    end
  end

endmodule
