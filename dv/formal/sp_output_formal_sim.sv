// Ring output harness under random stimulus

module sp_output_formal_sim;
  import sp_pkg::*;

  localparam int CYCLES = 20000;
  localparam int REPORT_CYCLES = 5000;
  localparam int SECOND_RESET = 10000;
  localparam int CREDIT_GAP = 4;
  localparam int BURST_CYCLES = 400;

  logic                       clk;
  logic                       reset_request;
  logic                       link_up;
  logic     [NUM_CLASSES-1:0] credit_offer;
  logic     [NUM_CLASSES-1:0] pass_valid;
  msg_hdr_t [NUM_CLASSES-1:0] pass_hdr;
  logic     [NUM_CLASSES-1:0] pass_waiting;
  logic     [NUM_CLASSES-1:0] inject_valid;
  msg_hdr_t [NUM_CLASSES-1:0] inject_hdr;
  logic     [NUM_CLASSES-1:0] credit_return;
  logic     [NUM_CLASSES-1:0] inject_ready;
  logic     [NUM_CLASSES-1:0] pass_pop;

  sp_output_formal #(
      .CREDIT_GAP(CREDIT_GAP)
  ) u_harness (
      .clk          (clk),
      .reset_request(reset_request),
      .link_up      (link_up),
      .credit_offer (credit_offer),
      .pass_valid   (pass_valid),
      .pass_hdr     (pass_hdr),
      .pass_waiting (pass_waiting),
      .inject_valid (inject_valid),
      .inject_hdr   (inject_hdr),
      .credit_return(credit_return),
      .inject_ready (inject_ready),
      .pass_pop     (pass_pop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic msg_hdr_t random_header();
    logic [HDR_BITS-1:0] bits;
    msg_hdr_t hdr;
    bits = '0;
    for (int i = 0; i < HDR_BITS; i += 32) begin
      bits = (bits << 32) | HDR_BITS'($urandom);
    end
    hdr = msg_hdr_t'(bits);
    hdr.has_data = 1'($urandom_range(1));
    return hdr;
  endfunction

  // Record the handshakes of each cycle for the driver
  logic [NUM_CLASSES-1:0] pass_taken;
  logic [NUM_CLASSES-1:0] inject_taken;

  always @(posedge clk) begin
    pass_taken   <= pass_valid & pass_pop;
    inject_taken <= inject_valid & inject_ready;
  end

  // Count what the properties saw
  int pass_headers;
  int inject_headers;
  int waited_headers;
  int max_age;

  always @(posedge clk) begin
    if (!u_harness.rst) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pass_headers <= pass_headers + int'(u_harness.pass_header[c]);
        inject_headers <= inject_headers + int'(u_harness.inject_header[c]);
        waited_headers <= waited_headers + int'(u_harness.inject_header[c] && u_harness.patient[c]);
        if (int'(u_harness.head_age[c]) > max_age) begin
          max_age <= int'(u_harness.head_age[c]);
        end
      end
    end
  end

  int cycle;
  int seed;
  int pass_load;
  bit link_phase;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("formal_output_sim: seed %0d, credit gap %0d", seed, CREDIT_GAP);

    pass_headers = 0;
    inject_headers = 0;
    waited_headers = 0;
    max_age = 0;
    reset_request = 1'b1;
    link_up = 1'b1;
    credit_offer = '0;
    pass_valid = '0;
    pass_hdr = '0;
    pass_waiting = '0;
    inject_valid = '0;
    inject_hdr = '0;
    credit_return = '0;
    pass_load = 1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset twice, and let the link drop only after the second reset
      reset_request = (cycle < 2) || ((cycle >= SECOND_RESET) && (cycle < SECOND_RESET + 2));
      link_phase = cycle >= SECOND_RESET;
      if (link_phase) begin
        link_up = $urandom_range(63) != 0;
      end else begin
        link_up = 1'b1;
      end

      // Alternate bursts of heavy passing traffic with light ones
      if (cycle % BURST_CYCLES == 0) begin
        pass_load = $urandom_range(3);
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        // Return a credit at random, and always at the end of the gap
        credit_offer[c] = ($urandom_range(2) == 0) ||
            (int'(u_harness.credit_gap[c]) >= CREDIT_GAP - 1);

        // Keep a passing message until it is popped
        if (reset_request || pass_taken[c]) begin
          pass_valid[c] = 1'b0;
        end
        if (!pass_valid[c] && !reset_request && ($urandom_range(3) < pass_load)) begin
          pass_valid[c] = 1'b1;
          pass_hdr[c]   = random_header();
        end
        pass_waiting[c] = pass_valid[c] || ($urandom_range(7) == 0);

        // Keep an injection until it is taken
        if (reset_request || inject_taken[c]) begin
          inject_valid[c] = 1'b0;
        end
        if (!inject_valid[c] && ($urandom_range(3) == 0)) begin
          inject_valid[c] = 1'b1;
          inject_hdr[c]   = random_header();
        end
        credit_return[c] = 1'($urandom_range(1));
      end

      if ((cycle + 1) % REPORT_CYCLES == 0) begin
        $display("formal_output_sim: cycle %0d, %0d passing and %0d injected headers, %0d waited",
                 cycle + 1, pass_headers, inject_headers, waited_headers);
      end
    end

    $display("formal_output_sim: longest head wait %0d cycles", max_age);
    if ((pass_headers == 0) || (inject_headers == 0)) begin
      $display("FAIL formal_output_sim: no header of %s",
               (pass_headers == 0) ? "a passing message" : "an injection");
    end else if (waited_headers == 0) begin
      $display("FAIL formal_output_sim: no injection waited out its patience");
    end else begin
      $display("PASS formal_output_sim");
    end
    $finish;
  end

endmodule
