// Ring input head timing

// The model queues are kept in blocking assignments, and the credit and wake inputs are not read
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_ring_head;
  import sp_pkg::*;

  localparam string TEST_NAME = "ring_input_head";
  localparam node_id_t NODE = node_id_t'(1);
  localparam int REQ_SLOTS = 8;
  localparam int SNP_SLOTS = 4;
  localparam int RSP_SLOTS = 12;
  localparam int CLASS_SLOTS[NUM_CLASSES] = '{REQ_SLOTS, SNP_SLOTS, RSP_SLOTS};
  localparam int PHASE_CYCLES = 3000;
  localparam int CYCLE_LIMIT = 30000;

  // Cycles from the last flit on the link pins to the message at the head
  localparam int HEAD_DELAY = 2;

  typedef struct {
    int       number;
    logic     has_data;
    node_id_t destination;
    int       ready_cycle;
  } expected_t;

  typedef enum int {
    POP_AT_ONCE,
    POP_RANDOM,
    POP_NEVER,
    POP_ALTERNATE
  } pop_policy_e;

  logic clk;
  logic rst;
  logic stop_ready;
  int cycle;
  int now;
  int errors;
  int seed;

  logic link_up;
  logic [NUM_CLASSES-1:0] credit_in;
  logic wake_seen;
  logic [NUM_CLASSES-1:0] head_valid;
  msg_hdr_t [NUM_CLASSES-1:0] head_hdr;
  line_data_t [NUM_CLASSES-1:0] head_data;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_CLASSES-1:0] pass_waiting;
  logic [NUM_CLASSES-1:0] credit_return;
  logic busy;

  int returned[NUM_CLASSES];
  int spent[NUM_CLASSES];
  int sent_messages[NUM_CLASSES];
  int taken_messages[NUM_CLASSES];
  int staged_takes;
  int full_takes;
  expected_t expected[NUM_CLASSES][$];

  sp_link_if link ();

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  sp_ring_input #(
      .REQ_SLOTS(REQ_SLOTS),
      .SNP_SLOTS(SNP_SLOTS),
      .RSP_SLOTS(RSP_SLOTS)
  ) u_dut (
      .clk          (clk),
      .gated_clk    (clk),
      .rst          (rst),
      .stop_ready   (stop_ready),
      .node_id      (NODE),
      .link_in      (link),
      .link_up      (link_up),
      .credit_in    (credit_in),
      .wake_seen    (wake_seen),
      .head_valid   (head_valid),
      .head_hdr     (head_hdr),
      .head_data    (head_data),
      .pop          (pop),
      .pass_waiting (pass_waiting),
      .credit_return(credit_return),
      .busy         (busy)
  );

  // Count the slots handed back per class
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) for (int c = 0; c < NUM_CLASSES; c++) if (credit_return[c]) returned[c]++;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL %s: watchdog after %0d cycles", TEST_NAME, CYCLE_LIMIT);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", now, text);
  endfunction

  function automatic line_data_t line_of(int number);
    line_data_t data;
    for (int w = 0; w < LINE_BITS / 64; w++) data[w*64+:64] = {32'(number), 32'(w)};
    return data;
  endfunction

  function automatic msg_hdr_t header_of(expected_t message);
    msg_hdr_t hdr = '0;
    hdr.msg_type = message.has_data ? MSG_DATA : MSG_COMP;
    hdr.src_node = node_id_t'(0);
    hdr.dst_node = message.destination;
    hdr.addr = line_addr_t'(message.number);
    hdr.has_data = message.has_data;
    return hdr;
  endfunction

  // Compare every head, its valid flag and the passing count with the model
  function automatic void check_heads();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic expect_valid;
      logic expect_passing;
      expect_valid   = (expected[c].size() != 0) && (expected[c][0].ready_cycle <= now);
      expect_passing = 1'b0;
      foreach (expected[c][k]) begin
        if ((expected[c][k].ready_cycle <= now) && (expected[c][k].destination != NODE))
          expect_passing = 1'b1;
      end
      if (head_valid[c] != expect_valid)
        fail($sformatf("class %0d head valid %0b, expected %0b", c, head_valid[c], expect_valid));
      if (pass_waiting[c] != expect_passing)
        fail($sformatf("class %0d passing %0b, expected %0b", c, pass_waiting[c], expect_passing));
      if (head_valid[c] && expect_valid) begin
        if (head_hdr[c] != header_of(expected[c][0]))
          fail($sformatf(
               "class %0d head is message %0d, expected %0d",
               c,
               head_hdr[c].addr,
               expected[c][0].number
               ));
        if (expected[c][0].has_data && (head_data[c] != line_of(expected[c][0].number)))
          fail($sformatf("class %0d message %0d carries the wrong line", c, expected[c][0].number));
      end
    end
  endfunction

  // Pick the heads to take this cycle
  function automatic void choose_pops(pop_policy_e policy);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic take;
      case (policy)
        POP_AT_ONCE: take = 1'b1;
        POP_RANDOM: take = ($urandom_range(99) < 40);
        POP_ALTERNATE: take = (now % 2 == c % 2);
        default: take = 1'b0;
      endcase
      pop[c] = head_valid[c] && (expected[c].size() != 0) && take;
      if (pop[c]) begin
        if (expected[c][0].ready_cycle == now) staged_takes++;
        if (expected[c].size() > 1 && expected[c][1].ready_cycle < now) full_takes++;
        void'(expected[c].pop_front());
        taken_messages[c]++;
      end
    end
  endfunction

  // Flits of the message being sent
  int    flits_left;
  flit_t send_flits     [1+DATA_FLITS];
  int    flit_index;
  int    message_class;
  int    message_number;

  // Start a message of a class that holds a credit, with a gap of up to max_gap idle cycles
  function automatic void drive_link(int max_gap, int data_percent, logic start);
    link.valid = 1'b0;
    link.last  = 1'b0;
    if (start && (flits_left == 0) && ($urandom_range(max_gap) == 0)) begin
      int first;
      first = $urandom_range(NUM_CLASSES - 1);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int c;
        c = (first + k) % NUM_CLASSES;
        if ((flits_left == 0) && (returned[c] > spent[c])) begin
          expected_t  message;
          msg_hdr_t   hdr;
          line_data_t data;
          message.number = message_number++;
          message.has_data = ($urandom_range(99) < data_percent);
          message.destination = ($urandom_range(3) == 0) ? node_id_t'(NODE + 1) : NODE;
          hdr = header_of(message);
          data = line_of(message.number);
          send_flits[0] = FLIT_BITS'(hdr);
          for (int f = 0; f < DATA_FLITS; f++) send_flits[1+f] = data[f*FLIT_BITS+:FLIT_BITS];
          flits_left = message.has_data ? 1 + DATA_FLITS : 1;
          flit_index = 0;
          message_class = c;
          message.ready_cycle = now + flits_left - 1 + HEAD_DELAY;
          expected[c].push_back(message);
          spent[c]++;
          sent_messages[c]++;
        end
      end
    end
    if (flits_left != 0) begin
      link.valid = 1'b1;
      link.flit_class = msg_class_e'(message_class);
      link.flit = send_flits[flit_index];
      link.last = (flits_left == 1);
      flit_index++;
      flits_left--;
    end
  endfunction

  // Run one phase cycle by cycle at the falling edge
  task automatic run_phase(string name, int cycles, pop_policy_e policy, int max_gap,
                           int data_percent);
    $display("[%0d] %s, %0d cycles", now, name, cycles);
    for (int k = 0; k < cycles; k++) begin
      check_heads();
      choose_pops(policy);
      drive_link(max_gap, data_percent, 1'b1);
      @(negedge clk);
      now++;
    end
    pop = '0;
    link.valid = 1'b0;
    link.last = 1'b0;
  endtask

  // Stop sending, finish the message in flight and take every head
  task automatic drain(string name);
    int quiet;
    $display("[%0d] %s", now, name);
    quiet = 0;
    while (quiet < 8) begin
      check_heads();
      choose_pops(POP_AT_ONCE);
      drive_link(0, 0, 1'b0);
      @(negedge clk);
      now++;
      if (expected[0].size() + expected[1].size() + expected[2].size() == 0) quiet++;
    end
  endtask

  // Send without taking until every class has all its slots filled
  task automatic fill(string name);
    int filled;
    int waited;
    $display("[%0d] %s", now, name);
    filled = 0;
    waited = 0;
    while (filled != NUM_CLASSES && waited < PHASE_CYCLES) begin
      check_heads();
      choose_pops(POP_NEVER);
      drive_link(0, 50, 1'b1);
      @(negedge clk);
      now++;
      waited++;
      filled = 0;
      for (int c = 0; c < NUM_CLASSES; c++)
      if ((expected[c].size() == CLASS_SLOTS[c]) && (flits_left == 0)) filled++;
    end
    if (filled != NUM_CLASSES) fail("slots never filled");
    $display("[%0d] every slot taken: %0d %0d %0d", now, expected[0].size(), expected[1].size(),
             expected[2].size());
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    now = 0;
    flits_left = 0;
    message_number = 0;
    staged_takes = 0;
    full_takes = 0;
    rst = 1'b1;
    stop_ready = 1'b0;
    pop = '0;
    link.valid = 1'b0;
    link.flit_class = CLASS_REQ;
    link.last = 1'b0;
    link.flit = '0;
    link.credit = '0;
    link.wake = 1'b0;
    link.ready = 1'b0;
    foreach (returned[c]) begin
      returned[c] = 0;
      spent[c] = 0;
      sent_messages[c] = 0;
      taken_messages[c] = 0;
    end
    $display("%s: node %0d, seed %0d, slots %0d %0d %0d", TEST_NAME, NODE, seed, REQ_SLOTS,
             SNP_SLOTS, RSP_SLOTS);

    // Bring the link up
    repeat (4) @(negedge clk);
    rst = 1'b0;
    stop_ready = 1'b1;
    link.ready = 1'b1;
    @(negedge clk);
    @(negedge clk);

    // Heads taken in the cycle they appear, headers back to back
    run_phase("headers back to back, each head taken at once", PHASE_CYCLES, POP_AT_ONCE, 0, 0);
    run_phase("mixed messages back to back, each head taken at once", PHASE_CYCLES, POP_AT_ONCE, 0,
              50);
    run_phase("mixed messages, heads taken on alternate cycles", PHASE_CYCLES, POP_ALTERNATE, 1,
              50);
    run_phase("mixed messages with gaps, heads taken at random", PHASE_CYCLES, POP_RANDOM, 3, 50);
    drain("drain");

    // Full buffers drained at full rate while new messages arrive
    fill("fill every slot");
    run_phase("full buffers drained at full rate while sending", PHASE_CYCLES / 2, POP_AT_ONCE, 0,
              50);
    fill("fill every slot again");
    run_phase("full buffers taken at random while sending", PHASE_CYCLES / 2, POP_RANDOM, 0, 30);
    drain("final drain");

    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("  class %0d: %0d sent, %0d taken", c, sent_messages[c], taken_messages[c]);
      if (sent_messages[c] != taken_messages[c])
        fail($sformatf("class %0d: %0d sent, %0d taken", c, sent_messages[c], taken_messages[c]));
      if (returned[c] != spent[c] + CLASS_SLOTS[c])
        fail($sformatf(
             "class %0d: %0d slots returned for %0d messages and %0d slots",
             c,
             returned[c],
             spent[c],
             CLASS_SLOTS[c]
             ));
    end
    $display("  %0d heads taken in the cycle they appeared, %0d with the next one already stored",
             staged_takes, full_takes);
    if (staged_takes == 0 || full_takes == 0) fail("a head case was not reached");
    if (busy) fail("input still busy with every message read");

    if (errors == 0) $display("PASS %s", TEST_NAME);
    else $display("FAIL %s: %0d errors", TEST_NAME, errors);
    $finish;
  end

endmodule
