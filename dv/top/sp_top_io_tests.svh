// I/O port tests

localparam int IO_RANDOM_QUEUE = 3;
localparam int IO_PERF_CYCLES = 10000;
localparam int IO_PERF_LINES = 512;

bit io_random_on[MAX_NODES];
int io_random_gap[MAX_NODES];
line_addr_t io_pool[$];

// Line held as a test needs it before an I/O access: by nobody, shared by two nodes, or dirty
typedef enum int {
  HOLD_NONE,
  HOLD_SHARED,
  HOLD_OWNER_CLEAN,
  HOLD_OWNER_DIRTY,
  HOLD_CACHE_DIRTY
} hold_e;

// Read stream breakdown of node 0: address channel stalls, bursts open, and the time from an I/O
// read address to the memory read of its line
bit io_read_probe_on;
longint unsigned io_read_cycles;
longint unsigned io_ar_stalled;
longint unsigned io_open_sum;
longint unsigned io_open_now;
longint unsigned io_to_memory_sum;
longint unsigned io_to_memory_count;
longint unsigned io_ar_taken;
longint unsigned io_ar_cycle[line_addr_t];

// Line as the memory port addresses it. The ring build drops the home bits, because each node's
// memory holds only its own home's lines.
function automatic line_addr_t memory_line(logic [PA_BITS-1:0] addr);
  line_addr_t line = line_addr_t'(addr >> LINE_OFFSET_BITS);
  if (!RING_EN) return line;
  return line_addr_t'({line[LINE_ADDR_BITS-1:HOME_LSB+NODE_BITS], line[HOME_LSB-1:0]});
endfunction

