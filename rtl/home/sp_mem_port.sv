// Memory port, AXI4 master

module sp_mem_port
  import sp_pkg::*;
#(
    parameter bit RING_EN = 1'b1
) (
    input logic clk,
    input logic rst,

    sp_mem_if.port mem,

    // Write address
    output logic [MEM_ID_BITS-1:0] m_axi_awid,
    output logic [    PA_BITS-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,

    // Write data
    output logic [  MEM_DATA_BITS-1:0] m_axi_wdata,
    output logic [MEM_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic [  MEM_USER_BITS-1:0] m_axi_wuser,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,

    // Write response, whose ID is a write entry in the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MEM_ID_BITS-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    // Read address
    output logic [MEM_ID_BITS-1:0] m_axi_arid,
    output logic [    PA_BITS-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,

    // Read data
    input  logic [  MEM_ID_BITS-1:0] m_axi_rid,
    input  logic [MEM_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic [MEM_USER_BITS-1:0] m_axi_ruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    output err_report_t err
);

  localparam int WRITES = 64;
  localparam int WRITE_BITS = $clog2(WRITES);
  localparam int WRITE_LINES = 8;
  localparam int READ_QUEUE = 8;
  localparam int READ_QUEUE_BITS = $clog2(READ_QUEUE);
  localparam int READ_IDS = MEM_READ_IDS;
  localparam logic [2:0] AXI_SIZE_LINE = 3'($clog2(LINE_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Memory behind one home is dense, so the ring build drops the home bits
  function automatic logic [PA_BITS-1:0] channel_addr(line_addr_t addr);
    if (RING_EN) begin
      return {
        {NODE_BITS{1'b0}},
        addr[LINE_ADDR_BITS-1:HOME_LSB+NODE_BITS],
        addr[HOME_LSB-1:0],
        {LINE_OFFSET_BITS{1'b0}}
      };
    end
    return {addr, {LINE_OFFSET_BITS{1'b0}}};
  endfunction

  typedef logic [WRITES-1:0] write_mask_t;
  typedef logic [READ_IDS-1:0] read_mask_t;
  typedef logic [READ_QUEUE-1:0] queue_mask_t;

  typedef struct packed {
    logic [WRITE_BITS-1:0] entry;
    byte_mask_t            mask;
    poison_t               poison;
  } write_line_t;

  typedef struct packed {
    line_addr_t             addr;
    logic [MEM_ID_BITS-1:0] id;
  } read_entry_t;

  // A write keeps its entry from acceptance until its response, and its line only until sent
  line_addr_t   [         WRITES-1:0]                 write_addr;
  write_mask_t                                        write_valid;
  read_mask_t   [         WRITES-1:0]                 write_wait_reads;
  write_mask_t  [         WRITES-1:0]                 write_wait_writes;
  logic                                               write_line_room;

  // Reads wait in a pool until their line is free, then are tracked by ID until their data
  read_entry_t  [     READ_QUEUE-1:0]                 read_queue;
  write_mask_t  [     READ_QUEUE-1:0]                 read_wait_writes;
  queue_mask_t                                        read_entry_valid;
  logic         [READ_QUEUE_BITS-1:0]                 read_free;
  logic         [  READ_QUEUE_BITS:0]                 read_count;
  read_mask_t                                         read_queued;
  read_mask_t                                         read_outstanding;
  line_addr_t   [       READ_IDS-1:0]                 read_addr;

  // Free write entry
  logic                                               write_free_valid;
  logic         [     WRITE_BITS-1:0]                 write_free;

  always_comb begin
    write_free_valid = 1'b0;
    write_free = '0;
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (!write_valid[i]) begin
        write_free_valid = 1'b1;
        write_free = WRITE_BITS'(i);
      end
    end
  end

  assign mem.write_ready = !rst && write_free_valid && write_line_room;
  assign mem.read_ready  = !rst && (read_count != (READ_QUEUE_BITS + 1)'(READ_QUEUE));

  logic write_accept;
  logic read_accept;

  assign write_accept = mem.write_valid && mem.write_ready;
  assign read_accept  = mem.read_valid && mem.read_ready;

  // Entries that end this cycle
  write_mask_t write_ending;
  read_mask_t  read_ending;

  // Same-line entries that a new write or read must wait for. A wait bit is cleared when
  // its entry ends, because the entry can be taken again by a younger access.
  read_mask_t  new_write_reads;
  write_mask_t new_write_writes;
  write_mask_t new_read_writes;

  always_comb begin
    new_write_reads  = '0;
    new_write_writes = '0;
    new_read_writes  = '0;
    for (int id = 0; id < READ_IDS; id++) begin
      if ((read_queued[id] || read_outstanding[id]) && !read_ending[id] &&
          read_addr[id] == mem.write_addr) begin
        new_write_reads[id] = 1'b1;
      end
    end
    if (read_accept && mem.read_addr == mem.write_addr) begin
      new_write_reads[mem.read_id[$clog2(READ_IDS)-1:0]] = 1'b1;
    end
    for (int i = 0; i < WRITES; i++) begin
      if (write_valid[i] && !write_ending[i] && write_addr[i] == mem.write_addr) begin
        new_write_writes[i] = 1'b1;
      end
      if (write_valid[i] && !write_ending[i] && write_addr[i] == mem.read_addr) begin
        new_read_writes[i] = 1'b1;
      end
    end
  end

  // Queue the lines in acceptance order until sent
  write_line_t           write_line_in;
  write_line_t           write_line_head;
  line_data_t            write_data_head;
  logic                  write_info_room;
  logic                  write_data_room;
  logic                  write_info_valid;
  logic                  write_data_valid;
  logic                  write_head_valid;
  logic [WRITE_BITS-1:0] write_head;
  logic                  write_head_ready;
  logic                  aw_done;
  logic                  w_done;
  logic                  write_issued;
  logic                  b_accept;
  logic [WRITE_BITS-1:0] b_index;

  assign write_line_in.entry  = write_free;
  assign write_line_in.mask   = mem.write_mask;
  assign write_line_in.poison = mem.write_poison;

  // Keep the data in a FIFO of its own, moved in lockstep with the rest, so that
  // neither array passes the 4,096 bits that synthesis may leave in flops.
  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (WRITE_LINES),
      .data_t(write_line_t)
  ) u_write_info (
      .clk      (clk),
      .rst      (rst),
      .in_valid (write_accept),
      .in_ready (write_info_room),
      .in_data  (write_line_in),
      .out_valid(write_info_valid),
      .out_ready(write_issued),
      .out_data (write_line_head),
      .count    ()
  );

  sp_fifo #(
      .DEPTH (WRITE_LINES),
      .data_t(line_data_t)
  ) u_write_data (
      .clk      (clk),
      .rst      (rst),
      .in_valid (write_accept),
      .in_ready (write_data_room),
      .in_data  (mem.write_data),
      .out_valid(write_data_valid),
      .out_ready(write_issued),
      .out_data (write_data_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign write_line_room  = write_info_room && write_data_room;
  assign write_head_valid = write_info_valid && write_data_valid;

  // Issue writes in acceptance order, AW and W each handshaken once
  assign write_head = write_line_head.entry;
  assign write_head_ready = write_head_valid && !(|write_wait_reads[write_head]) &&
      !(|write_wait_writes[write_head]);

  assign m_axi_awvalid = write_head_ready && !aw_done && !rst;
  assign m_axi_awid = MEM_ID_BITS'(write_head);
  assign m_axi_awaddr = channel_addr(write_addr[write_head]);
  assign m_axi_awlen = '0;
  assign m_axi_awsize = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;

  assign m_axi_wvalid = write_head_ready && !w_done && !rst;
  assign m_axi_wdata = write_data_head;
  assign m_axi_wstrb = write_line_head.mask;
  assign m_axi_wlast = 1'b1;
  assign m_axi_wuser = write_line_head.poison;

  assign write_issued = write_head_ready && (aw_done || (m_axi_awvalid && m_axi_awready)) &&
      (w_done || (m_axi_wvalid && m_axi_wready));

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_done <= 1'b0;
      w_done  <= 1'b0;
    end else if (write_issued) begin
      aw_done <= 1'b0;
      w_done  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_done <= 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_done <= 1'b1;
      end
    end
  end

  // Write responses
  logic read_error_now;

  assign m_axi_bready = !rst;
  assign b_accept = m_axi_bvalid && m_axi_bready;
  assign b_index = WRITE_BITS'(m_axi_bid);
  assign write_ending = b_accept ? (write_mask_t'(1) << b_index) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_valid <= '0;
    end else begin
      if (write_accept) begin
        write_valid[write_free] <= 1'b1;
      end
      if (b_accept) begin
        write_valid[b_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_addr[write_free] <= mem.write_addr;
    end
  end

  // Wait masks lose each entry as it ends
  always_ff @(posedge clk) begin
    if (rst) begin
      write_wait_reads  <= '0;
      write_wait_writes <= '0;
      read_wait_writes  <= '0;
    end else begin
      for (int i = 0; i < WRITES; i++) begin
        write_wait_reads[i]  <= write_wait_reads[i] & ~read_ending;
        write_wait_writes[i] <= write_wait_writes[i] & ~write_ending;
      end
      for (int i = 0; i < READ_QUEUE; i++) begin
        read_wait_writes[i] <= read_wait_writes[i] & ~write_ending;
      end
      if (write_accept) begin
        write_wait_reads[write_free]  <= new_write_reads;
        write_wait_writes[write_free] <= new_write_writes;
      end
      if (read_accept) begin
        read_wait_writes[read_free] <= new_read_writes;
      end
    end
  end

  // Read issue, oldest ready entry first. A read waits only for older writes to its own line,
  // so reads to other lines pass it.
  queue_mask_t                       read_entry_ready;
  queue_mask_t                       read_oldest;
  logic                              read_hold;
  logic        [READ_QUEUE_BITS-1:0] read_hold_index;
  logic        [READ_QUEUE_BITS-1:0] read_pick;
  read_entry_t                       read_pick_entry;
  logic                              read_issued;

  always_comb begin
    read_free = '0;
    for (int i = READ_QUEUE - 1; i >= 0; i--) begin
      if (!read_entry_valid[i]) begin
        read_free = READ_QUEUE_BITS'(i);
      end
    end
    for (int i = 0; i < READ_QUEUE; i++) begin
      read_entry_ready[i] = read_entry_valid[i] && !(|read_wait_writes[i]);
    end
  end

  sp_age_matrix #(
      .N(READ_QUEUE)
  ) u_read_age (
      .clk    (clk),
      .rst    (rst),
      .insert (read_accept ? (queue_mask_t'(1) << read_free) : '0),
      .request(read_entry_ready),
      .oldest (read_oldest)
  );

  // An offered AR stays on the channel until taken, even when an older entry becomes ready
  always_comb begin
    read_pick = read_hold_index;
    if (!read_hold) begin
      for (int i = 0; i < READ_QUEUE; i++) begin
        if (read_oldest[i]) begin
          read_pick = READ_QUEUE_BITS'(i);
        end
      end
    end
  end

  assign read_pick_entry = read_queue[read_pick];
  assign m_axi_arvalid = (read_hold || (|read_oldest)) && !rst;
  assign m_axi_arid = read_pick_entry.id;
  assign m_axi_araddr = channel_addr(read_pick_entry.addr);
  assign m_axi_arlen = '0;
  assign m_axi_arsize = AXI_SIZE_LINE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign read_issued = m_axi_arvalid && m_axi_arready;

  // Read data needs no ready at the home
  logic r_accept;

  assign m_axi_rready = !rst;
  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign read_ending = r_accept ? (read_mask_t'(1) << m_axi_rid[$clog2(READ_IDS)-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_entry_valid <= '0;
      read_count <= '0;
      read_hold <= 1'b0;
      read_hold_index <= '0;
      read_queued <= '0;
      read_outstanding <= '0;
    end else begin
      if (read_accept) begin
        read_entry_valid[read_free] <= 1'b1;
        read_queued[mem.read_id[$clog2(READ_IDS)-1:0]] <= 1'b1;
      end
      if (read_issued) begin
        read_entry_valid[read_pick] <= 1'b0;
        read_queued[read_pick_entry.id[$clog2(READ_IDS)-1:0]] <= 1'b0;
        read_outstanding[read_pick_entry.id[$clog2(READ_IDS)-1:0]] <= 1'b1;
      end
      if (r_accept) begin
        read_outstanding[m_axi_rid[$clog2(READ_IDS)-1:0]] <= 1'b0;
      end
      read_hold <= m_axi_arvalid && !m_axi_arready;
      read_hold_index <= read_pick;
      read_count <= read_count + (READ_QUEUE_BITS + 1)'(read_accept) -
          (READ_QUEUE_BITS + 1)'(read_issued);
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      read_queue[read_free].addr <= mem.read_addr;
      read_queue[read_free].id <= mem.read_id;
      read_addr[mem.read_id[$clog2(READ_IDS)-1:0]] <= mem.read_addr;
    end
  end

  // Read data to the home, poison per half line on RUSER
  always_ff @(posedge clk) begin
    if (rst) begin
      mem.read_data_valid <= 1'b0;
    end else begin
      mem.read_data_valid <= r_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      mem.read_data_id <= m_axi_rid;
      mem.read_data <= m_axi_rdata;
      mem.read_data_poison <= m_axi_ruser;
      mem.read_data_error <= m_axi_rresp != AXI_RESP_OKAY;
    end
  end

  // Errors, a read error and a write error in the same cycle both counted
  err_report_t report;

  assign read_error_now = r_accept && (m_axi_rresp != AXI_RESP_OKAY);

  always_comb begin
    report = '0;
    if (read_error_now) begin
      report = err_report(ERR_MEM_READ, read_addr[m_axi_rid[$clog2(READ_IDS)-1:0]]);
    end
    if (b_accept && (m_axi_bresp != AXI_RESP_OKAY)) begin
      report = err_merge(report, err_report(ERR_MEM_WRITE, write_addr[b_index]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err <= '0;
    end else begin
      err <= report;
    end
  end

  // Ignored by design: the single beat always ends its burst
  logic unused_rlast;

  assign unused_rlast = m_axi_rlast;

endmodule
