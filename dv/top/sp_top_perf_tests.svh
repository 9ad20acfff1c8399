// Ring, miss bandwidth and clock gating figures

localparam real RING_MESSAGE_TARGET = 2.5;
localparam real MISS_BYTES_TARGET = 27.0;
localparam int MISS_LATENCY_TARGET = 150;
localparam int GATE_WINDOW = 32;
localparam int GATE_SHARE_TARGET = 90;
localparam int WAKE_COST_TARGET = 2;
localparam int CALIBRATION_WINDOW = 2000;
localparam int LONE_MISS_GAP = 1000;

// Store share steering of the ring workload, with the mix's weights scaled tenfold
localparam int STORE_LOAD_WEIGHT = 300;
localparam int STORE_STEER_WINDOW = 500;
localparam real STORE_SHARE_SLACK = 3.0;

// Ring messages counted once, on the link where they leave their source node
typedef enum int {
  RING_REQUEST,
  RING_RESEND,
  RING_DATA,
  RING_GRANT,
  RING_RETRY,
  RING_COMP,
  RING_SNOOP,
  RING_SNOOP_RSP,
  RING_SNOOP_DATA,
  RING_WB,
  RING_IO,
  RING_KINDS
} ring_kind_e;

bit ring_count_on;
bit ring_in_message[2 * MAX_NODES];
longint unsigned ring_kind_count[RING_KINDS];
longint unsigned ring_flits[2 * MAX_NODES];
longint unsigned ring_requests_by_type[string];

function automatic ring_kind_e ring_kind_of(msg_hdr_t header);
  if (header.requester.io && header.msg_type inside {MSG_RD_ONCE, MSG_WR_FULL, MSG_WR_PTL})
    return RING_IO;
  case (header.msg_type)
    MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE:
    return header.retry_count == 0 ? RING_REQUEST : RING_RESEND;
    MSG_DATA: return RING_DATA;
    MSG_GRANT_E: return RING_GRANT;
    MSG_RETRY: return RING_RETRY;
    MSG_COMP: return RING_COMP;
    MSG_SNP_SHARED, MSG_SNP_INV: return RING_SNOOP;
    MSG_SNP_RSP: return header.has_data ? RING_SNOOP_DATA : RING_SNOOP_RSP;
    MSG_WB: return RING_WB;
    default: return RING_IO;
  endcase
endfunction

