// Writeback slots

module sp_home_wb_slots
  import sp_pkg::*;
  import sp_home_pkg::*;
#(
    parameter int SLOTS = 8
) (
    input logic clk,
    input logic rst,

    // Writeback taken into a slot
    input  logic       alloc_valid,
    input  line_addr_t alloc_addr,
    input  node_id_t   alloc_node,
    input  line_data_t alloc_data,
    input  poison_t    alloc_poison,
    output logic       free_valid,

    // Line matches
    input  line_addr_t match_addr,
    output logic       match_busy,
    input  logic       candidate_load,
    input  line_addr_t first_candidate,
    input  line_addr_t second_candidate,
    input  logic       use_second,
    output logic       candidate_busy,
    input  line_addr_t wb_addr,
    output logic       wb_hit,

    // Filter update through the pipeline
    output logic        op_valid,
    output slot_index_t op_index,
    output line_addr_t  op_addr,
    output node_id_t    op_node,
    input  logic        op_take,
    input  logic        done_valid,
    input  slot_index_t done_index,
    input  logic        done_write,

    // Memory write
    output logic        write_valid,
    output line_addr_t  write_addr,
    output line_data_t  write_data,
    output poison_t     write_poison,
    output slot_index_t write_index,
    input  logic        write_take,
    input  logic        write_done,
    input  slot_index_t write_done_index,

    output logic busy
);

  wb_slot_t    [SLOTS-1:0] slots;
  line_data_t  [SLOTS-1:0] lines;
  logic        [SLOTS-1:0] want_op;
  logic        [SLOTS-1:0] want_write;
  logic        [SLOTS-1:0] op_grant;
  logic        [SLOTS-1:0] write_grant;
  slot_index_t             free_index;
  logic        [SLOTS-1:0] first_held;
  logic        [SLOTS-1:0] second_held;
  logic        [SLOTS-1:0] first_held_next;
  logic        [SLOTS-1:0] second_held_next;
  logic        [SLOTS-1:0] candidate_busy_each;
  logic        [SLOTS-1:0] take;

  for (genvar i = 0; i < SLOTS; i++) begin : gen_slot
    assign take[i] = alloc_valid && (free_index == SLOT_BITS'(i));
    assign want_op[i] = slots[i].valid && !slots[i].op_sent;
    assign want_write[i] = slots[i].valid && slots[i].decided && slots[i].write &&
        !slots[i].write_loaded;

    always_ff @(posedge clk) begin
      if (rst) begin
        slots[i] <= '0;
      end else begin
        if (take[i]) begin
          slots[i].valid <= 1'b1;
          slots[i].addr <= alloc_addr;
          slots[i].node <= alloc_node;
          slots[i].poison <= alloc_poison;
          slots[i].op_sent <= 1'b0;
          slots[i].decided <= 1'b0;
          slots[i].write <= 1'b0;
          slots[i].write_loaded <= 1'b0;
        end
        if (op_take && op_grant[i]) begin
          slots[i].op_sent <= 1'b1;
        end
        if (done_valid && done_index == SLOT_BITS'(i)) begin
          slots[i].decided <= 1'b1;
          slots[i].write   <= done_write;
          if (!done_write) begin
            slots[i].valid <= 1'b0;
          end
        end
        if (write_take && write_grant[i]) begin
          slots[i].write_loaded <= 1'b1;
        end
        if (write_done && write_done_index == SLOT_BITS'(i)) begin
          slots[i].valid <= 1'b0;
        end
      end
    end

    // Data has no reset and is written with the writeback
    always_ff @(posedge clk) begin
      if (take[i]) begin
        lines[i] <= alloc_data;
      end
    end
  end

  // Any slot in use
  always_comb begin
    busy = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      busy = busy || slots[i].valid;
    end
  end

  // First free slot
  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slots[i].valid) begin
        free_valid = 1'b1;
        free_index = SLOT_BITS'(i);
      end
    end
  end

  // Line matches
  always_comb begin
    match_busy = 1'b0;
    wb_hit = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slots[i].valid && slots[i].addr == match_addr) begin
        match_busy = 1'b1;
      end
      if (take[i]) begin
        first_held_next[i]  = alloc_addr == first_candidate;
        second_held_next[i] = alloc_addr == second_candidate;
      end else begin
        first_held_next[i]  = slots[i].valid && slots[i].addr == first_candidate;
        second_held_next[i] = slots[i].valid && slots[i].addr == second_candidate;
      end
      if (slots[i].valid && slots[i].addr == wb_addr) begin
        wb_hit = 1'b1;
      end
    end
  end

  // Match the candidates a stage early, with the slot taken in that cycle. A slot freed before the
  // decision is masked by its valid bit there.
  always_ff @(posedge clk) begin
    if (candidate_load) begin
      first_held  <= first_held_next;
      second_held <= second_held_next;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      candidate_busy_each[i] = slots[i].valid && (use_second ? second_held[i] : first_held[i]);
    end
  end

  assign candidate_busy = |candidate_busy_each;

  // Filter updates in slot order
  sp_rr_arb #(
      .N(SLOTS)
  ) u_op_arb (
      .clk    (clk),
      .rst    (rst),
      .request(want_op),
      .accept (op_take),
      .grant  (op_grant)
  );

  always_comb begin
    op_valid = |want_op;
    op_index = '0;
    op_addr  = '0;
    op_node  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (op_grant[i]) begin
        op_index = SLOT_BITS'(i);
        op_addr  = slots[i].addr;
        op_node  = slots[i].node;
      end
    end
  end

  // Memory writes
  sp_rr_arb #(
      .N(SLOTS)
  ) u_write_arb (
      .clk    (clk),
      .rst    (rst),
      .request(want_write),
      .accept (write_take),
      .grant  (write_grant)
  );

  always_comb begin
    write_valid  = |want_write;
    write_addr   = '0;
    write_data   = '0;
    write_poison = '0;
    write_index  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (write_grant[i]) begin
        write_index  = SLOT_BITS'(i);
        write_addr   = slots[i].addr;
        write_data   = lines[i];
        write_poison = slots[i].poison;
      end
    end
  end

endmodule
