// Memory port test: reads pass a read that waits on its line

module tb_memport_bypass;
  import sp_pkg::*;

  localparam int CYCLE_LIMIT = 20000;
  localparam int READ_LATENCY = 12;
  localparam int HOLD_CYCLES = 400;
  localparam int OTHER_READS = 48;
  localparam int ISSUE_LIMIT = 4;

  logic clk;
  logic rst;
  int   errors;
  int   memory_errors;
  int   home_errors;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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

  sp_mem_port #(
      .RING_EN(1'b0)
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

  function automatic line_data_t pattern(line_addr_t line);
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 64; i++) begin
      value[i*64+:64] = {line[31:0], 32'(i) ^ 32'h3c3c0000};
    end
    return value;
  endfunction

  // The held line and the data written to it
  line_addr_t                   held_line;
  line_data_t                   held_data;

  // Memory side: AW and W always ready, B held back until released, R after a fixed delay
  logic                         release_write;
  logic                         write_seen;
  logic                         write_answered;
  logic       [MEM_ID_BITS-1:0] write_id;
  int                           write_answer_cycle;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t             line;
    int                     due;
  } pending_read_t;

  pending_read_t pending               [$];
  int            held_read_issue_cycle;

  assign awready = !rst;
  assign wready  = !rst;
  assign arready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      write_seen = 1'b0;
      write_answered = 1'b0;
      held_read_issue_cycle = -1;
      pending.delete();
    end else begin
      // Record the write
      if (awvalid && awready) begin
        write_id = awid;
        if (awaddr != {held_line, 6'b0}) begin
          $display("FAIL memport_bypass: write to %h, expected the held line", awaddr);
          memory_errors++;
        end
      end
      if (wvalid && wready) begin
        write_seen = 1'b1;
        if (wdata != held_data) begin
          $display("FAIL memport_bypass: write data differs");
          memory_errors++;
        end
      end

      // Answer it only once released
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        write_answered = 1'b1;
        write_answer_cycle = cycle;
      end else if (release_write && write_seen && !write_answered && !bvalid) begin
        bvalid <= 1'b1;
        bid    <= write_id;
        bresp  <= 2'b00;
      end

      // Every read is answered after a fixed delay, the held line with its new data
      if (arvalid && arready) begin
        line_addr_t line;
        line = araddr[PA_BITS-1:6];
        if (line == held_line) begin
          if (!write_answered) begin
            $display("FAIL memport_bypass: read of the held line issued before its write response");
            memory_errors++;
          end
          held_read_issue_cycle = cycle;
        end
        pending.push_back('{id: arid, line: line, due: cycle + READ_LATENCY});
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && pending.size() != 0 && pending[0].due <= cycle) begin
        pending_read_t entry;
        entry = pending.pop_front();
        rvalid <= 1'b1;
        rid    <= entry.id;
        rlast  <= 1'b1;
        rresp  <= 2'b00;
        ruser  <= '0;
        rdata  <= (entry.line == held_line && write_answered) ? held_data : pattern(entry.line);
      end
    end
  end

  // Home side: expected data per read ID
  logic       id_busy        [MEM_READ_IDS];
  line_addr_t id_line        [MEM_READ_IDS];
  int         id_accepted    [MEM_READ_IDS];
  int         returned_other;
  int         returned_held;
  int         slow_issues;

  always @(posedge clk) begin
    if (!rst && arvalid && arready) begin
      int id;
      id = int'(arid);
      if (araddr[PA_BITS-1:6] != held_line && cycle - id_accepted[id] > ISSUE_LIMIT) begin
        slow_issues++;
      end
    end
    if (!rst && mem.read_data_valid) begin
      int id;
      id = int'(mem.read_data_id);
      if (!id_busy[id]) begin
        $display("FAIL memport_bypass: data for idle ID %0d", id);
        home_errors++;
      end else if (id_line[id] == held_line) begin
        returned_held++;
        if (mem.read_data != held_data) begin
          $display("FAIL memport_bypass: read of the held line returned stale data");
          home_errors++;
        end
      end else begin
        returned_other++;
        if (mem.read_data != pattern(id_line[id])) begin
          $display("FAIL memport_bypass: read %h returned wrong data", id_line[id]);
          home_errors++;
        end
      end
      id_busy[id] = 1'b0;
    end
    if (!rst && err.valid) begin
      $display("FAIL memport_bypass: error report of kind %0d with no error injected", err.kind);
      home_errors++;
    end
  end

  task automatic send_write(line_addr_t line, line_data_t data);
    @(negedge clk);
    mem.write_valid  = 1'b1;
    mem.write_addr   = line;
    mem.write_data   = data;
    mem.write_mask   = '1;
    mem.write_poison = '0;
    do @(posedge clk); while (!mem.write_ready);
    @(negedge clk);
    mem.write_valid = 1'b0;
  endtask

  task automatic send_read(int id, line_addr_t line);
    @(negedge clk);
    while (id_busy[id]) @(negedge clk);
    mem.read_valid = 1'b1;
    mem.read_id    = MEM_ID_BITS'(id);
    mem.read_addr  = line;
    do @(posedge clk); while (!mem.read_ready);
    id_busy[id]     = 1'b1;
    id_line[id]     = line;
    id_accepted[id] = cycle;
    @(negedge clk);
    mem.read_valid = 1'b0;
  endtask

  initial begin
    int start;
    errors          = 0;
    returned_other  = 0;
    returned_held   = 0;
    slow_issues     = 0;
    release_write   = 1'b0;
    rst             = 1'b1;
    mem.read_valid  = 1'b0;
    mem.write_valid = 1'b0;
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    held_line = line_addr_t'(40'h12_3456_7800);
    held_data = ~pattern(held_line);
    $display("memport_bypass: one line waits on its write while reads to other lines go ahead");
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    fork
      begin
        // Write the held line, then read it twice behind the write
        send_write(held_line, held_data);
        send_read(0, held_line);
        send_read(1, held_line);
        $display("[%0d] write and two reads of line %h accepted, write response held", cycle,
                 held_line);

        // Reads of other lines must leave while the held ones wait
        start = cycle;
        for (int i = 0; i < OTHER_READS; i++) begin
          send_read(2 + (i % 16), held_line + line_addr_t'(i) + 1'b1);
        end
        wait (returned_other == OTHER_READS);
        $display("[%0d] %0d reads of other lines returned in %0d cycles, held line still waiting",
                 cycle, returned_other, cycle - start);
        if (held_read_issue_cycle >= 0) begin
          $display("FAIL memport_bypass: held line read issued while its write was open");
          errors++;
        end

        // Release the write, and the held reads follow it
        while (cycle < start + HOLD_CYCLES) @(posedge clk);
        release_write = 1'b1;
        wait (returned_held == 2);
        $display("[%0d] write answered at %0d, held line read issued at %0d and returned", cycle,
                 write_answer_cycle, held_read_issue_cycle);
      end
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $display("FAIL memport_bypass: watchdog after %0d cycles (%0d of %0d other reads returned)",
                 CYCLE_LIMIT, returned_other, OTHER_READS);
        $finish;
      end
    join_any

    if (slow_issues != 0) begin
      $display("FAIL memport_bypass: %0d reads of other lines waited over %0d cycles for AR",
               slow_issues, ISSUE_LIMIT);
      errors++;
    end
    errors += memory_errors + home_errors;
    if (errors == 0) begin
      $display("PASS memport_bypass");
    end else begin
      $display("FAIL memport_bypass: %0d errors", errors);
    end
    $finish;
  end

endmodule
