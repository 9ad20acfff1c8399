// Clean-victim address queue for one home

module sp_victim_queue
  import sp_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int INSERTS = 8
) (
    input logic clk,
    input logic rst,

    // Addresses entering, lowest index first
    input logic       [INSERTS-1:0] insert_valid,
    input line_addr_t [INSERTS-1:0] insert_addr,

    // Request being stamped: its own line is dropped, the oldest others are taken
    input  logic                   request_valid,
    input  line_addr_t             request_addr,
    input  logic       [      1:0] take_count,
    output victim_t    [      1:0] candidate,
    output logic       [DEPTH-1:0] slot_valid
);

  localparam int COUNT_BITS = $clog2(DEPTH + INSERTS + 1);

  typedef logic [COUNT_BITS-1:0] count_t;

  // Slot 0 holds the oldest address, and the valid slots are always a prefix
  line_addr_t [DEPTH-1:0] slot_addr;

  // Drop the requested line from the slots and the inserts
  logic [DEPTH-1:0] eligible;
  logic [INSERTS-1:0] insert_kept;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      eligible[i] = slot_valid[i] && !(request_valid && slot_addr[i] == request_addr);
    end
    for (int j = 0; j < INSERTS; j++) begin
      insert_kept[j] = insert_valid[j] && !(request_valid && insert_addr[j] == request_addr);
    end
  end

  // Rank the eligible slots, oldest first
  count_t [DEPTH-1:0] eligible_rank;

  always_comb begin
    count_t rank;
    rank = '0;
    for (int i = 0; i < DEPTH; i++) begin
      eligible_rank[i] = rank;
      rank = rank + count_t'(eligible[i]);
    end
  end

  // Offer the two oldest eligible addresses
  always_comb begin
    candidate = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int c = 0; c < 2; c++) begin
        if (eligible[i] && eligible_rank[i] == count_t'(c)) begin
          candidate[c].valid = 1'b1;
          candidate[c].addr  = slot_addr[i];
        end
      end
    end
  end

  // Place survivors and then inserts, keeping the newest DEPTH of them
  logic   [  DEPTH-1:0] keep;
  count_t [  DEPTH-1:0] keep_position;
  count_t [INSERTS-1:0] insert_position;
  count_t               total;
  count_t               excess;

  always_comb begin
    count_t position;
    position = '0;
    for (int i = 0; i < DEPTH; i++) begin
      keep[i] = eligible[i] && (eligible_rank[i] >= count_t'(take_count));
      keep_position[i] = position;
      position = position + count_t'(keep[i]);
    end
    for (int j = 0; j < INSERTS; j++) begin
      insert_position[j] = position;
      position = position + count_t'(insert_kept[j]);
    end
    total  = position;
    excess = (total > count_t'(DEPTH)) ? total - count_t'(DEPTH) : '0;
  end

  // Select the source of each slot
  logic       [DEPTH-1:0] next_valid;
  line_addr_t [DEPTH-1:0] next_addr;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      next_valid[k] = 1'b0;
      next_addr[k]  = slot_addr[k];
      for (int i = 0; i < DEPTH; i++) begin
        if (keep[i] && keep_position[i] == excess + count_t'(k)) begin
          next_valid[k] = 1'b1;
          next_addr[k]  = slot_addr[i];
        end
      end
      for (int j = 0; j < INSERTS; j++) begin
        if (insert_kept[j] && insert_position[j] == excess + count_t'(k)) begin
          next_valid[k] = 1'b1;
          next_addr[k]  = insert_addr[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_addr <= next_addr;
  end

endmodule
