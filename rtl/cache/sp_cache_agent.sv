// Node cache agent

module sp_cache_agent
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,
    input logic rst_always_on,
    input node_id_t node_id,
    input logic ring_enable,
    sp_msg_if.sink bank_req[cfg_banks(SIZE)],
    sp_msg_if.source bank_rsp[cfg_banks(SIZE)],
    input logic [MAX_BANKS-1:0] clean_victim_valid,
    input line_addr_t [MAX_BANKS-1:0] clean_victim_addr,
    sp_msg_if.sink wb_in,
    sp_msg_if.sink snoop_rsp_in,
    sp_msg_if.source req_out,
    sp_msg_if.sink rsp_in,
    sp_msg_if.source rsp_out,
    output logic idle
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int TRACKERS = cfg_trackers(SIZE);
  localparam int TRACKER_INDEX_BITS = $clog2(TRACKERS_PER_BANK);
  localparam int TXN_BANK_BITS = TXN_BITS - TRACKER_INDEX_BITS;
  localparam int VICTIM_DEPTH = 4;
  localparam int ANSWER_DEPTH = 2;
  typedef logic [TXN_BANK_BITS-1:0] txn_bank_t;

  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  // Bank ports as flat arrays
  logic     [BANKS-1:0] bank_req_valid;
  msg_hdr_t             bank_req_hdr       [BANKS];
  logic     [BANKS-1:0] bank_rsp_ready;
  msg_hdr_t [BANKS-1:0] bank_rsp_hdr;

  // Take one bank request per cycle into the select register
  logic     [BANKS-1:0] request_grant;
  logic                 select_load;
  logic                 select_accept;
  logic                 select_valid;
  msg_hdr_t             select_hdr;
  msg_hdr_t             bank_selected;
  logic                 stamp;
  node_id_t             stamp_home;
  logic                 request_fifo_ready;
  logic                 request_fifo_valid;
  logic     [      1:0] request_fifo_count;

  assign stamp       = select_valid && request_fifo_ready;
  assign select_load = !rst && (!select_valid || stamp);

  sp_rr_arb #(
      .N(BANKS)
  ) u_request_arb (
      .clk    (clk),
      .rst    (rst),
      .request(bank_req_valid & {BANKS{select_load}}),
      .accept (select_accept),
      .grant  (request_grant)
  );

  assign select_accept = |request_grant;

  always_comb begin
    bank_selected = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (request_grant[b]) begin
        bank_selected = bank_req_hdr[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      select_valid <= 1'b0;
    end else if (select_load) begin
      select_valid <= select_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (select_accept) begin
      select_hdr <= bank_selected;
    end
  end

  // Stamp the selected request in the next cycle, on its way into the output queue
  assign stamp_home = ring_enable ? home_of(select_hdr.addr) : node_id;

  // Stage clean victims for a cycle, dropping any for the line being stamped
  logic       [BANKS-1:0] stage_valid;
  line_addr_t [BANKS-1:0] stage_addr;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        stage_valid[b] <= clean_victim_valid[b] && ring_enable &&
            !(stamp && clean_victim_addr[b] == select_hdr.addr);
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_addr <= clean_victim_addr[BANKS-1:0];
  end

  // Fill empty victim slots from the home's queue, victim0 first
  logic                                      need_victim0;
  logic                                      need_victim1;
  logic    [          1:0]                   victim_take;
  victim_t [NUM_NODES-1:0][             1:0] queue_candidate;
  victim_t [          1:0]                   home_candidate;
  logic    [NUM_NODES-1:0][VICTIM_DEPTH-1:0] queue_slot_valid;

  assign need_victim0 = ring_enable && !select_hdr.victim0.valid;
  assign need_victim1 = ring_enable && !select_hdr.victim1.valid;
  assign victim_take = 2'(need_victim0) + 2'(need_victim1);
  assign home_candidate = queue_candidate[stamp_home];

  for (genvar h = 0; h < NUM_NODES; h++) begin : gen_home
    logic [BANKS-1:0] insert_valid;
    logic             home_stamp;

    for (genvar b = 0; b < BANKS; b++) begin : gen_insert
      assign insert_valid[b] = stage_valid[b] && (home_of(stage_addr[b]) == node_id_t'(h));
    end

    assign home_stamp = stamp && (stamp_home == node_id_t'(h));

    sp_victim_queue #(
        .DEPTH  (VICTIM_DEPTH),
        .INSERTS(BANKS)
    ) u_queue (
        .clk          (clk),
        .rst          (rst),
        .insert_valid (insert_valid),
        .insert_addr  (stage_addr),
        .request_valid(home_stamp),
        .request_addr (select_hdr.addr),
        .take_count   (home_stamp ? victim_take : 2'd0),
        .candidate    (queue_candidate[h]),
        .slot_valid   (queue_slot_valid[h])
    );
  end

  // Stamp the header
  wb_count_t [NUM_NODES-1:0] wb_sent;
  msg_hdr_t                  request_stamped;
  msg_hdr_t                  request_out;

  always_comb begin
    request_stamped           = select_hdr;
    request_stamped.src_node  = node_id;
    request_stamped.dst_node  = stamp_home;
    request_stamped.requester = '{io: 1'b0, node: node_id};
    request_stamped.wb_count  = wb_sent[stamp_home];
    if (need_victim0) begin
      request_stamped.victim0 = home_candidate[0];
    end
    if (need_victim1) begin
      request_stamped.victim1 = need_victim0 ? home_candidate[1] : home_candidate[0];
    end
  end

  // Queue stamped requests, so the router's ready reaches no further than the queue
  sp_fifo #(
      .DEPTH (2),
      .data_t(msg_hdr_t)
  ) u_request_fifo (
      .clk      (clk),
      .rst      (rst),
      .in_valid (stamp),
      .in_ready (request_fifo_ready),
      .in_data  (request_stamped),
      .out_valid(request_fifo_valid),
      .out_ready(req_out.ready),
      .out_data (request_out),
      .count    (request_fifo_count)
  );

  assign req_out.valid = request_fifo_valid && !rst;
  assign req_out.hdr   = request_out;
  assign req_out.data  = '0;

  // Queue each answer for the bank named by its transaction number
  logic      [BANKS-1:0] answer_room;
  logic      [BANKS-1:0] answer_push;
  logic      [BANKS-1:0] answer_valid;
  message_t              answer_in;
  message_t              answer_out   [BANKS];
  txn_bank_t             rsp_bank;
  logic                  rsp_room;
  logic                  rsp_accept;
  logic                  rsp_answer;

  // A response that names no bank of this size goes to the bank of its low
  // bank bits, whose trackers take it as unexpected and log it
  assign rsp_bank = rsp_in.hdr.txn[TXN_BITS-1:TRACKER_INDEX_BITS] & txn_bank_t'(BANKS - 1);

  always_comb begin
    rsp_room = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (rsp_bank == txn_bank_t'(b)) begin
        rsp_room = answer_room[b];
      end
    end
  end

  assign rsp_in.ready   = !rst && rsp_room;
  assign rsp_accept     = rsp_in.valid && rsp_in.ready;
  assign answer_in.hdr  = rsp_in.hdr;
  assign answer_in.data = rsp_in.data;

  // Keep a queue per bank. A bank holds Data at its input until its install
  // pass has written it, so a shared register would stop the answers of every
  // other bank behind that Data.
  for (genvar b = 0; b < BANKS; b++) begin : gen_answer
    assign answer_push[b] = rsp_accept && (rsp_bank == txn_bank_t'(b));

    // The fill level is not needed, so its pin is left open
    /* verilator lint_off PINCONNECTEMPTY */
    sp_fifo #(
        .DEPTH (ANSWER_DEPTH),
        .data_t(message_t)
    ) u_answer (
        .clk      (clk),
        .rst      (rst),
        .in_valid (answer_push[b]),
        .in_ready (answer_room[b]),
        .in_data  (answer_in),
        .out_valid(answer_valid[b]),
        .out_ready(bank_rsp_ready[b] && !rst),
        .out_data (answer_out[b]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Close the writeback window of a request on its answer
  always_comb begin
    case (rsp_in.hdr.msg_type)
      MSG_DATA, MSG_GRANT_E, MSG_RETRY, MSG_COMP: rsp_answer = rsp_accept;
      default: rsp_answer = 1'b0;
    endcase
  end

  logic [NUM_NODES-1:0] wb_blocked;

  sp_wb_window #(
      .TRACKERS(TRACKERS)
  ) u_window (
      .clk         (clk),
      .rst         (rst),
      .stamp_valid (stamp),
      .stamp_txn   (select_hdr.txn),
      .stamp_home  (stamp_home),
      .stamp_count (wb_sent[stamp_home]),
      .answer_valid(rsp_answer),
      .answer_txn  (rsp_in.hdr.txn),
      .wb_sent     (wb_sent),
      .wb_blocked  (wb_blocked)
  );

  // Take one WB or snoop response per cycle into the always-on stream. The WB
  // ready looks neither at the WB's valid nor at its home, because the
  // writeback buffer settles its snoop takes against this ready in the same
  // cycle. A home at its window limit therefore holds back every WB.
  logic           stream_ready;
  logic           stream_push;
  logic           wb_eligible;
  logic           wb_accept;
  logic           snoop_accept;
  logic           snoop_first;
  message_t       stream_in;
  message_t       stream_out;
  node_id_t       wb_home;
  logic           stream_in_ready;
  logic           stream_out_valid;
  logic     [1:0] stream_count;

  assign wb_home            = wb_in.hdr.dst_node;
  assign stream_ready       = stream_in_ready && !rst_always_on;
  assign wb_eligible        = stream_ready && !(|wb_blocked);
  assign wb_in.ready        = wb_eligible && !(snoop_rsp_in.valid && snoop_first);
  assign snoop_rsp_in.ready = stream_ready && !(wb_in.valid && wb_eligible && !snoop_first);
  assign wb_accept          = wb_in.valid && wb_in.ready;
  assign snoop_accept       = snoop_rsp_in.valid && snoop_rsp_in.ready;
  assign stream_push        = wb_accept || snoop_accept;

  // Alternate when both are offered, WB first after reset
  always_ff @(posedge clk) begin
    if (rst_always_on) begin
      snoop_first <= 1'b0;
    end else if (stream_push) begin
      snoop_first <= wb_accept;
    end
  end

  // Number each WB as it joins the stream
  always_comb begin
    if (wb_accept) begin
      stream_in.hdr          = wb_in.hdr;
      stream_in.hdr.wb_count = wb_sent[wb_home] + 1'b1;
      stream_in.data         = wb_in.data;
    end else begin
      stream_in.hdr  = snoop_rsp_in.hdr;
      stream_in.data = snoop_rsp_in.data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_always_on) begin
      wb_sent <= '0;
    end else if (wb_accept) begin
      wb_sent[wb_home] <= wb_sent[wb_home] + 1'b1;
    end
  end

  sp_fifo #(
      .DEPTH (2),
      .data_t(message_t)
  ) u_stream (
      .clk      (clk),
      .rst      (rst_always_on),
      .in_valid (stream_push),
      .in_ready (stream_in_ready),
      .in_data  (stream_in),
      .out_valid(stream_out_valid),
      .out_ready(rsp_out.ready),
      .out_data (stream_out),
      .count    (stream_count)
  );

  assign rsp_out.valid = stream_out_valid && !rst_always_on;
  assign rsp_out.hdr   = stream_out.hdr;
  assign rsp_out.data  = stream_out.data;

  // Bank ports
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign bank_req_valid[b] = bank_req[b].valid;
    assign bank_req_hdr[b]   = bank_req[b].hdr;
    assign bank_req[b].ready = request_grant[b];

    assign bank_rsp[b].valid = answer_valid[b] && !rst;
    assign bank_rsp_hdr[b]   = answer_out[b].hdr;
    assign bank_rsp[b].hdr   = bank_rsp_hdr[b];
    assign bank_rsp[b].data  = answer_out[b].data;
    assign bank_rsp_ready[b] = bank_rsp[b].ready;
  end

  // Queued clean-victim addresses are only hints, so they may be lost in a reset
  assign idle = !select_valid && (stage_valid == '0) && !request_fifo_valid &&
      (answer_valid == '0);

endmodule
