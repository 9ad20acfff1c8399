// I/O tracker file

module sp_io_trackers
  import sp_pkg::*;
  import sp_io_pkg::*;
#(
    parameter bit RING_EN = 1'b1
) (
    input logic           clk,
    input logic           rst,
    input logic           test_enable,
    input node_id_t       node_id,
    input logic     [7:0] retry_backoff,

    // Read walk
    input  logic     read_take,
    input  io_beat_t read_beat,
    output logic     read_beat_ready,

    // Write walk, paired with the write data
    input  logic       write_take,
    input  io_beat_t   write_beat,
    input  beat_data_t write_data,
    output logic       write_beat_ready,

    // I/O agent
    sp_msg_if.source io_req,
    sp_msg_if.sink   io_rsp,

    // Operations for the read return and the write response
    output io_op_t           [IO_TRACKERS-1:0] ops,
    output line_data_t       [IO_TRACKERS-1:0] lines,
    output io_tracker_mask_t                   ordered,
    input  io_tracker_mask_t                   return_take,
    input  io_tracker_mask_t                   retire,

    // Answer events for the error report
    output logic       protocol_error,
    output logic       answer_error,
    output line_addr_t answer_addr
);

  byte_mask_t       [IO_TRACKERS-1:0] masks;
  io_tracker_mask_t                   valid;
  io_tracker_mask_t                   done;
  io_tracker_mask_t                   freeing;
  io_tracker_mask_t                   answered;
  io_tracker_mask_t                   gone;
  io_tracker_mask_t                   live;
  io_tracker_mask_t                   free;
  io_tracker_mask_t                   write_pick;
  io_tracker_mask_t                   read_pick;
  io_tracker_mask_t                   write_alloc;
  io_tracker_mask_t                   read_alloc;
  io_tracker_mask_t                   same_line_read;
  io_tracker_mask_t                   same_line_write;
  io_tracker_mask_t                   same_id_read;
  io_tracker_mask_t                   same_id_write;
  io_tracker_mask_t                   read_issue_wait;
  io_tracker_mask_t                   read_order_wait;
  io_tracker_mask_t                   write_issue_wait;
  io_tracker_mask_t                   write_order_wait;
  logic                               write_opens;
  logic                               read_opens;

  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_state
    assign valid[t] = ops[t].valid;
    assign done[t]  = ops[t].phase == PHASE_DONE;
  end

  assign answered = ~valid | done | freeing;
  assign gone = ~valid | freeing;
  assign live = valid & ~freeing;
  assign free = ~valid;

  // Writes take the highest free tracker and reads the lowest other one
  always_comb begin
    write_pick = '0;
    for (int t = 0; t < IO_TRACKERS; t++) begin
      if (free[t]) begin
        write_pick = '0;
        write_pick[t] = 1'b1;
      end
    end
  end

  assign write_opens = write_take && write_beat.open;
  assign write_alloc = write_opens ? write_pick : '0;

  always_comb begin
    read_pick = '0;
    for (int t = IO_TRACKERS - 1; t >= 0; t--) begin
      if (free[t] && !write_alloc[t]) begin
        read_pick = '0;
        read_pick[t] = 1'b1;
      end
    end
  end

  assign read_opens = read_take && read_beat.open;
  assign read_alloc = read_opens ? read_pick : '0;
  assign write_beat_ready = !write_beat.open || (free != '0);
  assign read_beat_ready = !read_beat.open || (read_pick != '0);

  // Find the older operations that a new one waits for
  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_match
    assign same_line_read[t] = live[t] && !ops[t].local_only && (ops[t].addr == read_beat.line);
    assign same_line_write[t] = live[t] && !ops[t].local_only && (ops[t].addr == write_beat.line);
    assign same_id_read[t] = live[t] && !ops[t].write && (ops[t].id == read_beat.id);
    assign same_id_write[t] = live[t] && ops[t].write && (ops[t].id == write_beat.id);
  end

  // A write opened in the same cycle is the older of the two
  always_comb begin
    write_issue_wait = (write_beat.fail != RESP_OKAY) ? same_id_write :
        (same_line_write | same_id_write);
    write_issue_wait = write_issue_wait & ~answered;
    write_order_wait = same_id_write;
    read_issue_wait = (read_beat.fail != RESP_OKAY) ? '0 : (same_line_read & ~answered);
    if (write_opens && (write_beat.fail == RESP_OKAY) && (read_beat.fail == RESP_OKAY) &&
        (write_beat.line == read_beat.line)) begin
      read_issue_wait = read_issue_wait | write_alloc;
    end
    read_order_wait = same_id_read;
  end

  // Request register
  io_tracker_mask_t send_ready;
  io_tracker_mask_t send_reserved;
  io_tracker_mask_t send_request;
  io_tracker_mask_t send_grant;
  io_tracker_mask_t sent;
  logic             req_valid;
  io_tracker_t      req_tracker;
  msg_hdr_t         req_hdr;
  line_data_t       req_data;
  logic             req_load;
  io_tracker_t      send_index;

  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_send
    assign send_ready[t] = valid[t] && (ops[t].phase == PHASE_SEND);
    assign send_reserved[t] = send_ready[t] && ops[t].reserved;
  end

  assign send_request = (send_reserved != '0) ? send_reserved : send_ready;
  assign req_load = !rst && (!req_valid || io_req.ready) && (send_request != '0);
  assign sent = req_load ? send_grant : '0;

  sp_rr_arb #(
      .N(IO_TRACKERS)
  ) u_send_arb (
      .clk    (clk),
      .rst    (rst),
      .request(send_request),
      .accept (req_load),
      .grant  (send_grant)
  );

  always_comb begin
    send_index = '0;
    for (int t = 0; t < IO_TRACKERS; t++) begin
      if (send_grant[t]) begin
        send_index = io_tracker_t'(t);
      end
    end
  end

  // Build the request header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic msg_hdr_t request_header(io_op_t op, byte_mask_t mask, io_tracker_t index,
                                              node_id_t node);
    /* verilator lint_on UNUSEDSIGNAL */
    msg_hdr_t hdr;
    hdr = '0;
    hdr.src_node = node;
    hdr.dst_node = RING_EN ? home_of(op.addr) : node;
    hdr.requester = '{io: 1'b1, node: node};
    hdr.txn = txn_t'(index);
    hdr.addr = op.addr;
    hdr.retry_count = op.retry_count;
    hdr.reserved = op.reserved;
    if (!op.write) begin
      hdr.msg_type = MSG_RD_ONCE;
    end else if (mask == '1) begin
      hdr.msg_type = MSG_WR_FULL;
      hdr.has_data = 1'b1;
    end else begin
      hdr.msg_type  = MSG_WR_PTL;
      hdr.byte_mask = mask;
      hdr.has_data  = 1'b1;
    end
    return hdr;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      req_valid <= 1'b0;
      req_tracker <= '0;
      req_hdr <= '0;
    end else if (req_load) begin
      req_valid <= 1'b1;
      req_tracker <= send_index;
      req_hdr <= request_header(ops[send_index], masks[send_index], send_index, node_id);
    end else if (io_req.ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_data <= ops[send_index].write ? lines[send_index] : '0;
    end
  end

  assign io_req.valid = req_valid && !rst;
  assign io_req.hdr   = req_hdr;
  assign io_req.data  = req_data;

  // Decode an answer
  logic        answer_valid;
  io_tracker_t answer_index;
  logic        answer_known;
  logic        answer_expected;
  logic        answer_is_data;
  logic        answer_is_comp;
  logic        answer_is_retry;
  msg_hdr_t    answer_hdr;
  // Only the kind and phase of the answered operation are read
  /* verilator lint_off UNUSEDSIGNAL */
  io_op_t      answer_op;
  /* verilator lint_on UNUSEDSIGNAL */

  assign io_rsp.ready = !rst;
  assign answer_valid = io_rsp.valid && !rst;
  assign answer_hdr = io_rsp.hdr;
  assign answer_index = answer_hdr.txn[IO_TRACKER_BITS-1:0];
  assign answer_known = (answer_hdr.txn < txn_t'(IO_TRACKERS));
  assign answer_op = ops[answer_index];
  assign answer_is_data = (answer_hdr.msg_type == MSG_DATA) && !answer_op.write;
  assign answer_is_comp = (answer_hdr.msg_type == MSG_COMP) &&
      (answer_op.write || answer_hdr.error);
  assign answer_is_retry = (answer_hdr.msg_type == MSG_RETRY);
  assign answer_expected = answer_known && answer_op.valid &&
      (answer_op.phase == PHASE_SENT) && !(req_valid && (req_tracker == answer_index)) &&
      (answer_is_data || answer_is_comp || answer_is_retry);

  assign protocol_error = answer_valid && !answer_expected;
  assign answer_error = answer_valid && answer_expected && !answer_is_retry &&
      (answer_hdr.error || (answer_is_data && (answer_hdr.poison != '0)));
  assign answer_addr = answer_hdr.addr;

  // Trackers
  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_tracker
    logic     fill;
    logic     read_fills;
    logic     answer_here;
    io_beat_t fill_beat;

    // Each walk has at most one operation that is not yet closed
    assign read_fills = read_alloc[t] || (read_take && !read_beat.open && ops[t].valid &&
        !ops[t].write && !ops[t].closed);
    assign fill = read_fills || write_alloc[t] || (write_take && !write_beat.open &&
        ops[t].valid && ops[t].write && !ops[t].closed);
    assign fill_beat = read_fills ? read_beat : write_beat;
    assign answer_here = answer_valid && answer_expected && (answer_index == t);

    sp_io_tracker u_tracker (
        .clk             (clk),
        .rst             (rst),
        .test_enable     (test_enable),
        .retry_backoff   (retry_backoff),
        .alloc           (read_alloc[t] || write_alloc[t]),
        .alloc_write     (write_alloc[t]),
        .alloc_issue_wait(write_alloc[t] ? write_issue_wait : read_issue_wait),
        .alloc_order_wait(write_alloc[t] ? write_order_wait : read_order_wait),
        .fill            (fill),
        .fill_beat       (fill_beat),
        .fill_data       (write_data),
        .answered        (answered),
        .gone            (gone),
        .sent            (sent[t]),
        .answer_data     (answer_here && answer_is_data),
        .answer_comp     (answer_here && answer_is_comp),
        .answer_retry    (answer_here && answer_is_retry),
        .answer_hdr      (answer_hdr),
        .answer_line     (io_rsp.data),
        .return_take     (return_take[t]),
        .retire          (retire[t]),
        .op              (ops[t]),
        .data            (lines[t]),
        .mask            (masks[t]),
        .ordered         (ordered[t]),
        .freeing         (freeing[t])
    );
  end

endmodule
