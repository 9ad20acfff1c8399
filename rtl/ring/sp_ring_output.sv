// Ring stop output link

module sp_ring_output
  import sp_pkg::*;
#(
    parameter int REQ_SLOTS = 8,
    parameter int SNP_SLOTS = 4,
    parameter int RSP_SLOTS = 12
) (
    input logic clk,
    input logic gated_clk,
    input logic rst,
    input logic ready_out,
    input logic link_up,
    input logic [NUM_CLASSES-1:0] credit_in,

    // Messages passing through from the other link
    input  logic       [NUM_CLASSES-1:0] pass_valid,
    input  msg_hdr_t   [NUM_CLASSES-1:0] pass_hdr,
    input  line_data_t [NUM_CLASSES-1:0] pass_data,
    output logic       [NUM_CLASSES-1:0] pass_pop,
    input  logic       [NUM_CLASSES-1:0] pass_waiting,

    // Messages injected for this direction
    input  logic       [NUM_CLASSES-1:0] inject_valid,
    output logic       [NUM_CLASSES-1:0] inject_ready,
    input  msg_hdr_t   [NUM_CLASSES-1:0] inject_hdr,
    input  line_data_t [NUM_CLASSES-1:0] inject_data,

    // Slots handed back for the input of this link
    input logic [NUM_CLASSES-1:0] credit_return,

    sp_link_if.out link_out,

    output logic busy
);

  localparam int MAX_SLOTS = (REQ_SLOTS > SNP_SLOTS) ?
      ((REQ_SLOTS > RSP_SLOTS) ? REQ_SLOTS : RSP_SLOTS) :
      ((SNP_SLOTS > RSP_SLOTS) ? SNP_SLOTS : RSP_SLOTS);
  localparam int CREDIT_BITS = $clog2(MAX_SLOTS + 1);
  localparam int INJECT_DEPTH = 2;
  localparam int QUEUE_COUNT_BITS = $clog2(INJECT_DEPTH + 1);

  // Cycles an injection waits before it holds back passing messages of its class
  localparam int INJECT_PATIENCE = 16;
  localparam int WAIT_BITS = $clog2(INJECT_PATIENCE + 1);

  typedef logic [CREDIT_BITS-1:0] credit_count_t;
  typedef logic [WAIT_BITS-1:0] wait_count_t;

  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  // Injection queues on the gated clock
  message_t [NUM_CLASSES-1:0]                       queue_in;
  logic     [NUM_CLASSES-1:0]                       queue_valid;
  logic     [NUM_CLASSES-1:0]                       queue_pop;
  message_t [NUM_CLASSES-1:0]                       queue_message;
  logic     [NUM_CLASSES-1:0][QUEUE_COUNT_BITS-1:0] queue_count;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    assign queue_in[c].hdr  = inject_hdr[c];
    assign queue_in[c].data = inject_data[c];

    sp_fifo #(
        .DEPTH (INJECT_DEPTH),
        .data_t(message_t)
    ) u_queue (
        .clk      (gated_clk),
        .rst      (rst),
        .in_valid (inject_valid[c]),
        .in_ready (inject_ready[c]),
        .in_data  (queue_in[c]),
        .out_valid(queue_valid[c]),
        .out_ready(queue_pop[c]),
        .out_data (queue_message[c]),
        .count    (queue_count[c])
    );
  end

  // Credits held for the neighbour's slots, with the one arriving this cycle
  credit_count_t [NUM_CLASSES-1:0] credit_count;
  logic          [NUM_CLASSES-1:0] credit_one;
  logic          [NUM_CLASSES-1:0] credit_two;
  logic          [NUM_CLASSES-1:0] spend;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit
    assign credit_one[c] = link_up && ((credit_count[c] != '0) || credit_in[c]);
    assign credit_two[c] = link_up && ((credit_count[c] > credit_count_t'(1)) ||
        ((credit_count[c] == credit_count_t'(1)) && credit_in[c]));

    always_ff @(posedge clk) begin
      if (rst || !link_up) begin
        credit_count[c] <= '0;
      end else begin
        credit_count[c] <= credit_count[c] + credit_count_t'(credit_in[c]) -
            credit_count_t'(spend[c]);
      end
    end
  end

  // Serializer state for the data flits of the current message
  logic                          sending;
  logic                          sending_inject;
  msg_class_e                    sending_class;
  logic                          sending_high;

  // Injection wait counters
  wait_count_t [NUM_CLASSES-1:0] wait_count;
  logic        [NUM_CLASSES-1:0] urgent;

  // Apply the bubble rule and the starvation hold
  logic        [NUM_CLASSES-1:0] eligible_pass;
  logic        [NUM_CLASSES-1:0] eligible_inject;
  logic        [NUM_CLASSES-1:0] urgent_inject;
  logic        [NUM_CLASSES-1:0] inject_request;
  logic        [NUM_CLASSES-1:0] pass_grant;
  logic        [NUM_CLASSES-1:0] inject_grant;
  logic                          pick_pass;
  logic                          pick_inject;

  assign eligible_pass   = pass_valid & credit_one & ~urgent;
  assign eligible_inject = queue_valid & credit_two;
  assign urgent_inject   = eligible_inject & urgent;
  // Hold an injection while a passing message of its class is queued, even
  // behind a message for this node that hides it from pass_valid
  assign inject_request  = (urgent_inject != '0) ? urgent_inject : eligible_inject & ~pass_waiting;

  assign pick_pass       = !sending && (urgent_inject == '0) && (eligible_pass != '0);
  assign pick_inject     = !sending && !pick_pass && (inject_request != '0);

  sp_rr_arb #(
      .N(NUM_CLASSES)
  ) u_pass_arb (
      .clk    (clk),
      .rst    (rst),
      .request(eligible_pass),
      .accept (pick_pass),
      .grant  (pass_grant)
  );

  sp_rr_arb #(
      .N(NUM_CLASSES)
  ) u_inject_arb (
      .clk    (clk),
      .rst    (rst),
      .request(inject_request),
      .accept (pick_inject),
      .grant  (inject_grant)
  );

  // Select the picked header
  logic       [NUM_CLASSES-1:0] pick_grant;
  msg_class_e                   pick_class;
  msg_hdr_t                     pick_hdr;
  logic                         pick;

  assign pick       = pick_pass || pick_inject;
  assign pick_grant = pick_pass ? pass_grant : inject_grant;

  always_comb begin
    pick_class = CLASS_REQ;
    pick_hdr   = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pick_grant[c]) begin
        pick_class = msg_class_e'(c);
        pick_hdr   = pick_pass ? pass_hdr[c] : queue_message[c].hdr;
      end
    end
  end

  assign spend = pick ? pick_grant : '0;

  // Select the data flit being sent
  line_data_t sending_data;
  beat_data_t sending_half;
  logic       send_data;
  logic       finish_data;

  assign sending_data = sending_inject ? queue_message[sending_class].data :
      pass_data[sending_class];
  assign sending_half = sending_high ? sending_data[LINE_BITS-1:BEAT_BITS] :
      sending_data[BEAT_BITS-1:0];
  assign send_data = sending && link_up;
  assign finish_data = send_data && sending_high;

  // A message cut short by the neighbour's reset stays queued and is sent
  // again from its header once the link is back up.
  always_ff @(posedge clk) begin
    if (rst) begin
      sending        <= 1'b0;
      sending_inject <= 1'b0;
      sending_class  <= CLASS_REQ;
      sending_high   <= 1'b0;
    end else if (sending) begin
      sending      <= link_up && !sending_high;
      sending_high <= 1'b1;
    end else if (pick && pick_hdr.has_data) begin
      sending        <= 1'b1;
      sending_inject <= pick_inject;
      sending_class  <= pick_class;
      sending_high   <= 1'b0;
    end
  end

  // Release the source after its last flit
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pop
    logic last_here;

    assign last_here = finish_data && (sending_class == msg_class_e'(c));
    assign pass_pop[c]  = (pick_pass && pass_grant[c] && !pick_hdr.has_data) ||
        (last_here && !sending_inject);
    assign queue_pop[c] = (pick_inject && inject_grant[c] && !pick_hdr.has_data) ||
        (last_here && sending_inject);
  end

  // Count the cycles each queued injection has waited
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_wait
    logic waiting;

    assign waiting = queue_valid[c] && !(pick_inject && inject_grant[c]) &&
        !(sending && sending_inject && (sending_class == msg_class_e'(c)));
    assign urgent[c] = (wait_count[c] == wait_count_t'(INJECT_PATIENCE));

    always_ff @(posedge clk) begin
      if (rst || !waiting) begin
        wait_count[c] <= '0;
      end else if (!urgent[c]) begin
        wait_count[c] <= wait_count[c] + 1'b1;
      end
    end
  end

  // Stage one decides, stage two drives the link, so wake leads by a cycle
  logic                         stage1_valid;
  msg_class_e                   stage1_class;
  logic                         stage1_last;
  flit_t                        stage1_flit;
  logic       [NUM_CLASSES-1:0] stage1_credit;
  logic                         stage2_valid;
  msg_class_e                   stage2_class;
  logic                         stage2_last;
  flit_t                        stage2_flit;
  logic       [NUM_CLASSES-1:0] stage2_credit;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage1_valid  <= 1'b0;
      stage1_class  <= CLASS_REQ;
      stage1_last   <= 1'b0;
      stage1_credit <= '0;
      stage2_valid  <= 1'b0;
      stage2_class  <= CLASS_REQ;
      stage2_last   <= 1'b0;
      stage2_credit <= '0;
    end else begin
      stage1_valid  <= send_data || pick;
      stage1_class  <= sending ? sending_class : pick_class;
      stage1_last   <= sending ? sending_high : !pick_hdr.has_data;
      stage1_credit <= credit_return;
      stage2_valid  <= stage1_valid;
      stage2_class  <= stage1_class;
      stage2_last   <= stage1_last;
      stage2_credit <= stage1_credit;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (send_data) begin
      stage1_flit <= sending_half;
    end else if (pick) begin
      stage1_flit <= flit_t'(pick_hdr);
    end
    if (stage1_valid) begin
      stage2_flit <= stage1_flit;
    end
  end

  // Drive nothing but the flit payload while in reset
  assign link_out.flit       = stage2_flit;
  assign link_out.valid      = stage2_valid && !rst;
  assign link_out.flit_class = stage2_class;
  assign link_out.last       = stage2_last;
  assign link_out.credit     = rst ? '0 : stage2_credit;
  assign link_out.wake       = !rst && (stage1_valid || (stage1_credit != '0));
  assign link_out.ready      = ready_out;

  assign busy                = sending || stage1_valid || stage2_valid || (queue_count != '0);

endmodule