function automatic void count_link(int link, link_bundle_t bundle, bit in_reset);
  msg_hdr_t header;
  ring_kind_e kind;
  if (in_reset) begin
    ring_in_message[link] = 0;
    return;
  end
  if (bundle.valid !== 1'b1) return;
  if (ring_count_on) ring_flits[link]++;
  if (!ring_in_message[link]) begin
    header = msg_hdr_t'(bundle.flit[HDR_BITS-1:0]);
    if (ring_count_on && int'(header.src_node) == link / 2) begin
      kind = ring_kind_of(header);
      ring_kind_count[kind]++;
      if (kind == RING_REQUEST) ring_requests_by_type[header.msg_type.name()]++;
    end
  end
  ring_in_message[link] = !bundle.last;
endfunction

always @(posedge clk) begin
  if (RING_EN && NODES == MAX_NODES) begin
    for (int n = 0; n < NODES; n++) begin
      count_link(2 * n, east_out[n], node_rst[n]);
      count_link(2 * n + 1, west_out[n], node_rst[n]);
    end
  end
end

// Miss tracker and home tracker views, from the bound checkers of every node
localparam int MISS_TRACKERS_PER_BANK = 8;
localparam int MISS_TRACKERS = MAX_BANKS * MISS_TRACKERS_PER_BANK;
localparam int HOME_TRACKERS = LAYOUT ? 16 : 64;

logic [MISS_TRACKERS-1:0] miss_tracker_busy[NODES];
logic [HOME_TRACKERS-1:0] home_tracker_busy[NODES];
logic [MISS_TRACKERS-1:0] miss_entry_clocked[NODES];
logic [HOME_TRACKERS-1:0] home_entry_clocked[NODES];
logic [MAX_BANKS-1:0] bank_clocked[NODES];

// Gate enables of the home pipeline and of the coherence engine, two entries a bank
localparam int ENGINE_SLOTS = 2 * MAX_BANKS;
logic home_pipe_clocked[NODES];
logic [ENGINE_SLOTS-1:0] engine_entry_clocked[NODES];
logic [ENGINE_SLOTS-1:0] engine_line_clocked[NODES];
logic engine_answer_clocked[NODES];
// Steps in the life of a miss tracker, in cycles from its allocation, summed over the trackers
// that sent a request and were answered with Data or a grant
typedef enum int {
  PHASE_SENT,
  PHASE_RESERVED,
  PHASE_VICTIM,
  PHASE_OFFERED,
  PHASE_TAKEN,
  PHASE_FILLED,
  PHASE_ACKED,
  PHASE_FREE,
  PHASES
} phase_e;

bit phase_on;
longint unsigned phase_start;
longint unsigned phase_sum[PHASES];
longint unsigned phase_lives;

function automatic void phase_clear();
  for (int phase = 0; phase < PHASES; phase++) phase_sum[phase] = 0;
  phase_lives = 0;
  phase_start = cycle;
endfunction

// Print the average cycle of each step after allocation
function automatic void phase_report();
  $display("[%0d] %0d tracker lives with a home request, average cycle of each step:", cycle,
           phase_lives);
  for (int phase = 0; phase < PHASES; phase++) begin
    phase_e named = phase_e'(phase);
    $display("  %s: %0.1f", named.name(), per_miss(phase_sum[phase], phase_lives));
  end
  $display("FIGURE %s_tracker_hold %0.1f cycles from allocation to free", test_name,
           per_miss(phase_sum[PHASE_FREE], phase_lives));
  $display("FIGURE %s_tracker_miss %0.1f cycles from request sent to Data offered", test_name,
           per_miss(phase_sum[PHASE_OFFERED] - phase_sum[PHASE_SENT], phase_lives));
  $display("FIGURE %s_tracker_before %0.1f cycles from allocation to request sent", test_name,
           per_miss(phase_sum[PHASE_SENT], phase_lives));
  $display("FIGURE %s_tracker_after %0.1f cycles from Data offered to free", test_name,
           per_miss(phase_sum[PHASE_FREE] - phase_sum[PHASE_OFFERED], phase_lives));
endfunction

// Home request of each miss, seen where it leaves the bank and where its answer comes back
bit miss_probe_on;
longint unsigned miss_sent_cycle[NODES][MISS_TRACKERS];
bit miss_waiting[NODES][MISS_TRACKERS];
longint unsigned miss_latency_sum[NODES];
longint unsigned miss_latency_count[NODES];
longint unsigned miss_retries[NODES];

for (genvar n = 0; n < NODES; n++) begin : tracker_probe
  for (genvar b = 0; b < MAX_BANKS; b++) begin : bank
    if (b < cfg_banks(SIZE)) begin : used
      logic request_sent;
      logic answer_seen;
      logic answer_taken;
      msg_hdr_t request;
      msg_hdr_t answer;

      assign bank_clocked[n][b] = nodes[n].dut.g_bank[b].u_bank.u_gate.u_gate.enable;
      assign request_sent = nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_req_valid &&
          nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_req_ready;
      assign request = nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_req_hdr;
      assign answer_seen = nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_rsp_valid;
      assign answer_taken = answer_seen &&
          nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_rsp_ready;
      assign answer = nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.home_rsp_hdr;

      for (genvar e = 2 * b; e < 2 * b + 2; e++) begin : engine
        assign engine_entry_clocked[n][e] =
            nodes[n].dut.u_coherence_engine.gen_entry[e].u_entry.u_gate.gate_enable;
        assign engine_line_clocked[n][e] =
            nodes[n].dut.u_coherence_engine.gen_entry[e].u_entry.u_data_gate.enable;
      end

      for (genvar t = 0; t < MISS_TRACKERS_PER_BANK; t++) begin : entry
        sp_bank_pkg::tracker_t state;
        longint unsigned born;
        longint unsigned seen[PHASES];
        bit got[PHASES];
        bit was_busy;

        function automatic void mark_phase(phase_e phase);
          if (got[phase]) return;
          got[phase]  = 1;
          seen[phase] = cycle;
        endfunction

        assign state = nodes[n].dut.g_bank[b].u_bank.u_tracker.u_sp_miss_tracker_checker.trackers[t];
        assign miss_tracker_busy[n][b*MISS_TRACKERS_PER_BANK+t] = state.busy;
        assign miss_entry_clocked[n][b*MISS_TRACKERS_PER_BANK+t] =
            nodes[n].dut.g_bank[b].u_bank.u_tracker.gen_entry[t].u_entry.u_gate.gate_enable;

        // Time each step of a tracker's life from its allocation
        always @(posedge clk) begin
          if (node_rst[n]) begin
            was_busy = 0;
          end else begin
            if (state.busy === 1'b1 && !was_busy) begin
              born = cycle;
              for (int phase = 0; phase < PHASES; phase++) got[phase] = 0;
            end
            if (state.busy === 1'b1) begin
              if (request_sent === 1'b1 && int'(request.txn) == b * MISS_TRACKERS_PER_BANK + t &&
                  request.retry_count == 0)
                mark_phase(PHASE_SENT);
              if (!state.wb_wait) mark_phase(PHASE_RESERVED);
              if (state.victim inside {sp_bank_pkg::VICTIM_NONE, sp_bank_pkg::VICTIM_DONE})
                mark_phase(PHASE_VICTIM);
              // The Data of the tracker's previous miss can still be at the input when the
              // tracker is taken again, so only an answer after the request counts
              if (got[PHASE_SENT] && answer_seen === 1'b1 &&
                  int'(answer.txn) == b * MISS_TRACKERS_PER_BANK + t &&
                  answer.msg_type inside {MSG_DATA, MSG_GRANT_E})
                mark_phase(PHASE_OFFERED);
              if (got[PHASE_SENT] && state.home inside {sp_bank_pkg::HOME_DATA, sp_bank_pkg::HOME_DONE})
                mark_phase(PHASE_TAKEN);
              if (state.installed) mark_phase(PHASE_FILLED);
              if (state.installed && state.reply_pending == '0 && state.ack_pending == '0)
                mark_phase(PHASE_ACKED);
            end
            // A tracker that hands its acknowledgments over completes without them
            if (state.busy !== 1'b1 && was_busy) begin
              for (int phase = 0; phase < PHASES; phase++) mark_phase(phase_e'(phase));
              if (phase_on && born >= phase_start && got[PHASE_SENT] && got[PHASE_OFFERED]) begin
                for (int phase = 0; phase < PHASES; phase++) phase_sum[phase] += seen[phase] - born;
                phase_lives++;
              end
            end
            was_busy = state.busy === 1'b1;
          end
        end
      end

      // Time each miss from its first send to the first cycle its Data or grant is offered
      always @(posedge clk) begin
        if (node_rst[n]) begin
          for (int t = 0; t < MISS_TRACKERS_PER_BANK; t++)
            miss_waiting[n][b*MISS_TRACKERS_PER_BANK+t] = 0;
        end else begin
          if (request_sent === 1'b1 && request.retry_count == 0) begin
            miss_sent_cycle[n][int'(request.txn)%MISS_TRACKERS] = cycle;
            miss_waiting[n][int'(request.txn)%MISS_TRACKERS] = 1;
          end
          if (answer_seen === 1'b1 && miss_waiting[n][int'(answer.txn)%MISS_TRACKERS]) begin
            if (answer.msg_type == MSG_RETRY) begin
              if (miss_probe_on && answer_taken === 1'b1) miss_retries[n]++;
            end else if (answer.msg_type inside {MSG_DATA, MSG_GRANT_E}) begin
              miss_waiting[n][int'(answer.txn)%MISS_TRACKERS] = 0;
              if (miss_probe_on) begin
                miss_latency_sum[n] += cycle - miss_sent_cycle[n][int'(answer.txn)%MISS_TRACKERS];
                miss_latency_count[n]++;
              end
            end
          end
        end
      end
    end else begin : unused
      assign bank_clocked[n][b] = 1'b0;
      assign engine_entry_clocked[n][2*b+:2] = '0;
      assign engine_line_clocked[n][2*b+:2] = '0;
      for (genvar t = 0; t < MISS_TRACKERS_PER_BANK; t++) begin : entry
        assign miss_tracker_busy[n][b*MISS_TRACKERS_PER_BANK+t] = 1'b0;
        assign miss_entry_clocked[n][b*MISS_TRACKERS_PER_BANK+t] = 1'b0;
      end
    end
  end

  assign home_pipe_clocked[n] = nodes[n].dut.u_home.u_gate.gate_enable;
  assign engine_answer_clocked[n] = nodes[n].dut.u_coherence_engine.u_data_gate.enable;

  for (genvar i = 0; i < HOME_TRACKERS; i++) begin : home_entry
    assign home_tracker_busy[n][i] = nodes[n].dut.u_home.u_sp_home_agent_checker.trackers[i].valid;
    assign home_entry_clocked[n][i] = nodes[n].dut.u_home.u_trackers.gen_entry[i].u_entry.u_gate.gate_enable;
  end
end

// Tracker occupancy, summed over cycles
bit occupancy_on;
longint unsigned occupancy_cycles;
longint unsigned miss_occupancy_sum[NODES];
longint unsigned home_occupancy_sum[NODES];

always @(posedge clk) begin
  if (occupancy_on) begin
    occupancy_cycles++;
    for (int n = 0; n < NODES; n++) begin
      miss_occupancy_sum[n] += longint'($countones(miss_tracker_busy[n]));
      home_occupancy_sum[n] += longint'($countones(home_tracker_busy[n]));
    end
  end
end

function automatic real per_miss(longint unsigned count, longint unsigned misses);
  return misses == 0 ? 0.0 : real'(count) / real'(misses);
endfunction

// Miss stream of one core: line k is requested, then followed up once the request lag later,
// so about that many of the core's misses stay in flight
bit feed_on;
int feed_next[CORE_SLOTS];
int feed_done[CORE_SLOTS];

// Tag pipeline operations of node 0 by kind, and core requests of node 0 by opcode
bit slot_kinds_on;
longint unsigned slot_kind_count[string];
longint unsigned core_op_count[string];

for (genvar b = 0; b < MAX_BANKS; b++) begin : slot_kind_probe
  if (b < cfg_banks(SIZE)) begin : used
    always @(posedge clk) begin
      if (slot_kinds_on && nodes[0].dut.g_bank[b].u_bank.u_pipe.op_r.valid === 1'b1)
        slot_kind_count[$sformatf("%p", nodes[0].dut.g_bank[b].u_bank.u_pipe.op_r.kind)]++;
    end
  end
end

always @(posedge clk) begin
  if (slot_kinds_on) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (nodes[0].core_req_valid[core] === 1'b1)
        core_op_count[$sformatf("%p", nodes[0].core_req_op[core])]++;
    end
  end
end

function automatic void slot_kinds_start();
  slot_kind_count.delete();
  core_op_count.delete();
  slot_kinds_on = 1;
endfunction

// Print the operations per line of a stream
function automatic void slot_kinds_report(string stream, longint unsigned lines);
  slot_kinds_on = 0;
  $display("[%0d] %s stream, %0d lines: tag pipeline operations per line", cycle, stream, lines);
  foreach (slot_kind_count[kind])
  $display("  %s: %0d, %0.3f per line", kind, slot_kind_count[kind], per_miss(slot_kind_count[kind
           ], lines));
  $display("[%0d] %s stream: core requests per line", cycle, stream);
  foreach (core_op_count[op])
  $display("  %s: %0d, %0.3f per line", op, core_op_count[op], per_miss(core_op_count[op], lines));
endfunction

// Flops of each clock gate domain at full size, as make gate_flops counts them. The miss tracker
// entry gates sit behind the bank gate.
`include "sp_top_gate_flops.svh"

// Last cycle with a transfer on any port of node 0, and the gated share after it
longint unsigned last_transfer_cycle;
real gate_share_after[GATE_WINDOW * 2 + 1];

function automatic bit node0_transfer();
  if (nodes[0].core_req_valid != '0 || nodes[0].core_wdata_valid != '0) return 1;
  if (nodes[0].core_rsp_valid != '0 || nodes[0].core_snp_valid != '0) return 1;
  if (nodes[0].core_fill_valid != '0) return 1;
  if (nodes[0].m_axi_arvalid || nodes[0].m_axi_awvalid || nodes[0].m_axi_wvalid) return 1;
  if (nodes[0].m_axi_rvalid || nodes[0].m_axi_bvalid) return 1;
  if (nodes[0].s_axi_arvalid || nodes[0].s_axi_awvalid || nodes[0].s_axi_wvalid) return 1;
  if (nodes[0].s_axi_rvalid || nodes[0].s_axi_bvalid) return 1;
  return 0;
endfunction

// Check that the carried counts fit the gates of this build
function automatic void check_gate_counts();
  if (MISS_ENTRY_GATES != MISS_TRACKERS_PER_BANK)
    tb_error($sformatf("%0d miss tracker entry gates counted, %0d probed", MISS_ENTRY_GATES,
                       MISS_TRACKERS_PER_BANK));
  if (HOME_ENTRY_GATES != HOME_TRACKERS)
    tb_error($sformatf("%0d home tracker entry gates counted, %0d probed", HOME_ENTRY_GATES,
                       HOME_TRACKERS));
  if (ENGINE_ENTRY_GATES != 2 * banks || ENGINE_LINE_GATES != 2 * banks)
    tb_error($sformatf("%0d and %0d engine entry gates counted, %0d probed", ENGINE_ENTRY_GATES,
                       ENGINE_LINE_GATES, 2 * banks));
endfunction

// Share of node 0's bank, tracker, home agent and coherence engine flops whose clock gate is
// closed this cycle
function automatic real gated_share();
  int bank_flops = BANK_GATED_FLOPS + BANK_FREE_FLOPS + MISS_TRACKERS_PER_BANK * MISS_ENTRY_FLOPS;
  int home_flops = HOME_TRACKERS * HOME_ENTRY_FLOPS + HOME_FILE_FREE_FLOPS + HOME_PIPE_FLOPS +
      HOME_FREE_FLOPS;
  int engine_flops = 2 * banks * (ENGINE_ENTRY_FLOPS + ENGINE_LINE_FLOPS) + ENGINE_ANSWER_FLOPS +
      ENGINE_FREE_FLOPS;
  longint unsigned total = 0;
  longint unsigned closed = 0;

  // Add the banks and their miss tracker entries
  for (int b = 0; b < banks; b++) begin
    total += longint'(bank_flops);
    if (bank_clocked[0][b] !== 1'b1) closed += longint'(BANK_GATED_FLOPS);
    for (int t = 0; t < MISS_TRACKERS_PER_BANK; t++) begin
      if (bank_clocked[0][b] !== 1'b1 || miss_entry_clocked[0][b*MISS_TRACKERS_PER_BANK+t] !== 1'b1)
        closed += longint'(MISS_ENTRY_FLOPS);
    end
  end

  // Add the home agent
  total += longint'(home_flops);
  for (int i = 0; i < HOME_TRACKERS; i++)
    if (home_entry_clocked[0][i] !== 1'b1) closed += longint'(HOME_ENTRY_FLOPS);
  if (home_pipe_clocked[0] !== 1'b1) closed += longint'(HOME_PIPE_FLOPS);

  // Add the coherence engine
  total += longint'(engine_flops);
  for (int e = 0; e < 2 * banks; e++) begin
    if (engine_entry_clocked[0][e] !== 1'b1) closed += longint'(ENGINE_ENTRY_FLOPS);
    if (engine_line_clocked[0][e] !== 1'b1) closed += longint'(ENGINE_LINE_FLOPS);
  end
  if (engine_answer_clocked[0] !== 1'b1) closed += longint'(ENGINE_ANSWER_FLOPS);
  return total == 0 ? 0.0 : real'(closed) * 100.0 / real'(total);
endfunction

always @(posedge clk) begin
  longint unsigned idle;
  if (node0_transfer()) last_transfer_cycle = cycle;
  idle = cycle - last_transfer_cycle;
  if (idle <= longint'(GATE_WINDOW * 2)) gate_share_after[int'(idle)] = gated_share();
end

class sp_top_perf_tests extends sp_top_tests;
  static function automatic void clear_ring_counts();
    for (int kind = 0; kind < RING_KINDS; kind++) ring_kind_count[kind] = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) ring_flits[link] = 0;
    ring_requests_by_type.delete();
  endfunction

  static function automatic void clear_miss_probe();
    occupancy_cycles = 0;
    for (int n = 0; n < NODES; n++) begin
      miss_latency_sum[n] = 0;
      miss_latency_count[n] = 0;
      miss_retries[n] = 0;
      miss_occupancy_sum[n] = 0;
      home_occupancy_sum[n] = 0;
    end
  endfunction

  static function automatic real average_miss_latency();
    longint unsigned total = 0;
    longint unsigned count = 0;
    for (int n = 0; n < NODES; n++) begin
      total += miss_latency_sum[n];
      count += miss_latency_count[n];
    end
    return count == 0 ? 0.0 : real'(total) / real'(count);
  endfunction

  // Lines of one core spread over the homes, banks and a few sets of each, so the caches evict.
  // Private lines of different cores differ in their tag, and shared line k is the same at every
  // node.
  static function automatic line_addr_t spread_line(int index, int sets, int owner, int tag_base);
    int places = MAX_NODES * banks * sets;
    int place = index % places;
    return make_line(place % MAX_NODES, (place / MAX_NODES) % banks, place / (MAX_NODES * banks),
                     tag_base + (index / places) * (CORE_SLOTS + 1) + owner);
  endfunction

  static function automatic void make_footprint_pools(int private_lines, int shared_lines,
                                                      int sets);
    for (int slot = 0; slot < slots(); slot++) begin
      int core = slot % NUM_CORES;
      pool[slot].delete();
      for (int k = 0; k < private_lines; k++) pool[slot].push_back(spread_line(k, sets, slot, 7000));
      for (int k = 0; k < shared_lines; k++)
      pool[slot].push_back(spread_line(core * shared_lines + k, sets, CORE_SLOTS, 7000));
    end
  endfunction

  static function automatic void footprint_mix(int slot, int rate);
    random_on[slot] = 1;
    random_rate[slot] = rate;
    weight[slot][ACT_RD_SHARED] = 30;
    weight[slot][ACT_RD_UNIQUE] = 10;
    weight[slot][ACT_UPGRADE] = 10;
    weight[slot][ACT_WB_DIRTY] = 20;
    weight[slot][ACT_EVICT_CLEAN] = 20;
    weight[slot][ACT_STORE] = 30;
    weight[slot][ACT_LOAD] = 30;
    weight[slot][ACT_DROP] = 20;
  endfunction

  // Warm the caches while the store weight is moved, window by window, until the given share of
  // the loads and stores are stores. A store needs the line in E or M, so the share also depends on
  // the state mix that the weights leave, and a fixed weight cannot set it.
  static task automatic steer_store_share(int share, int warm_cycles);
    int store_weight = share == 0 ? 0 : STORE_LOAD_WEIGHT * share / (100 - share);

    // Scale every weight tenfold so the store weight can be set finely
    for (int slot = 0; slot < slots(); slot++) begin
      for (int action = 0; action < NUM_ACTIONS; action++) weight[slot][action] *= 10;
      if (weight[slot][ACT_LOAD] != STORE_LOAD_WEIGHT) fatal("unexpected load weight");
    end

    for (int window = 0; window < warm_cycles / STORE_STEER_WINDOW; window++) begin
      longint unsigned stores = 0;
      longint unsigned loads = 0;
      for (int slot = 0; slot < slots(); slot++) begin
        stores_done[slot] = 0;
        loads_done[slot] = 0;
        weight[slot][ACT_STORE] = store_weight;
      end
      tick(STORE_STEER_WINDOW);
      for (int slot = 0; slot < slots(); slot++) begin
        stores += longint'(stores_done[slot]);
        loads += longint'(loads_done[slot]);
      end
      $display("[%0d] store weight %0d of %0d: %0.1f%% stores", cycle, store_weight,
               STORE_LOAD_WEIGHT, real'(stores) * 100.0 / real'(stores + loads + 1));

      // Scale the weight by the ratio of wanted to seen stores per load
      if (share != 0 && loads != 0) begin
        real wanted = real'(share) / real'(100 - share);
        real seen = stores == 0 ? 0.01 : real'(stores) / real'(loads);
        store_weight = int'(real'(store_weight) * wanted / seen);
        if (store_weight < 1) store_weight = 1;
        if (store_weight > 100 * STORE_LOAD_WEIGHT) store_weight = 100 * STORE_LOAD_WEIGHT;
      end
    end
    for (int slot = 0; slot < slots(); slot++) begin
      stores_done[slot] = 0;
      loads_done[slot] = 0;
      weight[slot][ACT_STORE] = store_weight;
    end
  endtask

  // Four-node random workload with a tenth of each core's lines shared by all nodes
  static task automatic test_ring_messages();
    int sets = 1;
    int lines_per_core;
    int private_lines;
    int shared_lines;
    int rate = 30;
    int warm_cycles = 3000;
    int span = 10000;
    longint unsigned messages = 0;
    longint unsigned misses;
    longint unsigned stores = 0;
    longint unsigned loads = 0;
    longint unsigned peak_flits = 0;
    longint unsigned all_flits = 0;
    real ratio;
    real share_counted;
    int store_share;
    void'($value$plusargs("sets=%d", sets));

    // Half as many lines again as the ways of the sets in use, a tenth of them shared
    lines_per_core = 3 * WAYS * MAX_NODES * banks * sets / (2 * NUM_CORES);
    shared_lines = lines_per_core / 10;
    private_lines = lines_per_core - shared_lines;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("warm=%d", warm_cycles));
    void'($value$plusargs("span=%d", span));
    store_share = -1;
    void'($value$plusargs("stores=%d", store_share));
    if (!RING_EN || NODES != MAX_NODES) fatal("needs the four-node ring");
    if (store_share > 95) fatal("store share above 95%");
    start_complex();

    // Warm the caches until they evict
    make_footprint_pools(private_lines, shared_lines, sets);
    for (int slot = 0; slot < slots(); slot++) footprint_mix(slot, rate);
    $display("[%0d] %0d private and %0d shared lines per core over %0d sets of each home and bank",
             cycle, private_lines, shared_lines, sets);
    if (store_share < 0) begin
      tick(warm_cycles);
    end else begin
      steer_store_share(store_share, warm_cycles);
    end

    // Count every message once, where it leaves its source node
    clear_stats();
    clear_ring_counts();
    ring_count_on = 1;
    $display("[%0d] counting ring messages for %0d cycles", cycle, span);
    for (int step = 0; step < span / 1000; step++) begin
      tick(1000);
      $display("[%0d] %0d remote misses, %0d ring messages so far", cycle,
               ring_kind_count[RING_REQUEST], ring_messages_counted());
    end
    ring_count_on = 0;
    for (int slot = 0; slot < slots(); slot++) begin
      stores += longint'(stores_done[slot]);
      loads += longint'(loads_done[slot]);
    end
    stop_random();
    wait_idle();

    // Messages, snoops and retries per remote miss, and the link load
    misses = ring_kind_count[RING_REQUEST];
    messages = ring_messages_counted();
    ratio = per_miss(messages, misses);
    for (int link = 0; link < 2 * NODES; link++) begin
      all_flits += ring_flits[link];
      if (ring_flits[link] > peak_flits) peak_flits = ring_flits[link];
    end
    $display("[%0d] %0d remote misses (%0d RdShared, %0d RdUnique, %0d Upgrade), %0d messages",
             cycle, misses, request_count("MSG_RD_SHARED"), request_count("MSG_RD_UNIQUE"),
             request_count("MSG_UPGRADE"), messages);
    for (int kind = 0; kind < RING_KINDS; kind++) begin
      ring_kind_e named = ring_kind_e'(kind);
      $display("  %s: %0d, %0.3f per remote miss", named.name(), ring_kind_count[kind],
               per_miss(ring_kind_count[kind], misses));
    end
    for (int n = 0; n < NODES; n++)
    $display("  node %0d out: clockwise %0d%%, counter-clockwise %0d%% of %0d cycles", n,
             int'(ring_flits[2*n] * 100 / longint'(span)),
             int'(ring_flits[2*n+1] * 100 / longint'(span)), span);
    share_counted = real'(stores) * 100.0 / real'(stores + loads + 1);
    $display("FIGURE %s %0.2f messages/remote miss", test_name, ratio);
    $display("FIGURE %s_requests %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_REQUEST], misses));
    $display("FIGURE %s_data %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_DATA], misses));
    $display("FIGURE %s_writebacks %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_WB], misses));
    $display("FIGURE %s_snoops %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_SNOOP], misses));
    $display("FIGURE %s_snoop_answers %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_SNOOP_RSP] + ring_kind_count[RING_SNOOP_DATA], misses));
    $display("FIGURE %s_retries %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_RETRY], misses));
    $display("FIGURE %s_resends %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_RESEND], misses));
    $display("FIGURE %s_grants %0.3f per remote miss", test_name,
             per_miss(ring_kind_count[RING_GRANT], misses));
    $display("FIGURE %s_other %0.3f per remote miss (Comp and I/O)", test_name,
             per_miss(ring_kind_count[RING_COMP] + ring_kind_count[RING_IO], misses));
    $display("FIGURE %s_store_fraction %0.1f %% of loads and stores", test_name, share_counted);
    $display("FIGURE %s_link_load %0d %% mean, %0d %% busiest link direction", test_name,
             int'(all_flits * 100 / longint'(span * 2 * NODES)),
             int'(peak_flits * 100 / longint'(span)));
    if (store_share >= 0 && (share_counted > real'(store_share) + STORE_SHARE_SLACK ||
                             share_counted < real'(store_share) - STORE_SHARE_SLACK))
      tb_error($sformatf("%0.1f%% of loads and stores were stores, asked for %0d%%", share_counted,
                         store_share));
    if (misses == 0) tb_error("no remote miss in the counted span");
    else if (ratio > RING_MESSAGE_TARGET)
      tb_error($sformatf("%0.2f ring messages per remote miss, target at most %0.1f", ratio,
                         RING_MESSAGE_TARGET));
  endtask

  static function automatic longint unsigned ring_messages_counted();
    longint unsigned total = 0;
    for (int kind = 0; kind < RING_KINDS; kind++) total += ring_kind_count[kind];
    return total;
  endfunction

  static function automatic longint unsigned request_count(string name);
    return ring_requests_by_type.exists(name) ? ring_requests_by_type[name] : 0;
  endfunction

  static function automatic line_addr_t miss_line(int slot, int index, int sets);
    return spread_line(index, sets, slot, 9000);
  endfunction

  static function automatic void queue_follow_up(int slot, int index, int sets, bit dirty);
    line_addr_t line = miss_line(slot, index, sets);
    if (dirty) begin
      cmd_q[slot].push_back('{kind: CMD_STORE, addr: line, raw_op: 3'd0});
      cmd_q[slot].push_back('{kind: CMD_WB_DIRTY, addr: line, raw_op: 3'd0});
    end else begin
      cmd_q[slot].push_back('{kind: CMD_EVICT_CLEAN, addr: line, raw_op: 3'd0});
    end
  endfunction

  static task automatic feed_misses(int lag, int sets, bit dirty);
    cmd_kind_e kind = dirty ? CMD_RD_UNIQUE : CMD_RD_SHARED;
    while (feed_on) begin
      for (int slot = 0; slot < slots(); slot++) begin
        while (cmd_q[slot].size() < 3 * lag) begin
          if (feed_next[slot] >= lag) queue_follow_up(slot, feed_done[slot]++, sets, dirty);
          cmd_q[slot].push_back('{kind: kind, addr: miss_line(slot, feed_next[slot]++, sets),
                                raw_op: 3'd0});
        end
      end
      tick();
    end

    // Follow up every line still open, so the caches end clean or dirty as set
    for (int slot = 0; slot < slots(); slot++) begin
      while (feed_done[slot] < feed_next[slot]) queue_follow_up(slot, feed_done[slot]++, sets, dirty);
    end
  endtask

  static function automatic longint unsigned node_data_beats(int node);
    longint unsigned total = 0;
    for (int core = 0; core < NUM_CORES; core++) total += data_beats[slot_of(node, core)];
    return total;
  endfunction

  static function automatic longint unsigned node_fills(int node);
    longint unsigned total = 0;
    for (int core = 0; core < NUM_CORES; core++) total += longint'(fills_done[slot_of(node, core)]);
    return total;
  endfunction

  // Average core-seen latency since the sums were last taken
  static longint unsigned core_sum_mark;
  static longint unsigned core_count_mark;

  static function automatic real core_latency_since();
    longint unsigned sum = 0;
    longint unsigned count = 0;
    real average;
    for (int slot = 0; slot < slots(); slot++) begin
      sum += latency_sum[slot];
      count += longint'(latency_count[slot]);
    end
    average = per_miss(sum - core_sum_mark, count - core_count_mark);
    core_sum_mark = sum;
    core_count_mark = count;
    return average;
  endfunction

  // Every core of every node misses to fresh lines over the four homes, with the memory latency set
  // so that the average miss, from the request leaving its bank to its Data coming back, is 150
  // cycles. The cores keep more misses in flight than there are trackers, so the latency that they
  // see includes the wait for a tracker and is only reported.
  static task automatic test_miss_bandwidth(bit dirty);
    int sets = 2;
    int span = 6000;
    int windows = 6;
    int lag = dirty ? 15 : 16;
    int capacity;
    longint unsigned warm_fills;
    int skipped = 0;
    real latency;
    real worst_rate = 1.0e9;
    real rate_sum = 0.0;
    longint unsigned start_beats[NODES];
    longint unsigned core_latency_sum = 0;
    longint unsigned core_latency_count = 0;
    real core_latency;
    void'($value$plusargs("sets=%d", sets));
    void'($value$plusargs("span=%d", span));
    void'($value$plusargs("windows=%d", windows));
    if (RING_EN ? NODES != MAX_NODES : NODES != 1)
      fatal("needs the four-node ring or one standalone node");
    start_complex();
    mem_latency_min = 100;
    void'($value$plusargs("memory_latency=%d", mem_latency_min));
    mem_latency_max = mem_latency_min;
    for (int slot = 0; slot < slots(); slot++) begin
      feed_next[slot] = 0;
      feed_done[slot] = 0;
      ack_delay_max[slot] = 0;

      // A back-invalidation can take a line before its follow-up, which is then skipped
      skip_illegal[slot] = 1;
      commands_skipped[slot] = 0;
    end

    // Fill the sets in use once over, so every later miss evicts a victim
    capacity = banks * MAX_NODES * sets * WAYS;
    $display("[%0d] %s victims, %0d misses in flight per core, %0d sets of each home and bank", cycle,
             pick(dirty, "dirty", "clean"), lag, sets);
    feed_on = 1;
    fork
      feed_misses(lag, sets, dirty);
    join_none
    warm_fills = longint'(capacity) * 5 / 4;
    while (node_fills(0) < warm_fills) tick(100);
    $display("[%0d] %0d lines filled per node, the caches now evict", cycle, node_fills(0));

    // Move the memory latency until the average miss is at its target
    miss_probe_on = 1;
    void'(core_latency_since());
    for (int window = 0; window < windows; window++) begin
      int step;
      clear_miss_probe();
      tick(CALIBRATION_WINDOW);
      latency = average_miss_latency();
      core_latency = core_latency_since();
      $display("[%0d] memory latency %0d: average miss %0.1f cycles from the bank, %0.1f from the core",
               cycle, mem_latency_min, latency, core_latency);
      if (latency >= real'(MISS_LATENCY_TARGET) - 2.0 && latency <= real'(MISS_LATENCY_TARGET) + 2.0)
        break;
      step = int'(real'(MISS_LATENCY_TARGET) - latency);
      if (mem_latency_min + step < 1) step = 1 - mem_latency_min;
      if (step == 0) break;
      mem_latency_min += step;
      mem_latency_max = mem_latency_min;
    end

    // Measure fill bandwidth and tracker occupancy at that latency
    clear_stats();
    clear_miss_probe();
    for (int n = 0; n < NODES; n++) start_beats[n] = node_data_beats(n);
    phase_clear();
    phase_on = 1;
    occupancy_on = 1;
    tick(span);
    occupancy_on = 0;
    miss_probe_on = 0;
    phase_on = 0;
    latency = average_miss_latency();
    for (int n = 0; n < NODES; n++) begin
      real rate = real'((node_data_beats(n) - start_beats[n]) * BEAT_BYTES) / real'(span);
      real miss_held = real'(miss_occupancy_sum[n]) / real'(occupancy_cycles);
      real home_held = real'(home_occupancy_sum[n]) / real'(occupancy_cycles);
      rate_sum += rate;
      if (rate < worst_rate) worst_rate = rate;
      $display("  node %0d: %0.1f fill bytes/cycle, %0.1f miss and %0.1f home trackers busy, miss %0.1f cycles, %0.3f retries per miss, hold %0.1f cycles",
               n, rate, miss_held, home_held,
               per_miss(miss_latency_sum[n], miss_latency_count[n]),
               per_miss(miss_retries[n], miss_latency_count[n]),
               rate == 0.0 ? 0.0 : miss_held * LINE_BYTES / rate);
    end
    for (int slot = 0; slot < slots(); slot++) begin
      core_latency_sum += latency_sum[slot];
      core_latency_count += longint'(latency_count[slot]);
    end
    feed_on = 0;
    tick();
    wait_idle();
    for (int slot = 0; slot < slots(); slot++) skipped += commands_skipped[slot];
    $display("[%0d] %0d follow-ups skipped after a back-invalidation", cycle, skipped);


    $display("FIGURE %s %0.1f bytes/cycle/node", test_name, rate_sum / real'(NODES));
    $display("FIGURE %s_worst_node %0.1f bytes/cycle", test_name, worst_rate);
    $display("FIGURE %s_miss_latency %0.1f cycles", test_name, latency);
    $display("FIGURE %s_memory_latency %0d cycles", test_name, mem_latency_min);
    $display("FIGURE %s_core_latency %0.1f cycles", test_name,
             per_miss(core_latency_sum, core_latency_count));
    $display("FIGURE %s_miss_trackers %0.1f busy of %0d per node", test_name,
             average_occupancy(miss_occupancy_sum), banks * MISS_TRACKERS_PER_BANK);
    $display("FIGURE %s_home_trackers %0.1f busy of %0d per node", test_name,
             average_occupancy(home_occupancy_sum), HOME_TRACKERS);
    if (RING_EN)
      $display("FIGURE %s_link_load %0d %% busiest link direction", test_name, busiest_link(span));
    phase_report();

    // Time one miss alone at the same memory latency, as a core sees it
    clear_miss_probe();
    miss_probe_on = 1;
    issue(0, 0, CMD_RD_SHARED, miss_line(slot_of(0, 0), feed_next[slot_of(0, 0)] + LONE_MISS_GAP,
                                         sets));
    wait_idle();
    miss_probe_on = 0;
    $display("FIGURE %s_lone_miss %0d cycles from the core, %0.1f from the bank", test_name,
             last_latency[slot_of(0, 0)], average_miss_latency());
    if (latency > real'(MISS_LATENCY_TARGET) + 5.0 || latency < real'(MISS_LATENCY_TARGET) - 5.0)
      tb_error($sformatf("average miss %0.1f cycles at memory latency %0d, not %0d", latency,
                         mem_latency_min, MISS_LATENCY_TARGET));
    if (rate_sum / real'(NODES) < MISS_BYTES_TARGET)
      tb_error($sformatf("%0.1f fill bytes per cycle per node at a %0.1f-cycle miss, sizing %0.1f",
                         rate_sum / real'(NODES), latency, MISS_BYTES_TARGET));
  endtask

  static function automatic real average_occupancy(longint unsigned sums[NODES]);
    longint unsigned total = 0;
    for (int n = 0; n < NODES; n++) total += sums[n];
    return occupancy_cycles == 0 ? 0.0 : real'(total) / real'(occupancy_cycles * NODES);
  endfunction

  static function automatic int busiest_link(int span);
    longint unsigned peak = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++)
      if (longint'(link_flits[link]) > peak) peak = longint'(link_flits[link]);
    return int'(peak * 100 / longint'(span));
  endfunction

  // One hit from core 0, returning its latency and whether the bank gate was open when it was sent
  static task automatic timed_hit(line_addr_t line, output int latency, output bit gate_was_open);
    int bank = bank_of(line, SIZE);
    gate_was_open = bank_clocked[0][bank] === 1'b1;
    issue(0, 0, CMD_RD_SHARED, line);
    wait_idle();
    if (memory_reads() != 0) tb_error($sformatf("line %h missed", line));
    latency = last_latency[slot_of(0, 0)];
  endtask

  // One read from core 0 after the node has been idle, with every gate free or held open
  static task automatic timed_idle_read(line_addr_t line, bit hold_open, output int latency);
    node_test_enable[0] = hold_open;
    tick(GATE_WINDOW * 2);
    if (!hold_open && home_pipe_clocked[0] === 1'b1)
      tb_error($sformatf("home pipeline gate open after %0d idle cycles", GATE_WINDOW * 2));
    issue(0, 0, CMD_RD_SHARED, line);
    wait_idle();
    latency = last_latency[slot_of(0, 0)];
    issue(0, 0, CMD_EVICT_CLEAN, line);
    wait_idle();
    node_test_enable[0] = 1'b0;
  endtask

  // Cycles that waking adds to a hit and to a miss at an idle home, against the same reads with
  // every gate held open through test_enable
  static task automatic measure_idle_wake(output int hit_cost, output int home_cost);
    int saved_min = mem_latency_min;
    int saved_max = mem_latency_max;
    line_addr_t hit_line = pool[slot_of(0, 3)][0];
    line_addr_t closed_miss = make_line(0, 1, 70, 9001);
    line_addr_t open_miss = make_line(0, 1, 70, 9002);
    int closed_latency;
    int open_latency;

    // Time the hit
    timed_idle_read(hit_line, 1'b0, closed_latency);
    timed_idle_read(hit_line, 1'b1, open_latency);
    if (memory_reads() != 0) tb_error($sformatf("line %h missed", hit_line));
    hit_cost = closed_latency - open_latency;
    $display("[%0d] idle node: hit %0d cycles with the gates closed, %0d held open", cycle,
             closed_latency, open_latency);

    // Time two misses of the same bank and set at a fixed memory latency
    mem_latency_min = 40;
    mem_latency_max = 40;
    timed_idle_read(closed_miss, 1'b0, closed_latency);
    timed_idle_read(open_miss, 1'b1, open_latency);
    mem_latency_min = saved_min;
    mem_latency_max = saved_max;
    home_cost = closed_latency - open_latency;
    $display("[%0d] idle home: miss %0d cycles with the gates closed, %0d held open", cycle,
             closed_latency, open_latency);
  endtask

  // Gated share of bank, tracker, home agent and engine flops after a burst of hits, and the cost
  // of waking a bank and an idle home
  static task automatic test_gating();
    int worst_wake = -1000;
    int first_closed = -1;
    int hit_wake;
    int home_wake;
    real burst_share;
    if (LAYOUT) fatal("the flop counts are those of the full size");
    check_gate_counts();
    start_complex();
    make_stream_pools(8, 4608);
    for (int core = 0; core < NUM_CORES; core++) begin
      foreach (pool[slot_of(0, core)][k]) begin
        issue(0, core, CMD_RD_SHARED, pool[slot_of(0, core)][k]);
        issue(0, core, CMD_EVICT_CLEAN, pool[slot_of(0, core)][k]);
      end
    end
    wait_idle();

    // Run a burst of hits on every bank, then let the node go idle
    clear_stats();
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot = slot_of(0, core);
      random_on[slot] = 1;
      random_rate[slot] = 100;
      weight[slot][ACT_RD_SHARED] = 1;
      drop_after_fill[slot] = 1;
    end
    tick(2000);
    stop_random();
    wait_idle();

    // Take the share after the burst, which ends with every bank busy
    while (cycle - last_transfer_cycle <= longint'(GATE_WINDOW * 2)) tick();
    burst_share = gate_share_after[GATE_WINDOW];
    $display("[%0d] %0.1f%% of bank and tracker flops gated %0d cycles after the burst", cycle,
             burst_share, GATE_WINDOW);

    // Clear the core-valid bits that the silent drops left, so later hits snoop no core
    for (int core = 0; core < NUM_CORES; core++) begin
      drop_after_fill[slot_of(0, core)] = 0;
      foreach (pool[slot_of(0, core)][k]) begin
        issue(0, core, CMD_RD_SHARED, pool[slot_of(0, core)][k]);
        issue(0, core, CMD_EVICT_CLEAN, pool[slot_of(0, core)][k]);
      end
    end
    wait_idle();
    while (cycle - last_transfer_cycle <= longint'(GATE_WINDOW * 2)) tick();
    $display("[%0d] node idle since cycle %0d", cycle, last_transfer_cycle);
    for (int idle = 0; idle <= GATE_WINDOW * 2; idle++) begin
      if (first_closed < 0 && gate_share_after[idle] >= real'(GATE_SHARE_TARGET)) first_closed = idle;
      if (idle % 8 == 0)
        $display("  %0d idle cycles: %0.1f%% of bank and tracker flops gated", idle,
                 gate_share_after[idle]);
    end

    // Time a hit to each bank with its gate closed, then one while it is still open
    for (int bank = 0; bank < banks; bank++) begin
      line_addr_t closed_line = pool[slot_of(0, 1)][bank];
      line_addr_t open_line = pool[slot_of(0, 2)][bank];
      int closed_latency;
      int open_latency;
      bit was_open;
      tick(GATE_WINDOW * 2);
      timed_hit(closed_line, closed_latency, was_open);
      if (was_open) tb_error($sformatf("bank %0d gate open after %0d idle cycles", bank, GATE_WINDOW * 2));
      timed_hit(open_line, open_latency, was_open);
      if (!was_open) tb_error($sformatf("bank %0d gate closed right after a hit", bank));
      $display("[%0d] bank %0d: hit %0d cycles with the gate closed, %0d with it open", cycle, bank,
               closed_latency, open_latency);
      if (closed_latency - open_latency > worst_wake) worst_wake = closed_latency - open_latency;
      issue(0, 0, CMD_EVICT_CLEAN, closed_line);
      issue(0, 0, CMD_EVICT_CLEAN, open_line);
      wait_idle();
    end

    if (gate_share_after[GATE_WINDOW] < burst_share) burst_share = gate_share_after[GATE_WINDOW];
    measure_idle_wake(hit_wake, home_wake);
    $display("FIGURE %s %0.1f %% gated %0d cycles after the last transfer", test_name, burst_share,
             GATE_WINDOW);
    $display("FIGURE %s_close %0d cycles to %0d %%", test_name, first_closed, GATE_SHARE_TARGET);
    $display("FIGURE %s_wake %0d cycles", test_name, worst_wake);
    $display("FIGURE %s_wake_idle_hit %0d cycles", test_name, hit_wake);
    $display("FIGURE %s_wake_idle_home %0d cycles", test_name, home_wake);
    if (hit_wake > WAKE_COST_TARGET || home_wake > WAKE_COST_TARGET)
      tb_error($sformatf("waking an idle node adds %0d cycles to a hit and %0d to a home miss, target at most %0d",
                         hit_wake, home_wake, WAKE_COST_TARGET));
    if (burst_share < real'(GATE_SHARE_TARGET))
      tb_error($sformatf("%0.1f%% of bank and tracker flops gated after %0d idle cycles, target %0d%%",
                         burst_share, GATE_WINDOW, GATE_SHARE_TARGET));
    if (worst_wake > WAKE_COST_TARGET)
      tb_error($sformatf("waking a bank adds %0d cycles to a hit, target at most %0d", worst_wake,
                         WAKE_COST_TARGET));
  endtask
endclass
