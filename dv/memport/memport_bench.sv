// Memory port bench: random reads and writes against a reference line store

module memport_bench
  import sp_pkg::*;
#(
    parameter bit    RING_EN = 1'b1,
    parameter int    SEED    = 1,
    parameter int    OPS     = 4000,
    parameter int    LINES   = 4,
    parameter bit    ERRORS  = 1'b0,
    parameter string NAME    = "memport"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int READ_IDS = MEM_READ_IDS;
  localparam node_id_t HOME = 2'd2;

  logic rst;
  sp_mem_if mem ();
  err_report_t err;

  logic [MEM_ID_BITS-1:0] awid, bid, arid, rid;
  logic [PA_BITS-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [MEM_DATA_BITS-1:0] wdata, rdata;
  logic [MEM_DATA_BITS/8-1:0] wstrb;
  logic [MEM_USER_BITS-1:0] wuser, ruser;
  int model_errors;

  sp_mem_port #(
      .RING_EN(RING_EN)
  ) u_port (
      .clk          (clk),
      .rst          (rst),
      .mem          (mem),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wuser  (wuser),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_ruser  (ruser),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .err          (err)
  );

  axi_mem_model #(
      .SEED(SEED)
  ) u_memory (
      .clk             (clk),
      .rst             (rst),
      .read_hold       (read_hold),
      .read_error_rate (ERRORS ? 10 : 0),
      .write_error_rate(ERRORS ? 10 : 0),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awsize          (awsize),
      .awburst         (awburst),
      .awvalid         (awvalid),
      .awready         (awready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .wuser           (wuser),
      .wvalid          (wvalid),
      .wready          (wready),
      .bid             (bid),
      .bresp           (bresp),
      .bvalid          (bvalid),
      .bready          (bready),
      .arid            (arid),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .arvalid         (arvalid),
      .arready         (arready),
      .rid             (rid),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .ruser           (ruser),
      .rvalid          (rvalid),
      .rready          (rready),
      .errors          (model_errors)
  );

  // Line pool of this home, with its channel addresses
  line_addr_t pool[LINES];

  function automatic logic [PA_BITS-1:0] expected_channel(line_addr_t line);
    logic [PA_BITS-1:0] pa;
    pa = {line, 6'b0};
    if (RING_EN) begin
      return {2'b00, pa[PA_BITS-1:14], pa[11:0]};
    end
    return pa;
  endfunction

  function automatic line_data_t initial_line(logic [PA_BITS-1:0] addr);
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 64; i++) begin
      value[i*64+:64] = {addr[31:0], 32'(i) ^ 32'h5a5a0000};
    end
    return value;
  endfunction

  // Reference contents in acceptance order
  line_data_t ref_data  [line_addr_t];
  poison_t    ref_poison[line_addr_t];

  typedef struct {
    logic       busy;
    line_addr_t addr;
    line_data_t data;
    poison_t    poison;
  } read_t;

  read_t reads[READ_IDS];
  int    reads_open;
  int    issued_reads;
  int    issued_writes;
  int    returned_reads;
  int    read_errors_seen;
  int    read_error_reports;
  int    write_error_reports;
  int    both_error_reports;
  int    write_responses;
  int    write_bad_responses;
  int    cycle;
  logic  read_taken;
  logic  write_taken;
  logic  read_hold = 1'b0;
  int    reads_open_max;

  initial begin
    void'($urandom(SEED));
    errors = 0;
    done   = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      line_addr_t line;
      line = line_addr_t'({$urandom(), $urandom()});
      if (RING_EN) line[HOME_LSB+:NODE_BITS] = HOME;
      pool[i] = line;
    end
    foreach (reads[i]) reads[i].busy = 1'b0;
  end

  // Checks at each clock, in the order the port takes accesses
  always @(posedge clk) begin
    if (rst) begin
      if (mem.read_ready || mem.write_ready) begin
        $display("FAIL %s: port ready in reset", NAME);
        errors++;
      end
    end else begin
      read_taken  = mem.read_valid && mem.read_ready;
      write_taken = mem.write_valid && mem.write_ready;

      // Accepted accesses change the reference in order, the read first
      if (mem.read_valid && mem.read_ready) begin
        int id;
        id = int'(mem.read_id);
        reads[id].busy = 1'b1;
        reads[id].addr = mem.read_addr;
        reads[id].data = ref_data.exists(mem.read_addr) ? ref_data[mem.read_addr] :
            initial_line(expected_channel(mem.read_addr));
        reads[id].poison = ref_poison.exists(mem.read_addr) ? ref_poison[mem.read_addr] : '0;
        reads_open++;
        issued_reads++;
      end
      if (mem.write_valid && mem.write_ready) begin
        line_data_t line;
        line = ref_data.exists(mem.write_addr) ? ref_data[mem.write_addr] :
            initial_line(expected_channel(mem.write_addr));
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (mem.write_mask[b]) line[b*8+:8] = mem.write_data[b*8+:8];
        end
        ref_data[mem.write_addr]   = line;
        ref_poison[mem.write_addr] = mem.write_poison;
        issued_writes++;
      end

      // Returned reads
      if (mem.read_data_valid) begin
        int id;
        id = int'(mem.read_data_id);
        if (!reads[id].busy) begin
          $display("FAIL %s: read data for idle ID %0d", NAME, id);
          errors++;
        end else if (mem.read_data_error) begin
          read_errors_seen++;
        end else if (mem.read_data != reads[id].data || mem.read_data_poison != reads[id].poison) begin
          $display("FAIL %s: read %h ID %0d returned stale data", NAME, reads[id].addr, id);
          errors++;
        end
        reads[id].busy = 1'b0;
        reads_open--;
        returned_reads++;
      end

      // Error reports
      if (err.valid) begin
        read_error_reports += err_count(err, ERR_MEM_READ);
        write_error_reports += err_count(err, ERR_MEM_WRITE);
        if (err_count(err, ERR_MEM_READ) + err_count(err, ERR_MEM_WRITE) == 0) begin
          $display("FAIL %s: unexpected report kind %0d", NAME, err.kind);
          errors++;
        end
        if (err_count(err, ERR_MEM_READ) > 0 && err_count(err, ERR_MEM_WRITE) > 0) begin
          both_error_reports++;
        end
        if (err.kind == ERR_MEM_WRITE && !ref_data.exists(err.addr)) begin
          $display("FAIL %s: write error reported for a line never written", NAME);
          errors++;
        end
        if (err.kind == ERR_MEM_READ && !is_pool_line(err.addr)) begin
          $display("FAIL %s: read error reported for an unknown line", NAME);
          errors++;
        end
      end
      if (bvalid && bready) begin
        write_responses++;
        if (bresp != 2'b00) write_bad_responses++;
      end

      // Channel addresses are the dense mapping of pool lines
      if (awvalid && awready) check_channel(awaddr, "AW");
      if (arvalid && arready) check_channel(araddr, "AR");
    end
  end

  function automatic logic is_pool_line(line_addr_t line);
    for (int i = 0; i < LINES; i++) begin
      if (pool[i] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_channel(logic [PA_BITS-1:0] addr, string channel);
    logic known;
    known = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      if (expected_channel(pool[i]) == addr) known = 1'b1;
    end
    if (!known) begin
      $display("FAIL %s: %s address %h is not a mapped line", NAME, channel, addr);
      errors++;
    end
  endtask

  // Drive random accesses, with phases of light and heavy load
  initial begin
    rst = 1'b1;
    read_taken = 1'b0;
    write_taken = 1'b0;
    mem.read_valid = 1'b0;
    mem.write_valid = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    while (issued_reads + issued_writes < OPS) begin
      @(negedge clk);
      cycle++;
      if (!mem.read_valid || read_taken) begin
        mem.read_valid = 1'b0;
        if ($urandom_range(0, 99) < (((cycle / 500) % 2 != 0) ? 80 : 30)) begin
          int id;
          id = $urandom_range(0, READ_IDS - 1);
          if (!reads[id].busy && !(mem.read_valid && int'(mem.read_id) == id)) begin
            mem.read_valid = 1'b1;
            mem.read_id = MEM_ID_BITS'(id);
            mem.read_addr = pool[$urandom_range(0, LINES-1)];
          end
        end
      end
      if (!mem.write_valid || write_taken) begin
        mem.write_valid = 1'b0;
        if ($urandom_range(0, 99) < (((cycle / 500) % 2 != 0) ? 60 : 20)) begin
          mem.write_valid = 1'b1;
          mem.write_addr  = pool[$urandom_range(0, LINES-1)];
          for (int i = 0; i < LINE_BITS / 32; i++) mem.write_data[i*32+:32] = $urandom();
          mem.write_mask   = $urandom_range(0, 3) == 0 ? {$urandom(), $urandom()} : '1;
          mem.write_poison = $urandom_range(0, 7) == 0 ? poison_t'($urandom_range(1, 3)) : '0;
        end
      end
      if (cycle % 1000 == 0) begin
        $display("%s: %0d reads, %0d writes accepted", NAME, issued_reads, issued_writes);
      end
    end
    @(negedge clk);
    mem.read_valid  = 1'b0;
    mem.write_valid = 1'b0;
    repeat (400) @(posedge clk);

    // Keep every read ID out at once while memory holds the read data
    $display("%s: every read ID outstanding", NAME);
    read_hold = 1'b1;
    reads_open_max = 0;
    for (int id = 0; id < READ_IDS; id++) begin
      @(negedge clk);
      mem.read_valid = 1'b1;
      mem.read_id = MEM_ID_BITS'(id);
      mem.read_addr = pool[id % LINES];
      do @(negedge clk); while (!read_taken);
      mem.read_valid = 1'b0;
    end
    repeat (200) begin
      @(posedge clk);
      if (reads_open > reads_open_max) reads_open_max = reads_open;
    end
    $display("%s: %0d of %0d read IDs outstanding", NAME, reads_open_max, READ_IDS);
    if (reads_open_max != READ_IDS) begin
      $display("FAIL %s: the read IDs were never all outstanding", NAME);
      errors++;
    end
    read_hold = 1'b0;

    // Drain
    repeat (400) @(posedge clk);
    if (reads_open != 0) begin
      $display("FAIL %s: %0d reads never returned", NAME, reads_open);
      errors++;
    end
    if (write_responses != issued_writes) begin
      $display("FAIL %s: %0d of %0d writes answered", NAME, write_responses, issued_writes);
      errors++;
    end
    if (read_error_reports != read_errors_seen || write_error_reports != write_bad_responses) begin
      $display("FAIL %s: error counts differ (read %0d/%0d, write %0d/%0d)", NAME,
               read_error_reports, read_errors_seen, write_error_reports, write_bad_responses);
      errors++;
    end
    if (ERRORS && (read_errors_seen == 0 || write_bad_responses == 0)) begin
      $display("FAIL %s: no errors were injected", NAME);
      errors++;
    end
    errors += model_errors;
    $display("%s: %0d reads (%0d with errors), %0d writes (%0d with errors)", NAME, returned_reads,
             read_errors_seen, issued_writes, write_bad_responses);
    $display("%s: %0d reports with a read and a write error together", NAME, both_error_reports);
    done = 1'b1;
  end

endmodule
