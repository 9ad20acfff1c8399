// Cache bank input queues

module sp_bank_input
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic enable,

    sp_bank_req_if.bank req,

    // Request queue heads
    output logic      [NUM_CORES-1:0] head_valid,
    output core_req_t [NUM_CORES-1:0] head,
    input  logic      [NUM_CORES-1:0] head_pop,

    // Eviction hints, kept apart so that they never hold up requests
    output logic       [NUM_CORES-1:0] hint_valid,
    output line_addr_t [NUM_CORES-1:0] hint_addr,
    input  logic       [NUM_CORES-1:0] hint_pop,

    // Writeback data slots
    input  wb_slot_t   slot_read,
    output line_data_t slot_data,
    output poison_t    slot_poison,
    input  logic       slot_free,
    input  wb_slot_t   slot_free_index,

    output logic busy
);

  // Per-core request queues
  logic       [NUM_CORES-1:0] queue_ready;
  logic       [NUM_CORES-1:0] is_hint;
  logic       [NUM_CORES-1:0] is_writeback;
  logic       [NUM_CORES-1:0] push_request;
  logic       [NUM_CORES-1:0] push_hint;

  // Writeback data slots, given out in core order within a cycle
  logic       [ WB_SLOTS-1:0] slot_busy;
  line_data_t                 slot_store   [WB_SLOTS];
  poison_t                    slot_marks   [WB_SLOTS];
  logic       [NUM_CORES-1:0] slot_granted;
  wb_slot_t   [NUM_CORES-1:0] slot_given;

  always_comb begin
    logic [WB_SLOTS-1:0] free;
    free         = ~slot_busy;
    slot_granted = '0;
    slot_given   = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (req.valid[c] && is_writeback[c] && queue_ready[c] && (|free)) begin
        slot_granted[c] = 1'b1;
        for (int s = WB_SLOTS - 1; s >= 0; s--) begin
          if (free[s]) begin
            slot_given[c] = wb_slot_t'(s);
          end
        end
        free[slot_given[c]] = 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    core_req_t incoming;

    assign is_hint[c] = req.op[c] == CORE_EVICT_CLEAN;
    assign is_writeback[c] = req.op[c] == CORE_WB_DIRTY;

    // A writeback needs a data slot as well as a queue entry
    assign req.ready[c] = enable && !rst &&
        (is_hint[c] || (queue_ready[c] && (!is_writeback[c] || slot_granted[c])));

    assign push_request[c] = req.valid[c] && req.ready[c] && !is_hint[c];
    assign push_hint[c] = req.valid[c] && req.ready[c] && is_hint[c];

    always_comb begin
      incoming      = '0;
      incoming.core = core_id_t'(c);
      incoming.op   = req.op[c];
      incoming.txn  = req.txn[c];
      incoming.addr = req.addr[c];
      incoming.slot = slot_given[c];
    end

    // The queue's own ready flag is enough, so its count is not needed
    /* verilator lint_off PINCONNECTEMPTY */
    sp_fifo #(
        .DEPTH (INPUT_DEPTH),
        .data_t(core_req_t)
    ) u_queue (
        .clk      (clk),
        .rst      (rst),
        .in_valid (push_request[c]),
        .in_ready (queue_ready[c]),
        .in_data  (incoming),
        .out_valid(head_valid[c]),
        .out_ready(head_pop[c]),
        .out_data (head[c]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // The hint queue is kept packed from entry 0, the oldest. It drops its
    // oldest entry when full, and drops a hint for a line that the same core
    // asks for again, so the hint cannot clear the bit of the newer request.
    logic       [HINT_DEPTH-1:0] hint_entry_valid;
    line_addr_t                  hint_entry_addr  [HINT_DEPTH];
    logic       [HINT_DEPTH-1:0] hint_next_valid;
    line_addr_t                  hint_next_addr   [HINT_DEPTH];

    always_comb begin
      int kept;
      kept = 0;
      hint_next_valid = '0;
      for (int h = 0; h < HINT_DEPTH; h++) begin
        hint_next_addr[h] = hint_entry_addr[h];
      end

      // Keep entries that are neither popped nor cancelled
      for (int h = 0; h < HINT_DEPTH; h++) begin
        if (hint_entry_valid[h] && !(hint_pop[c] && (h == 0)) &&
            !(push_request[c] && (hint_entry_addr[h] == req.addr[c]))) begin
          hint_next_valid[kept] = 1'b1;
          hint_next_addr[kept]  = hint_entry_addr[h];
          kept++;
        end
      end

      // Append, shifting out the oldest when full
      if (push_hint[c]) begin
        if (kept == HINT_DEPTH) begin
          for (int h = 0; h < HINT_DEPTH - 1; h++) begin
            hint_next_addr[h] = hint_next_addr[h+1];
          end
          kept--;
        end
        hint_next_valid[kept] = 1'b1;
        hint_next_addr[kept]  = req.addr[c];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        hint_entry_valid <= '0;
      end else begin
        hint_entry_valid <= hint_next_valid;
      end
    end

    always_ff @(posedge clk) begin
      for (int h = 0; h < HINT_DEPTH; h++) begin
        hint_entry_addr[h] <= hint_next_addr[h];
      end
    end

    assign hint_valid[c] = hint_entry_valid[0];
    assign hint_addr[c]  = hint_entry_addr[0];
  end

  // Slot state and data
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_busy <= '0;
    end else begin
      logic [WB_SLOTS-1:0] next_busy;
      next_busy = slot_busy;
      if (slot_free) begin
        next_busy[slot_free_index] = 1'b0;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (push_request[c] && is_writeback[c]) begin
          next_busy[slot_given[c]] = 1'b1;
        end
      end
      slot_busy <= next_busy;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (push_request[c] && is_writeback[c]) begin
        slot_store[slot_given[c]] <= req.data[c];
        slot_marks[slot_given[c]] <= req.poison[c];
      end
    end
  end

  assign slot_data   = slot_store[slot_read];
  assign slot_poison = slot_marks[slot_read];

  always_comb begin
    busy = (|head_valid) || (|slot_busy);
    for (int c = 0; c < NUM_CORES; c++) begin
      busy = busy || hint_valid[c];
    end
  end

endmodule
