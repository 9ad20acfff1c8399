// Writeback window over unanswered requests

module sp_wb_window
  import sp_pkg::*;
#(
    parameter int TRACKERS = 64
) (
    input logic clk,
    input logic rst,

    // Request stamped with a writeback count
    input logic      stamp_valid,
    input txn_t      stamp_txn,
    input node_id_t  stamp_home,
    input wb_count_t stamp_count,

    // Data, GrantE, Retry or Comp received for a request
    input logic answer_valid,
    input txn_t answer_txn,

    // Writebacks numbered so far per home
    input  wb_count_t [NUM_NODES-1:0] wb_sent,
    output logic      [NUM_NODES-1:0] wb_blocked
);

  // The block is registered and so looks one cycle ahead: a home whose counter
  // is 126 ahead of an unanswered request may still take one more WB in the
  // cycle the block is formed, which puts that WB 127 ahead, never 128.
  localparam wb_count_t BLOCK_DISTANCE = wb_count_t'((1 << (WB_COUNT_BITS - 1)) - 2);

  logic      [TRACKERS-1:0] pending;
  node_id_t                 pending_home [TRACKERS];
  wb_count_t                pending_count[TRACKERS];

  // Track each request until its answer
  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (stamp_valid && stamp_txn == txn_t'(t)) begin
          pending[t] <= 1'b1;
        end else if (answer_valid && answer_txn == txn_t'(t)) begin
          pending[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (stamp_valid && stamp_txn == txn_t'(t)) begin
        pending_home[t]  <= stamp_home;
        pending_count[t] <= stamp_count;
      end
    end
  end

  // Block a home's WBs at the window limit
  logic [TRACKERS-1:0] at_limit;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      wb_count_t distance;
      distance = wb_sent[pending_home[t]] - pending_count[t];
      at_limit[t] = pending[t] && (distance >= BLOCK_DISTANCE);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_blocked <= '0;
    end else begin
      for (int h = 0; h < NUM_NODES; h++) begin
        logic blocked;
        blocked = 1'b0;
        for (int t = 0; t < TRACKERS; t++) begin
          if (at_limit[t] && pending_home[t] == node_id_t'(h)) begin
            blocked = 1'b1;
          end
        end
        wb_blocked[h] <= blocked;
      end
    end
  end

endmodule
