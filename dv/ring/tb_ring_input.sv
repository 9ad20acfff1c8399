// Ring input headers without a slot

// The slot count is kept in blocking assignments, and the credit and wake inputs are not read
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_ring_input;
  import sp_pkg::*;

  localparam string TEST_NAME = "ring_input_no_slot";
  localparam node_id_t NODE = node_id_t'(2);
  localparam int REQ_SLOTS = 8;
  localparam int SNP_SLOTS = 4;
  localparam int RSP_SLOTS = 12;
  localparam int CYCLE_LIMIT = 2000;

  logic clk;
  logic rst;
  logic stop_ready;
  int cycle;
  int errors;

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
    $display("[%0d] ERROR %s", cycle, text);
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic msg_hdr_t header(msg_type_e kind, int number, logic has_data);
    msg_hdr_t hdr = '0;
    hdr.msg_type = kind;
    hdr.src_node = node_id_t'(0);
    hdr.dst_node = NODE;
    hdr.addr = line_addr_t'(number);
    hdr.has_data = has_data;
    return hdr;
  endfunction

  function automatic line_data_t line_of(int number);
    line_data_t data;
    for (int w = 0; w < LINE_BITS / 64; w++) data[w*64+:64] = {32'(number), 32'(w)};
    return data;
  endfunction

  // Drive one message flit by flit, a header alone or a header and its line
  task automatic send(msg_class_e kind, msg_hdr_t hdr, line_data_t data);
    int flits = hdr.has_data ? 1 + DATA_FLITS : 1;
    for (int f = 0; f < flits; f++) begin
      link.valid = 1'b1;
      link.flit_class = kind;
      link.last = (f == flits - 1);
      link.flit = (f == 0) ? FLIT_BITS'(hdr) : data[(f-1)*FLIT_BITS+:FLIT_BITS];
      step();
    end
    link.valid = 1'b0;
    link.last = 1'b0;
  endtask

  // Take the head of a class and compare it with the message expected there
  task automatic take(msg_class_e kind, int number, logic has_data);
    if (!head_valid[kind]) begin
      fail($sformatf("class %0d empty, message %0d expected", kind, number));
      return;
    end
    if (head_hdr[kind].addr != line_addr_t'(number))
      fail($sformatf("class %0d head is message %0d, expected %0d", kind, head_hdr[kind].addr,
                     number));
    if (has_data && head_data[kind] != line_of(number))
      fail($sformatf("class %0d message %0d carries the wrong line", kind, number));
    pop[kind] = 1'b1;
    step();
    pop[kind] = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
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
    foreach (returned[c]) returned[c] = 0;
    $display("%s: node %0d, %0d request slots", TEST_NAME, NODE, REQ_SLOTS);

    // Bring the link up and let every slot be returned
    step(4);
    rst = 1'b0;
    stop_ready = 1'b1;
    link.ready = 1'b1;
    step(RSP_SLOTS + 8);
    if (!link_up) fail("link not up after start-up");
    if (returned[CLASS_REQ] != REQ_SLOTS || returned[CLASS_RSP] != RSP_SLOTS)
      fail($sformatf("%0d request and %0d response slots returned at start-up",
                     returned[CLASS_REQ], returned[CLASS_RSP]));
    foreach (returned[c]) returned[c] = 0;

    // Fill every request slot with messages that stay unread, alternating lines and headers
    for (int k = 0; k < REQ_SLOTS; k++)
    send(CLASS_REQ, header(MSG_WR_FULL, k, k % 2 == 0), line_of(k));
    step(4);
    if (pass_waiting != '0) fail("messages for this node counted as passing");
    $display("[%0d] %0d request slots taken, none read", cycle, REQ_SLOTS);

    // Send a request with a line and one without, neither with a slot
    send(CLASS_REQ, header(MSG_WR_FULL, 100, 1'b1), line_of(100));
    send(CLASS_REQ, header(MSG_RD_SHARED, 101, 1'b0), '0);
    step(4);
    if (returned[CLASS_REQ] != 0)
      fail($sformatf("%0d request slots returned for messages sent without a slot",
                     returned[CLASS_REQ]));
    $display("[%0d] two requests sent without a slot", cycle);

    // A response arriving right behind them is still taken
    send(CLASS_RSP, header(MSG_DATA, 200, 1'b1), line_of(200));
    step(4);
    take(CLASS_RSP, 200, 1'b1);

    // Only the messages that had slots come out, in order
    for (int k = 0; k < REQ_SLOTS; k++) take(CLASS_REQ, k, k % 2 == 0);
    step(4);
    if (head_valid[CLASS_REQ]) fail($sformatf("message %0d taken without a slot", head_hdr[CLASS_REQ].addr));
    if (returned[CLASS_REQ] != REQ_SLOTS)
      fail($sformatf("%0d request slots returned after %0d reads", returned[CLASS_REQ], REQ_SLOTS));
    $display("[%0d] %0d requests read back, the two without a slot discarded", cycle, REQ_SLOTS);

    // The class works on after the discards
    send(CLASS_REQ, header(MSG_WR_FULL, 300, 1'b1), line_of(300));
    step(4);
    take(CLASS_REQ, 300, 1'b1);
    step(4);
    if (busy) fail("input still busy with every message read");

    if (errors == 0) $display("PASS %s", TEST_NAME);
    else $display("FAIL %s: %0d errors", TEST_NAME, errors);
    $finish;
  end

endmodule
