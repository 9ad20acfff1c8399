// Home agent testbench definitions

package home_tb_pkg;
  import sp_pkg::*;

  localparam int AGENTS = NUM_AGENTS;
  localparam int CACHE_TXNS = 64;
  localparam int IO_TXNS = 16;
  localparam int NODE_MASK = (1 << NUM_NODES) - 1;
  localparam int OWNER_NONE = NUM_NODES;
  localparam int WB_WINDOW = 128;
  localparam int VICTIM_QUEUE = 4;

  // Requester tracker states
  typedef enum int {
    TRK_NONE,
    TRK_SENT,
    TRK_FILL,
    TRK_BACKOFF
  } trk_state_e;

  // Clean-victim handling of a node
  typedef enum int {
    VICTIM_REPORT,
    VICTIM_QUEUE_ONLY,
    VICTIM_LOSE
  } victim_mode_e;

  // Agent index: cache agents 0 to 3, I/O agents 4 to 7
  function automatic int agent_index(agent_id_t agent);
    return agent.io ? NUM_NODES + int'(agent.node) : int'(agent.node);
  endfunction

  function automatic agent_id_t agent_of(int index);
    agent_id_t agent;
    agent.io   = (index >= NUM_NODES);
    agent.node = node_id_t'(index % NUM_NODES);
    return agent;
  endfunction

  function automatic string agent_name(int index);
    return $sformatf("%s%0d", (index >= NUM_NODES) ? "io" : "cache", index % NUM_NODES);
  endfunction

  function automatic string type_name(msg_type_e msg_type);
    case (msg_type)
      MSG_RD_SHARED: return "RdShared";
      MSG_RD_UNIQUE: return "RdUnique";
      MSG_UPGRADE: return "Upgrade";
      MSG_RD_ONCE: return "RdOnce";
      MSG_WR_FULL: return "WrFull";
      MSG_WR_PTL: return "WrPtl";
      MSG_SNP_SHARED: return "SnpShared";
      MSG_SNP_INV: return "SnpInv";
      MSG_DATA: return "Data";
      MSG_GRANT_E: return "GrantE";
      MSG_RETRY: return "Retry";
      MSG_COMP: return "Comp";
      MSG_SNP_RSP: return "SnpRsp";
      MSG_WB: return "WB";
      default: return $sformatf("type 0x%0h", msg_type);
    endcase
  endfunction

  function automatic string state_name(state_e state);
    case (state)
      STATE_I: return "I";
      STATE_S: return "S";
      STATE_E: return "E";
      default: return "M";
    endcase
  endfunction

  function automatic string mask_name(int mask);
    string text;
    text = "{";
    for (int node = 0; node < NUM_NODES; node++) begin
      if (mask[node]) text = {text, (text == "{") ? "" : ",", $sformatf("%0d", node)};
    end
    return {text, "}"};
  endfunction

  // Initial memory contents, a hash of the line address
  function automatic logic [31:0] hash32(logic [63:0] value);
    logic [63:0] x;
    x = value ^ 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    return x[31:0];
  endfunction

  function automatic line_data_t init_line(line_addr_t line);
    line_data_t data;
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      data[32*word+:32] = hash32({line, 24'(word)});
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < LINE_BITS / 32; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

  // Byte merge and the poison rule for a merged beat
  function automatic line_data_t merge_bytes(line_data_t base, line_data_t update,
                                             byte_mask_t mask);
    line_data_t data;
    data = base;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) data[8*byte_index+:8] = update[8*byte_index+:8];
    end
    return data;
  endfunction

  function automatic poison_t merge_poison(poison_t base, poison_t update, byte_mask_t mask);
    poison_t poison;
    poison = base;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      logic any;
      logic all;
      any = |mask[BEAT_BYTES*beat+:BEAT_BYTES];
      all = &mask[BEAT_BYTES*beat+:BEAT_BYTES];
      if (any) poison[beat] = update[beat] | (base[beat] & !all);
    end
    return poison;
  endfunction

  function automatic bit masked_equal(line_data_t a, line_data_t b, byte_mask_t mask);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index] && a[8*byte_index+:8] != b[8*byte_index+:8]) return 0;
    end
    return 1;
  endfunction

  function automatic poison_t beats_touched(byte_mask_t mask);
    poison_t touched;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++)
    touched[beat] = |mask[BEAT_BYTES*beat+:BEAT_BYTES];
    return touched;
  endfunction

  function automatic int lowest_node(int mask);
    for (int node = 0; node < NUM_NODES; node++) if (mask[node]) return node;
    return -1;
  endfunction

  // One value of a line in the home's order
  class version_c;
    line_data_t data;
    poison_t poison;
    longint start;
    int id;
  endclass

  // One request of a requester agent, from issue to its answer
  class request_c;
    int id;
    int agent;
    line_addr_t line;
    txn_t txn;
    msg_type_e op;
    msg_type_e first_op;
    trk_state_e state;
    int retry_count;
    bit reserved;
    wb_count_t wb_count;
    longint issued;
    longint sent;
    bit in_home;
    int timer;
    bit held;
    msg_hdr_t held_hdr;
    line_addr_t victims[$];
    bit raw;
    bit expect_error;
    bit store_after;

    // Write payload
    line_data_t write_data;
    byte_mask_t write_mask;
    poison_t write_poison;
    bit write_seen;

    // Outcome
    int retries;
    bit done;
    msg_type_e result;
    state_e result_state;
    bit result_error;
    bit reservation_passed;
    line_data_t result_data;
    poison_t result_poison;
    int snooped;
    int snooped_inv;
    int answered_s;
    int answered_data;
    longint finished;
  endclass

  // Snoops of one home transaction on one line
  class group_c;
    line_addr_t line;
    txn_t home_txn;
    int nodes;
    int inv_nodes;
    int responded;
    int answered_s;
    int answered_data;
    longint first;
    longint last_response;
    bit consumed;
    bit eviction;
  endclass

  // A reservation seen at the ports
  class reservation_c;
    request_c request;
    longint taken;
    int grants_seen;
    int bound;
  endclass

  // The home's view of one line, as far as the ports show it
  class line_c;
    line_addr_t addr;
    int may;
    int cert;
    int owners;
    version_c versions[$];
    group_c groups[$];
    reservation_c reservations[$];
    int wb_window;
    longint last_grant;
    longint busy_from;
    longint read_error_cycle;
    int grants;
    int stale_snoops;
    bit entry_lost;

    function new(line_addr_t line, line_data_t initial_data);
      version_c first;
      addr = line;
      may = 0;
      cert = 0;
      owners = 1 << OWNER_NONE;
      wb_window = 0;
      last_grant = 0;
      busy_from = -1;
      read_error_cycle = -1;
      entry_lost = 0;
      first = new();
      first.data = initial_data;
      first.poison = '0;
      first.start = 0;
      first.id = 0;
      versions.push_back(first);
    endfunction

    function version_c current();
      return versions[versions.size()-1];
    endfunction
  endclass

  // A message waiting in a testbench queue
  class message_c;
    msg_hdr_t hdr;
    line_data_t data;
    longint due;
    request_c request;
    bit raw;
  endclass

  // Writeback buffer entry of a node
  class wb_entry_c;
    line_addr_t line;
    line_data_t data;
    poison_t poison;
    longint due;
  endclass

endpackage
