// Router side model for the I/O port testbench

module io_router_model
  import sp_pkg::*;
  import sp_io_pkg::*;
  import io_tb_pkg::*;
(
    input logic clk,
    input logic rst,

    sp_msg_if.sink   io_req,
    sp_msg_if.source io_rsp
);

  localparam int MAX_DELAY = 24;
  localparam int RESERVE_AT = 4;

  typedef enum int {
    TXN_IDLE,
    TXN_OUT,
    TXN_RETRIED
  } txn_state_e;

  typedef struct {
    txn_state_e state;
    msg_hdr_t   hdr;
    line_data_t data;
    longint     retry_cycle;
    bit         reserved_given;
    int         id;
  } txn_t_state;

  typedef struct {
    longint     due;
    msg_hdr_t   hdr;
    line_data_t data;
  } answer_t;

  txn_t_state txns      [IO_TRACKERS];
  answer_t    answers   [          $];
  int         line_owner[line_addr_t];
  int         write_busy[        IDS];
  bit         injecting;

  function automatic void clear_all();
    for (int t = 0; t < IO_TRACKERS; t++) begin
      txns[t].state = TXN_IDLE;
      txns[t].reserved_given = 1'b0;
    end
    for (int id = 0; id < IDS; id++) write_busy[id] = -1;
    answers.delete();
    line_owner.delete();
    read_ops  = 0;
    injecting = 1'b0;
  endfunction

  function automatic bit same_request(msg_hdr_t a, msg_hdr_t b);
    return a.msg_type == b.msg_type && a.addr == b.addr && a.byte_mask == b.byte_mask;
  endfunction

  // Find the ID whose next expected write this is
  function automatic int match_write(msg_hdr_t hdr, line_data_t data);
    byte_mask_t mask;
    mask = (hdr.msg_type == MSG_WR_FULL) ? '1 : hdr.byte_mask;
    for (int id = 0; id < IDS; id++) begin
      if (expected_writes[id].size() == 0) continue;
      if (expected_writes[id][0].line == hdr.addr && expected_writes[id][0].mask == mask &&
          expected_writes[id][0].data == data)
        return id;
    end
    return -1;
  endfunction

  // Check one request against the port's rules
  function automatic void check_request(msg_hdr_t hdr, line_data_t data);
    int t;
    node_id_t home;
    home = ring_build ? home_of(hdr.addr) : node;
    if (hdr.src_node != node || hdr.dst_node != home || hdr.requester != '{io: 1'b1, node: node})
      tb_error($sformatf(
               "request for %h has source %0d, destination %0d, requester %0d",
               hdr.addr,
               hdr.src_node,
               hdr.dst_node,
               hdr.requester
               ));
    if (hdr.txn >= IO_TRACKERS) begin
      tb_error($sformatf("request with txn %0d", hdr.txn));
      return;
    end
    if (hdr.poison != '0 || hdr.error || hdr.wb_count != '0 || hdr.victim0.valid ||
        hdr.victim1.valid)
      tb_error($sformatf("request for %h has a field that must be zero", hdr.addr));
    case (hdr.msg_type)
      MSG_RD_ONCE: begin
        if (hdr.has_data || hdr.byte_mask != '0 || data != '0)
          tb_error($sformatf("RdOnce for %h carries data or a mask", hdr.addr));
      end
      MSG_WR_FULL: begin
        if (!hdr.has_data || hdr.byte_mask != '0)
          tb_error($sformatf(
                   "WrFull for %h has has_data %0d, mask %h", hdr.addr, hdr.has_data, hdr.byte_mask
                   ));
      end
      MSG_WR_PTL: begin
        if (!hdr.has_data || hdr.byte_mask == '0 || hdr.byte_mask == '1)
          tb_error($sformatf(
                   "WrPtl for %h has has_data %0d, mask %h", hdr.addr, hdr.has_data, hdr.byte_mask
                   ));
      end
      default: tb_error($sformatf("request of type %0d", hdr.msg_type));
    endcase
    t = hdr.txn;

    // One request in flight per line
    if (line_owner.exists(hdr.addr) && line_owner[hdr.addr] != t)
      tb_error($sformatf(
               "request for %h on txn %0d while txn %0d has one in flight",
               hdr.addr,
               t,
               line_owner[hdr.addr]
               ));
    line_owner[hdr.addr] = t;

    case (txns[t].state)
      TXN_OUT: tb_error($sformatf("txn %0d sent again before its answer", t));
      TXN_RETRIED: begin
        retry_count_t want;
        want = (txns[t].hdr.retry_count == '1) ? '1 : txns[t].hdr.retry_count + 1'b1;
        if (!same_request(hdr, txns[t].hdr) || data != txns[t].data)
          tb_error($sformatf("resend of txn %0d differs from its first send", t));
        if (hdr.retry_count != want)
          tb_error($sformatf(
                   "resend of txn %0d has retry count %0d, expected %0d", t, hdr.retry_count, want
                   ));
        if (hdr.reserved != txns[t].reserved_given)
          tb_error($sformatf(
                   "resend of txn %0d has reserved %0d, expected %0d",
                   t,
                   hdr.reserved,
                   txns[t].reserved_given
                   ));
        if (cycle - txns[t].retry_cycle < retry_backoff)
          tb_error($sformatf(
                   "resend of txn %0d after %0d cycles, backoff %0d",
                   t,
                   cycle - txns[t].retry_cycle,
                   retry_backoff
                   ));
        if (hdr.reserved) reserved_resends++;
      end
      default: begin
        if (hdr.retry_count != '0 || hdr.reserved)
          tb_error($sformatf(
                   "first send of txn %0d has retry count %0d, reserved %0d",
                   t,
                   hdr.retry_count,
                   hdr.reserved
                   ));
        txns[t].reserved_given = 1'b0;
        txns[t].id = -1;
        if (hdr.msg_type == MSG_RD_ONCE) begin
          read_ops++;
        end else begin
          int id = match_write(hdr, data);
          if (id < 0) begin
            tb_error($sformatf(
                     "write for %h (type %0d, mask %h) is no ID's next write",
                     hdr.addr,
                     hdr.msg_type,
                     hdr.byte_mask
                     ));
          end else begin
            if (write_busy[id] >= 0)
              tb_error($sformatf(
                       "write for %h of ID %0d sent before the Comp of txn %0d",
                       hdr.addr,
                       id,
                       write_busy[id]
                       ));
            void'(expected_writes[id].pop_front());
            write_busy[id] = t;
            txns[t].id = id;
          end
          if (hdr.msg_type == MSG_WR_FULL) full_writes++;
          else partial_writes++;
        end
      end
    endcase
    txns[t].state = TXN_OUT;
    txns[t].hdr   = hdr;
    txns[t].data  = data;
  endfunction

  // Decide the answer now, send it after a delay
  function automatic void answer(msg_hdr_t hdr, line_data_t data);
    answer_t a;
    a.hdr = '0;
    a.data = '0;
    a.hdr.src_node = hdr.dst_node;
    a.hdr.dst_node = node;
    a.hdr.requester = hdr.requester;
    a.hdr.txn = hdr.txn;
    a.hdr.addr = hdr.addr;
    a.due = cycle + $urandom_range(MAX_DELAY);
    if ($urandom_range(99) < retry_rate) begin
      a.hdr.msg_type = MSG_RETRY;
      a.hdr.reserved = hdr.reserved || hdr.retry_count >= RESERVE_AT ||
          ($urandom_range(99) < reserved_rate);
      retries_sent++;
    end else if (hdr.msg_type == MSG_RD_ONCE) begin
      if (read_fail_line(hdr.addr)) begin
        a.hdr.msg_type = MSG_COMP;
        a.hdr.error = 1'b1;
      end else begin
        a.hdr.msg_type = MSG_DATA;
        a.hdr.has_data = 1'b1;
        a.hdr.state = STATE_I;
        a.data = current_line(hdr.addr);
        a.hdr.poison = poison_of(hdr.addr);
        if (data_error_line(hdr.addr)) begin
          a.hdr.error  = 1'b1;
          a.hdr.poison = '1;
        end
      end
    end else begin
      write_line(hdr.addr, data, (hdr.msg_type == MSG_WR_FULL) ? '1 : hdr.byte_mask);
      a.hdr.msg_type = MSG_COMP;
      a.hdr.error = write_error_line(hdr.addr);
    end
    answers.push_back(a);
  endfunction

  // Record an answer as the port takes it
  function automatic void answered(msg_hdr_t hdr);
    int t = hdr.txn;
    if (injecting) return;
    if (hdr.msg_type == MSG_RETRY) begin
      txns[t].state = TXN_RETRIED;
      txns[t].retry_cycle = cycle;
      if (hdr.reserved) txns[t].reserved_given = 1'b1;
    end else begin
      txns[t].state = TXN_IDLE;
      if (txns[t].id >= 0) write_busy[txns[t].id] = -1;
    end
    if (line_owner.exists(hdr.addr)) line_owner.delete(hdr.addr);
  endfunction

  // Pick an answer that is due, or an unexpected message now and then
  function automatic void next_answer();
    int pick;
    io_rsp.valid <= 1'b0;
    injecting = 1'b0;
    if (bp_phase == PHASE_HOLD) return;
    if (bp_phase == PHASE_RANDOM && $urandom_range(3) == 0) return;
    pick = -1;
    foreach (answers[i]) begin
      if (answers[i].due <= cycle) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      if ($urandom_range(999) < 3) begin
        msg_hdr_t bad = '0;
        bad.msg_type = ($urandom_range(1) == 0) ? MSG_COMP : MSG_GRANT_E;
        bad.txn = txn_t'(IO_TRACKERS + $urandom_range(100));
        bad.requester = '{io: 1'b1, node: node};
        bad.addr = line_addr_t'($urandom());
        io_rsp.valid <= 1'b1;
        io_rsp.hdr   <= bad;
        io_rsp.data  <= '0;
        injecting = 1'b1;
        protocol_injected++;
      end
      return;
    end
    io_rsp.valid <= 1'b1;
    io_rsp.hdr   <= answers[pick].hdr;
    io_rsp.data  <= answers[pick].data;
    answers.delete(pick);
  endfunction

  initial clear_all();

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
      io_req.ready <= 1'b0;
      io_rsp.valid <= 1'b0;
      io_rsp.hdr   <= '0;
      io_rsp.data  <= '0;
    end else begin
      if (io_req.valid && io_req.ready) begin
        progress_cycle = cycle;
        requests_sent++;
        if (verbose)
          $display(
              "[%0d] request type %0d txn %0d line %h retry %0d reserved %0d",
              cycle,
              io_req.hdr.msg_type,
              io_req.hdr.txn,
              io_req.hdr.addr,
              io_req.hdr.retry_count,
              io_req.hdr.reserved
          );
        check_request(io_req.hdr, io_req.data);
        answer(io_req.hdr, io_req.data);
      end
      if (io_rsp.valid && io_rsp.ready) begin
        progress_cycle = cycle;
        answered(io_rsp.hdr);
      end
      if (!io_rsp.valid || io_rsp.ready) next_answer();
      io_req.ready <= (bp_phase == PHASE_FULL_RATE) || (bp_phase == PHASE_RANDOM && $urandom_range(
          3
      ) != 0);
    end
  end

endmodule
