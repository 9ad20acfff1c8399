// Ring stop harness under random stimulus

module sp_ring_formal_sim
  import sp_pkg::*;
#(
    parameter int STOPS      = 3,
    parameter int LINK_DELAY = 1,
    parameter int REQ_SLOTS  = 2,
    parameter int SNP_SLOTS  = 2,
    parameter int RSP_SLOTS  = 2
);

  localparam int CYCLES = 20000;
  localparam int PHASE_CYCLES = 2000;
  localparam int REPORT_CYCLES = 5000;
  localparam int MAX_SKEW = 40;
  localparam int RESET_PERIOD = 7000;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_FILL,
    PHASE_DRAIN
  } phase_e;

  logic clk;
  logic ring_reset_start;
  logic [STOPS-1:0] reset_hold;
  logic [STOPS-1:0][NUM_CLASSES-1:0] inject_valid;
  msg_hdr_t [STOPS-1:0][NUM_CLASSES-1:0] inject_hdr;
  line_data_t [STOPS-1:0][NUM_CLASSES-1:0] inject_data;
  logic [STOPS-1:0][NUM_CLASSES-1:0] eject_ready;
  logic [1:0] order_class_choice;
  node_id_t order_source_choice;
  logic order_destination_choice;
  logic mark;

  sp_ring_formal #(
      .STOPS     (STOPS),
      .LINK_DELAY(LINK_DELAY),
      .REQ_SLOTS (REQ_SLOTS),
      .SNP_SLOTS (SNP_SLOTS),
      .RSP_SLOTS (RSP_SLOTS)
  ) u_harness (
      .clk                     (clk),
      .ring_reset_start        (ring_reset_start),
      .reset_hold              (reset_hold),
      .inject_valid            (inject_valid),
      .inject_hdr              (inject_hdr),
      .inject_data             (inject_data),
      .eject_ready             (eject_ready),
      .order_class_choice      (order_class_choice),
      .order_source_choice     (order_source_choice),
      .order_destination_choice(order_destination_choice),
      .mark                    (mark)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic msg_type_e random_type(msg_class_e message_class);
    case (message_class)
      CLASS_REQ: return ($urandom_range(1) != 0) ? MSG_RD_SHARED : MSG_WR_FULL;
      CLASS_SNP: return ($urandom_range(1) != 0) ? MSG_SNP_SHARED : MSG_SNP_INV;
      default:   return ($urandom_range(1) != 0) ? MSG_DATA : MSG_COMP;
    endcase
  endfunction

  function automatic msg_hdr_t random_header(msg_class_e message_class);
    logic [HDR_BITS-1:0] bits;
    msg_hdr_t hdr;
    bits = '0;
    for (int i = 0; i < HDR_BITS; i += 32) begin
      bits = (bits << 32) | HDR_BITS'($urandom);
    end
    hdr = msg_hdr_t'(bits);
    hdr.msg_type = random_type(message_class);
    hdr.has_data = 1'($urandom_range(1));
    return hdr;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    line = '0;
    for (int i = 0; i < LINE_BITS; i += 32) begin
      line = (line << 32) | LINE_BITS'($urandom);
    end
    return line;
  endfunction

  // Reset every stop together and release them one by one
  int release_cycle[STOPS];

  task automatic start_reset(int now);
    int hold;
    hold = $urandom_range(4, 1);
    for (int s = 0; s < STOPS; s++) begin
      release_cycle[s] = now + hold + $urandom_range(MAX_SKEW);
    end
  endtask

  int cycle;
  int seed;
  string test_name;
  int headers;
  int pairs;
  int full_seen;
  int resets;
  phase_e phase;

  // Count what the properties saw
  int header_now;
  int full_now;

  always_comb begin
    header_now = 0;
    full_now   = 0;
    for (int s = 0; s < STOPS; s++) begin
      for (int side = 0; side < 2; side++) begin
        header_now += int'(u_harness.accept_header[s][side]);
        full_now += int'(int'(u_harness.buffer_count[s][side][CLASS_RSP]) == RSP_SLOTS);
      end
    end
  end

  always @(posedge clk) begin
    if (!u_harness.ring_reset) begin
      headers   <= headers + header_now;
      full_seen <= full_seen + full_now;
      pairs     <= pairs + int'(u_harness.order_eject && (u_harness.eject_tag == 2'd2));
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "formal_ring_sim";
    end
    void'($urandom(seed));
    $display("%s: seed %0d, %0d stops, link delay %0d", test_name, seed, STOPS, LINK_DELAY);

    headers = 0;
    pairs = 0;
    full_seen = 0;
    resets = 0;
    ring_reset_start = 1'b1;
    reset_hold = '1;
    order_class_choice = '0;
    order_source_choice = '0;
    order_destination_choice = 1'b0;
    inject_valid = '0;
    inject_hdr = '0;
    inject_data = '0;
    eject_ready = '0;
    mark = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic now and then, with a new ordered stream
      ring_reset_start = (cycle == 0) || (cycle % RESET_PERIOD == 0);
      if (ring_reset_start) begin
        start_reset(cycle);
        resets++;
      end
      for (int s = 0; s < STOPS; s++) begin
        reset_hold[s] = cycle < release_cycle[s];
      end
      order_class_choice = 2'($urandom_range(3));
      order_source_choice = node_id_t'($urandom_range(STOPS - 1));
      order_destination_choice = 1'($urandom_range(1));

      // Random stalls, then no draining until full, then draining at full rate
      phase = phase_e'((cycle / PHASE_CYCLES) % 3);

      for (int s = 0; s < STOPS; s++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!inject_valid[s][c] || u_harness.inject_ready[s][c] || ($urandom_range(7) == 0)) begin
            inject_valid[s][c] = $urandom_range(3) != 0;
            inject_hdr[s][c]   = random_header(msg_class_e'(c));
            inject_data[s][c]  = random_line();
          end
          case (phase)
            PHASE_RANDOM: eject_ready[s][c] = 1'($urandom_range(1));
            PHASE_FILL:   eject_ready[s][c] = 1'b0;
            default:      eject_ready[s][c] = 1'b1;
          endcase
        end
      end
      mark = $urandom_range(15) == 0;

      if ((cycle + 1) % REPORT_CYCLES == 0) begin
        $display("%s: cycle %0d, %0d headers, %0d ordered pairs, %0d full buffers", test_name,
                 cycle + 1, headers, pairs, full_seen);
      end
    end

    if (headers == 0) begin
      $display("FAIL %s: no header reached a receiver", test_name);
    end else if (pairs == 0) begin
      $display("FAIL %s: no marked pair was delivered", test_name);
    end else if ((STOPS > 2) && (full_seen == 0)) begin
      // Only passing messages can take the last slot, so this needs a middle stop
      $display("FAIL %s: no response buffer filled", test_name);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