always @(posedge clk) begin
  if (node_rst[0]) begin
    io_open_now = 0;
    io_ar_cycle.delete();
  end else begin
    if (nodes[0].s_axi_arvalid === 1'b1 && nodes[0].s_axi_arready === 1'b1) begin
      io_open_now++;
      io_ar_cycle[memory_line(nodes[0].s_axi_araddr)] = cycle;
    end
    if (nodes[0].s_axi_rvalid === 1'b1 && nodes[0].s_axi_rready === 1'b1 &&
        nodes[0].s_axi_rlast === 1'b1 && io_open_now != 0)
      io_open_now--;
    if (nodes[0].m_axi_arvalid === 1'b1 && nodes[0].m_axi_arready === 1'b1) begin
      automatic line_addr_t line = line_addr_t'(nodes[0].m_axi_araddr >> LINE_OFFSET_BITS);
      if (io_ar_cycle.exists(line)) begin
        if (io_read_probe_on) begin
          io_to_memory_sum += cycle - io_ar_cycle[line];
          io_to_memory_count++;
        end
        io_ar_cycle.delete(line);
      end
    end
    if (io_read_probe_on) begin
      io_read_cycles++;
      io_open_sum += io_open_now;
      if (nodes[0].s_axi_arvalid === 1'b1 && nodes[0].s_axi_arready === 1'b1) io_ar_taken++;
      if (nodes[0].s_axi_arvalid === 1'b1 && nodes[0].s_axi_arready !== 1'b1) io_ar_stalled++;
    end
  end
end

localparam int RACE_ROUNDS = 6;
localparam int RACE_BURSTS = 20;
localparam int RACE_IDS = 6;

class sp_top_io_tests extends sp_top_regs_tests;
  static function automatic void io_clear_stats();
    clear_stats();
    for (int link = 0; link < 2 * MAX_NODES; link++) begin
      link_io_retries[link]  = 0;
      link_io_reserved[link] = 0;
    end
  endfunction

  static function automatic int io_retries();
    int total = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) total += link_io_retries[link];
    return total;
  endfunction

  static function automatic int io_reservations();
    int total = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) total += link_io_reserved[link];
    return total;
  endfunction

  static function automatic int memory_writes();
    int total = 0;
    for (int n = 0; n < MAX_NODES; n++) total += mem_writes[n];
    return total;
  endfunction

  static function automatic logic [PA_BITS-1:0] byte_addr(line_addr_t line);
    return {line, LINE_OFFSET_BITS'(0)};
  endfunction

  static function automatic io_beat_t io_random_beat();
    io_beat_t beat;
    for (int w = 0; w < IO_DATA_BITS / 32; w++) beat[w*32+:32] = $urandom();
    return beat;
  endfunction

  // Build a burst with random data and every strobe set, expecting the answer the port must give
  static function automatic io_burst_t io_burst(io_kind_e kind, int id, logic [PA_BITS-1:0] addr, int len,
                                                int size, logic [1:0] burst_kind);
    io_burst_t burst;
    burst.kind = kind;
    burst.id = IO_ID_BITS'(id);
    burst.addr = addr;
    burst.len = len;
    burst.size = size;
    burst.burst = burst_kind;
    burst.lock = 0;
    burst.dropped = 0;
    burst.after_responses = 0;
    if (kind == IO_WRITE) begin
      for (int n = 0; n < len; n++) begin
        burst.data.push_back(io_random_beat());
        burst.strb.push_back('1);
      end
    end
    burst.resp = io_expected_resp(burst);
    return burst;
  endfunction

  static function automatic void io_send(int node, io_burst_t burst);
    io_burst_q[node].push_back(burst);
  endfunction

  // Whole-line write with a byte mask, and whole-line read
  static function automatic void io_write_line(int node, int id, line_addr_t line,
                                               byte_mask_t mask);
    io_burst_t burst = io_burst(IO_WRITE, id, byte_addr(line), 2, 5, AXI_INCR);
    burst.strb[0] = mask[31:0];
    burst.strb[1] = mask[63:32];
    io_send(node, burst);
  endfunction

  static function automatic void io_read_line(int node, int id, line_addr_t line);
    io_send(node, io_burst(IO_READ, id, byte_addr(line), 2, 5, AXI_INCR));
  endfunction

  // Random mask with some bytes of each beat set and some clear
  static function automatic byte_mask_t io_partial_mask();
    byte_mask_t mask;
    do begin
      mask = {$urandom(), $urandom()};
    end while (mask == '1 || mask == '0);
    return mask;
  endfunction

  static task automatic set_up_holders(hold_e hold, line_addr_t line, int first, int second,
                                       int core);
    case (hold)
      HOLD_SHARED: begin
        issue(first, core, CMD_RD_SHARED, line);
        wait_idle();
        issue(second, core + 1, CMD_RD_SHARED, line);
        wait_idle();
      end
      HOLD_OWNER_CLEAN: begin
        issue(first, core, CMD_RD_SHARED, line);
        wait_idle();
      end
      HOLD_OWNER_DIRTY: begin
        issue(first, core, CMD_RD_UNIQUE, line);
        issue(first, core, CMD_STORE, line);
        wait_idle();
      end
      HOLD_CACHE_DIRTY: begin
        issue(first, core, CMD_RD_UNIQUE, line);
        issue(first, core, CMD_STORE, line);
        issue(first, core, CMD_WB_DIRTY, line);
        wait_idle();
      end
      default: ;
    endcase
  endtask

  // One I/O access to a line held one way, then reads by the holders, the I/O port and a core
  static task automatic io_row(string row, hold_e hold, io_kind_e kind, bit partial, int io_node, int home,
                               int first, int second, int tag);
    line_addr_t line = make_line(home, tag % banks, 60 + tag % 40, 2400 + tag);
    int snoops;
    set_up_holders(hold, line, first, second, 2);
    io_clear_stats();
    if (kind == IO_READ) io_read_line(io_node, tag % 16, line);
    else io_write_line(io_node, tag % 16, line, partial ? io_partial_mask() : '1);
    wait_idle();
    snoops = ring_snoops();
    if (hold != HOLD_NONE) issue(first, 2, CMD_READ, line);
    if (hold == HOLD_SHARED) issue(second, 3, CMD_READ, line);
    wait_idle();
    io_read_line(io_node, (tag + 1) % 16, line);
    issue((io_node + 1) % NODES, 6, CMD_READ, line);
    wait_idle();
    $display("[%0d] row %s: %s%s by node %0d of line %h (home %0d), %0d ring snoops, %0d retries",
             cycle, row, pick(partial, "partial ", ""), pick(kind == IO_READ, "read", "write"),
             io_node, line, home, snoops, io_retries());
    if (hold == HOLD_NONE && snoops != 0)
      tb_error($sformatf("row %s: %0d snoops for a line no node holds", row, snoops));
    if (RING_EN && NODES == MAX_NODES && kind == IO_READ && hold == HOLD_SHARED && snoops != 0)
      tb_error($sformatf("row %s: RdOnce snooped sharers without an owner", row));
    if (RING_EN && NODES == MAX_NODES && first != home && hold != HOLD_NONE &&
        (kind == IO_WRITE || hold != HOLD_SHARED) && snoops == 0)
      tb_error($sformatf("row %s: no snoop reached node %0d, which holds the line", row, first));
  endtask

  // Agent table I1 and I2 and the home's RdOnce rows, with holders remote, local and at the I/O node
  static task automatic test_io_read_rows();
    int far_node = NODES == 1 ? 0 : 1;
    int other = NODES == 1 ? 0 : 2;
    int io_node = NODES - 1;
    start_complex();
    io_row("H10", HOLD_NONE, IO_READ, 0, io_node, far_node, far_node, other, 1);
    io_row("H10", HOLD_SHARED, IO_READ, 0, io_node, far_node, 0, other, 2);
    io_row("H11", HOLD_OWNER_CLEAN, IO_READ, 0, io_node, far_node, 0, other, 3);
    io_row("H11", HOLD_OWNER_DIRTY, IO_READ, 0, io_node, far_node, 0, other, 4);
    io_row("H11", HOLD_CACHE_DIRTY, IO_READ, 0, io_node, far_node, 0, other, 5);
    io_row("H11", HOLD_OWNER_DIRTY, IO_READ, 0, io_node, far_node, io_node, other, 6);
    io_row("H11", HOLD_OWNER_DIRTY, IO_READ, 0, io_node, io_node, other, far_node, 7);
    io_row("H10", HOLD_NONE, IO_READ, 0, io_node, io_node, far_node, other, 8);
  endtask

  // Home rows H12 and H13 for every kind of holder
  static task automatic test_io_write_rows();
    int far_node = NODES == 1 ? 0 : 1;
    int other = NODES == 1 ? 0 : 2;
    int io_node = NODES - 1;
    start_complex();
    for (int partial = 0; partial < 2; partial++) begin
      string row = pick(partial == 1, "H13", "H12");
      int tag = 10 * partial;
      io_row(row, HOLD_NONE, IO_WRITE, partial == 1, io_node, far_node, far_node, other, 20 + tag);
      io_row(row, HOLD_SHARED, IO_WRITE, partial == 1, io_node, far_node, 0, other, 21 + tag);
      io_row(row, HOLD_OWNER_CLEAN, IO_WRITE, partial == 1, io_node, far_node, 0, other, 22 + tag);
      io_row(row, HOLD_OWNER_DIRTY, IO_WRITE, partial == 1, io_node, far_node, 0, other, 23 + tag);
      io_row(row, HOLD_CACHE_DIRTY, IO_WRITE, partial == 1, io_node, far_node, 0, other, 24 + tag);
      io_row(row, HOLD_OWNER_DIRTY, IO_WRITE, partial == 1, io_node, far_node, io_node, other, 25 + tag);
      io_row(row, HOLD_SHARED, IO_WRITE, partial == 1, io_node, io_node, far_node, other, 26 + tag);
      io_row(row, HOLD_OWNER_DIRTY, IO_WRITE, partial == 1, io_node, io_node, other, far_node, 27 + tag);
    end
  endtask

  // Partial writes to a line that another die holds in M, in a core or in its cache, also while the
  // owner writes it back
  static task automatic test_io_owned_partial();
    start_complex();
    for (int trial = 0; trial < 6; trial++) begin
      line_addr_t line = make_line(2, trial % banks, 90 + trial, 2600 + trial);
      int owner = NODES == 1 ? 0 : 1;
      issue(owner, 3, CMD_RD_UNIQUE, line);
      issue(owner, 3, CMD_STORE, line);
      issue(owner, 3, CMD_STORE, line);
      if (trial % 3 == 1) issue(owner, 3, CMD_WB_DIRTY, line);
      wait_idle();
      io_clear_stats();
      if (trial % 3 == 2) issue(owner, 3, CMD_WB_DIRTY, line);
      io_write_line(0, trial, line, io_partial_mask());
      wait_idle();
      $display("[%0d] trial %0d: partial write of line %h owned by node %0d, %0d ring snoops",
               cycle, trial, line, owner, ring_snoops());
      issue(owner, 3, CMD_READ, line);
      issue(owner, 5, CMD_READ, line);
      wait_idle();
      issue(NODES - 1, 0, CMD_READ, line);
      io_read_line(NODES - 1, 9, line);
      wait_idle();
    end
  endtask

  // A partial write to a line shared by two other nodes, for homes at a sharer, at the writer and
  // elsewhere, each followed by reads on both sharers
  static task automatic test_io_partial_sharers();
    start_complex();
    for (int home = 0; home < NODES; home++) begin
      line_addr_t line = make_line(home, home % banks, 95, 2700 + home);
      byte_mask_t mask = io_partial_mask();
      issue(1 % NODES, 2, CMD_RD_SHARED, line);
      issue(2 % NODES, 5, CMD_RD_SHARED, line);
      issue(1 % NODES, 2, CMD_LOAD, line);
      issue(2 % NODES, 5, CMD_LOAD, line);
      wait_idle();
      io_write_line(3 % NODES, home, line, mask);
      wait_idle();
      issue(1 % NODES, 2, CMD_READ, line);
      issue(2 % NODES, 5, CMD_READ, line);
      wait_idle();
      $display("[%0d] home %0d: sharers read line %h after the partial write (mask %h)", cycle,
               home, line, mask);
    end
  endtask

  // Data and flag written with one ID while the data line is shared, the flag polled by a third
  // node, over many rounds and homes
  static task automatic test_io_posted_rounds();
    start_complex();
    for (int round = 0; round < 8; round++) begin
      line_addr_t data_line = make_line(round % NODES, 0, 96, 2800 + round);
      line_addr_t flag_line = make_line((round + 1) % NODES, banks - 1, 97, 2800 + round);
      int reader = 1 % NODES;
      int sharer = 2 % NODES;
      int polls = 0;
      issue(sharer, 1, CMD_RD_SHARED, data_line);
      issue(reader, 4, CMD_RD_SHARED, flag_line);
      issue(reader, 5, CMD_RD_SHARED, data_line);
      wait_idle();
      io_write_line(3 % NODES, round, data_line, round % 2 == 1 ? io_partial_mask() : '1);
      io_write_line(3 % NODES, round, flag_line, '1);
      while (ref_model.io_pending_for(flag_line) != 0 && polls < 500) begin
        issue(reader, 4, CMD_READ, flag_line);
        wait_idle();
        polls++;
      end
      issue(reader, 5, CMD_READ, data_line);
      issue(sharer, 1, CMD_READ, data_line);
      wait_idle();
      $display("[%0d] round %0d: flag seen after %0d polls, data read on nodes %0d and %0d", cycle,
               round, polls, reader, sharer);
    end
  endtask

  // Every I/O port and core on one line, so I/O requests meet busy lines, Retry and reservations
  static task automatic test_io_retry();
    line_addr_t line = make_line(1 % NODES, 0, 98, 2900);
    start_complex();
    io_clear_stats();
    for (int slot = 0; slot < slots(); slot++) begin
      pool[slot].delete();
      pool[slot].push_back(line);
      random_mix(slot, 20);
    end
    for (int round = 0; round < 12; round++) begin
      for (int n = 0; n < NODES; n++) io_read_line(n, round % 16, line);
      io_write_line(0, 0, line, round % 2 == 0 ? io_partial_mask() : '1);
    end
    tick(1000);
    stop_random();
    wait_idle();
    for (int n = 0; n < NODES; n++) issue(n, 7, CMD_READ, line);
    io_read_line(0, 12, line);
    wait_idle();
    $display("[%0d] %0d Retries and %0d reserved Retries seen by I/O agents on the ring", cycle,
             io_retries(), io_reservations());
    if (RING_EN && NODES == MAX_NODES && io_retries() == 0)
      tb_error("no I/O request was retried on the ring");
  endtask

  // Bursts of every kind, size and length, partly strobed, then sent with one ID for writes, so
  // their order on shared lines is known, and a new ID for each read
  static function automatic void queue_shaped_bursts(int node, logic [PA_BITS-1:0] page, io_kind_e kind,
                                                     int id_base);
    io_burst_t shapes[$];
    io_burst_t burst;

    // INCR up to the 4 KiB boundary
    shapes.push_back(io_burst(kind, 0, page, 128, 5, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 4096 - 16 * 40, 40, 4, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 4096 - 64, 2, 5, AXI_INCR));

    // Narrow and unaligned INCR
    shapes.push_back(io_burst(kind, 0, page + 64 * 3 + 5, 70, 0, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 64 * 5 + 13, 9, 2, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 64 * 7 + 27, 6, 3, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 64 * 9 + 17, 3, 5, AXI_INCR));
    shapes.push_back(io_burst(kind, 0, page + 64 * 11 + 30, 1, 1, AXI_INCR));

    // WRAP at every length, starting inside the wrap
    shapes.push_back(io_burst(kind, 0, page + 64 * 13 + 32, 2, 5, AXI_WRAP));
    shapes.push_back(io_burst(kind, 0, page + 64 * 14 + 32, 4, 5, AXI_WRAP));
    shapes.push_back(io_burst(kind, 0, page + 64 * 16 + 96, 8, 5, AXI_WRAP));
    shapes.push_back(io_burst(kind, 0, page + 64 * 24 + 320, 16, 5, AXI_WRAP));
    shapes.push_back(io_burst(kind, 0, page + 64 * 40 + 36, 16, 2, AXI_WRAP));
    shapes.push_back(io_burst(kind, 0, page + 64 * 41 + 6, 4, 1, AXI_WRAP));

    // Strobes cleared at random, set outside the lanes of narrow beats, or none at all
    burst = io_burst(kind, 0, page + 64 * 44, 8, 5, AXI_INCR);
    foreach (burst.strb[n]) burst.strb[n] = io_strb_t'($urandom());
    shapes.push_back(burst);
    burst = io_burst(kind, 0, page + 64 * 48 + 3, 20, 2, AXI_INCR);
    foreach (burst.strb[n]) burst.strb[n] = io_strb_t'($urandom());
    shapes.push_back(burst);
    burst = io_burst(kind, 0, page + 64 * 50, 2, 5, AXI_INCR);
    foreach (burst.strb[n]) burst.strb[n] = '0;
    shapes.push_back(burst);

    foreach (shapes[i]) begin
      shapes[i].id = IO_ID_BITS'(kind == IO_WRITE ? id_base : id_base + i);
      io_send(node, shapes[i]);
    end
  endfunction

  static task automatic test_io_bursts();
    logic [PA_BITS-1:0] pages[$];
    start_complex();
    for (int home = 0; home < NODES; home++) pages.push_back(byte_addr(make_line(home, 0, 0, 3000)));
    foreach (pages[p]) begin
      int node = (p + 1) % NODES;
      io_clear_stats();
      queue_shaped_bursts(node, pages[p], IO_WRITE, 0);
      wait_idle();
      queue_shaped_bursts(node, pages[p], IO_READ, 3);
      queue_shaped_bursts((node + 1) % NODES, pages[p], IO_WRITE, 7);
      queue_shaped_bursts((node + 2) % NODES, pages[p], IO_READ, 11);
      wait_idle();
      for (int k = 0; k < 64; k += 5) issue(p % NODES, k % NUM_CORES, CMD_READ, pages[p][PA_BITS-1:
                                       LINE_OFFSET_BITS] + line_addr_t'(k));
      wait_idle();
      $display("[%0d] page %h: %0d I/O reads and %0d writes done, %0d I/O bytes checked", cycle,
               pages[p], io_reads_done[node], io_writes_done[node], ref_model.checked_io_bytes);
    end
  endtask

  // Bursts that the port does not serve, outside memory, exclusive, and each among normal bursts
  // of one ID
  static task automatic test_io_axi_special();
    line_addr_t line = make_line(NODES - 1, 0, 99, 3100);
    logic [PA_BITS-1:0] outside = PA_BITS'(1) << MEM_PA_BITS;
    io_burst_t burst;
    int node = 0;
    start_complex();
    irq_expected = 1;

    // FIXED, oversized beats, odd WRAP lengths and the reserved type, answered SLVERR with no ring
    // message and no memory access
    io_clear_stats();
    io_send(node, io_burst(IO_WRITE, 2, byte_addr(line), 4, 5, AXI_FIXED));
    io_send(node, io_burst(IO_READ, 2, byte_addr(line), 4, 5, AXI_FIXED));
    io_send(node, io_burst(IO_WRITE, 3, byte_addr(line), 2, 6, AXI_INCR));
    io_send(node, io_burst(IO_READ, 3, byte_addr(line), 1, 7, AXI_INCR));
    io_send(node, io_burst(IO_WRITE, 4, byte_addr(line), 3, 5, AXI_WRAP));
    io_send(node, io_burst(IO_READ, 4, byte_addr(line), 32, 2, AXI_WRAP));
    io_send(node, io_burst(IO_WRITE, 5, byte_addr(line), 2, 5, 2'b11));
    io_send(node, io_burst(IO_READ, 5, byte_addr(line), 2, 5, 2'b11));
    wait_idle();
    if (ring_messages() != 0 || memory_reads() != 0 || memory_writes() != 0)
      tb_error($sformatf(
               "unserved bursts caused %0d ring messages, %0d memory reads, %0d memory writes",
               ring_messages(),
               memory_reads(),
               memory_writes()
               ));

    // Outside memory, answered DECERR
    io_send(node, io_burst(IO_WRITE, 4, outside, 2, 5, AXI_INCR));
    io_send(node, io_burst(IO_READ, 4, outside + 64, 4, 5, AXI_INCR));
    io_send(node, io_burst(IO_WRITE, 5, ~PA_BITS'(63), 1, 3, AXI_INCR));
    io_send(node, io_burst(IO_READ, 5, ~PA_BITS'(4095), 8, 5, AXI_WRAP));
    wait_idle();
    if (ring_messages() != 0 || memory_reads() != 0 || memory_writes() != 0)
      tb_error("bursts outside memory reached the ring or memory");

    // A served write, then unserved bursts among served ones of the same ID
    io_write_line(node, 1, line, '1);
    wait_idle();
    for (int k = 0; k < 3; k++) begin
      io_write_line(node, 6, line, io_partial_mask());
      io_send(node, io_burst(IO_WRITE, 6, byte_addr(line), 2, 5, AXI_FIXED));
      io_send(node, io_burst(IO_WRITE, 6, outside, 2, 5, AXI_INCR));
      io_read_line(node, 6, line);
      io_send(node, io_burst(IO_READ, 6, outside, 2, 5, AXI_INCR));
      io_send(node, io_burst(IO_READ, 6, byte_addr(line), 2, 4, AXI_FIXED));
    end
    wait_idle();

    // Exclusive accesses are served and answered OKAY, and the write takes effect
    burst = io_burst(IO_WRITE, 7, byte_addr(line), 2, 5, AXI_INCR);
    burst.lock = 1;
    io_send(node, burst);
    burst = io_burst(IO_READ, 7, byte_addr(line), 2, 5, AXI_INCR);
    burst.lock = 1;
    burst.after_responses = 1;
    io_send(node, burst);
    burst = io_burst(IO_WRITE, 8, byte_addr(line) + 8, 1, 3, AXI_INCR);
    burst.lock = 1;
    io_send(node, burst);
    wait_idle();
    io_read_line(node, 9, line);
    wait_idle();
    issue(NODES - 1, 2, CMD_READ, line);
    wait_idle();
    $display("[%0d] unserved, outside and exclusive bursts answered, %0d I/O bytes checked", cycle,
             ref_model.checked_io_bytes);
  endtask

  // Poisoned and failing memory lines read by the I/O port
  static task automatic test_io_poison();
    line_addr_t poisoned = make_line(NODES - 1, 0, 100, 3200);
    line_addr_t failing = make_line(NODES - 1, banks - 1, 101, 3200);
    line_addr_t clean = make_line(0, 0, 102, 3200);
    io_burst_t burst;
    start_complex();
    irq_expected = 1;
    mem_poison[home_node(poisoned)][poisoned] = 2'b10;
    mem_read_error[failing] = 1;
    ref_model.poison_source(poisoned, 2'b10, "RUSER");
    ref_model.poison_source(failing, 2'b11, "memory read error");

    // Poisoned high half, SLVERR on its beat alone
    burst = io_burst(IO_READ, 1, byte_addr(poisoned), 2, 5, AXI_INCR);
    burst.beat_resp = '{AXI_OKAY, AXI_SLVERR};
    io_send(0, burst);
    burst = io_burst(IO_READ, 2, byte_addr(poisoned) + 40, 4, 2, AXI_INCR);
    burst.resp = AXI_SLVERR;
    io_send(0, burst);
    burst = io_burst(IO_READ, 2, byte_addr(poisoned) + 4, 4, 2, AXI_INCR);
    io_send(0, burst);
    wait_idle();

    // Memory read error, SLVERR on every beat of the line
    burst = io_burst(IO_READ, 3, byte_addr(failing), 2, 5, AXI_INCR);
    burst.resp = AXI_SLVERR;
    io_send(0, burst);
    burst = io_burst(IO_READ, 3, byte_addr(failing) - 64, 4, 5, AXI_INCR);
    burst.beat_resp = '{AXI_OKAY, AXI_OKAY, AXI_SLVERR, AXI_SLVERR};
    io_send(0, burst);
    wait_idle();

    // The port still serves a clean line
    io_write_line(0, 4, clean, '1);
    io_read_line(0, 4, clean);
    wait_idle();
    io_read_line(0, 5, clean);
    wait_idle();
  endtask

  // Random I/O bursts near the pool lines, drawn while the generator is on
  static function automatic io_burst_t io_random_burst();
    io_kind_e kind = $urandom_range(1, 0) == 1 ? IO_WRITE : IO_READ;
    line_addr_t line = io_pool[$urandom_range(io_pool.size() - 1, 0)];
    int choice = $urandom_range(99, 0);
    int size = $urandom_range(5, 0);
    int bytes = 1 << size;
    logic [PA_BITS-1:0] addr = byte_addr(line) + PA_BITS'($urandom_range(63, 0));
    int room;
    int len;
    logic [1:0] burst_kind = AXI_INCR;
    io_burst_t burst;
    if (choice < 30) begin
      burst_kind = AXI_WRAP;
      len = 2 << $urandom_range(3, 0);
      addr = addr & ~PA_BITS'(bytes - 1);
    end else if (choice < 33) begin
      burst_kind = AXI_FIXED;
      len = $urandom_range(4, 1);
    end else begin
      room = (4096 - int'(addr[11:0]) + bytes - 1) / bytes;
      len = $urandom_range(room < 12 ? room : 12, 1);
    end
    if (choice >= 33 && choice < 36) addr = addr | (PA_BITS'(1) << MEM_PA_BITS);
    burst = io_burst(kind, $urandom_range(15, 0), addr, len, size, burst_kind);
    burst.lock = $urandom_range(19, 0) == 0;
    if (kind == IO_WRITE && $urandom_range(2, 0) == 0) begin
      foreach (burst.strb[n]) burst.strb[n] = io_strb_t'({$urandom(), $urandom()});
    end
    return burst;
  endfunction

  // Whether a write burst would meet a write of another burst on one of its lines. Two writes of
  // different IDs to one line can be ordered either way, and a reader that sees only the younger
  // cannot tell the order, so random traffic keeps one write burst per line in flight.
  static function automatic bit io_write_clashes(io_burst_t burst);
    io_line_op_t ops[$];
    io_line_op_t others[$];
    if (burst.kind != IO_WRITE) return 0;
    io_split(burst, burst.data, burst.strb, ops);
    foreach (ops[i]) if (ref_model.io_pending_for(ops[i].addr) != 0) return 1;
    for (int n = 0; n < NODES; n++) begin
      foreach (io_burst_q[n][k]) begin
        if (io_burst_q[n][k].kind != IO_WRITE) continue;
        io_split(io_burst_q[n][k], io_burst_q[n][k].data, io_burst_q[n][k].strb, others);
        foreach (ops[i]) foreach (others[j]) if (ops[i].addr == others[j].addr) return 1;
      end
    end
    return 0;
  endfunction

  static function automatic void stop_io_random();
    for (int n = 0; n < MAX_NODES; n++) io_random_on[n] = 0;
  endfunction

  // Lines that every core and I/O port uses, one per cache set
  static function automatic void make_shared_pool(int lines, int tag_base);
    io_pool.delete();
    for (int k = 0; k < lines; k++) io_pool.push_back(make_line(k % NODES, k % banks, 110 + k,
                                                                tag_base));
    for (int slot = 0; slot < slots(); slot++) pool[slot] = io_pool;
  endfunction

  static function automatic void start_mixed_traffic(int core_rate, int io_rate);
    for (int slot = 0; slot < slots(); slot++) begin
      random_mix(slot, core_rate);
      weight[slot][ACT_DROP] = 5;
    end
    for (int n = 0; n < NODES; n++) begin
      io_random_on[n]  = 1;
      io_random_gap[n] = io_rate;
    end
  endfunction

  static function automatic void report_io_random();
    int reads = 0;
    int writes = 0;
    for (int n = 0; n < NODES; n++) begin
      reads += io_reads_done[n];
      writes += io_writes_done[n];
    end
    $display(
        "[%0d] I/O: %0d read and %0d write bursts, %0d line reads and %0d bytes checked, %0d retries",
        cycle, reads, writes, ref_model.checked_io_reads, ref_model.checked_io_bytes, io_retries());
  endfunction

  // Random I/O bursts and core traffic on shared lines under the three backpressure phases
  static task automatic test_io_random();
    start_complex();

    // Bursts outside memory, FIXED and exclusive ones are logged as errors
    irq_expected = 1;
    make_shared_pool(16, 3300);
    io_clear_stats();
    start_mixed_traffic(15, 40);
    backpressure_phases(LAYOUT ? 4000 : 2000, 2000);
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    foreach (io_pool[k]) begin
      issue(k % NODES, k % NUM_CORES, CMD_READ, io_pool[k]);
      io_read_line((k + 1) % NODES, k % 16, io_pool[k]);
    end
    wait_idle();
    report_random();
    report_io_random();
    if (ref_model.checked_io_reads < 50)
      tb_error($sformatf("random I/O made little progress, %0d line reads checked",
                         ref_model.checked_io_reads));
  endtask

  // Reset of the complex in the middle of I/O and core traffic, then a burst offered in the first
  // cycle after the reset, which must be taken in the second
  static task automatic test_io_reset();
    start_complex();
    irq_expected = 1;
    make_shared_pool(12, 3400);
    start_mixed_traffic(20, 60);
    bp_phase = PHASE_RANDOM;
    tick(1500);
    $display("[%0d] resetting every node in mid-traffic", cycle);
    watchdog_on = 0;
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    for (int n = 0; n < NODES; n++) begin
      io_burst_q[n].delete();
      if (n % 2 == 0) io_read_line(n, n, io_pool[n]);
      else io_write_line(n, n, io_pool[n], '1);
    end
    reset_complex(6);
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
    wait_idle();
    for (int n = 0; n < NODES; n++) begin
      if (io_first_take_edge[n] != 2)
        tb_error($sformatf(
                 "node %0d: burst offered in the first cycle after reset taken at edge %0d, not 2",
                 n,
                 io_first_take_edge[n]
                 ));
    end
    $display("[%0d] every I/O port took its first burst in the second cycle after reset", cycle);

    // Traffic again after the reset
    io_clear_stats();
    start_mixed_traffic(20, 60);
    bp_phase = PHASE_RANDOM;
    tick(2000);
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    report_random();
    report_io_random();
  endtask

  // Read and write bandwidth of one-line bursts over every ID, with no core involved
  static task automatic io_stream(io_kind_e kind, output real bytes_per_cycle);
    longint unsigned start_cycle;
    int start_bursts;
    int bursts;
    int next = 0;
    start_bursts = kind == IO_READ ? io_reads_done[0] : io_writes_done[0];
    start_cycle = cycle;
    io_read_cycles = 0;
    io_ar_stalled = 0;
    io_open_sum = 0;
    io_to_memory_sum = 0;
    io_to_memory_count = 0;
    io_ar_taken = 0;
    io_read_probe_on = kind == IO_READ;
    while (cycle - start_cycle < longint'(IO_PERF_CYCLES)) begin
      while (io_burst_q[0].size() < 4) begin
        line_addr_t line = make_line(0, next % banks, (next / banks) % 61, 6000 + next / (banks * 61
                                     ));
        io_send(0, io_burst(kind, next % 16, byte_addr(line), 2, 5, AXI_INCR));
        next++;
        if (next == IO_PERF_LINES) next = 0;
      end
      tick();
    end
    bursts = (kind == IO_READ ? io_reads_done[0] : io_writes_done[0]) - start_bursts;
    io_read_probe_on = 0;
    io_burst_q[0].delete();
    wait_idle();
    bytes_per_cycle = real'(bursts * LINE_BYTES) / real'(IO_PERF_CYCLES);
  endtask

  static task automatic test_io_bandwidth();
    real read_rate;
    real write_rate;
    start_complex();
    io_stream(IO_WRITE, write_rate);
    io_stream(IO_READ, read_rate);
    $display("FIGURE %s_write %0.1f bytes/cycle", test_name, write_rate);
    $display("FIGURE %s_read %0.1f bytes/cycle", test_name, read_rate);
    $display("FIGURE %s_read_ar_stalled %0.1f %% of cycles with the read address held", test_name,
             100.0 * per_miss(io_ar_stalled, io_read_cycles));
    $display("FIGURE %s_read_open %0.1f bursts open on average", test_name,
             per_miss(io_open_sum, io_read_cycles));
    $display("FIGURE %s_read_to_memory %0.1f cycles from the I/O read address to its memory read",
             test_name, per_miss(io_to_memory_sum, io_to_memory_count));
    $display("FIGURE %s_read_timed %0d of %0d read addresses matched to their memory read",
             test_name, io_to_memory_count, io_ar_taken);
    if (io_to_memory_count == 0) tb_error("no I/O read address was matched to a memory read");
  endtask

  // Burst of a random shape on a line and its two neighbours, all in one 4 KiB page
  static function automatic io_burst_t race_burst(io_kind_e kind, int id, line_addr_t centre);
    logic [PA_BITS-1:0] base = byte_addr(centre);
    logic [PA_BITS-1:0] spot = base + PA_BITS'($urandom_range(63, 0));
    int shape = $urandom_range(9, 0);
    io_burst_t burst;
    case (shape)
      0, 1, 2: burst = io_burst(kind, id, base, 2, 5, AXI_INCR);
      3: burst = io_burst(kind, id, base - 64, 2, 5, AXI_INCR);
      4: burst = io_burst(kind, id, base + 64, 2, 5, AXI_INCR);
      5: burst = io_burst(kind, id, base - 24, 4, 5, AXI_INCR);
      6: burst = io_burst(kind, id, spot, $urandom_range(8, 1), 2, AXI_INCR);
      7: burst = io_burst(kind, id, base + PA_BITS'(16 * $urandom_range(3, 0)), 4, 4, AXI_WRAP);
      8: burst = io_burst(kind, id, base + 32, 2, 5, AXI_WRAP);
      default: burst = io_burst(kind, id, spot, 5, 0, AXI_INCR);
    endcase
    if (kind == IO_WRITE && $urandom_range(2, 0) == 0) begin
      foreach (burst.strb[n]) burst.strb[n] = io_strb_t'({$urandom(), $urandom()});
    end
    return burst;
  endfunction

  // Writes and reads of several AXI IDs from each port on one line and its neighbours, whole and
  // partial. A port sends the operations of one line in the order it opened them, so the final
  // contents are the port's writes applied in issue order, whatever their IDs.
  static task automatic test_io_id_race();
    int racing_lines = 0;
    int lines_checked = 0;
    int writes_merged = 0;
    start_complex();
    for (int round = 0; round < RACE_ROUNDS; round++) begin
      line_addr_t centres[MAX_NODES];
      line_addr_t lines[$];
      line_data_t expected[line_addr_t];
      bit [15:0] writers[line_addr_t];
      int racing_now = 0;
      lines.delete();
      expected.delete();
      writers.delete();

      // One line group per port, held by cores of other nodes, one of them dirty
      for (int p = 0; p < NODES; p++) begin
        int home = (p + 1 + round) % NODES;
        centres[p] = make_line(home, 1 % banks, 8 * p + round, 16000 + round);
        for (int k = -1; k <= 1; k++) lines.push_back(centres[p] + line_addr_t'(k));
        issue((p + 2) % NODES, 2, CMD_RD_SHARED, centres[p]);
        issue((p + 3) % NODES, 4, CMD_RD_UNIQUE, centres[p] + 1);
        issue((p + 3) % NODES, 4, CMD_STORE, centres[p] + 1);
      end
      wait_idle();
      foreach (lines[k]) begin
        expected[lines[k]] = ref_model.value(lines[k]);
        writers[lines[k]]  = '0;
      end

      // Queue every port's bursts at once, with the expected contents in issue order
      bp_phase = (round % 2 == 1) ? PHASE_RANDOM : PHASE_FULL_RATE;
      for (int p = 0; p < NODES; p++) begin
        for (int k = 0; k < RACE_BURSTS; k++) begin
          io_kind_e  kind = $urandom_range(99, 0) < 65 ? IO_WRITE : IO_READ;
          io_burst_t burst = race_burst(kind, $urandom_range(RACE_IDS - 1, 0), centres[p]);
          if (kind == IO_WRITE) begin
            io_line_op_t ops[$];
            io_split(burst, burst.data, burst.strb, ops);
            foreach (ops[i]) begin
              if (ops[i].mask == '0) continue;
              expected[ops[i].addr] =
                  ref_model.merge_into(expected[ops[i].addr], ops[i].data, ops[i].mask);
              writers[ops[i].addr][burst.id] = 1'b1;
              writes_merged++;
            end
          end
          io_send(p, burst);
        end

        // Reads of the group from another port and from a core while the writes go on
        if (NODES > 1) io_read_line((p + 1) % NODES, 8 + p, centres[p]);
        issue((p + 2) % NODES, 6, CMD_READ, centres[p]);
      end
      $display("[%0d] round %0d: %0d bursts queued on each of %0d ports, %s", cycle, round,
               RACE_BURSTS, NODES, pick(bp_phase == PHASE_RANDOM, "random stalls", "full rate"));
      wait_idle();
      bp_phase = PHASE_FULL_RATE;

      // Check that every write is ordered and every line holds its port's writes in issue order
      foreach (lines[k]) begin
        line_addr_t line = lines[k];
        if ($countones(writers[line]) > 1) racing_now++;
        if (ref_model.io_pending_for(line) != 0) begin
          tb_error($sformatf(
                   "line %h: %0d I/O writes never ordered", line, ref_model.io_pending_for(line)));
        end else if (ref_model.value(line) != expected[line]) begin
          tb_error($sformatf(
                   "line %h: the reference model ordered the writes of IDs %h away from issue order",
                   line,
                   writers[line]
                   ));
          ref_model.dump(line);
        end else begin
          lines_checked++;
        end
      end
      racing_lines += racing_now;

      // Read every line back from its port, another port and a core
      for (int p = 0; p < NODES; p++) begin
        for (int k = -1; k <= 1; k++) begin
          line_addr_t line = centres[p] + line_addr_t'(k);
          io_read_line(p, 12 + k, line);
          if (NODES > 1) io_read_line((p + 2) % NODES, 3, line);
          issue((p + 1) % NODES, 7, CMD_READ, line);
        end
      end
      wait_idle();
      $display("[%0d] round %0d: %0d of %0d lines written by two or more IDs", cycle, round,
               racing_now, lines.size());
    end
    $display(
        "[%0d] %0d line writes merged, %0d lines written by several IDs, %0d lines in port order",
        cycle, writes_merged, racing_lines, lines_checked);
    if (racing_lines == 0) tb_error("no line was written by two IDs in one round");
    report_io_random();
  endtask
endclass

// Keep each I/O master fed with random bursts while its generator is on
initial begin
  forever begin
    sp_top_io_tests::tick();
    for (int n = 0; n < NODES; n++) begin
      io_burst_t burst;
      if (!io_random_on[n] || node_rst[n] || io_pool.size() == 0) continue;
      if (io_burst_q[n].size() >= IO_RANDOM_QUEUE || $urandom_range(99, 0) >= io_random_gap[n])
        continue;
      burst = sp_top_io_tests::io_random_burst();
      if (!sp_top_io_tests::io_write_clashes(burst)) sp_top_io_tests::io_send(n, burst);
    end
  end
end
