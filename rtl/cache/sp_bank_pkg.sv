// Cache bank definitions

package sp_bank_pkg;
  import sp_pkg::*;

  // Queue and buffer sizes
  localparam int INPUT_DEPTH = 2;
  localparam int HINT_DEPTH = 2;
  localparam int WB_SLOTS = 4;
  localparam int CQ_ENTRIES = 8;
  localparam int RSP_QUEUE_DEPTH = 4;
  localparam int DONE_DEPTH = 2;
  localparam int SNOOP_ENTRIES = TRACKERS_PER_BANK + 4;
  localparam int SNOOP_RSP_DEPTH = 4;

  localparam int WB_SLOT_BITS = $clog2(WB_SLOTS);
  localparam int CQ_INDEX_BITS = $clog2(CQ_ENTRIES);
  localparam int TRACKER_BITS = $clog2(TRACKERS_PER_BANK);
  localparam int MAX_SET_BITS = $clog2(FULL_SETS);
  localparam int PLRU_BITS = WAYS - 1;
  localparam int BACKOFF_BITS = 8;
  localparam int HIT_FILL_COUNT_BITS = $clog2(CORE_MAX_OUTSTANDING + 1);
  localparam int GROUP_BITS = $clog2(WAY_GROUPS);
  localparam int SNOOP_INDEX_BITS = $clog2(SNOOP_ENTRIES);

  // Widest tag word, at the layout size
  localparam int MAX_TAG_BITS = LINE_ADDR_BITS - 1 - $clog2(LAYOUT_SETS);
  localparam int MAX_TAG_DATA_BITS = MAX_TAG_BITS + 1;
  localparam int MAX_TAG_WORD_BITS = MAX_TAG_DATA_BITS + sp_lib_pkg::secded_check_bits(
      MAX_TAG_DATA_BITS
  );

  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [NUM_CORES-1:0] core_mask_t;
  typedef logic [WB_SLOT_BITS-1:0] wb_slot_t;
  typedef logic [CQ_INDEX_BITS-1:0] cq_index_t;
  typedef logic [CQ_ENTRIES-1:0] cq_mask_t;
  typedef logic [TRACKER_BITS-1:0] tracker_index_t;
  typedef logic [TRACKERS_PER_BANK-1:0] tracker_mask_t;
  typedef logic [MAX_SET_BITS-1:0] set_t;
  typedef logic [PLRU_BITS-1:0] plru_t;
  typedef logic [MAX_TAG_WORD_BITS-1:0] tag_word_t;
  typedef logic [SNOOP_INDEX_BITS-1:0] snoop_index_t;
  typedef logic [SNOOP_ENTRIES-1:0] snoop_mask_t;

  // Directory word of one way
  typedef struct packed {
    state_e     state;
    logic       owner;
    core_mask_t cores;
  } dir_t;

  localparam int DIR_BITS = $bits(dir_t);
  localparam int DIR_CHECK_BITS = sp_lib_pkg::secded_check_bits(DIR_BITS);
  localparam int DIR_WORD_BITS = DIR_BITS + DIR_CHECK_BITS;

  // Pipeline passes
  typedef enum logic [3:0] {
    PASS_NONE    = 4'd0,
    PASS_LOOKUP  = 4'd1,
    PASS_INSTALL = 4'd2,
    PASS_RETIRE  = 4'd3,
    PASS_REPLY   = 4'd4,
    PASS_SCRUB   = 4'd5,
    PASS_SNOOP   = 4'd6,
    PASS_FINISH  = 4'd7,
    PASS_FLUSH   = 4'd8
  } pass_e;

  // Core request as held in the bank
  typedef struct packed {
    core_id_t   core;
    core_op_e   op;
    core_txn_t  txn;
    line_addr_t addr;
    wb_slot_t   slot;
  } core_req_t;

  // One operation in the tag pipeline
  typedef struct packed {
    logic            valid;
    pass_e           kind;
    line_addr_t      addr;
    way_t            way;
    logic            from_queue;
    cq_index_t       cq_index;
    core_req_t       req;
    tracker_index_t  tracker;
    logic            tag_write;
    logic            data_from_home;
    logic            data_from_engine;
    logic            victim_read;
    logic            victim_report;
    core_fill_kind_e fill_kind;
    state_e          fill_state;
    logic            fill_error;
    tag_word_t       scrub_word;
    snoop_index_t    snoop_index;
    logic            snoop_inv;
    node_id_t        snoop_home;
    txn_t            snoop_home_txn;
  } pipe_op_t;

  // Snoop response carried through the data stages
  typedef struct packed {
    snoop_index_t index;
    node_id_t     home;
    txn_t         home_txn;
    state_e       state;
    logic         has_data;
    logic         take;
  } snoop_rsp_t;

  // Data array read and response stages
  typedef struct packed {
    logic            valid;
    logic            to_rsp;
    logic            to_victim;
    logic            read;
    logic            from_home;
    logic            from_engine;
    line_addr_t      addr;
    core_id_t        core;
    core_txn_t       txn;
    core_fill_kind_e kind;
    state_e          state;
    logic            error;
    logic            to_snoop;
    snoop_rsp_t      snoop;
  } data_stage_t;

  typedef struct packed {
    core_id_t        core;
    core_txn_t       txn;
    core_fill_kind_e kind;
    state_e          state;
    logic            error;
    poison_t         poison;
    line_data_t      data;
  } rsp_item_t;

  // Lookup results carried from compare to decide
  typedef struct packed {
    logic            hit;
    way_t            hit_way;
    way_mask_t       tag_ue;
    line_addr_t      tag_ue_addr;
    logic            tag_ce;
    way_t            tag_ce_way;
    tag_word_t       tag_ce_word;
    line_addr_t      tag_ce_addr;
    way_mask_t       dir_ce;
    line_addr_t      dir_ce_addr;
    logic            dir_ue;
    way_t            dir_ue_way;
    line_addr_t      dir_ue_addr;
    logic            victim_found;
    way_t            victim_way;
    logic            victim_valid;
    line_addr_t      victim_addr;
    logic            all_ways_failed;
    tracker_mask_t   tracker_line;
    tracker_mask_t   tracker_victim;
    tracker_mask_t   tracker_mergeable;
    cq_mask_t        queue_same_line;
    plru_t           plru;
    logic            completion_seen;
    dir_t [WAYS-1:0] dir_words;
    way_mask_t       dir_double;
  } look_t;

  // Outcome of a snoop lookup
  typedef enum logic [2:0] {
    SNOOP_ANSWER = 3'd0,
    SNOOP_HOLD   = 3'd1,
    SNOOP_SLEEP  = 3'd2,
    SNOOP_REPLAY = 3'd3,
    SNOOP_WORK   = 3'd4
  } snoop_outcome_e;

  // Conflict queue waits
  typedef enum logic [1:0] {
    WAIT_NONE    = 2'd0,
    WAIT_TRACKER = 2'd1,
    WAIT_ANY     = 2'd2,
    WAIT_WB      = 2'd3
  } wait_e;

  // Tracker sub-states
  typedef enum logic [2:0] {
    HOME_NONE    = 3'd0,
    HOME_SEND    = 3'd1,
    HOME_SENT    = 3'd2,
    HOME_BACKOFF = 3'd3,
    HOME_DATA    = 3'd4,
    HOME_DONE    = 3'd5
  } home_state_e;

  typedef enum logic [1:0] {
    ENGINE_NONE = 2'd0,
    ENGINE_SEND = 2'd1,
    ENGINE_WAIT = 2'd2,
    ENGINE_DONE = 2'd3
  } engine_state_e;

  typedef enum logic [2:0] {
    VICTIM_NONE   = 3'd0,
    VICTIM_SNOOP  = 3'd1,
    VICTIM_WAIT   = 3'd2,
    VICTIM_RETIRE = 3'd3,
    VICTIM_DONE   = 3'd4
  } victim_state_e;

  // Tracker allocation from the decide stage
  typedef struct packed {
    line_addr_t   addr;
    way_t         way;
    logic         hit;
    dir_t         dir;
    core_id_t     core;
    core_op_e     op;
    core_txn_t    txn;
    logic         recover;
    logic         home_needed;
    msg_type_e    home_type;
    logic         engine_needed;
    core_snp_op_e engine_op;
    core_mask_t   engine_cores;
    logic         victim_needed;
    line_addr_t   victim_addr;
    dir_t         victim_dir;
    logic         victim_dirty;
    logic         victim0;
    logic         victim_report;
    logic         wb_needed;
  } tracker_alloc_t;

  // One miss tracker
  typedef struct packed {
    logic                                    busy;
    line_addr_t                              addr;
    way_t                                    way;
    logic                                    hit;
    dir_t                                    dir;
    core_id_t                                core;
    core_op_e                                op;
    core_mask_t                              requesters;
    logic [NUM_CORES-1:0][CORE_TXN_BITS-1:0] txns;
    logic                                    merge_open;
    home_state_e                             home;
    msg_type_e                               home_type;
    retry_count_t                            retry_count;
    logic                                    reserved;
    logic [BACKOFF_BITS-1:0]                 backoff;
    logic                                    victim0;
    state_e                                  granted;
    logic                                    granted_data;
    logic                                    failed;
    logic                                    data_error;
    engine_state_e                           engine;
    core_snp_op_e                            engine_op;
    core_mask_t                              engine_cores;
    core_mask_t                              engine_shared;
    logic                                    engine_dirty;
    victim_state_e                           victim;
    line_addr_t                              victim_addr;
    core_mask_t                              victim_cores;
    logic                                    victim_dirty;
    logic                                    victim_taken;
    logic                                    victim_report;
    logic                                    wb_wait;
    logic                                    wb_held;
    logic                                    installed;
    core_fill_kind_e                         reply_kind;
    state_e                                  reply_state;
    logic                                    reply_error;
    core_mask_t                              reply_pending;
    core_mask_t                              ack_pending;
    logic                                    pass_busy;
  } tracker_t;

  // Engine request tag: snoop flag, victim flag, tracker index
  localparam int ENGINE_TAG_BITS = TRACKER_BITS + 2;
  localparam int ENGINE_VICTIM_BIT = TRACKER_BITS;
  localparam int ENGINE_SNOOP_BIT = TRACKER_BITS + 1;

  // Tree pseudo-LRU over the ways. Node n has children 2n+1 and 2n+2, and a
  // set bit sends the victim search to the upper half.
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t result;
    int node;
    result = bits;
    node   = 0;
    for (int level = WAY_BITS - 1; level >= 0; level--) begin
      result[node] = !way[level];
      node = 2 * node + 1 + int'(way[level]);
    end
    return result;
  endfunction

  function automatic way_t plru_victim(plru_t bits, way_mask_t eligible);
    logic [2*WAYS-2:0] subtree;
    way_t way;
    int node;

    // Subtree eligibility, leaves first
    for (int w = 0; w < WAYS; w++) begin
      subtree[WAYS-1+w] = eligible[w];
    end
    for (int n = WAYS - 2; n >= 0; n--) begin
      subtree[n] = subtree[2*n+1] || subtree[2*n+2];
    end

    // Follow the bits, turning away from empty subtrees
    node = 0;
    way  = '0;
    for (int level = WAY_BITS - 1; level >= 0; level--) begin
      logic upper;
      upper = bits[node];
      if (upper && !subtree[2*node+2]) begin
        upper = 1'b0;
      end else if (!upper && !subtree[2*node+1]) begin
        upper = 1'b1;
      end
      way[level] = upper;
      node = 2 * node + 1 + int'(upper);
    end
    return way;
  endfunction

  function automatic core_id_t core_index(core_mask_t mask);
    core_id_t index;
    index = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (mask[c]) begin
        index = core_id_t'(c);
      end
    end
    return index;
  endfunction

  function automatic way_t lowest_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  // Line address of a tag word read from one set of one bank. The tag is every
  // bit above the set and bank bits, so the valid and check bits shift out.
  function automatic line_addr_t line_of(size_e size, int bank, tag_word_t word, set_t set);
    int         bank_bits;
    int         set_bits;
    line_addr_t ones;
    line_addr_t bank_field;
    line_addr_t set_field;
    bank_bits  = cfg_bank_bits(size);
    set_bits   = cfg_set_bits(size);
    ones       = '1;
    bank_field = line_addr_t'(bank) & ~(ones << bank_bits);
    set_field  = line_addr_t'(set) & ~(ones << set_bits);
    return (line_addr_t'(word) << (bank_bits + set_bits)) | (set_field << bank_bits) | bank_field;
  endfunction

endpackage
