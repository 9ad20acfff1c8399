// Coherence engine checker

module sp_coherence_engine_checker
  import sp_pkg::*;
#(
    parameter int BANKS = 8,
    parameter int ENTRIES = 16,
    parameter int TAG_BITS = 4,
    parameter int DONE_BOUND = 4
) (
    input logic clk,
    input logic rst,

    // Bank side
    input logic         [BANKS-1:0]                request_valid,
    input logic         [BANKS-1:0]                request_ready,
    input logic         [BANKS-1:0][ TAG_BITS-1:0] request_tag,
    input core_snp_op_e [BANKS-1:0]                request_op,
    input line_addr_t   [BANKS-1:0]                request_addr,
    input logic         [BANKS-1:0][NUM_CORES-1:0] request_cores,
    input logic         [BANKS-1:0]                done_valid,
    input logic         [BANKS-1:0][ TAG_BITS-1:0] done_tag,
    input logic         [BANKS-1:0][NUM_CORES-1:0] done_shared,
    input logic         [BANKS-1:0]                done_dirty,
    input poison_t      [BANKS-1:0]                done_poison,

    // Core side
    input logic         [NUM_CORES-1:0] snoop_valid,
    input logic         [NUM_CORES-1:0] snoop_ready,
    input core_snp_op_e [NUM_CORES-1:0] snoop_op,
    input line_addr_t   [NUM_CORES-1:0] snoop_addr,
    input core_snp_id_t [NUM_CORES-1:0] snoop_id,
    input logic         [NUM_CORES-1:0] response_valid,
    input logic         [NUM_CORES-1:0] response_ready,
    input core_snp_id_t [NUM_CORES-1:0] response_id,
    input state_e       [NUM_CORES-1:0] response_state,
    input logic         [NUM_CORES-1:0] response_has_data,
    input poison_t      [NUM_CORES-1:0] response_poison,

    // Table
    input logic       [ENTRIES-1:0] entry_valid,
    input line_addr_t [ENTRIES-1:0] entry_addr
);

  localparam int TAGS = 2 ** TAG_BITS;
  localparam int IDS = 2 ** CORE_SNP_ID_BITS;
  localparam int WAIT_BITS = $clog2(DONE_BOUND + 2);

  typedef logic [NUM_CORES-1:0] core_mask_t;

  // Requests accepted and not yet done, by bank and tag
  typedef struct packed {
    logic         owed;
    core_snp_op_e op;
    line_addr_t   addr;
    core_mask_t   cores;
    core_mask_t   snooped;
    core_mask_t   answered;
    core_mask_t   shared;
    logic         dirty;
    poison_t      poison;
  } request_t;

  // Snoops outstanding at each core, by id
  typedef struct packed {
    logic                outstanding;
    logic [31:0]         bank;
    logic [TAG_BITS-1:0] tag;
  } snoop_t;

  request_t                 requests     [    BANKS][TAGS];
  logic     [WAIT_BITS-1:0] done_wait    [    BANKS][TAGS];
  snoop_t                   snoops       [NUM_CORES][ IDS];

  logic     [    BANKS-1:0] accepted;
  logic     [NUM_CORES-1:0] snoop_sent;
  logic     [NUM_CORES-1:0] answer_taken;

  assign accepted     = request_valid & request_ready;
  assign snoop_sent   = snoop_valid & snoop_ready;
  assign answer_taken = response_valid & response_ready;

  // Find the request each snoop belongs to
  logic [NUM_CORES-1:0] snoop_found;
  logic [NUM_CORES-1:0] snoop_named;
  int                   snoop_bank  [NUM_CORES];
  int                   snoop_tag   [NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      snoop_found[c] = 1'b0;
      snoop_named[c] = 1'b0;
      snoop_bank[c]  = 0;
      snoop_tag[c]   = 0;
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (requests[b][t].owed && requests[b][t].addr == snoop_addr[c]) begin
            snoop_found[c] = 1'b1;
            snoop_bank[c] = b;
            snoop_tag[c] = t;
            snoop_named[c] = requests[b][t].cores[c] && !requests[b][t].snooped[c] &&
                requests[b][t].op == snoop_op[c];
          end
        end
      end
    end
  end

  // Lines of the requests accepted this cycle
  logic [BANKS-1:0] line_busy;

  always_comb begin
    for (int a = 0; a < BANKS; a++) begin
      line_busy[a] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (requests[b][t].owed && requests[b][t].addr == request_addr[a]) begin
            line_busy[a] = 1'b1;
          end
        end
      end
    end
  end

  // Table entries hold distinct lines
  logic duplicate_line;

  always_comb begin
    duplicate_line = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (entry_valid[e] && entry_valid[f] && entry_addr[e] == entry_addr[f]) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  // Request the done and each answer belongs to
  request_t done_request[BANKS];
  request_t answer_request[NUM_CORES];
  snoop_t answer_snoop[NUM_CORES];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      done_request[b] = requests[b][done_tag[b]];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      answer_snoop[c]   = snoops[c][response_id[c]];
      answer_request[c] = requests[answer_snoop[c].bank][answer_snoop[c].tag];
    end
  end

  // Model update
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < TAGS; t++) begin
          requests[b][t]  <= '0;
          done_wait[b][t] <= '0;
        end
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int i = 0; i < IDS; i++) begin
          snoops[c][i] <= '0;
        end
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (requests[b][t].owed && requests[b][t].answered == requests[b][t].cores) begin
            done_wait[b][t] <= done_wait[b][t] + 1'b1;
          end else begin
            done_wait[b][t] <= '0;
          end
        end
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        if (snoop_sent[c] && snoop_found[c]) begin
          requests[snoop_bank[c]][snoop_tag[c]].snooped[c] <= 1'b1;
          snoops[c][snoop_id[c]] <= '{
              outstanding: 1'b1,
              bank: snoop_bank[c],
              tag: TAG_BITS'(snoop_tag[c])
          };
        end
        if (answer_taken[c]) begin
          snoops[c][response_id[c]].outstanding <= 1'b0;
          requests[answer_snoop[c].bank][answer_snoop[c].tag].answered[c] <= 1'b1;
          requests[answer_snoop[c].bank][answer_snoop[c].tag].shared[c] <=
              (response_state[c] == STATE_S);
          if (response_has_data[c]) begin
            requests[answer_snoop[c].bank][answer_snoop[c].tag].dirty  <= 1'b1;
            requests[answer_snoop[c].bank][answer_snoop[c].tag].poison <= response_poison[c];
          end
        end
      end

      for (int b = 0; b < BANKS; b++) begin
        if (done_valid[b]) begin
          requests[b][done_tag[b]].owed <= 1'b0;
          done_wait[b][done_tag[b]]     <= '0;
        end
        if (accepted[b]) begin
          requests[b][request_tag[b]] <= '{
              owed: 1'b1,
              op: request_op[b],
              addr: request_addr[b],
              cores: request_cores[b],
              snooped: '0,
              answered: '0,
              shared: '0,
              dirty: 1'b0,
              poison: '0
          };
        end
      end
    end
  end

  // Nothing is taken while in reset
  idle_in_reset :
  assert property (@(posedge clk) rst |-> request_ready == '0 && response_ready == '0 &&
      done_valid == '0)
  else $error("engine handshake while in reset");

  single_entry_per_line :
  assert property (@(posedge clk) disable iff (rst) !duplicate_line)
  else $error("two table entries hold one line");

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    request_tag_free :
    assert property (@(posedge clk) disable iff (rst)
        accepted[b] |-> !requests[b][request_tag[b]].owed)
    else $error("bank %0d request with tag %0d already outstanding", b, request_tag[b]);

    request_line_free :
    assert property (@(posedge clk) disable iff (rst) accepted[b] |-> !line_busy[b])
    else $error("bank %0d request accepted for a line already in progress", b);

    // Every accepted request gets exactly one done, after every named core answered
    done_for_request :
    assert property (@(posedge clk) disable iff (rst) done_valid[b] |-> done_request[b].owed)
    else $error("bank %0d done with tag %0d that is not outstanding", b, done_tag[b]);

    done_after_answers :
    assert property (@(posedge clk) disable iff (rst)
        done_valid[b] |-> done_request[b].answered == done_request[b].cores)
    else $error("bank %0d done before every named core answered", b);

    done_outcome :
    assert property (@(posedge clk) disable iff (rst)
        done_valid[b] |-> done_shared[b] == done_request[b].shared &&
        done_dirty[b] == done_request[b].dirty)
    else $error("bank %0d done disagrees with the answers", b);

    // Dirty data leaves with the poison its core sent
    done_poison_kept :
    assert property (@(posedge clk) disable iff (rst)
        done_valid[b] && done_dirty[b] |-> done_poison[b] == done_request[b].poison)
    else $error("bank %0d done with poison %b, the core sent %b", b, done_poison[b],
                done_request[b].poison);

    for (genvar t = 0; t < TAGS; t++) begin : gen_tag
      done_in_time :
      assert property (@(posedge clk) disable iff (rst) done_wait[b][t] <= WAIT_BITS'(DONE_BOUND))
      else $error("bank %0d tag %0d answered but not done within %0d cycles", b, t, DONE_BOUND);
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    snoop_to_named_core :
    assert property (@(posedge clk) disable iff (rst)
        snoop_sent[c] |-> snoop_found[c] && snoop_named[c])
    else $error("snoop to core %0d that its request does not name", c);

    snoop_id_free :
    assert property (@(posedge clk) disable iff (rst)
        snoop_sent[c] |-> !snoops[c][snoop_id[c]].outstanding)
    else $error("snoop id %0d reused at core %0d", snoop_id[c], c);

    snoop_held :
    assert property (@(posedge clk) disable iff (rst)
        snoop_valid[c] && !snoop_ready[c] |=> snoop_valid[c] && $stable(
        snoop_addr[c]
    ) && $stable(
        snoop_id[c]
    ) && $stable(
        snoop_op[c]
    ))
    else $error("snoop to core %0d withdrawn", c);

    response_for_snoop :
    assert property (@(posedge clk) disable iff (rst)
        answer_taken[c] |-> answer_snoop[c].outstanding)
    else $error("answer from core %0d with id %0d matches no snoop", c, response_id[c]);

    answer_state :
    assert property (@(posedge clk) disable iff (rst)
        answer_taken[c] |-> response_state[c] == STATE_I ||
        (response_state[c] == STATE_S && answer_request[c].op == CORE_SNP_SHARED))
    else $error("core %0d answered a snoop with state %s", c, response_state[c].name());

    single_dirty_answer :
    assert property (@(posedge clk) disable iff (rst)
        answer_taken[c] && response_has_data[c] |-> !answer_request[c].dirty)
    else $error("second core returned dirty data for one line");
  end

`ifdef SP_COVER
  logic answer_shared;
  logic answer_invalid;
  logic answer_data;
  logic inv_sent;
  logic shared_sent;
  logic empty_request;

  // Fold the core answers of this cycle
  always_comb begin
    answer_shared = 1'b0;
    answer_invalid = 1'b0;
    answer_data = 1'b0;
    inv_sent = 1'b0;
    shared_sent = 1'b0;
    empty_request = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (request_valid[b] && request_ready[b] && request_cores[b] == '0) empty_request = 1'b1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (response_valid[c] && response_ready[c]) begin
        if (response_has_data[c]) answer_data = 1'b1;
        else if (response_state[c] == STATE_S) answer_shared = 1'b1;
        else answer_invalid = 1'b1;
      end
      if (snoop_valid[c] && snoop_ready[c]) begin
        if (snoop_op[c] == CORE_SNP_INV) inv_sent = 1'b1;
        else shared_sent = 1'b1;
      end
    end
  end

  // Core answers, snoops sent and a full table
  covergroup engine_rows_cg @(posedge clk iff !rst);
    answer_state_s: coverpoint answer_shared {bins hit = {1'b1};}
    answer_state_i: coverpoint answer_invalid {bins hit = {1'b1};}
    answer_with_data: coverpoint answer_data {bins hit = {1'b1};}
    snoop_inv_sent: coverpoint inv_sent {bins hit = {1'b1};}
    snoop_shared_sent: coverpoint shared_sent {bins hit = {1'b1};}
    empty_core_set: coverpoint empty_request {bins hit = {1'b1};}
    entries_full: coverpoint &entry_valid {bins hit = {1'b1};}
  endgroup

  engine_rows_cg engine_rows = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_coherence_engine sp_coherence_engine_checker #(
    .BANKS     (BANKS),
    .ENTRIES   (ENTRIES),
    .TAG_BITS  (TAG_BITS),
    .DONE_BOUND(ENTRIES_PER_BANK + 2)
) u_sp_coherence_engine_checker (
    .clk              (clk),
    .rst              (rst),
    .request_valid    (request_valid),
    .request_ready    (request_ready),
    .request_tag      (request_tag),
    .request_op       (request_op),
    .request_addr     (request_addr),
    .request_cores    (request_cores),
    .done_valid       (done_valid),
    .done_tag         (done_tag),
    .done_shared      (done_shared),
    .done_dirty       (done_dirty),
    .done_poison      (done_poison),
    .snoop_valid      (snoop.snoop_valid),
    .snoop_ready      (snoop.snoop_ready),
    .snoop_op         (snoop.snoop_op),
    .snoop_addr       (snoop.snoop_addr),
    .snoop_id         (snoop.snoop_id),
    .response_valid   (snoop.response_valid),
    .response_ready   (snoop.response_ready),
    .response_id      (snoop.response_id),
    .response_state   (snoop.response_state),
    .response_has_data(snoop.response_has_data),
    .response_poison  (snoop.response_poison),
    .entry_valid      (entry_valid),
    .entry_addr       (entry_addr)
);
`endif
