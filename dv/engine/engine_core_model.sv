// Core port model for the coherence engine testbench

module engine_core_model
  import sp_pkg::*;
  import engine_tb_pkg::*;
#(
    parameter int CORE = 0
) (
    input  logic         clk,
    input  logic         rst,
    input  logic         snoop_valid,
    output logic         snoop_ready,
    input  core_snp_op_e snoop_op,
    input  line_addr_t   snoop_addr,
    input  core_snp_id_t snoop_id,
    output logic         response_valid,
    input  logic         response_ready,
    output core_snp_id_t response_id,
    output state_e       response_state,
    output logic         response_has_data,
    output line_data_t   response_data,
    output poison_t      response_poison
);

  // A snoop held at the port until its answer is taken
  typedef struct {
    core_snp_id_t id;
    int           owner;
    state_e       state;
    bit           has_data;
    line_data_t   data;
    poison_t      poison;
    longint       due;
  } slot_t;

  slot_t slots[$];
  int    offered;

  function automatic void clear();
    slots.delete();
    offered = -1;
  endfunction

  initial begin
    clear();
  end

  // Answer from this core's copy of the line, and leave the copy as the answer says
  function automatic void receive();
    slot_t   slot;
    record_t record;
    state_e  held;
    int      owner;

    for (int s = 0; s < slots.size(); s++) begin
      if (slots[s].id == snoop_id) begin
        fail($sformatf("core %0d snoop id %0d reused while outstanding", CORE, snoop_id));
      end
    end
    if (!line_owner.exists(snoop_addr)) begin
      fail($sformatf("core %0d snooped for line %h with no request in flight", CORE, snoop_addr));
      owner = -1;
    end else begin
      owner  = line_owner[snoop_addr];
      record = records[owner];
      if (!record.cores[CORE]) begin
        fail($sformatf(
             "core %0d snooped for line %h, not named by bank %0d tag %0d",
             CORE,
             snoop_addr,
             record.bank,
             record.tag
             ));
      end
      if (record.snooped[CORE]) begin
        fail($sformatf("core %0d snooped twice for line %h", CORE, snoop_addr));
      end
      if (record.op != snoop_op) begin
        fail($sformatf(
             "core %0d snoop op %s for a %s request", CORE, snoop_op.name(), record.op.name()));
      end
      record.snooped[CORE] = 1'b1;
      record.snoop_cycle[CORE] = cycle;
      if (record.first_snoop_cycle < 0) begin
        record.first_snoop_cycle = cycle;
      end
      records[owner] = record;
    end

    if (!lines.exists(snoop_addr)) begin
      scatter_line(snoop_addr);
    end
    held          = lines[snoop_addr].state[CORE];
    slot.id       = snoop_id;
    slot.owner    = owner;
    slot.has_data = (held == STATE_M);
    slot.data     = slot.has_data ? lines[snoop_addr].data : '0;
    slot.poison   = slot.has_data ? lines[snoop_addr].poison : '0;
    if (held == STATE_I || snoop_op == CORE_SNP_INV) begin
      slot.state = STATE_I;
    end else begin
      slot.state = ($urandom_range(1) == 1) ? STATE_S : STATE_I;
    end
    lines[snoop_addr].state[CORE] = slot.state;
    if (CORE == slow_core) begin
      slot.due = cycle + longint'(slow_delay);
    end else begin
      slot.due = cycle + longint'($urandom_range(delay_max, delay_min));
    end
    slots.push_back(slot);
    snoop_history[CORE].push_back(cycle);
    snoops_sent++;
  endfunction

  // Record an answer the engine took
  function automatic void answer_taken();
    slot_t   slot;
    record_t record;
    slot = slots[offered];
    slots.delete(offered);
    offered = -1;
    answers_taken++;
    answer_cycle[CORE] = cycle;
    if (slot.owner < 0 || !records.exists(slot.owner)) begin
      return;
    end
    record                   = records[slot.owner];
    record.answered[CORE]    = 1'b1;
    record.shared[CORE]      = (slot.state == STATE_S);
    record.last_answer_cycle = cycle;
    if (slot.has_data) begin
      if (record.dirty) begin
        fail($sformatf("two cores hold line %h dirty in the model", record.addr));
      end
      record.dirty  = 1'b1;
      record.data   = slot.data;
      record.poison = slot.poison;
    end
    records[slot.owner] = record;
  endfunction

  // Drive just after the falling edge
  always @(negedge clk) begin
    #1;
    snoop_ready = !rst && (slots.size() < PORT_SLOTS) && ($urandom_range(99) < ready_percent);

    // Keep offering one answer until it is taken, then pick any that is due
    if (offered < 0 && !rst && !answer_hold) begin
      int due[$];
      due.delete();
      for (int s = 0; s < slots.size(); s++) begin
        if (slots[s].due <= cycle) begin
          due.push_back(s);
        end
      end
      if (due.size() != 0) begin
        offered = due[$urandom_range(due.size()-1)];
      end
    end
    if (offered >= 0) begin
      response_valid    = 1'b1;
      response_id       = slots[offered].id;
      response_state    = slots[offered].state;
      response_has_data = slots[offered].has_data;
      response_data     = slots[offered].data;
      response_poison   = slots[offered].poison;
    end else begin
      response_valid    = 1'b0;
      response_id       = '0;
      response_state    = STATE_I;
      response_has_data = 1'b0;
      response_data     = '0;
      response_poison   = '0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      if (response_ready) begin
        fail($sformatf("core %0d answer ready in reset", CORE));
      end
      clear();
    end else begin
      if (snoop_valid && snoop_ready) begin
        receive();
      end
      if (response_valid && response_ready) begin
        answer_taken();
      end
    end
  end

endmodule
