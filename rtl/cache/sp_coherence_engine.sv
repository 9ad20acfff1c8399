// Intra-node coherence engine

module sp_coherence_engine
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       test_enable,
    input logic [IDLE_COUNT_BITS-1:0] entry_idle,

    sp_engine_if.engine     bank_engine[cfg_banks(SIZE)],
    sp_core_snoop_if.engine snoop,

    output logic gate_enable,
    output logic idle
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int ENTRIES_PER_BANK = 2;
  localparam int ENTRIES = BANKS * ENTRIES_PER_BANK;
  // The bank's tag names a tracker and whether the snoop is for its victim
  localparam int TAG_BITS = sp_bank_pkg::ENGINE_TAG_BITS;

  typedef logic [TAG_BITS-1:0] engine_tag_t;
  typedef logic [NUM_CORES-1:0] core_mask_t;
  typedef logic [ENTRIES_PER_BANK-1:0] slot_mask_t;

  // The snoop id is the entry number, so it must fit the core port's id
  if (ENTRIES > 2 ** CORE_SNP_ID_BITS) begin : gen_id_check
    $error("coherence engine has more entries than snoop ids");
  end

  // Bank requests, flattened
  logic         [  BANKS-1:0] request_valid;
  logic         [  BANKS-1:0] request_ready;
  engine_tag_t  [  BANKS-1:0] request_tag;
  core_snp_op_e [  BANKS-1:0] request_op;
  line_addr_t   [  BANKS-1:0] request_addr;
  core_mask_t   [  BANKS-1:0] request_cores;

  // Done to each bank
  logic         [  BANKS-1:0] done_valid;
  engine_tag_t  [  BANKS-1:0] done_tag;
  core_mask_t   [  BANKS-1:0] done_shared;
  logic         [  BANKS-1:0] done_dirty;
  line_data_t   [  BANKS-1:0] done_data;
  poison_t      [  BANKS-1:0] done_poison;

  // Table
  logic         [ENTRIES-1:0] entry_alloc;
  logic         [ENTRIES-1:0] entry_release;
  logic         [ENTRIES-1:0] entry_valid;
  engine_tag_t  [ENTRIES-1:0] entry_tag;
  core_snp_op_e [ENTRIES-1:0] entry_op;
  line_addr_t   [ENTRIES-1:0] entry_addr;
  core_mask_t   [ENTRIES-1:0] entry_unsent;
  core_mask_t   [ENTRIES-1:0] entry_shared;
  logic         [ENTRIES-1:0] entry_dirty;
  line_data_t   [ENTRIES-1:0] entry_data;
  poison_t      [ENTRIES-1:0] entry_poison;
  logic         [ENTRIES-1:0] entry_complete;
  logic         [ENTRIES-1:0] entry_gate;
  core_mask_t   [ENTRIES-1:0] entry_sent;
  core_mask_t   [ENTRIES-1:0] entry_answered;
  logic         [ENTRIES-1:0] entry_data_valid;

  // Accept and done, per bank
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    localparam int FIRST = b * ENTRIES_PER_BANK;

    slot_mask_t free;
    slot_mask_t same_line;
    slot_mask_t alloc_slot;
    slot_mask_t complete;
    slot_mask_t done_grant;

    assign request_valid[b]             = bank_engine[b].request_valid;
    assign request_tag[b]               = bank_engine[b].request_tag;
    assign request_op[b]                = bank_engine[b].request_op;
    assign request_addr[b]              = bank_engine[b].request_addr;
    assign request_cores[b]             = bank_engine[b].request_cores;
    assign bank_engine[b].request_ready = request_ready[b];

    assign bank_engine[b].done_valid    = done_valid[b];
    assign bank_engine[b].done_tag      = done_tag[b];
    assign bank_engine[b].done_shared   = done_shared[b];
    assign bank_engine[b].done_dirty    = done_dirty[b];
    assign bank_engine[b].done_data     = done_data[b];
    assign bank_engine[b].done_poison   = done_poison[b];

    // Take a request into the lowest free entry of the bank. A request for
    // a line that an entry still holds waits for that entry's done.
    always_comb begin
      for (int k = 0; k < ENTRIES_PER_BANK; k++) begin
        free[k]      = !entry_valid[FIRST+k];
        same_line[k] = entry_valid[FIRST+k] && (entry_addr[FIRST+k] == request_addr[b]);
      end
    end

    assign request_ready[b] = !rst && (|free) && !(|same_line);
    assign alloc_slot = (request_valid[b] && request_ready[b]) ? (free & (~free + 1'b1)) : '0;
    assign entry_alloc[FIRST+:ENTRIES_PER_BANK] = alloc_slot;

    // Send one done per cycle, alternating when both entries finish together
    assign complete = entry_complete[FIRST+:ENTRIES_PER_BANK];

    sp_rr_arb #(
        .N(ENTRIES_PER_BANK)
    ) u_done_arb (
        .clk    (clk),
        .rst    (rst),
        .request(complete),
        .accept (done_valid[b]),
        .grant  (done_grant)
    );

    assign done_valid[b] = !rst && (|complete);
    assign entry_release[FIRST+:ENTRIES_PER_BANK] = done_valid[b] ? done_grant : '0;

    always_comb begin
      done_tag[b]    = '0;
      done_shared[b] = '0;
      done_dirty[b]  = 1'b0;
      done_data[b]   = '0;
      done_poison[b] = '0;
      for (int k = 0; k < ENTRIES_PER_BANK; k++) begin
        if (done_grant[k]) begin
          done_tag[b]    = done_tag[b] | entry_tag[FIRST+k];
          done_shared[b] = done_shared[b] | entry_shared[FIRST+k];
          done_dirty[b]  = done_dirty[b] | entry_dirty[FIRST+k];
          done_data[b]   = done_data[b] | entry_data[FIRST+k];
          done_poison[b] = done_poison[b] | entry_poison[FIRST+k];
        end
      end
    end
  end

  // Snoop issue, one snoop per core per cycle
  logic [NUM_CORES-1:0][ENTRIES-1:0] issue_take;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_issue
    logic [ENTRIES-1:0] candidate;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        candidate[e] = entry_valid[e] && entry_unsent[e][c];
      end
    end

    sp_engine_issue #(
        .ENTRIES(ENTRIES)
    ) u_issue (
        .clk        (clk),
        .rst        (rst),
        .candidate  (candidate),
        .entry_op   (entry_op),
        .entry_addr (entry_addr),
        .take       (issue_take[c]),
        .snoop_valid(snoop.snoop_valid[c]),
        .snoop_ready(snoop.snoop_ready[c]),
        .snoop_op   (snoop.snoop_op[c]),
        .snoop_addr (snoop.snoop_addr[c]),
        .snoop_id   (snoop.snoop_id[c])
    );
  end

  // Take every clean answer at once and one answer with data per cycle
  logic         [NUM_CORES-1:0] data_request;
  logic         [NUM_CORES-1:0] data_grant;
  logic         [NUM_CORES-1:0] response_taken;
  logic                         data_taken;
  core_snp_id_t                 granted_id;
  line_data_t                   granted_data;
  poison_t                      granted_poison;

  assign data_request = snoop.response_valid & snoop.response_has_data;
  assign data_taken   = |data_request;

  sp_rr_arb #(
      .N(NUM_CORES)
  ) u_data_arb (
      .clk    (clk),
      .rst    (rst),
      .request(data_request),
      .accept (data_taken),
      .grant  (data_grant)
  );

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      snoop.response_ready[c] = !rst && (!snoop.response_has_data[c] || data_grant[c]);
    end
  end

  assign response_taken = snoop.response_valid & snoop.response_ready;

  always_comb begin
    granted_id     = '0;
    granted_data   = '0;
    granted_poison = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (data_grant[c]) begin
        granted_id     = granted_id | snoop.response_id[c];
        granted_data   = granted_data | snoop.response_data[c];
        granted_poison = granted_poison | snoop.response_poison[c];
      end
    end
  end

  // Response stage
  logic         [NUM_CORES-1:0] answer_valid;
  core_snp_id_t [NUM_CORES-1:0] answer_id;
  core_mask_t                   answer_shared;
  logic                         answer_data_valid;
  core_snp_id_t                 answer_data_id;
  line_data_t                   answer_data;
  poison_t                      answer_poison;
  logic                         answer_data_clk;

  always_ff @(posedge clk) begin
    if (rst) begin
      answer_valid      <= '0;
      answer_data_valid <= 1'b0;
    end else begin
      answer_valid      <= response_taken;
      answer_data_valid <= data_taken;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (response_taken[c]) begin
        answer_id[c]     <= snoop.response_id[c];
        answer_shared[c] <= (snoop.response_state[c] == STATE_S);
      end
    end
    if (data_taken) begin
      answer_data_id <= granted_id;
    end
  end

  // Clock the line register only when a line arrives
  // The load keeps its own enable, because test_enable holds the gate open in every cycle.
  sp_clock_gate u_data_gate (
      .clk        (clk),
      .enable     (data_taken),
      .test_enable(test_enable),
      .gated_clk  (answer_data_clk)
  );

  always_ff @(posedge answer_data_clk) begin
    if (data_taken) begin
      answer_data   <= granted_data;
      answer_poison <= granted_poison;
    end
  end

  // Entry events
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        entry_sent[e][c]     = issue_take[c][e];
        entry_answered[e][c] = answer_valid[c] && (answer_id[c] == core_snp_id_t'(e));
      end
      entry_data_valid[e] = answer_data_valid && (answer_data_id == core_snp_id_t'(e));
    end
  end

  // Table entries, a fixed group per bank
  for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
    localparam int BANK = e / ENTRIES_PER_BANK;

    sp_engine_entry #(
        .TAG_BITS(TAG_BITS)
    ) u_entry (
        .clk            (clk),
        .rst            (rst),
        .test_enable    (test_enable),
        .idle_limit     (entry_idle),
        .alloc_valid    (entry_alloc[e]),
        .alloc_tag      (request_tag[BANK]),
        .alloc_op       (request_op[BANK]),
        .alloc_addr     (request_addr[BANK]),
        .alloc_cores    (request_cores[BANK]),
        .sent           (entry_sent[e]),
        .answered       (entry_answered[e]),
        .answered_shared(answer_shared),
        .data_valid     (entry_data_valid[e]),
        .data_in        (answer_data),
        .poison_in      (answer_poison),
        .release_entry  (entry_release[e]),
        .valid          (entry_valid[e]),
        .tag            (entry_tag[e]),
        .op             (entry_op[e]),
        .addr           (entry_addr[e]),
        .unsent         (entry_unsent[e]),
        .shared         (entry_shared[e]),
        .dirty          (entry_dirty[e]),
        .data           (entry_data[e]),
        .poison         (entry_poison[e]),
        .complete       (entry_complete[e]),
        .gate_enable    (entry_gate[e])
    );
  end

  assign gate_enable = |entry_gate;
  assign idle = (entry_valid == '0);

endmodule
