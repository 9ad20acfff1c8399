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

    // Requests from the router, whose header holds fields of other messages too
    input  logic       req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_hdr_t   req_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_data_t req_data,
    output logic       req_ready,

    // Room for every Retry the pipeline may still send
    input logic [$clog2(RETRY_SLOTS):0] answer_count,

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
    logic       valid;
    line_addr_t addr;
    node_id_t   node;
    home_req_t  req;
    victim_t    victim0;
    victim_t    victim1;
  } ingress_t;

  ingress_t   held;
  line_data_t held_data;
  logic       legal;
  logic       accept;
  logic       is_request;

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
    held_op.valid = held.valid;
    held_op.node = held.node;
    held_op.req = held.req;
    held_is_request = 1'b0;
    if (held.victim0.valid) begin
      held_op.kind = OP_VICTIM;
      held_op.addr = held.victim0.addr;
    end else if (held.victim1.valid) begin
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
      end else if (held.valid && !wb_waiting && !stalled(held_op.addr)) begin
        held_take = 1'b1;
        issue = held_op;
      end
    end
  end

  assign issue_data = held_data;
  assign busy = held.valid;

  // Requests in flight that may still need a Retry slot
  logic [$clog2(RETRY_SLOTS):0] in_flight;

  always_comb begin
    in_flight = answer_count;
    if (held.valid) in_flight = in_flight + 1'b1;
    if (s1.valid && s1.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
    if (s2.valid && s2.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
    if (s3.valid && s3.kind == OP_REQUEST) in_flight = in_flight + 1'b1;
  end

  assign req_ready = ready && (!held.valid || (held_take && held_is_request)) &&
      (in_flight < ($clog2(
      RETRY_SLOTS
  ) + 1)'(RETRY_SLOTS));
  assign accept = req_valid && req_ready;

  // Messages of another class are dropped and logged
  assign drop_valid = accept && !is_request;
  assign drop_addr = req_hdr.addr;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      if (held_take) begin
        if (held.victim0.valid) begin
          held.victim0.valid <= 1'b0;
        end else if (held.victim1.valid) begin
          held.victim1.valid <= 1'b0;
        end else begin
          held.valid <= 1'b0;
        end
      end
      if (accept && is_request) begin
        held.valid <= 1'b1;
        held.addr <= req_hdr.addr;
        held.node <= req_hdr.src_node;
        held.req.msg_type <= req_hdr.msg_type;
        held.req.requester <= req_hdr.requester;
        held.req.txn <= req_hdr.txn;
        held.req.wb_count <= req_hdr.wb_count;
        held.req.retry_count <= req_hdr.retry_count;
        held.req.byte_mask <= req_hdr.byte_mask;
        held.req.poison <= req_hdr.poison;
        held.req.legal <= legal;
        held.victim0.valid <= !req_hdr.requester.io && own_victim(req_hdr.victim0, node_id);
        held.victim0.addr <= req_hdr.victim0.addr;
        held.victim1.valid <= !req_hdr.requester.io && own_victim(req_hdr.victim1, node_id);
        held.victim1.addr <= req_hdr.victim1.addr;
      end
    end
  end

  // Write data rides with the request
  always_ff @(posedge clk) begin
    if (accept && is_request && req_hdr.has_data) begin
      held_data <= req_data;
    end
  end

endmodule
