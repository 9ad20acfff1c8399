// Message router random test

// Testbench processes share the error count, keep their bookkeeping in
// blocking assignments and read only some fields of a header
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

module tb_sp_msg_router;
  import sp_pkg::*;

  parameter bit RING_EN = 1'b1;

  localparam string TEST_NAME = RING_EN ? "router_random_ring" : "router_random_standalone";
  localparam node_id_t NODE = node_id_t'(1);
  localparam longint CYCLE_LIMIT = 200000;
  localparam int SINK_DEPTH = 2;

  // Sources, named from the router's side
  localparam int SOURCES = 8;
  localparam int FROM_CACHE_REQ = 0;
  localparam int FROM_IO_REQ = 1;
  localparam int FROM_CACHE_RSP = 2;
  localparam int FROM_HOME_RSP = 3;
  localparam int FROM_HOME_SNP = 4;
  localparam int FROM_RING_REQ = 5;
  localparam int FROM_RING_SNP = 6;
  localparam int FROM_RING_RSP = 7;

  // Sinks
  localparam int SINKS = 8;
  localparam int TO_HOME_REQ = 0;
  localparam int TO_HOME_RSP = 1;
  localparam int TO_CACHE_RSP = 2;
  localparam int TO_IO_RSP = 3;
  localparam int TO_CACHE_SNP = 4;
  localparam int TO_RING_REQ = 5;
  localparam int TO_RING_SNP = 6;
  localparam int TO_RING_RSP = 7;

  localparam int SEQUENCE_BITS = 24;

  typedef struct {
    msg_hdr_t   hdr;
    line_data_t data;
    longint     accepted;
  } record_t;

  logic   clk;
  logic   rst;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Ports
  logic     home_wake;
  sp_msg_if source_bus[SOURCES] ();
  sp_msg_if sink_bus[SINKS] ();

  sp_msg_router #(
      .RING_EN(RING_EN)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .node_id        (NODE),
      .ring_inject_req(sink_bus[TO_RING_REQ]),
      .ring_inject_snp(sink_bus[TO_RING_SNP]),
      .ring_inject_rsp(sink_bus[TO_RING_RSP]),
      .ring_eject_req (source_bus[FROM_RING_REQ]),
      .ring_eject_snp (source_bus[FROM_RING_SNP]),
      .ring_eject_rsp (source_bus[FROM_RING_RSP]),
      .cache_req_out  (source_bus[FROM_CACHE_REQ]),
      .cache_rsp_out  (source_bus[FROM_CACHE_RSP]),
      .cache_rsp_in   (sink_bus[TO_CACHE_RSP]),
      .cache_snp_in   (sink_bus[TO_CACHE_SNP]),
      .io_req_out     (source_bus[FROM_IO_REQ]),
      .io_rsp_in      (sink_bus[TO_IO_RSP]),
      .home_req_in    (sink_bus[TO_HOME_REQ]),
      .home_rsp_in    (sink_bus[TO_HOME_RSP]),
      .home_snp_out   (source_bus[FROM_HOME_SNP]),
      .home_rsp_out   (source_bus[FROM_HOME_RSP]),
      .home_wake      (home_wake)
  );

  // Traffic controls
  int      valid_percent;
  int      ready_percent;
  bit      generating;
  int      accepted_count;
  int      delivered_count;
  int      sink_count      [  SINKS];
  longint  latency_min;
  longint  latency_max;

  // Messages accepted from each source for each sink, oldest first
  record_t expected        [SOURCES] [SINKS][$];

  function automatic bit source_used(int source);
    return RING_EN || (source < FROM_RING_REQ);
  endfunction

  function automatic bit sink_used(int sink);
    return RING_EN || (sink < TO_RING_REQ);
  endfunction

  // Sink that the steering rules give for a message
  function automatic int model_sink(int source, msg_hdr_t hdr);
    bit from_ring;
    bit stays;
    from_ring = (source >= FROM_RING_REQ);
    stays = from_ring || (hdr.dst_node == NODE);
    case (source)
      FROM_CACHE_REQ, FROM_IO_REQ, FROM_RING_REQ: return stays ? TO_HOME_REQ : TO_RING_REQ;
      FROM_HOME_SNP, FROM_RING_SNP: return stays ? TO_CACHE_SNP : TO_RING_SNP;
      default: begin
        if (!stays) return TO_RING_RSP;
        if (hdr.msg_type == MSG_WB || hdr.msg_type == MSG_SNP_RSP) return TO_HOME_RSP;
        if (hdr.requester.io) return TO_IO_RSP;
        return TO_CACHE_RSP;
      end
    endcase
  endfunction

  // Message types each source sends
  function automatic msg_type_e pick_type(int source);
    int choice;
    case (source)
      FROM_CACHE_REQ: begin
        choice = $urandom_range(2);
        return (choice == 0) ? MSG_RD_SHARED : (choice == 1) ? MSG_RD_UNIQUE : MSG_UPGRADE;
      end
      FROM_IO_REQ: begin
        choice = $urandom_range(2);
        return (choice == 0) ? MSG_RD_ONCE : (choice == 1) ? MSG_WR_FULL : MSG_WR_PTL;
      end
      FROM_RING_REQ: begin
        choice = $urandom_range(5);
        return msg_type_e'(int'(MSG_RD_SHARED) + choice);
      end
      FROM_HOME_SNP, FROM_RING_SNP: return ($urandom_range(1) != 0) ? MSG_SNP_SHARED : MSG_SNP_INV;
      FROM_CACHE_RSP: return ($urandom_range(1) != 0) ? MSG_WB : MSG_SNP_RSP;
      FROM_HOME_RSP: begin
        choice = $urandom_range(3);
        return msg_type_e'(int'(MSG_DATA) + choice);
      end
      default: begin
        choice = $urandom_range(5);
        return msg_type_e'(int'(MSG_DATA) + choice);
      end
    endcase
  endfunction

  // Build a message that names its source and sequence number in its address
  function automatic record_t make_message(int source, int sequence_number);
    record_t message;
    message.hdr = '0;
    message.hdr.msg_type = pick_type(source);
    message.hdr.src_node = node_id_t'($urandom_range(NUM_NODES - 1));
    if (!RING_EN || source >= FROM_RING_REQ || $urandom_range(3) == 0) begin
      message.hdr.dst_node = NODE;
    end else begin
      message.hdr.dst_node = node_id_t'($urandom_range(NUM_NODES - 1));
    end
    message.hdr.requester.io = ($urandom_range(1) != 0);
    message.hdr.requester.node = node_id_t'($urandom_range(NUM_NODES - 1));
    message.hdr.txn = txn_t'($urandom);
    message.hdr.addr = line_addr_t'({source[3:0], sequence_number[SEQUENCE_BITS-1:0]});
    message.hdr.has_data = (msg_class(message.hdr.msg_type) != CLASS_SNP) &&
        ($urandom_range(1) != 0);
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      message.data[word*32+:32] = $urandom;
    end
    message.accepted = 0;
    return message;
  endfunction

  // Source drivers: a message is held until it is taken, also through a reset
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    int sequence_number = 0;
    bit started = 1'b0;

    always @(posedge clk) begin
      if (!source_used(source)) begin
        source_bus[source].valid <= 1'b0;
        source_bus[source].hdr   <= '0;
        source_bus[source].data  <= '0;
      end else if (!started) begin
        source_bus[source].valid <= 1'b0;
        started = generating;
      end else begin
        automatic bit taken = source_bus[source].valid && source_bus[source].ready;
        if (taken) begin
          automatic record_t message;
          automatic int sink;
          if (rst) begin
            errors++;
            $display("ERROR source %0d: taken in reset", source);
          end
          message.hdr = source_bus[source].hdr;
          message.data = source_bus[source].data;
          message.accepted = cycle;
          sink = model_sink(source, message.hdr);
          expected[source][sink].push_back(message);
          accepted_count++;
        end
        if (taken || !source_bus[source].valid) begin
          if (generating && $urandom_range(99) < valid_percent) begin
            automatic record_t message = make_message(source, sequence_number);
            source_bus[source].valid <= 1'b1;
            source_bus[source].hdr <= message.hdr;
            source_bus[source].data <= message.data;
            sequence_number <= sequence_number + 1;
          end else begin
            source_bus[source].valid <= 1'b0;
          end
        end
      end
    end
  end

  // Sink receivers: every message must be the oldest one its source sent to that sink
  for (genvar sink = 0; sink < SINKS; sink++) begin : g_sink
    always @(posedge clk) begin
      if (!sink_used(sink)) begin
        sink_bus[sink].ready <= 1'b1;
        if (sink_bus[sink].valid) begin
          errors++;
          $display("ERROR sink %0d: standalone router drives a ring port", sink);
        end
      end else begin
        if (rst && sink_bus[sink].valid) begin
          errors++;
          $display("ERROR sink %0d: valid in reset", sink);
        end
        if (sink_bus[sink].valid && sink_bus[sink].ready && !rst) begin
          automatic msg_hdr_t hdr = sink_bus[sink].hdr;
          automatic int source = int'(hdr.addr[SEQUENCE_BITS+:4]);
          if (source >= SOURCES || expected[source][sink].size() == 0) begin
            errors++;
            $display("ERROR sink %0d: message %h not expected here", sink, hdr.addr);
          end else begin
            automatic record_t want = expected[source][sink].pop_front();
            automatic longint  latency = cycle - want.accepted;
            if (want.hdr != hdr) begin
              errors++;
              $display("ERROR sink %0d: header %h, expected %h from source %0d", sink, hdr.addr,
                       want.hdr.addr, source);
            end else if (sink_class(
                    sink
                ) != CLASS_SNP && hdr.has_data && want.data != sink_bus[sink].data) begin
              errors++;
              $display("ERROR sink %0d: data of %h differs", sink, hdr.addr);
            end
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          delivered_count++;
          sink_count[sink]++;
        end
        sink_bus[sink].ready <= ($urandom_range(99) < ready_percent);
      end
    end
  end

  function automatic msg_class_e sink_class(int sink);
    case (sink)
      TO_HOME_REQ, TO_RING_REQ: return CLASS_REQ;
      TO_CACHE_SNP, TO_RING_SNP: return CLASS_SNP;
      default: return CLASS_RSP;
    endcase
  endfunction

  // Ring ejection ports of the standalone build stay unanswered
  always @(posedge clk) begin
    if (!RING_EN) begin
      if (source_bus[FROM_RING_REQ].ready || source_bus[FROM_RING_SNP].ready ||
          source_bus[FROM_RING_RSP].ready) begin
        errors++;
        $display("ERROR standalone router answers a ring ejection port");
      end
    end
  end

  function automatic int pending();
    int total = 0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int sink = 0; sink < SINKS; sink++) begin
        total += expected[source][sink].size();
      end
    end
    return total;
  endfunction

  task automatic run_until_accepted(int target);
    while (accepted_count < target) begin
      @(posedge clk);
      if (cycle > CYCLE_LIMIT) begin
        $display("FAIL %s: cycle limit in traffic, %0d accepted", TEST_NAME, accepted_count);
        $finish;
      end
    end
  endtask

  task automatic drain();
    generating = 1'b0;
    ready_percent = 100;
    repeat (20) @(posedge clk);
  endtask

  // Phases
  initial begin
    errors          = 0;
    cycle           = 0;
    accepted_count  = 0;
    delivered_count = 0;
    latency_min     = 1000;
    latency_max     = 0;
    generating      = 1'b0;
    valid_percent   = 0;
    ready_percent   = 0;
    for (int sink = 0; sink < SINKS; sink++) sink_count[sink] = 0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    $display("%s: random valid and ready", TEST_NAME);
    generating    = 1'b1;
    valid_percent = 60;
    ready_percent = 60;
    run_until_accepted(4000);

    $display("%s: sinks stopped, %0d accepted", TEST_NAME, accepted_count);
    ready_percent = 0;
    repeat (100) @(posedge clk);
    if (pending() > SINK_DEPTH * SINKS) begin
      errors++;
      $display("ERROR router holds %0d messages", pending());
    end

    $display("%s: full-rate drain, %0d messages held", TEST_NAME, pending());
    ready_percent = 100;
    valid_percent = 100;
    run_until_accepted(accepted_count + 4000);

    $display("%s: reset in traffic", TEST_NAME);
    valid_percent = 70;
    ready_percent = 50;
    repeat (50) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    for (int source = 0; source < SOURCES; source++) begin
      for (int sink = 0; sink < SINKS; sink++) begin
        expected[source][sink].delete();
      end
    end
    rst <= 1'b0;
    @(posedge clk);

    $display("%s: random traffic after reset", TEST_NAME);
    valid_percent = 50;
    ready_percent = 70;
    run_until_accepted(accepted_count + 4000);

    drain();
    $display("%s: drained, %0d accepted, %0d delivered, latency %0d to %0d cycles", TEST_NAME,
             accepted_count, delivered_count, latency_min, latency_max);
    for (int sink = 0; sink < SINKS; sink++) begin
      if (sink_used(sink) && sink_count[sink] == 0) begin
        errors++;
        $display("ERROR sink %0d never received a message", sink);
      end
    end
    if (pending() != 0) begin
      errors++;
      $display("ERROR %0d messages never arrived", pending());
    end
    if (latency_min != 1) begin
      errors++;
      $display("ERROR shortest latency %0d cycles, expected 1", latency_min);
    end

    if (errors == 0) begin
      $display("PASS %s", TEST_NAME);
    end else begin
      $display("FAIL %s: %0d errors", TEST_NAME, errors);
    end
    $finish;
  end

endmodule
