// Bank model for the coherence engine testbench

module engine_bank_model
  import sp_pkg::*;
  import engine_tb_pkg::*;
#(
    parameter int BANK = 0,
    parameter size_e SIZE = SIZE_FULL,
    parameter int MAX_OUTSTANDING = 4
) (
    input logic clk,
    input logic rst,
    sp_engine_if.bank engine
);

  localparam int BANKS = cfg_banks(SIZE);

  // Pick a free tag, starting anywhere
  function automatic int free_tag();
    int start;
    start = $urandom_range(TAGS - 1);
    for (int i = 0; i < TAGS; i++) begin
      if (!tag_busy[BANK][(start+i)%TAGS]) begin
        return (start + i) % TAGS;
      end
    end
    return -1;
  endfunction

  function automatic core_mask_t random_cores();
    int pick;
    pick = $urandom_range(99);
    if (pick < empty_percent && !cores_required) begin
      return '0;
    end else if (pick < 20) begin
      return '1;
    end else if (pick < 50) begin
      return core_mask_t'(1) << $urandom_range(NUM_CORES - 1);
    end
    return core_mask_t'($urandom_range(
        (1 << NUM_CORES) - 1
    )) | (core_mask_t'(1) << $urandom_range(
        NUM_CORES - 1
    ));
  endfunction

  // Pick a line of this bank that nothing has in flight
  function automatic void push_random();
    line_addr_t   addr;
    core_snp_op_e op;
    int           tag;
    tag = free_tag();
    if (tag < 0) begin
      return;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      addr = bank_line(BANK, $urandom_range(LINES_PER_BANK - 1), BANKS);
      if (!line_busy.exists(addr)) begin
        if (!lines.exists(addr) || $urandom_range(3) == 0) begin
          scatter_line(addr);
        end
        op = ($urandom_range(1) == 1) ? CORE_SNP_INV : CORE_SNP_SHARED;
        push_request(BANK, tag, op, addr, random_cores());
        return;
      end
    end
  endfunction

  // Drive just after the falling edge
  always @(negedge clk) begin
    #1;
    if (!rst && random_requests && bank_queue[BANK].size() == 0 && busy_tags[BANK] < MAX_OUTSTANDING &&
        $urandom_range(
            99
        ) < request_percent) begin
      push_random();
    end
    if (bank_queue[BANK].size() != 0) begin
      engine.request_valid = 1'b1;
      engine.request_tag   = TAG_BITS'(bank_queue[BANK][0].tag);
      engine.request_op    = bank_queue[BANK][0].op;
      engine.request_addr  = bank_queue[BANK][0].addr;
      engine.request_cores = bank_queue[BANK][0].cores;
    end else begin
      engine.request_valid = 1'b0;
      engine.request_tag   = '0;
      engine.request_op    = CORE_SNP_SHARED;
      engine.request_addr  = '0;
      engine.request_cores = '0;
    end
  end

  // Check readiness, then dones, then acceptance, in one place so the counts agree
  always @(posedge clk) begin
    if (rst) begin
      if (engine.request_ready) begin
        fail($sformatf("bank %0d request ready in reset", BANK));
      end
      if (engine.done_valid) begin
        fail($sformatf("bank %0d done in reset", BANK));
      end
    end else begin
      if (engine.request_ready && bank_in_table[BANK] >= ENTRIES_PER_BANK) begin
        fail($sformatf("bank %0d ready with %0d requests in the table", BANK, bank_in_table[BANK]));
      end
      if (engine.done_valid) begin
        check_done(int'(engine.done_tag));
      end
      if (engine.request_valid && engine.request_ready) begin
        accept();
      end
    end
  end

  // Open a record for the request at the head of the queue
  function automatic void accept();
    record_t  record;
    request_t request;
    request = bank_queue[BANK].pop_front();
    if (bank_of(request.addr, SIZE) != BANK) begin
      fail($sformatf("bank %0d sent line %h of another bank", BANK, request.addr));
    end
    if (line_owner.exists(request.addr)) begin
      fail($sformatf(
           "bank %0d tag %0d accepted for line %h, still in flight", BANK, request.tag, request.addr
           ));
    end
    if (bank_in_table[BANK] >= ENTRIES_PER_BANK) begin
      fail($sformatf("bank %0d accepted a request with its %0d entries full", BANK, ENTRIES_PER_BANK
           ));
    end
    record.bank              = BANK;
    record.tag               = request.tag;
    record.op                = request.op;
    record.addr              = request.addr;
    record.cores             = request.cores;
    record.snooped           = '0;
    record.answered          = '0;
    record.shared            = '0;
    record.dirty             = 1'b0;
    record.data              = '0;
    record.poison            = '0;
    record.accept_cycle      = cycle;
    record.first_snoop_cycle = -1;
    record.last_answer_cycle = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      record.snoop_cycle[c] = -1;
    end
    records[key(BANK, request.tag)] = record;
    line_owner[request.addr] = key(BANK, request.tag);
    accept_cycle_of[BANK][request.tag] = cycle;
    bank_in_table[BANK]++;
    in_table++;
    accepts++;
  endfunction

  // Check a done against the answers the cores gave
  function automatic void check_done(int tag);
    record_t record;
    if (!records.exists(key(BANK, tag))) begin
      fail($sformatf("bank %0d done for tag %0d with no request", BANK, tag));
      return;
    end
    record = records[key(BANK, tag)];
    if (record.answered != record.cores) begin
      fail($sformatf(
           "bank %0d tag %0d done with cores %b answered of %b",
           BANK,
           tag,
           record.answered,
           record.cores
           ));
    end
    if (engine.done_shared != record.shared) begin
      fail($sformatf(
           "bank %0d tag %0d shared %b, expected %b", BANK, tag, engine.done_shared, record.shared
           ));
    end
    if (engine.done_dirty != record.dirty) begin
      fail($sformatf(
           "bank %0d tag %0d dirty %0b, expected %0b", BANK, tag, engine.done_dirty, record.dirty));
    end else if (record.dirty && engine.done_data != record.data) begin
      fail($sformatf("bank %0d tag %0d dirty data differs", BANK, tag));
    end else if (record.dirty && engine.done_poison != record.poison) begin
      fail($sformatf(
           "bank %0d tag %0d poison %b, expected %b", BANK, tag, engine.done_poison, record.poison
           ));
    end

    // Latencies of requests that snooped
    if (record.first_snoop_cycle >= 0) begin
      int first;
      first = int'(record.first_snoop_cycle - record.accept_cycle);
      first_snoop_min = (first < first_snoop_min) ? first : first_snoop_min;
      first_snoop_max = (first > first_snoop_max) ? first : first_snoop_max;
    end
    if (record.last_answer_cycle >= 0) begin
      int last;
      last = int'(cycle - record.last_answer_cycle);
      done_latency_min = (last < done_latency_min) ? last : done_latency_min;
      done_latency_max = (last > done_latency_max) ? last : done_latency_max;
    end

    dones++;
    dirty_dones += int'(record.dirty);
    poison_dones += int'(record.dirty && record.poison != '0);
    shared_dones += int'(record.shared != '0);
    done_cycle[BANK][tag] = cycle;
    last_first_snoop = (record.first_snoop_cycle >= 0) ?
        int'(record.first_snoop_cycle - record.accept_cycle) : -1;
    last_done_latency = (record.last_answer_cycle >= 0) ?
        int'(cycle - record.last_answer_cycle) : int'(cycle - record.accept_cycle);
    records.delete(key(BANK, tag));
    line_owner.delete(record.addr);
    line_busy.delete(record.addr);
    bank_in_table[BANK]--;
    in_table--;
    if (tag_busy[BANK][tag]) begin
      tag_busy[BANK][tag] = 1'b0;
      busy_tags[BANK]--;
    end
  endfunction

endmodule
