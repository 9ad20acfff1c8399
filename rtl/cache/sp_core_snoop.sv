// Core port snoop slots

module sp_core_snoop
  import sp_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int CREDIT_MAX = 8,
    localparam int TXNS = CORE_MAX_OUTSTANDING
) (
    input logic clk,
    input logic rst,
    input logic active,

    // Snoops from the coherence engine
    input  logic         engine_valid,
    output logic         engine_ready,
    input  core_snp_op_e engine_op,
    input  line_addr_t   engine_addr,
    input  core_snp_id_t engine_id,

    // Answers to the coherence engine
    output logic         answer_valid,
    input  logic         answer_ready,
    output core_snp_id_t answer_id,
    output state_e       answer_state,
    output logic         answer_has_data,
    output line_data_t   answer_data,
    output poison_t      answer_poison,

    // Transaction table, for holding snoops behind unacknowledged fills
    input line_addr_t [TXNS-1:0] txn_addr,
    input logic       [TXNS-1:0] txn_ack_pending,
    input logic       [TXNS-1:0] txn_filling,
    input logic                  alloc_valid,
    input core_txn_t             alloc_txn,
    input line_addr_t            alloc_addr,

    // Snoop channel
    output logic         snp_valid,
    output core_snp_op_e snp_op,
    output core_snp_id_t snp_id,
    output line_addr_t   snp_addr,
    input  logic         snp_credit,

    // Snoop answers and data from the core
    input logic         rsp_valid,
    input core_snp_id_t rsp_id,
    input state_e       rsp_state,
    input logic         rsp_has_data,
    input logic         data_valid,
    input core_snp_id_t data_id,
    input logic         data_beat,
    input beat_data_t   data_beat_data,
    input logic         data_beat_poison
);

  localparam int CREDIT_BITS = $clog2(CREDIT_MAX + 1);

  typedef struct packed {
    core_snp_op_e op;
    core_snp_id_t id;
    line_addr_t   addr;
  } snoop_t;

  // Slot state
  logic       [      SLOTS-1:0]                     busy;
  logic       [      SLOTS-1:0]                     sent;
  logic       [      SLOTS-1:0]                     answered;
  logic       [      SLOTS-1:0]                     has_data;
  logic       [      SLOTS-1:0][BEATS_PER_LINE-1:0] beats;
  logic       [      SLOTS-1:0][          TXNS-1:0] match;
  state_e     [      SLOTS-1:0]                     answer_states;
  snoop_t                                           snoops        [SLOTS];
  line_data_t                                       lines         [SLOTS];
  poison_t                                          line_poison   [SLOTS];
  logic       [CREDIT_BITS-1:0]                     credits;

  // Allocate the lowest free slot
  logic       [      SLOTS-1:0]                     alloc;
  logic       [      SLOTS-1:0]                     free_slots;

  assign free_slots = ~busy;
  assign engine_ready = active && (|free_slots);
  assign alloc = (engine_valid && engine_ready) ? (free_slots & (~free_slots + 1'b1)) : '0;

  // Hold a snoop while its line has a fill out that is not yet acknowledged
  logic [SLOTS-1:0] blocked;
  logic [SLOTS-1:0] candidate;
  logic [SLOTS-1:0] send_slot;
  logic [SLOTS-1:0] complete;
  logic [SLOTS-1:0] answer_slot;
  logic             send;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      blocked[s]   = |(match[s] & (txn_ack_pending | txn_filling));
      candidate[s] = busy[s] && !sent[s] && !blocked[s];
      complete[s]  = busy[s] && sent[s] && answered[s] && (!has_data[s] || (&beats[s]));
    end
  end

  sp_age_matrix #(
      .N(SLOTS)
  ) u_send_age (
      .clk    (clk),
      .rst    (rst),
      .insert (alloc),
      .request(candidate),
      .oldest (send_slot)
  );

  logic [SLOTS-1:0] oldest_complete;
  logic [SLOTS-1:0] held_answer;

  sp_age_matrix #(
      .N(SLOTS)
  ) u_answer_age (
      .clk    (clk),
      .rst    (rst),
      .insert (alloc),
      .request(complete),
      .oldest (oldest_complete)
  );

  // Keep offering the same answer until the engine takes it
  assign answer_slot = (|held_answer) ? held_answer : oldest_complete;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_answer <= '0;
    end else begin
      held_answer <= (answer_valid && !answer_ready) ? answer_slot : '0;
    end
  end

  assign send = (|send_slot) && (credits != '0);

  // Slot control
  always_ff @(posedge clk) begin
    if (rst) begin
      busy     <= '0;
      sent     <= '0;
      answered <= '0;
      beats    <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc[s]) begin
          busy[s]     <= 1'b1;
          sent[s]     <= 1'b0;
          answered[s] <= 1'b0;
          beats[s]    <= '0;
        end else begin
          if (answer_valid && answer_ready && answer_slot[s]) begin
            busy[s] <= 1'b0;
          end
          if (send && send_slot[s]) begin
            sent[s] <= 1'b1;
          end
          if (rsp_valid && active && rsp_id == core_snp_id_t'(s)) begin
            answered[s] <= 1'b1;
          end
          if (data_valid && active && data_id == core_snp_id_t'(s)) begin
            beats[s][data_beat] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc[s]) begin
        snoops[s] <= '{op: engine_op, id: engine_id, addr: engine_addr};
      end
      if (rsp_valid && active && rsp_id == core_snp_id_t'(s)) begin
        answer_states[s] <= rsp_state;
        has_data[s]      <= rsp_has_data;
      end
      if (data_valid && active && data_id == core_snp_id_t'(s)) begin
        lines[s][data_beat*BEAT_BITS+:BEAT_BITS] <= data_beat_data;
        line_poison[s][data_beat] <= data_beat_poison;
      end
    end
  end

  // Match each slot against the transaction table, and keep it current as requests arrive
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc[s]) begin
        for (int t = 0; t < TXNS; t++) begin
          match[s][t] <= (txn_addr[t] == engine_addr);
        end
        if (alloc_valid) begin
          match[s][alloc_txn] <= (alloc_addr == engine_addr);
        end
      end else if (alloc_valid) begin
        match[s][alloc_txn] <= (alloc_addr == snoops[s].addr);
      end
    end
  end

  // Credits granted by the core
  always_ff @(posedge clk) begin
    if (rst || !active) begin
      credits <= '0;
    end else begin
      credits <= credits + CREDIT_BITS'(snp_credit) - CREDIT_BITS'(send);
    end
  end

  // Snoop channel
  always_ff @(posedge clk) begin
    if (rst) begin
      snp_valid <= 1'b0;
    end else begin
      snp_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (send && send_slot[s]) begin
        snp_op   <= snoops[s].op;
        snp_id   <= core_snp_id_t'(s);
        snp_addr <= snoops[s].addr;
      end
    end
  end

  // Answers
  always_comb begin
    answer_valid    = |answer_slot;
    answer_id       = '0;
    answer_state    = STATE_I;
    answer_has_data = 1'b0;
    answer_data     = '0;
    answer_poison   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (answer_slot[s]) begin
        answer_id       = snoops[s].id;
        answer_state    = answer_states[s];
        answer_has_data = has_data[s];
        answer_data     = lines[s];
        answer_poison   = line_poison[s];
      end
    end
  end

endmodule
