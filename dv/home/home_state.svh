// Testbench state

// Run state
longint cycle;
string test_name;
string report_name;
int seed;
int errors;
string first_error;
bit quiet_log;
bit trace;

// Lines and the home's view of them
line_c lines[line_addr_t];

// Filter sets marked unknown by an uncorrectable entry, until reset
bit unknown_sets[int];
int requests_at_home[line_addr_t];
int wb_on_way[line_addr_t];
longint last_mem_write[line_addr_t];
line_addr_t mem_read_line[int];
int version_count;

// Requests and reservations
request_c by_txn[AGENTS][128];
request_c tracker[AGENTS][line_addr_t];
int outstanding[AGENTS];
request_c reservation_of[AGENTS];
longint unreserved_since[AGENTS];
int request_ids;

// Expected error reports
typedef struct {
  err_kind_e kind;
  line_addr_t addr;
  longint deadline;
  bit seen;
  longint seen_at;
} expected_error_t;

expected_error_t expected_errors[$];
int unexpected_errors_allowed;

// Nodes
state_e node_state[NUM_NODES][line_addr_t];
line_data_t node_data[NUM_NODES][line_addr_t];
poison_t node_poison[NUM_NODES][line_addr_t];
wb_entry_c wb_buffer[NUM_NODES][$];
line_addr_t victim_queue[NUM_NODES][$];
wb_count_t wb_sent[NUM_NODES];
wb_count_t wb_received[NUM_NODES];

// Node behaviour knobs
victim_mode_e victim_mode[NUM_NODES];
int victim_report_pct;
bit snoop_hold[NUM_NODES];
msg_hdr_t held_snoops[NUM_NODES][$];
bit rsp_hold[NUM_NODES];
bit wb_hold[NUM_NODES];
bit req_hold[AGENTS];
int fill_delay_max;
int wb_delay_max;
int snoop_delay_max;
int answer_delay_max;
int wb_entries;

// Message queues between the nodes and the home's ports
message_c req_queue[AGENTS][$];
message_c rsp_queue[NUM_NODES][$];
message_c raw_rsp_queue[$];
message_c snoop_pipe[NUM_NODES][$];
message_c answer_pipe[AGENTS][$];

// Port driving state
message_c req_current;
message_c rsp_current;
bit rsp_out_pending;
bit rsp_out_new;
request_c rsp_out_request;
longint rsp_out_first;
msg_hdr_t rsp_out_last_hdr;
line_data_t rsp_out_last_data;
bit snp_out_pending;
msg_hdr_t snp_out_last_hdr;
longint last_progress;
int reset_cycles;
bit present_in_reset;
longint release_cycle;
bit release_check;
request_c reset_request;
int open_cycle;

// Backpressure phases
localparam int PHASE_STEADY = 0;
localparam int PHASE_RANDOM = 1;
localparam int PHASE_FILL = 2;
localparam int PHASE_DRAIN = 3;
int phase;
bit phases_enabled;
longint phase_start;
int phase_stall;
int out_ready_pct;
int in_valid_pct;
int phase_runs[4];
int fill_timeouts;
int wb_overtaken_runs;

// Traffic
bit traffic_on;
int traffic_nodes;
int traffic_io_nodes;
int traffic_pct;
int traffic_io_pct;
int traffic_max_outstanding;
int traffic_hot_pct;
int traffic_io_poison_pct;
line_addr_t pool[$];
line_addr_t hot_pool[$];

// Statistics
int stat_requests;
int stat_grants;
int stat_retries;
int stat_reserved_retries;
int stat_snoops;
int stat_stale_snoops;
int stat_evictions;
int stat_wbs;
int stat_mem_reads;
int stat_mem_writes;
int stat_held_snoops;
int stat_max_reservation_wait;
int stat_victims_sent;
int stat_victims_busy;
