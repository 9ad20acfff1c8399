// I/O port testbench

module tb_io
  import sp_pkg::*;
  import sp_io_pkg::*;
  import io_tb_pkg::*;
#(
    parameter bit RING_EN = 1'b1
);

  localparam int WATCHDOG = 4000;
  localparam int HOLD_QUIET = 150;
  localparam longint TEST_CYCLES = 200000;

  logic clk;
  logic rst;
  logic release_now;
  logic enable;
  cfg_t cfg;

  logic [IO_ID_BITS-1:0] awid;
  logic [PA_BITS-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic awvalid;
  logic awready;
  logic [IO_DATA_BITS-1:0] wdata;
  logic [IO_DATA_BITS/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [IO_ID_BITS-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [IO_ID_BITS-1:0] arid;
  logic [PA_BITS-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic arvalid;
  logic arready;
  logic [IO_ID_BITS-1:0] rid;
  logic [IO_DATA_BITS-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  err_report_t err;

  sp_msg_if io_req ();
  sp_msg_if io_rsp ();

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sp_io_port #(
      .RING_EN(RING_EN)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .test_enable  (1'b0),
      .node_id      (node),
      .cfg          (cfg),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (awlock),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (arlock),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .io_req       (io_req),
      .io_rsp       (io_rsp),
      .err          (err)
  );

  io_axi_master u_master (
      .clk        (clk),
      .rst        (rst),
      .release_now(release_now),
      .enable     (enable),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awlock     (awlock),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arlock     (arlock),
      .arvalid    (arvalid),
      .arready    (arready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready)
  );

  io_router_model u_router (
      .clk   (clk),
      .rst   (rst),
      .io_req(io_req),
      .io_rsp(io_rsp)
  );

  // Cycle count, reset checks and error reports
  logic rst_q;
  int   reports[err_kind_e];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst;
    if (rst || rst_q) begin
      if (awready || wready || arready)
        tb_error($sformatf(
                 "ready high in reset or the cycle after (%0d %0d %0d)", awready, wready, arready));
    end
    if (rst && (bvalid || rvalid || io_req.valid)) tb_error("valid output in reset");
    if (!rst && err.valid) begin
      for (int k = 0; k < ERR_KINDS; k++) begin
        if (err_count(err, err_kind_e'(k)) > 0) begin
          if (!reports.exists(err_kind_e'(k))) reports[err_kind_e'(k)] = 0;
          reports[err_kind_e'(k)] += err_count(err, err_kind_e'(k));
        end
      end
      case (err.kind)
        ERR_PROTOCOL: ;
        ERR_IO_SLVERR:
        if (!slverr_lines.exists(err.addr))
          tb_error($sformatf("SLVERR report for line %h, which had no error", err.addr));
        ERR_IO_DECERR:
        if (!decerr_lines.exists(err.addr))
          tb_error($sformatf("DECERR report for line %h, which is in memory", err.addr));
        ERR_IO_EXCLUSIVE:
        if (!exclusive_lines.exists(err.addr))
          tb_error($sformatf("exclusive report for line %h, which had no exclusive access", err.addr
                   ));
        default: tb_error($sformatf("error report of kind %0d", err.kind));
      endcase
    end
  end

  // Trace every handshake with +verbose
  always @(posedge clk) begin
    if (verbose && !rst) begin
      if (awvalid && awready) $display("[%0d] AW taken id %0d", cycle, awid);
      if (arvalid && arready) $display("[%0d] AR taken id %0d", cycle, arid);
      if (wvalid && wready) $display("[%0d] W taken strb %h last %0d", cycle, wstrb, wlast);
      if (bvalid && bready) $display("[%0d] B id %0d resp %0d", cycle, bid, bresp);
      if (rvalid && rready) $display("[%0d] R id %0d resp %0d last %0d", cycle, rid, rresp, rlast);
      if (io_rsp.valid && io_rsp.ready)
        $display(
            "[%0d] answer type %0d txn %0d line %h",
            cycle,
            io_rsp.hdr.msg_type,
            io_rsp.hdr.txn,
            io_rsp.hdr.addr
        );
      if (err.valid) $display("[%0d] report kind %0d line %h", cycle, err.kind, err.addr);
    end
  end

  function automatic int reported(err_kind_e kind);
    return reports.exists(kind) ? reports[kind] : 0;
  endfunction

  task automatic reset_for(int cycles);
    rst <= 1'b1;
    release_now <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    release_now <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    release_now <= 1'b0;
  endtask

  // Three phases: random stalls, hold until nothing moves, then full rate
  task automatic run_phases(int random_cycles);
    bp_phase = PHASE_RANDOM;
    repeat (random_cycles) @(posedge clk);
    bp_phase = PHASE_HOLD;
    progress_cycle = cycle;
    while (cycle - progress_cycle < HOLD_QUIET && !rst) @(posedge clk);
    $display("[%0d] hold phase: everything stopped, %0d bursts done", cycle, bursts_done);
    bp_phase = PHASE_FULL_RATE;
    repeat (300) @(posedge clk);
  endtask

  // Cycle watchdogs over every phase, so that a port that stops, or keeps
  // exchanging messages without ever finishing a burst, fails in simulated time
  always @(posedge clk) begin
    string reason;
    reason = "";
    if (!rst && (cycle - progress_cycle > 4 * WATCHDOG))
      reason = $sformatf("no progress for %0d cycles", 4 * WATCHDOG);
    else if (cycle > TEST_CYCLES) reason = $sformatf("test still running after %0d cycles", TEST_CYCLES);
    if (reason != "") begin
      tb_error({"watchdog: ", reason});
      $display("FAIL %s: %0d errors", test_name, errors);
      $finish;
    end
  end

  task automatic drain();
    bp_phase = PHASE_FULL_RATE;
    progress_cycle = cycle;
    while ((u_master.outstanding() || u_master.writes_left > 0 || u_master.reads_left > 0) &&
           cycle - progress_cycle < WATCHDOG)
      @(posedge clk);
    if (cycle - progress_cycle >= WATCHDOG)
      tb_error($sformatf(
               "watchdog: no progress for %0d cycles, %0d writes and %0d reads open",
               WATCHDOG,
               u_master.writes_open,
               u_master.reads_open_count
               ));
    repeat (50) @(posedge clk);
  endtask

  task automatic final_checks();
    for (int id = 0; id < IDS; id++) begin
      if (expected_writes[id].size() != 0)
        tb_error($sformatf("%0d writes of ID %0d never sent", expected_writes[id].size(), id));
    end
    if (read_ops != expected_read_ops)
      tb_error($sformatf("%0d RdOnce sent for %0d read line operations", read_ops, expected_read_ops
               ));
    if (reported(ERR_PROTOCOL) != protocol_injected)
      tb_error($sformatf(
               "%0d protocol errors reported for %0d unexpected answers",
               reported(
                   ERR_PROTOCOL
               ),
               protocol_injected
               ));
    $display(
        "%0d bursts, %0d requests (%0d WrFull, %0d WrPtl, %0d RdOnce), %0d retries, %0d reserved resends",
        bursts_done, requests_sent, full_writes, partial_writes, read_ops, retries_sent,
        reserved_resends);
    $display("reports: %0d SLVERR, %0d DECERR, %0d exclusive, %0d protocol", reported(ERR_IO_SLVERR
             ), reported(ERR_IO_DECERR), reported(ERR_IO_EXCLUSIVE), reported(ERR_PROTOCOL));
    if (reported(
            ERR_IO_EXCLUSIVE
        ) > exclusive_issued || reported(
            ERR_IO_DECERR
        ) > decerr_issued || reported(
            ERR_IO_SLVERR
        ) > slverr_issued + answer_errors)
      tb_error($sformatf(
               "more reports than events: %0d exclusive, %0d DECERR, %0d SLVERR bursts, %0d failed answers",
               exclusive_issued,
               decerr_issued,
               slverr_issued,
               answer_errors
               ));
    if (full_writes == 0 || partial_writes == 0 || reserved_resends == 0 || reported(
            ERR_IO_DECERR
        ) == 0 || reported(
            ERR_IO_EXCLUSIVE
        ) == 0)
      tb_error("a case was never reached");
  endtask

  // Random traffic under the three phases
  task automatic test_random(int bursts);
    u_master.configure(bursts, bursts, 4);
    reset_for(5);
    enable <= 1'b1;
    for (int round = 0; round < 6; round++) begin
      run_phases(1500);
    end
    drain();
    final_checks();
  endtask

  // Resets in mid-traffic, each followed by bursts in the first cycle after it
  task automatic test_reset(int bursts);
    u_master.configure(bursts, bursts, 4);
    reset_for(5);
    enable <= 1'b1;
    for (int round = 0; round < 4; round++) begin
      bp_phase = PHASE_RANDOM;
      repeat ($urandom_range(1500, 300)) @(posedge clk);
      $display("[%0d] reset in mid-traffic, %0d bursts done", cycle, bursts_done);
      reset_for($urandom_range(8, 1));
    end
    run_phases(1000);
    drain();
    final_checks();
  endtask

  string test_name;
  int    seed;

  initial begin
    rst = 1'b1;
    release_now = 1'b0;
    enable = 1'b0;
    cycle = 0;
    errors = 0;
    seed = 1;
    bp_phase = PHASE_FULL_RATE;
    if (!$value$plusargs("test=%s", test_name)) test_name = "io_random";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    if ($test$plusargs("dump")) begin
      $dumpfile("io.vcd");
      $dumpvars;
    end
    ring_build = RING_EN;
    node = node_id_t'($urandom_range(NUM_NODES - 1));
    retry_rate = 25;
    reserved_rate = 10;
    poison_rate = 6;
    data_error_rate = 4;
    read_fail_rate = 4;
    write_error_rate = 5;
    retry_backoff = $urandom_range(12);
    cfg = CFG_DEFAULT;
    cfg.retry_backoff = 8'(retry_backoff);
    $display("test %s, seed %0d, %s build, node %0d, backoff %0d", test_name, seed,
             RING_EN ? "ring" : "standalone", node, retry_backoff);
    case (test_name)
      "io_random": test_random(700);
      "io_reset": test_reset(400);
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
