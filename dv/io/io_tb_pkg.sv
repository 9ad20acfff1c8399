// I/O port testbench definitions

package io_tb_pkg;
  import sp_pkg::*;
  import sp_io_pkg::*;

  localparam int IDS = 1 << IO_ID_BITS;
  localparam int PAGE_BYTES = 4096;

  typedef enum int {
    PHASE_FULL_RATE = 0,
    PHASE_RANDOM    = 1,
    PHASE_HOLD      = 2
  } bp_phase_e;

  // Shared run state
  bp_phase_e bp_phase;
  longint cycle;
  longint progress_cycle;
  int errors;
  bit verbose;
  node_id_t node;
  bit ring_build;

  // Router answer mix, in percent
  int retry_rate;
  int reserved_rate;
  int poison_rate;
  int data_error_rate;
  int read_fail_rate;
  int write_error_rate;
  int retry_backoff;

  // Counters
  int bursts_done;
  int protocol_injected;
  int protocol_reported;
  int requests_sent;
  int retries_sent;
  int reserved_resends;
  int full_writes;
  int partial_writes;
  int read_ops;

  function automatic void tb_error(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // Line properties that the master and the router model agree on
  function automatic bit line_flag(line_addr_t line, int salt, int rate);
    int unsigned hash;
    hash = 32'(line) * 32'h9e37_79b1 + 32'(line >> 32) * 32'h85eb_ca6b + 32'(salt) * 32'hc2b2_ae35;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2c1b_3c6d;
    hash = hash ^ (hash >> 12);
    return (hash % 100) < rate;
  endfunction

  function automatic bit data_error_line(line_addr_t line);
    return line_flag(line, 1, data_error_rate);
  endfunction

  function automatic poison_t poison_of(line_addr_t line);
    return {line_flag(line, 2, poison_rate), line_flag(line, 3, poison_rate)};
  endfunction

  function automatic bit read_fail_line(line_addr_t line);
    return line_flag(line, 4, read_fail_rate);
  endfunction

  function automatic bit write_error_line(line_addr_t line);
    return line_flag(line, 5, write_error_rate);
  endfunction

  // Memory of the router model, one version per accepted write
  typedef struct {
    longint     start;
    line_data_t data;
  } version_t;

  version_t versions[line_addr_t][$];

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t data;
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      data[word*64+:64] = {24'h5a_0000 | 24'(word), 40'(line)};
    end
    return data;
  endfunction

  function automatic line_data_t current_line(line_addr_t line);
    if (!versions.exists(line)) return initial_line(line);
    return versions[line][$].data;
  endfunction

  function automatic void write_line(line_addr_t line, line_data_t data, byte_mask_t mask);
    line_data_t merged;
    merged = current_line(line);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) merged[b*8+:8] = data[b*8+:8];
    end
    if (!versions.exists(line)) versions[line].push_back('{start: 0, data: initial_line(line)});
    versions[line].push_back('{start: cycle, data: merged});
  endfunction

  // A read beat must show one version that was current between the read address and now
  function automatic bit beat_seen(line_addr_t line, logic half, beat_data_t data, longint from);
    if (!versions.exists(line)) return data == initial_line(line) [int'(half)*BEAT_BITS+:BEAT_BITS];
    for (int v = 0; v < versions[line].size(); v++) begin
      longint ended;
      ended = (v + 1 < versions[line].size()) ? versions[line][v+1].start : cycle + 1;
      if (ended <= from) continue;
      if (versions[line][v].data[int'(half)*BEAT_BITS+:BEAT_BITS] == data) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beats of a burst, from the AXI4 address rules
  typedef struct {
    logic [PA_BITS-1:0] addr;
    io_lanes_t          lanes;
  } beat_place_t;

  function automatic io_resp_e burst_class(logic [PA_BITS-1:0] addr, int len, int size,
                                           logic [1:0] kind);
    if ((addr >> MEM_PA_BITS) != 0) return RESP_DECERR;
    if (size > 5) return RESP_SLVERR;
    if (kind == BURST_INCR) return RESP_OKAY;
    if (kind == BURST_WRAP && (len == 1 || len == 3 || len == 7 || len == 15)) return RESP_OKAY;
    return RESP_SLVERR;
  endfunction

  function automatic void burst_beats(logic [PA_BITS-1:0] addr, int len, int size, logic [1:0] kind,
                                      ref beat_place_t beats[$]);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned page;
    beats.delete();
    bytes = 64'd1 << size;
    aligned = addr & ~(bytes - 1);
    page = addr & ~64'(PAGE_BYTES - 1);
    for (int k = 0; k <= len; k++) begin
      longint unsigned at;
      int first_lane;
      if (kind == BURST_WRAP) begin
        longint unsigned span = bytes * (len + 1);
        longint unsigned lower = aligned & ~(span - 1);
        at = lower + ((aligned - lower + k * bytes) % span);
        first_lane = at % BEAT_BYTES;
      end else begin
        at = (k == 0) ? addr : aligned + k * bytes;
        at = page + (at % PAGE_BYTES);
        first_lane = at % BEAT_BYTES;
      end
      beats.push_back('{addr: at, lanes: '0});
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        longint unsigned base = (at & ~(bytes - 1)) % BEAT_BYTES;
        if (lane >= first_lane && lane < base + bytes) beats[$].lanes[lane] = 1'b1;
      end
    end
  endfunction

  // Expected write requests, per ID in order
  typedef struct {
    line_addr_t line;
    byte_mask_t mask;
    line_data_t data;
  } write_op_t;

  write_op_t expected_writes[IDS][$];
  int expected_read_ops;

endpackage
