// Snoop responder test

// Testbench processes share the error count, keep their bookkeeping in
// blocking assignments and read only some fields of a header
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

module tb_snoop_responder;
  import sp_pkg::*;

  localparam string TEST_NAME = "snoop_responder_unit";
  localparam node_id_t NODE = node_id_t'(1);
  localparam int CYCLE_LIMIT = 200000;
  localparam int HANDLER_LATENCY_MAX = 12;

  typedef struct {
    msg_hdr_t hdr;
    longint   taken;
  } own_t;

  typedef struct {
    msg_hdr_t   hdr;
    line_data_t data;
    longint     due;
  } handler_answer_t;

  logic   clk;
  logic   rst;
  longint cycle;
  int     errors;
  string  first_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void tb_error(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // Device under test
  logic        cache_reset;
  logic        cache_ready;
  logic        cache_off;
  err_report_t err;

  sp_msg_if snoop_in ();
  sp_msg_if handler_snoop ();
  sp_msg_if handler_rsp ();
  sp_msg_if snoop_rsp ();

  sp_snoop_responder u_dut (
      .clk          (clk),
      .rst          (rst),
      .node_id      (NODE),
      .cache_reset  (cache_reset),
      .cache_ready  (cache_ready),
      .cache_off    (cache_off),
      .snoop_in     (snoop_in),
      .handler_snoop(handler_snoop),
      .handler_rsp  (handler_rsp),
      .snoop_rsp    (snoop_rsp),
      .err          (err)
  );

  // Traffic controls, set by the test sequence
  int              offer_percent;
  int              handler_ready_percent;
  int              rsp_ready_percent;
  bit              rsp_stall;

  // Bookkeeping
  msg_hdr_t        offer_queue           [$];
  own_t            own_expected          [$];
  handler_answer_t handler_pending       [$];
  handler_answer_t handler_expected      [$];
  bit              in_taken;
  bit              handler_rsp_taken;
  int              snoops_answered;
  int              messages_dropped;
  int              errors_reported;
  int              handler_snoops;
  int              handler_others;
  int              handler_answers;

  // Any field value, then the type asked for
  function automatic msg_hdr_t random_header(msg_type_e msg_type);
    logic [HDR_BITS-1:0] bits;
    msg_hdr_t hdr;
    bits = '0;
    for (int word = 0; word < (HDR_BITS + 31) / 32; word++) begin
      bits = (bits << 32) | HDR_BITS'($urandom);
    end
    hdr = msg_hdr_t'(bits);
    hdr.msg_type = msg_type;
    return hdr;
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic bit is_snoop(msg_hdr_t hdr);
    return (hdr.msg_type == MSG_SNP_SHARED) || (hdr.msg_type == MSG_SNP_INV);
  endfunction

  function automatic msg_type_e random_snoop_type();
    return ($urandom_range(1) != 0) ? MSG_SNP_SHARED : MSG_SNP_INV;
  endfunction

  // Any 5-bit type code other than the two snoops, defined or not
  function automatic msg_type_e random_other_type();
    logic [4:0] code;
    do code = 5'($urandom_range(31)); while (code == 5'h08 || code == 5'h09);
    return msg_type_e'(code);
  endfunction

  // The responder answers whenever the cache domain cannot
  function automatic bit responding();
    return cache_reset || !cache_ready || cache_off;
  endfunction

  function automatic msg_hdr_t own_answer(msg_hdr_t snoop);
    msg_hdr_t answer = '0;
    answer.msg_type = MSG_SNP_RSP;
    answer.src_node = NODE;
    answer.dst_node = snoop.src_node;
    answer.home_txn = snoop.home_txn;
    answer.addr     = snoop.addr;
    answer.state    = STATE_I;
    return answer;
  endfunction

  // Drive the inputs between clock edges, from what the last edge saw. The
  // delay lets the test sequence change rst and the cache state first.
  always @(negedge clk) begin
    #1;
    if (rst) begin
      snoop_in.valid = 1'b0;
      handler_rsp.valid = 1'b0;
    end else begin
      if (snoop_in.valid && in_taken) snoop_in.valid = 1'b0;
      if (!snoop_in.valid && offer_queue.size() != 0 && $urandom_range(99) < offer_percent) begin
        snoop_in.hdr   = offer_queue.pop_front();
        snoop_in.data  = random_line_data();
        snoop_in.valid = 1'b1;
      end
      if (handler_rsp.valid && handler_rsp_taken) handler_rsp.valid = 1'b0;
      if (!handler_rsp.valid && handler_pending.size() != 0 && handler_pending[0].due <= cycle) begin
        handler_rsp.hdr   = handler_pending[0].hdr;
        handler_rsp.data  = handler_pending[0].data;
        handler_rsp.valid = 1'b1;
        handler_expected.push_back(handler_pending.pop_front());
      end
    end
    handler_snoop.ready = ($urandom_range(99) < handler_ready_percent);
    snoop_rsp.ready = !rsp_stall && ($urandom_range(99) < rsp_ready_percent);
  end

  // Check every port at the clock edge
  bit              respond;
  bit              taken;
  bit              drop_now;
  bit              own_waiting;
  handler_answer_t answer;
  own_t            own;
  bit              rsp_refused;
  msg_hdr_t        rsp_refused_hdr;

  always @(posedge clk) begin
    respond = responding();
    taken = snoop_in.valid && snoop_in.ready;
    drop_now = 1'b0;
    in_taken = taken;
    handler_rsp_taken = handler_rsp.valid && handler_rsp.ready;

    if (rst) begin
      if (snoop_in.ready || snoop_rsp.valid || handler_snoop.valid || handler_rsp.ready)
        tb_error("a port is open during reset");
      if (err.valid) tb_error("error reported during reset");
      rsp_refused = 1'b0;
      own_expected.delete();
      handler_pending.delete();
      handler_expected.delete();
      in_taken = 1'b0;
      handler_rsp_taken = 1'b0;
    end else begin
      own_waiting = (own_expected.size() != 0) && (own_expected[0].taken < cycle);

      // Port steering
      if (respond) begin
        if (handler_snoop.valid) tb_error("handler offered a message while the responder answers");
        if (taken && own_waiting) tb_error("message taken while an own answer is held");
      end else begin
        if (handler_snoop.valid !== snoop_in.valid)
          tb_error("handler valid differs from the input");
        if (snoop_in.valid && handler_snoop.hdr !== snoop_in.hdr)
          tb_error("handler header differs from the input");
        if (snoop_in.valid && snoop_in.ready !== handler_snoop.ready)
          tb_error("input ready differs from the handler's");
      end

      // Messages taken
      if (taken && respond && is_snoop(snoop_in.hdr)) begin
        own_expected.push_back('{hdr: own_answer(snoop_in.hdr), taken: cycle});
      end else if (taken && respond) begin
        drop_now = 1'b1;
        messages_dropped++;
      end else if (taken) begin
        if (is_snoop(snoop_in.hdr)) begin
          answer.hdr = own_answer(snoop_in.hdr);
          answer.hdr.state = STATE_S;
          answer.hdr.has_data = 1'b1;
          answer.data = random_line_data();
          answer.due = cycle + longint'($urandom_range(HANDLER_LATENCY_MAX));
          handler_pending.push_back(answer);
          handler_snoops++;
        end else begin
          handler_others++;
        end
      end

      // Error report
      if (err.valid) errors_reported++;
      if (drop_now) begin
        if (!err.valid || err.kind != ERR_PROTOCOL || err.addr != snoop_in.hdr.addr || err.more != '0)
          tb_error($sformatf(
                   "type %h for line %h dropped, report valid %0b kind %0d line %h",
                   snoop_in.hdr.msg_type,
                   snoop_in.hdr.addr,
                   err.valid,
                   err.kind,
                   err.addr
                   ));
      end else if (err.valid) begin
        tb_error($sformatf(
                 "error kind %0d for line %h reported with nothing dropped", err.kind, err.addr));
      end

      // Answers, where one refused stays until it is taken
      if (rsp_refused && (!snoop_rsp.valid || snoop_rsp.hdr !== rsp_refused_hdr))
        tb_error($sformatf(
                 "refused answer for line %h changed before it was taken", rsp_refused_hdr.addr));
      if (snoop_rsp.valid && snoop_rsp.ready) begin
        if (handler_rsp_taken) begin
          if (own_waiting && !rsp_refused) tb_error("handler answer sent ahead of an own answer");
          if (handler_expected.size() == 0) begin
            tb_error("handler answer sent that the handler never offered");
          end else begin
            answer = handler_expected.pop_front();
            if (snoop_rsp.hdr !== answer.hdr || snoop_rsp.data !== answer.data)
              tb_error($sformatf("handler answer for line %h changed on its way", answer.hdr.addr));
            handler_answers++;
          end
        end else if (!own_waiting) begin
          tb_error($sformatf("answer for line %h with no snoop to answer", snoop_rsp.hdr.addr));
        end else begin
          own = own_expected.pop_front();
          if (snoop_rsp.hdr !== own.hdr)
            tb_error($sformatf(
                     "own answer for line %h has header %h, expected %h",
                     own.hdr.addr,
                     snoop_rsp.hdr,
                     own.hdr
                     ));
          snoops_answered++;
        end
      end else if (handler_rsp_taken) begin
        tb_error("handler answer taken without being sent");
      end
      rsp_refused = snoop_rsp.valid && !snoop_rsp.ready;
      rsp_refused_hdr = snoop_rsp.hdr;
    end
  end

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_state(bit reset_held, bit ready, bit off);
    @(negedge clk);
    cache_reset = reset_held;
    cache_ready = ready;
    cache_off   = off;
  endtask

  function automatic void offer_one(msg_type_e msg_type);
    offer_queue.push_back(random_header(msg_type));
  endfunction

  task automatic offer(int count, int other_percent);
    repeat (count) begin
      offer_one(($urandom_range(99) < other_percent) ? random_other_type() : random_snoop_type());
    end
  endtask

  // Wait until everything offered has been taken and answered
  task automatic drain(string phase);
    int waited = 0;
    while ((offer_queue.size() != 0 || snoop_in.valid || own_expected.size() != 0 ||
            handler_pending.size() != 0 || handler_rsp.valid) && waited < 5000) begin
      tick();
      waited++;
    end
    if (waited >= 5000) tb_error($sformatf("%s: traffic still pending after 5000 cycles", phase));
    tick(2);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    tick(cycles);
    rst = 1'b0;
  endtask

  // Phases
  task automatic test_cache_reset();
    $display("[%0d] snoops while the cache domain is in reset", cycle);
    set_state(1'b1, 1'b0, 1'b0);
    offer(40, 0);
    drain("cache reset");
  endtask

  task automatic test_initialization();
    $display("[%0d] snoops and other messages while the tags are initialized", cycle);
    set_state(1'b0, 1'b0, 1'b0);
    offer(60, 30);
    drain("initialization");
  endtask

  task automatic test_cache_on();
    int others_before = handler_others;
    $display("[%0d] every message passed to the handler while the cache is on", cycle);
    set_state(1'b0, 1'b1, 1'b0);
    offer(80, 25);
    drain("cache on");
    if (handler_others == others_before) tb_error("no other message reached the handler");
  endtask

  task automatic test_cache_off_types();
    int dropped_before = messages_dropped;
    $display("[%0d] every type code while the cache is off", cycle);
    set_state(1'b0, 1'b1, 1'b1);
    for (int code = 0; code < 32; code++) offer_one(msg_type_e'(5'(code)));
    drain("cache off, type codes");
    if (messages_dropped - dropped_before != 30)
      tb_error($sformatf("%0d messages dropped, expected 30", messages_dropped - dropped_before));
  endtask

  // Hold the answer channel so that the own answer waits, then release it
  task automatic test_answer_stall();
    int dropped_before = messages_dropped;
    $display("[%0d] answer channel held while messages queue up", cycle);
    set_state(1'b0, 1'b1, 1'b1);
    offer_percent = 100;
    rsp_stall = 1'b1;
    offer_one(MSG_SNP_INV);
    offer_one(MSG_DATA);
    offer_one(MSG_WB);
    offer_one(MSG_SNP_SHARED);
    tick(50);
    if (messages_dropped != dropped_before)
      tb_error("message dropped while an own answer was held");
    if (own_expected.size() != 1) tb_error($sformatf("%0d own answers held", own_expected.size()));
    rsp_stall = 1'b0;
    drain("answer stall");
    if (messages_dropped - dropped_before != 2) tb_error("dropped messages after the stall");
    offer_percent = 70;
  endtask

  // Handler answers in flight as the cache goes off, and own answers ahead of them
  task automatic test_handover();
    $display("[%0d] cache off with handler answers still in flight", cycle);
    set_state(1'b0, 1'b1, 1'b0);
    offer(20, 0);
    tick(15);
    set_state(1'b0, 1'b1, 1'b1);
    offer(30, 30);
    drain("handover");
  endtask

  task automatic test_random(int messages);
    $display("[%0d] %0d messages with random state changes", cycle, messages);
    fork
      offer(messages, 20);
      begin
        while (offer_queue.size() != 0) begin
          tick($urandom_range(1, 40));
          set_state($urandom_range(5) == 0, $urandom_range(3) != 0, $urandom_range(2) == 0);
        end
      end
    join
    drain("random");
    set_state(1'b0, 1'b1, 1'b0);
  endtask

  // Reset of the always-on domain in mid-traffic, then a snoop in its first cycle after
  task automatic test_reset_mid_traffic();
    int answered_before;
    $display("[%0d] reset in mid-traffic", cycle);
    set_state(1'b0, 1'b1, 1'b1);
    offer(30, 30);
    tick(20);
    apply_reset(4);
    offer_queue.delete();
    tick(3);
    $display("[%0d] snoop in the first cycle after reset", cycle);
    set_state(1'b1, 1'b0, 1'b0);
    offer_percent = 100;
    rsp_stall = 1'b1;
    offer_one(MSG_SNP_SHARED);
    rst = 1'b1;
    tick(3);
    answered_before = snoops_answered;
    rst = 1'b0;
    tick();
    if (!in_taken) tb_error("snoop not taken in the first cycle after reset");
    rsp_stall = 1'b0;
    drain("after reset");
    if (snoops_answered != answered_before + 1) tb_error("snoop after reset not answered");
    offer_percent = 70;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst = 1'b1;
    cache_reset = 1'b1;
    cache_ready = 1'b0;
    cache_off = 1'b0;
    offer_percent = 70;
    handler_ready_percent = 60;
    rsp_ready_percent = 60;
    rsp_stall = 1'b0;
    snoops_answered = 0;
    messages_dropped = 0;
    errors_reported = 0;
    handler_snoops = 0;
    handler_others = 0;
    handler_answers = 0;
    snoop_in.valid = 1'b0;
    snoop_in.hdr = '0;
    snoop_in.data = '0;
    handler_rsp.valid = 1'b0;
    handler_rsp.hdr = '0;
    handler_rsp.data = '0;
    void'($urandom(11));
    $display("%s: node %0d", TEST_NAME, NODE);

    fork
      begin
        offer_one(MSG_SNP_INV);
        tick(6);
        if (snoop_in.ready || snoop_rsp.valid) tb_error("port open during reset");
        rst = 1'b0;
        test_cache_reset();
        test_initialization();
        test_cache_on();
        test_cache_off_types();
        test_answer_stall();
        test_handover();
        test_random(3000);
        test_reset_mid_traffic();
      end
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        tb_error($sformatf("watchdog after %0d cycles", CYCLE_LIMIT));
      end
    join_any

    if (messages_dropped != errors_reported)
      tb_error($sformatf(
               "%0d messages dropped, %0d errors reported", messages_dropped, errors_reported));
    if (messages_dropped == 0 || snoops_answered == 0 || handler_answers == 0)
      tb_error("a kind of traffic never ran");
    $display(
        "[%0d] %0d own answers, %0d dropped and reported, %0d of %0d handler answers, %0d others to the handler",
        cycle, snoops_answered, messages_dropped, handler_answers, handler_snoops, handler_others);
    if (errors == 0) $display("PASS %s", TEST_NAME);
    else $display("FAIL %s: %s", TEST_NAME, first_error);
    $finish;
  end

endmodule
