// Cache bank snoops from homes

module sp_bank_snoop
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input logic     enable,
    input node_id_t node_id,

    sp_msg_if.sink   snoop_in,
    sp_msg_if.source snoop_rsp,

    // Entries ready for a lookup, and the one issued
    output snoop_mask_t                      entry_ready,
    output line_addr_t   [SNOOP_ENTRIES-1:0] entry_addr,
    output logic         [SNOOP_ENTRIES-1:0] entry_inv,
    output node_id_t     [SNOOP_ENTRIES-1:0] entry_home,
    output txn_t         [SNOOP_ENTRIES-1:0] entry_home_txn,
    input  logic                             issue_valid,
    input  snoop_index_t                     issue_index,

    // Finish pass of the snoop that has core snoops in flight
    output logic     finish_request,
    output pipe_op_t finish_op,
    input  logic     finish_issue,

    // Outcome of a snoop lookup or finish pass in the decide stage
    input logic           decide_valid,
    input snoop_index_t   decide_index,
    input logic           decide_finish,
    input snoop_outcome_e decide_outcome,
    input tracker_index_t decide_tracker,
    input logic           decide_bound,
    input way_t           decide_way,
    input core_snp_op_e   decide_op,
    input core_mask_t     decide_cores,

    // Events that end a wait
    input tracker_mask_t release_tracker,
    input logic          wake,

    // Core snoops through the engine port
    output logic         engine_request,
    output core_snp_op_e engine_op,
    output line_addr_t   engine_addr,
    output core_mask_t   engine_cores,
    input  logic         engine_sent,
    input  logic         engine_done,
    input  core_mask_t   engine_shared,
    input  logic         engine_dirty,

    // Worker state for the finish decision and the conflict check
    output logic           worker_free,
    output logic           worker_active,
    output line_addr_t     worker_addr,
    output way_t           worker_way,
    output core_mask_t     worker_cores,
    output core_mask_t     worker_shared,
    output logic           worker_dirty,
    output logic           worker_bound,
    output tracker_index_t worker_tracker,
    output logic           worker_complete,

    // Answers from the data stages
    input  logic                                    push_valid,
    input  msg_hdr_t                                push_hdr,
    input  line_data_t                              push_data,
    input  snoop_index_t                            push_index,
    output logic       [$clog2(SNOOP_RSP_DEPTH+1)-1:0] rsp_count,

    output tracker_mask_t block,
    output err_report_t   err,
    output logic          busy
);

  typedef enum logic [2:0] {
    ENTRY_FREE  = 3'd0,
    ENTRY_READY = 3'd1,
    ENTRY_PIPE  = 3'd2,
    ENTRY_HELD  = 3'd3,
    ENTRY_SLEEP = 3'd4,
    ENTRY_WORK  = 3'd5,
    ENTRY_SENT  = 3'd6
  } entry_state_e;

  typedef enum logic [2:0] {
    WORKER_IDLE   = 3'd0,
    WORKER_SEND   = 3'd1,
    WORKER_WAIT   = 3'd2,
    WORKER_FINISH = 3'd3,
    WORKER_PIPE   = 3'd4
  } worker_state_e;

  typedef struct packed {
    logic         bound;
    snoop_index_t entry;
    msg_hdr_t     hdr;
    line_data_t   data;
  } message_t;

  entry_state_e   [SNOOP_ENTRIES-1:0] entry_state;
  logic           [SNOOP_ENTRIES-1:0] entry_bound;
  tracker_index_t [SNOOP_ENTRIES-1:0] entry_tracker;
  worker_state_e                      worker_state;
  snoop_index_t                       worker_entry;
  core_snp_op_e                       worker_op;

  // Take a snoop into the lowest free entry
  snoop_mask_t  entry_free;
  logic         accept;
  logic         accept_snoop;
  snoop_index_t accept_index;

  always_comb begin
    accept_index = '0;
    for (int e = SNOOP_ENTRIES - 1; e >= 0; e--) begin
      entry_free[e] = entry_state[e] == ENTRY_FREE;
      if (entry_free[e]) begin
        accept_index = snoop_index_t'(e);
      end
    end
  end

  assign snoop_in.ready = !rst && enable && (|entry_free);
  assign accept = snoop_in.valid && snoop_in.ready;
  assign accept_snoop = accept &&
      ((snoop_in.hdr.msg_type == MSG_SNP_SHARED) || (snoop_in.hdr.msg_type == MSG_SNP_INV));

  // Any other message is consumed as a protocol error, and so is a second
  // snoop of a line, which is still answered after the first
  logic line_taken;

  always_comb begin
    line_taken = 1'b0;
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      if (!entry_free[e] && (entry_addr[e] == snoop_in.hdr.addr)) begin
        line_taken = 1'b1;
      end
    end
    err = '0;
    if (accept && (!accept_snoop || line_taken)) begin
      err = err_report(ERR_PROTOCOL, snoop_in.hdr.addr);
    end
  end

  // An answer of a snoop bound to a tracker keeps its entry until it leaves,
  // so the tracker's resend never overtakes it
  logic     rsp_pop;
  message_t head;
  logic     head_valid;

  assign rsp_pop = head_valid && snoop_rsp.ready && !rst;

  // Entry states
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_state   <= '{default: ENTRY_FREE};
      entry_bound   <= '0;
      entry_tracker <= '0;
    end else begin
      for (int e = 0; e < SNOOP_ENTRIES; e++) begin
        if (accept_snoop && (accept_index == snoop_index_t'(e))) begin
          entry_state[e] <= ENTRY_READY;
          entry_bound[e] <= 1'b0;
        end else if (issue_valid && (issue_index == snoop_index_t'(e))) begin
          entry_state[e] <= ENTRY_PIPE;
        end else if (decide_valid && (decide_index == snoop_index_t'(e))) begin
          // Bind the snoop to a tracker that backs off
          entry_bound[e]   <= decide_bound;
          entry_tracker[e] <= decide_tracker;
          case (decide_outcome)
            SNOOP_ANSWER: begin
              entry_state[e] <= decide_bound ? ENTRY_SENT : ENTRY_FREE;
            end
            SNOOP_HOLD: begin
              entry_state[e] <= release_tracker[decide_tracker] ? ENTRY_READY : ENTRY_HELD;
              entry_bound[e] <= 1'b1;
            end
            SNOOP_SLEEP: begin
              entry_state[e] <= wake ? ENTRY_READY : ENTRY_SLEEP;
            end
            SNOOP_WORK: begin
              entry_state[e] <= ENTRY_WORK;
            end
            default: begin
              entry_state[e] <= ENTRY_READY;
            end
          endcase
        end else if (decide_finish && (worker_entry == snoop_index_t'(e)) &&
                     (decide_outcome == SNOOP_ANSWER)) begin
          entry_state[e] <= entry_bound[e] ? ENTRY_SENT : ENTRY_FREE;
        end else if (rsp_pop && head.bound && (head.entry == snoop_index_t'(e))) begin
          entry_state[e] <= ENTRY_FREE;
          entry_bound[e] <= 1'b0;
        end else if ((entry_state[e] == ENTRY_HELD) && release_tracker[entry_tracker[e]]) begin
          entry_state[e] <= ENTRY_READY;
        end else if ((entry_state[e] == ENTRY_SLEEP) && wake) begin
          entry_state[e] <= ENTRY_READY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      if (accept_snoop && (accept_index == snoop_index_t'(e))) begin
        entry_addr[e]     <= snoop_in.hdr.addr;
        entry_inv[e]      <= snoop_in.hdr.msg_type == MSG_SNP_INV;
        entry_home[e]     <= snoop_in.hdr.src_node;
        entry_home_txn[e] <= snoop_in.hdr.home_txn;
      end
    end
  end

  always_comb begin
    block = '0;
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      entry_ready[e] = entry_state[e] == ENTRY_READY;
      if (entry_bound[e]) begin
        block[entry_tracker[e]] = 1'b1;
      end
    end

    // A tracker whose backoff ends in the cycle that binds a snoop to it must
    // stay, so the binding is seen before it is registered
    if (decide_valid && decide_bound) begin
      block[decide_tracker] = 1'b1;
    end
  end

  // Worker for the one snoop whose cores must answer first
  always_ff @(posedge clk) begin
    if (rst) begin
      worker_state <= WORKER_IDLE;
    end else begin
      case (worker_state)
        WORKER_IDLE: begin
          if (decide_valid && (decide_outcome == SNOOP_WORK)) begin
            worker_state <= WORKER_SEND;
          end
        end
        WORKER_SEND: begin
          if (engine_sent) begin
            worker_state <= WORKER_WAIT;
          end
        end
        WORKER_WAIT: begin
          if (engine_done) begin
            worker_state <= WORKER_FINISH;
          end
        end
        WORKER_FINISH: begin
          if (finish_issue) begin
            worker_state <= WORKER_PIPE;
          end
        end
        default: begin
          if (decide_finish) begin
            worker_state <= (decide_outcome == SNOOP_ANSWER) ? WORKER_IDLE : WORKER_FINISH;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((worker_state == WORKER_IDLE) && decide_valid && (decide_outcome == SNOOP_WORK)) begin
      worker_entry   <= decide_index;
      worker_addr    <= entry_addr[decide_index];
      worker_way     <= decide_way;
      worker_op      <= decide_op;
      worker_cores   <= decide_cores;
      worker_bound   <= decide_bound;
      worker_tracker <= decide_tracker;
      worker_shared  <= '0;
      worker_dirty   <= 1'b0;
    end
    if ((worker_state == WORKER_WAIT) && engine_done) begin
      worker_shared <= engine_shared;
      worker_dirty  <= engine_dirty;
    end
  end

  assign worker_free     = worker_state == WORKER_IDLE;
  assign worker_active   = !worker_free;
  assign worker_complete = decide_finish && (decide_outcome == SNOOP_ANSWER);

  assign engine_request  = worker_state == WORKER_SEND;
  assign engine_op       = worker_op;
  assign engine_addr     = worker_addr;
  assign engine_cores    = worker_cores;

  assign finish_request  = worker_state == WORKER_FINISH;

  always_comb begin
    finish_op                = '0;
    finish_op.valid          = 1'b1;
    finish_op.kind           = PASS_FINISH;
    finish_op.addr           = worker_addr;
    finish_op.way            = worker_way;
    finish_op.snoop_index    = worker_entry;
    finish_op.snoop_inv      = worker_op == CORE_SNP_INV;
    finish_op.snoop_home     = entry_home[worker_entry];
    finish_op.snoop_home_txn = entry_home_txn[worker_entry];
  end

  // Answers wait here for the cache agent
  message_t push_message;

  always_comb begin
    push_message              = '0;
    push_message.bound        = entry_state[push_index] == ENTRY_SENT;
    push_message.entry        = push_index;
    push_message.hdr          = push_hdr;
    push_message.hdr.src_node = node_id;
    push_message.data         = push_data;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (SNOOP_RSP_DEPTH),
      .data_t(message_t)
  ) u_rsp (
      .clk      (clk),
      .rst      (rst),
      .in_valid (push_valid),
      .in_ready (),
      .in_data  (push_message),
      .out_valid(head_valid),
      .out_ready(snoop_rsp.ready),
      .out_data (head),
      .count    (rsp_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign snoop_rsp.valid = head_valid && !rst;
  assign snoop_rsp.hdr   = head.hdr;
  assign snoop_rsp.data  = head.data;

  // Snoop data and the unused fields of the snoop are not needed
  logic unused_snoop;
  assign unused_snoop = ^{snoop_in.data, snoop_in.hdr};

  assign busy = (entry_free != '1) || !worker_free || head_valid;

endmodule
