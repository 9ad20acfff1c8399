// Sapelo node controller definitions

package sp_pkg;

  // Line, beat and address
  localparam int PA_BITS = 46;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_BITS = 6;
  localparam int LINE_ADDR_BITS = PA_BITS - LINE_OFFSET_BITS;
  localparam int LINE_BITS = LINE_BYTES * 8;
  localparam int BEAT_BITS = 256;
  localparam int BEAT_BYTES = BEAT_BITS / 8;
  localparam int BEATS_PER_LINE = LINE_BITS / BEAT_BITS;
  localparam int BEAT_INDEX_BITS = 1;

  typedef logic [LINE_ADDR_BITS-1:0] line_addr_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [BEAT_BITS-1:0] beat_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [BEATS_PER_LINE-1:0] poison_t;

  // Nodes, cores and agents
  localparam int NUM_NODES = 4;
  localparam int NODE_BITS = 2;
  localparam int NUM_CORES = 8;
  localparam int CORE_BITS = 3;

  typedef logic [NODE_BITS-1:0] node_id_t;
  typedef logic [CORE_BITS-1:0] core_id_t;

  // Requester agent: the cache agent or the I/O agent of one node
  typedef struct packed {
    logic     io;
    node_id_t node;
  } agent_id_t;

  localparam int AGENT_BITS = $bits(agent_id_t);
  localparam int NUM_AGENTS = 2 * NUM_NODES;

  // Transaction numbers: miss tracker, I/O tracker or home tracker index
  localparam int TXN_BITS = 7;
  typedef logic [TXN_BITS-1:0] txn_t;

  localparam int WB_COUNT_BITS = 8;
  localparam int RETRY_COUNT_BITS = 4;
  typedef logic [WB_COUNT_BITS-1:0] wb_count_t;
  typedef logic [RETRY_COUNT_BITS-1:0] retry_count_t;

  // Node-level and core-level coherence state
  typedef enum logic [1:0] {
    STATE_I = 2'd0,
    STATE_S = 2'd1,
    STATE_E = 2'd2,
    STATE_M = 2'd3
  } state_e;

  // Ring message classes
  typedef enum logic [1:0] {
    CLASS_REQ = 2'd0,
    CLASS_SNP = 2'd1,
    CLASS_RSP = 2'd2
  } msg_class_e;

  localparam int NUM_CLASSES = 3;

  // Ring message types, grouped by class
  typedef enum logic [4:0] {
    MSG_RD_SHARED  = 5'h01,
    MSG_RD_UNIQUE  = 5'h02,
    MSG_UPGRADE    = 5'h03,
    MSG_RD_ONCE    = 5'h04,
    MSG_WR_FULL    = 5'h05,
    MSG_WR_PTL     = 5'h06,
    MSG_SNP_SHARED = 5'h08,
    MSG_SNP_INV    = 5'h09,
    MSG_DATA       = 5'h10,
    MSG_GRANT_E    = 5'h11,
    MSG_RETRY      = 5'h12,
    MSG_COMP       = 5'h13,
    MSG_SNP_RSP    = 5'h14,
    MSG_WB         = 5'h15
  } msg_type_e;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } victim_t;

  // Ring header, carried in the first flit of every message
  typedef struct packed {
    msg_type_e    msg_type;
    node_id_t     src_node;
    node_id_t     dst_node;
    agent_id_t    requester;
    txn_t         txn;
    txn_t         home_txn;
    line_addr_t   addr;
    wb_count_t    wb_count;
    retry_count_t retry_count;
    victim_t      victim0;
    victim_t      victim1;
    byte_mask_t   byte_mask;
    poison_t      poison;
    logic         reserved;
    state_e       state;
    logic         has_data;
    logic         error;
  } msg_hdr_t;

  localparam int FLIT_BITS = 256;
  localparam int HDR_BITS = $bits(msg_hdr_t);
  localparam int DATA_FLITS = LINE_BITS / FLIT_BITS;

  typedef logic [FLIT_BITS-1:0] flit_t;

  function automatic msg_class_e msg_class(msg_type_e msg_type);
    case (msg_type)
      MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE, MSG_RD_ONCE, MSG_WR_FULL, MSG_WR_PTL:
      msg_class = CLASS_REQ;
      MSG_SNP_SHARED, MSG_SNP_INV: msg_class = CLASS_SNP;
      default: msg_class = CLASS_RSP;
    endcase
  endfunction

  // Response-class messages consumed by a home rather than a requester
  function automatic logic msg_to_home(msg_type_e msg_type);
    msg_to_home = (msg_type == MSG_SNP_RSP) || (msg_type == MSG_WB) ||
        (msg_class(msg_type) == CLASS_REQ);
  endfunction

  function automatic logic msg_has_data(msg_hdr_t hdr);
    msg_has_data = hdr.has_data;
  endfunction

  // Core port opcodes
  typedef enum logic [2:0] {
    CORE_RD_SHARED   = 3'd0,
    CORE_RD_UNIQUE   = 3'd1,
    CORE_UPGRADE     = 3'd2,
    CORE_WB_DIRTY    = 3'd3,
    CORE_EVICT_CLEAN = 3'd4
  } core_op_e;

  localparam int CORE_TXN_BITS = 4;
  localparam int CORE_MAX_OUTSTANDING = 16;
  typedef logic [CORE_TXN_BITS-1:0] core_txn_t;

  // Snoop to a core
  typedef enum logic [0:0] {
    CORE_SNP_SHARED = 1'b0,
    CORE_SNP_INV    = 1'b1
  } core_snp_op_e;

  localparam int CORE_SNP_ID_BITS = 4;
  typedef logic [CORE_SNP_ID_BITS-1:0] core_snp_id_t;

  // Response channel from a core
  typedef enum logic [0:0] {
    CORE_RSP_FILL_ACK = 1'b0,
    CORE_RSP_SNOOP    = 1'b1
  } core_rsp_op_e;

  // Write data channel from a core
  typedef enum logic [0:0] {
    CORE_WDATA_WB    = 1'b0,
    CORE_WDATA_SNOOP = 1'b1
  } core_wdata_kind_e;

  // Fill channel to a core
  typedef enum logic [1:0] {
    CORE_FILL_DATA    = 2'd0,
    CORE_FILL_GRANT   = 2'd1,
    CORE_FILL_WB_COMP = 2'd2,
    CORE_FILL_ERROR   = 2'd3
  } core_fill_kind_e;

  // Cache sizes
  typedef enum logic {
    SIZE_FULL   = 1'b0,
    SIZE_LAYOUT = 1'b1
  } size_e;

  localparam int WAYS = 16;
  localparam int WAY_BITS = 4;
  localparam int WAY_GROUP_WAYS = 4;
  localparam int WAY_GROUPS = WAYS / WAY_GROUP_WAYS;

  localparam int FULL_BANKS = 8;
  localparam int FULL_SETS = 512;
  localparam int FULL_WB_ENTRIES = 16;
  localparam int FULL_HOME_TRACKERS = 64;
  localparam int FULL_HOME_WB_SLOTS = 8;
  localparam int FULL_FILTER_SETS = 1024;

  localparam int LAYOUT_BANKS = 2;
  localparam int LAYOUT_SETS = 256;
  localparam int LAYOUT_WB_ENTRIES = 4;
  localparam int LAYOUT_HOME_TRACKERS = 16;
  localparam int LAYOUT_HOME_WB_SLOTS = 4;
  localparam int LAYOUT_FILTER_SETS = 128;

  localparam int TRACKERS_PER_BANK = 8;
  localparam int FILTER_WAYS = 64;
  localparam int FILTER_BANKS = 4;
  localparam int MAX_BANKS = FULL_BANKS;

  // Home select is PA[13:12], so line address bits [7:6]
  localparam int HOME_LSB = 12 - LINE_OFFSET_BITS;
  localparam int MEM_READ_IDS = 64;

  // Data array read latency from request to corrected data
  localparam int DATA_READ_LATENCY = 3;

  function automatic int cfg_banks(size_e size);
    return (size == SIZE_FULL) ? FULL_BANKS : LAYOUT_BANKS;
  endfunction

  function automatic int cfg_bank_bits(size_e size);
    return $clog2(cfg_banks(size));
  endfunction

  function automatic int cfg_sets(size_e size);
    return (size == SIZE_FULL) ? FULL_SETS : LAYOUT_SETS;
  endfunction

  function automatic int cfg_set_bits(size_e size);
    return $clog2(cfg_sets(size));
  endfunction

  // Tag is every line address bit above the bank and set bits
  function automatic int cfg_tag_bits(size_e size);
    return LINE_ADDR_BITS - cfg_bank_bits(size) - cfg_set_bits(size);
  endfunction

  function automatic int cfg_trackers(size_e size);
    return cfg_banks(size) * TRACKERS_PER_BANK;
  endfunction

  function automatic int cfg_wb_entries(size_e size);
    return (size == SIZE_FULL) ? FULL_WB_ENTRIES : LAYOUT_WB_ENTRIES;
  endfunction

  function automatic int cfg_home_trackers(size_e size);
    return (size == SIZE_FULL) ? FULL_HOME_TRACKERS : LAYOUT_HOME_TRACKERS;
  endfunction

  function automatic int cfg_home_wb_slots(size_e size);
    return (size == SIZE_FULL) ? FULL_HOME_WB_SLOTS : LAYOUT_HOME_WB_SLOTS;
  endfunction

  function automatic int cfg_filter_sets(size_e size);
    return (size == SIZE_FULL) ? FULL_FILTER_SETS : LAYOUT_FILTER_SETS;
  endfunction

  // Line address fields
  function automatic node_id_t home_of(line_addr_t addr);
    return addr[HOME_LSB+:NODE_BITS];
  endfunction

  function automatic int unsigned bank_of(line_addr_t addr, size_e size);
    return (size == SIZE_FULL) ? int'(addr[2:0]) : int'(addr[0]);
  endfunction

  function automatic int unsigned set_of(line_addr_t addr, size_e size);
    return (size == SIZE_FULL) ? int'(addr[11:3]) : int'(addr[8:1]);
  endfunction

  // Filter index drops the home bits from the bank and set bits
  function automatic int unsigned filter_set_of(line_addr_t addr, size_e size);
    return (size == SIZE_FULL) ? int'({addr[11:8], addr[5:0]}) : int'({addr[8:8], addr[5:0]});
  endfunction

  // Idle count of the tracker, engine, ring stop and home agent clock gates
  localparam int IDLE_COUNT_BITS = 4;

  // Run-time settings, written by the register block
  typedef struct packed {
    logic [RETRY_COUNT_BITS-1:0] retry_limit;
    logic [7:0]                  retry_backoff;
    logic [7:0]                  gate_idle;
    logic [IDLE_COUNT_BITS-1:0]  entry_idle;
    logic [IDLE_COUNT_BITS-1:0]  ring_idle;
    logic [11:0]                 sleep_idle;
    logic [IDLE_COUNT_BITS-1:0]  home_idle;
    logic [WAY_GROUPS-1:0]       way_group_enable;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      retry_limit: 4'd4,
      retry_backoff: 8'd8,
      gate_idle: 8'd8,
      entry_idle: '0,
      ring_idle: '0,
      sleep_idle: 12'd256,
      home_idle: '0,
      way_group_enable: '1
  };

  // Error and event reports to the register block
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_TAG_CE        = 4'd1,
    ERR_TAG_UE        = 4'd2,
    ERR_DIR_CE        = 4'd3,
    ERR_DIR_UE        = 4'd4,
    ERR_FILTER_CE     = 4'd5,
    ERR_FILTER_UE     = 4'd6,
    ERR_DATA_CE       = 4'd7,
    ERR_DATA_UE       = 4'd8,
    ERR_MEM_READ      = 4'd9,
    ERR_MEM_WRITE     = 4'd10,
    ERR_PROTOCOL      = 4'd11,
    ERR_CORE_OPCODE   = 4'd12,
    ERR_IO_SLVERR     = 4'd13,
    ERR_IO_DECERR     = 4'd14,
    ERR_IO_EXCLUSIVE  = 4'd15
  } err_kind_e;

  // Further reports of each kind in the same cycle, beyond the one named
  localparam int ERR_KINDS = 16;
  localparam int ERR_MORE_BITS = 5;

  typedef logic [ERR_KINDS-1:0][ERR_MORE_BITS-1:0] err_more_t;

  typedef struct packed {
    logic       valid;
    err_kind_e  kind;
    line_addr_t addr;
    err_more_t  more;
  } err_report_t;

  function automatic logic err_corrected(err_kind_e kind);
    return (kind == ERR_TAG_CE) || (kind == ERR_DIR_CE) || (kind == ERR_DATA_CE) ||
        (kind == ERR_FILTER_CE);
  endfunction

  function automatic err_report_t err_report(err_kind_e kind, line_addr_t addr);
    err_report_t report;
    report       = '0;
    report.valid = 1'b1;
    report.kind  = kind;
    report.addr  = addr;
    return report;
  endfunction

  // Merge two reports of one cycle. The first uncorrected report, or else the
  // first report, keeps its kind and address, and the other is counted in
  // more. Counts stop at their limit.
  function automatic err_report_t err_merge(err_report_t first, err_report_t second);
    err_report_t merged;
    err_report_t other;
    logic        take_second;
    take_second = second.valid &&
        (!first.valid || (err_corrected(first.kind) && !err_corrected(second.kind)));
    merged = take_second ? second : first;
    other  = take_second ? first : second;
    for (int k = 0; k < ERR_KINDS; k++) begin
      logic [ERR_MORE_BITS+1:0] sum;
      sum = (ERR_MORE_BITS + 2)'(first.more[k]) + (ERR_MORE_BITS + 2)'(second.more[k]) +
          (ERR_MORE_BITS + 2)'(other.valid && (other.kind == err_kind_e'(k)));
      merged.more[k] = (sum > (ERR_MORE_BITS + 2)'({ERR_MORE_BITS{1'b1}})) ? '1 :
          sum[ERR_MORE_BITS-1:0];
    end
    return merged;
  endfunction

  // Number of reports of one kind that a report stands for
  function automatic int err_count(err_report_t report, err_kind_e kind);
    return int'(report.valid && (report.kind == kind)) + int'(report.more[kind]);
  endfunction

  // Memory port widths
  localparam int MEM_DATA_BITS = 512;
  localparam int MEM_ID_BITS = 7;
  localparam int MEM_USER_BITS = BEATS_PER_LINE;

  // I/O port widths
  localparam int IO_DATA_BITS = 256;
  localparam int IO_ID_BITS = 4;
  localparam int IO_TRACKERS = 16;

  // Memory lies below 2^MEM_PA_BITS, and the I/O port answers DECERR above it
  localparam int MEM_PA_BITS = 44;

  // APB
  localparam int APB_ADDR_BITS = 12;
  localparam int APB_DATA_BITS = 32;

endpackage
