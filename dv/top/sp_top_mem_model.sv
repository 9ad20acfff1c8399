// AXI4 memory model over a sparse line store

module sp_top_mem_model
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst,

    input  logic [MEM_ID_BITS-1:0] awid,
    input  logic [    PA_BITS-1:0] awaddr,
    input  logic [            7:0] awlen,
    input  logic [            2:0] awsize,
    input  logic [            1:0] awburst,
    input  logic                   awvalid,
    output logic                   awready,

    input  logic [  MEM_DATA_BITS-1:0] wdata,
    input  logic [MEM_DATA_BITS/8-1:0] wstrb,
    input  logic                       wlast,
    input  logic [  MEM_USER_BITS-1:0] wuser,
    input  logic                       wvalid,
    output logic                       wready,

    output logic [MEM_ID_BITS-1:0] bid,
    output logic [            1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,

    input  logic [MEM_ID_BITS-1:0] arid,
    input  logic [    PA_BITS-1:0] araddr,
    input  logic [            7:0] arlen,
    input  logic [            2:0] arsize,
    input  logic [            1:0] arburst,
    input  logic                   arvalid,
    output logic                   arready,

    output logic [  MEM_ID_BITS-1:0] rid,
    output logic [MEM_DATA_BITS-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     rlast,
    output logic [MEM_USER_BITS-1:0] ruser,
    output logic                     rvalid,
    input  logic                     rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_LINE = 3'(LINE_OFFSET_BITS);
  localparam int MAX_READS = MEM_READ_IDS;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t             addr;
    int                     beats;
    longint                 due;
  } burst_t;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t             addr;
    int                     beats;
    longint                 due;
    line_data_t             data[$];
    poison_t                poison[$];
    logic [1:0]             resp;
  } read_t;

  typedef struct {
    logic [MEM_DATA_BITS-1:0]   data;
    logic [MEM_DATA_BITS/8-1:0] strb;
    logic                       last;
    logic [MEM_USER_BITS-1:0]   user;
  } wbeat_t;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t             addr;
    longint                 due;
    line_addr_t             lines[$];
    line_data_t             data[$];
    byte_mask_t             mask[$];
    poison_t                poison[$];
    logic [1:0]             resp;
  } write_t;

  read_t reads[$];
  burst_t write_addrs[$];
  wbeat_t write_beats[$];
  write_t writes[$];

  bit read_busy;
  read_t read_now;
  int read_beat;
  bit write_busy;
  write_t write_now;

  localparam int HOME_PA_LSB = HOME_LSB + LINE_OFFSET_BITS;

  function automatic void model_error(string message);
    tb_error($sformatf("memory of node %0d: %s", NODE, message));
  endfunction

  // Line address of an AXI byte address, which drops the home bits in the ring build
  function automatic line_addr_t line_of(logic [PA_BITS-1:0] byte_addr);
    logic [PA_BITS-1:0] physical = byte_addr;
    if (ring_build) begin
      if (byte_addr[PA_BITS-1-:NODE_BITS] != '0)
        model_error($sformatf("address %h has its top bits set", byte_addr));
      physical = {
        byte_addr[PA_BITS-NODE_BITS-1:HOME_PA_LSB], node_id_t'(NODE), byte_addr[HOME_PA_LSB-1:0]
      };
    end
    return physical[PA_BITS-1:LINE_OFFSET_BITS];
  endfunction

  function automatic bit ready_now();
    case (bp_phase)
      PHASE_HOLD: return 0;
      PHASE_RANDOM: return $urandom_range(9, 0) < 7;
      default: return 1;
    endcase
  endfunction

  function automatic longint due_time();
    int low = mem_latency_min;
    int high = (bp_phase == PHASE_FULL_RATE) ? mem_latency_min : mem_latency_max;
    return longint'(cycle) + longint'($urandom_range(high, low));
  endfunction

  function automatic void check_burst(logic [PA_BITS-1:0] addr, logic [2:0] size, logic [1:0] burst,
                                      string what);
    line_addr_t line = line_of(addr);
    if (addr[LINE_OFFSET_BITS-1:0] != '0)
      model_error($sformatf("%s address %h not line aligned", what, addr));
    if (size != SIZE_LINE) model_error($sformatf("%s size %0d", what, size));
    if (burst != BURST_INCR) model_error($sformatf("%s burst type %0d", what, burst));
    if (verbose) $display("[%0d] memory of node %0d: %s of line %h", cycle, NODE, what, line);
  endfunction

  function automatic line_data_t read_line(line_addr_t line);
    return mem_data[NODE].exists(line) ? mem_data[NODE][line] : initial_line(line);
  endfunction

  // Snapshot the data when the address is accepted, since AXI orders nothing across channels
  function automatic void accept_read();
    read_t read;
    read.id = arid;
    read.addr = line_of(araddr);
    read.beats = int'(arlen) + 1;
    read.due = due_time();
    read.resp = RESP_OKAY;
    check_burst(araddr, arsize, arburst, "read");
    for (int beat = 0; beat < read.beats; beat++) begin
      line_addr_t line = read.addr + line_addr_t'(beat);
      read.data.push_back(read_line(line));
      read.poison.push_back(mem_poison[NODE].exists(line) ? mem_poison[NODE][line] : '0);
      if (mem_read_error.exists(line)) read.resp = RESP_SLVERR;
      mem_read_log[NODE].push_back(line);
    end
    reads.push_back(read);
    mem_reads[NODE]++;
    mem_reads_open[NODE]++;
    if (mem_reads_open[NODE] > MAX_READS)
      model_error($sformatf("%0d reads outstanding", mem_reads_open[NODE]));
  endfunction

  // Pair write addresses with write data in order
  function automatic void collect_write();
    write_t write;
    int beats;
    if (write_addrs.size() == 0) return;
    beats = write_addrs[0].beats;
    if (write_beats.size() < beats) return;
    write.id   = write_addrs[0].id;
    write.addr = write_addrs[0].addr;
    write.due  = due_time();
    write.resp = RESP_OKAY;
    for (int beat = 0; beat < beats; beat++) begin
      wbeat_t wbeat = write_beats.pop_front();
      line_addr_t line = write.addr + line_addr_t'(beat);
      if (wbeat.last != (beat == beats - 1))
        model_error($sformatf("WLAST %0d on beat %0d of %0d", wbeat.last, beat, beats));
      write.lines.push_back(line);
      write.data.push_back(wbeat.data);
      write.mask.push_back(wbeat.strb);
      write.poison.push_back(wbeat.user);
      if (mem_write_error.exists(line)) write.resp = RESP_SLVERR;
      mem_write_log[NODE].push_back(line);
    end
    void'(write_addrs.pop_front());
    writes.push_back(write);
  endfunction

  // Apply a write when its response is given
  function automatic void commit_write(write_t write);
    foreach (write.lines[i]) begin
      line_addr_t line = write.lines[i];
      line_data_t data = read_line(line);
      poison_t poison = mem_poison[NODE].exists(line) ? mem_poison[NODE][line] : '0;
      for (int b = 0; b < LINE_BYTES; b++)
      if (write.mask[i][b]) data[b*8+:8] = write.data[i][b*8+:8];
      poison = merged_poison(poison, write.mask[i], write.poison[i]);
      ref_model.memory_write(NODE, line, write.data[i], write.mask[i], write.poison[i]);
      if (write.resp == RESP_OKAY) begin
        mem_data[NODE][line]   = data;
        mem_poison[NODE][line] = poison;
      end
    end
    mem_writes[NODE]++;
  endfunction

  // Oldest ready entry of a random ID, keeping order within each ID
  function automatic int pick_read();
    int choices[$];
    bit seen[int];
    foreach (reads[i]) begin
      if (seen.exists(int'(reads[i].id))) continue;
      seen[int'(reads[i].id)] = 1;
      if (reads[i].due <= longint'(cycle)) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  function automatic int pick_write();
    int choices[$];
    bit seen[int];
    foreach (writes[i]) begin
      if (seen.exists(int'(writes[i].id))) continue;
      seen[int'(writes[i].id)] = 1;
      if (writes[i].due <= longint'(cycle)) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  function automatic void clear_all();
    reads.delete();
    write_addrs.delete();
    write_beats.delete();
    writes.delete();
    read_busy = 0;
    write_busy = 0;
    mem_reads_open[NODE] = 0;
    mem_writes_open[NODE] = 0;
  endfunction

  int choice;

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Handshakes of the cycle that ends now
      if (arvalid && arready) begin
        accept_read();
        progress_cycle = cycle;
      end
      if (awvalid && awready) begin
        write_addrs.push_back('{id: awid, addr: line_of(awaddr), beats: int'(awlen) + 1, due: 0
                              });
        check_burst(awaddr, awsize, awburst, "write");
        mem_writes_open[NODE]++;
        progress_cycle = cycle;
      end
      if (wvalid && wready) begin
        write_beats.push_back('{data: wdata, strb: wstrb, last: wlast, user: wuser});
        progress_cycle = cycle;
      end
      collect_write();

      if (rvalid && rready) begin
        progress_cycle = cycle;
        read_beat++;
        if (read_beat == read_now.beats) begin
          read_busy = 0;
          mem_reads_open[NODE]--;
        end
      end
      if (bvalid && bready) begin
        progress_cycle = cycle;
        write_busy = 0;
        mem_writes_open[NODE]--;
      end

      // Read data, beats of one burst back to back
      if (!read_busy && bp_phase != PHASE_HOLD) begin
        choice = pick_read();
        if (choice >= 0) begin
          read_now = reads[choice];
          reads.delete(choice);
          read_busy = 1;
          read_beat = 0;
        end
      end
      if (read_busy) begin
        rvalid <= 1'b1;
        rid <= read_now.id;
        rdata <= read_now.data[read_beat];
        ruser <= read_now.poison[read_beat];
        rresp <= read_now.resp;
        rlast <= read_beat == read_now.beats - 1;
      end else begin
        rvalid <= 1'b0;
      end

      // Write responses, committing the data as the response is offered
      if (!write_busy && bp_phase != PHASE_HOLD) begin
        choice = pick_write();
        if (choice >= 0) begin
          write_now = writes[choice];
          writes.delete(choice);
          write_busy = 1;
          commit_write(write_now);
        end
      end
      bvalid <= write_busy;
      bid <= write_now.id;
      bresp <= write_now.resp;

      awready <= ready_now() && !mem_write_hold[NODE];
      wready <= ready_now() && !mem_write_hold[NODE];
      arready <= ready_now() && !mem_read_hold[NODE];
    end
  end

endmodule
