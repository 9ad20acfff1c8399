// Cache bank conflict queue

module sp_bank_conflict_queue
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,

    // New waiter from the decide stage
    input logic           insert_valid,
    input core_req_t      insert_req,
    input wait_e          insert_wait,
    input tracker_index_t insert_tracker,
    input logic           insert_woken,
    input cq_mask_t       insert_same_line,

    // Outcome of a replay
    input logic           update_valid,
    input cq_index_t      update_index,
    input logic           update_free,
    input wait_e          update_wait,
    input tracker_index_t update_tracker,
    input logic           update_woken,

    // Replay issue from arbitration
    input  cq_mask_t  select_eligible,
    output cq_mask_t  select_oldest,
    input  logic      issue_valid,
    input  cq_index_t issue_index,

    // Wake events
    input tracker_mask_t                  tracker_complete,
    input logic                           snoop_complete,
    input logic                           wb_done_valid,
    input line_addr_t                     wb_done_addr,
    input logic          [WAY_GROUPS-1:0] group_enable,

    // Entries
    output cq_mask_t                    entry_valid,
    output core_req_t [ CQ_ENTRIES-1:0] entry_req,
    output cq_mask_t                    entry_ready,
    output logic      [CQ_INDEX_BITS:0] free_count
);

  typedef enum logic [1:0] {
    ENTRY_WAIT  = 2'd0,
    ENTRY_WOKEN = 2'd1,
    ENTRY_PIPE  = 2'd2
  } entry_state_e;

  entry_state_e   [CQ_ENTRIES-1:0] entry_state;
  wait_e          [CQ_ENTRIES-1:0] entry_wait;
  tracker_index_t [CQ_ENTRIES-1:0] entry_tracker;
  cq_mask_t       [CQ_ENTRIES-1:0] entry_older;

  cq_mask_t                        insert_onehot;
  cq_mask_t                        freeing;
  cq_index_t                       free_index;

  // Lowest free entry takes the insert
  always_comb begin
    free_index = '0;
    free_count = '0;
    for (int e = CQ_ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        free_index = cq_index_t'(e);
      end
    end
    for (int e = 0; e < CQ_ENTRIES; e++) begin
      free_count = free_count + {{CQ_INDEX_BITS{1'b0}}, !entry_valid[e]};
    end
  end

  assign insert_onehot = insert_valid ? (cq_mask_t'(1) << free_index) : '0;
  assign freeing       = (update_valid && update_free) ? (cq_mask_t'(1) << update_index) : '0;

  // An entry replays once woken and no older entry for its line remains
  for (genvar e = 0; e < CQ_ENTRIES; e++) begin : gen_ready
    assign entry_ready[e] = entry_valid[e] && (entry_state[e] == ENTRY_WOKEN) &&
        (entry_older[e] == '0);
  end

  sp_age_matrix #(
      .N(CQ_ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst    (rst),
      .insert (insert_onehot),
      .request(select_eligible),
      .oldest (select_oldest)
  );

  // A miss that found no open way waits as WAIT_ANY until a group opens. The opening wakes it from
  // flops a cycle late, which is safe because the compare stage read the same enables a cycle
  // before the decide stage queued the miss.
  logic [WAY_GROUPS-1:0] group_enable_q;
  logic                  group_opened;

  always_ff @(posedge clk) begin
    if (rst) begin
      group_enable_q <= '0;
      group_opened   <= 1'b0;
    end else begin
      group_enable_q <= group_enable;
      group_opened   <= |(group_enable & ~group_enable_q);
    end
  end

  // Wake test for one waiting entry
  function automatic logic woken_by_event(wait_e wait_kind, tracker_index_t tracker,
                                          line_addr_t addr);
    case (wait_kind)
      WAIT_TRACKER: return tracker_complete[tracker];
      WAIT_ANY:     return (|tracker_complete) || snoop_complete || group_opened;
      WAIT_WB:      return wb_done_valid && (wb_done_addr == addr);
      default:      return 1'b1;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
      entry_state <= '{default: ENTRY_WAIT};
      entry_wait    <= '{default: WAIT_NONE};
      entry_tracker <= '0;
      entry_older   <= '0;
    end else begin
      for (int e = 0; e < CQ_ENTRIES; e++) begin
        // Older entries leaving release the ones behind them
        entry_older[e] <= entry_older[e] & ~freeing;

        if (insert_onehot[e]) begin
          entry_valid[e] <= 1'b1;
          entry_state[e] <= (insert_woken || woken_by_event(
              insert_wait, insert_tracker, insert_req.addr
          )) ? ENTRY_WOKEN : ENTRY_WAIT;
          entry_wait[e] <= insert_wait;
          entry_tracker[e] <= insert_tracker;
          entry_older[e] <= insert_same_line & entry_valid & ~freeing;
        end else if (update_valid && (update_index == cq_index_t'(e))) begin
          if (update_free) begin
            entry_valid[e] <= 1'b0;
            entry_state[e] <= ENTRY_WAIT;
            entry_wait[e]  <= WAIT_NONE;
          end else begin
            entry_state[e] <= (update_woken || woken_by_event(
                update_wait, update_tracker, entry_req[e].addr
            )) ? ENTRY_WOKEN : ENTRY_WAIT;
            entry_wait[e] <= update_wait;
            entry_tracker[e] <= update_tracker;
          end
        end else if (issue_valid && (issue_index == cq_index_t'(e))) begin
          entry_state[e] <= ENTRY_PIPE;
        end else if (entry_valid[e] && (entry_state[e] == ENTRY_WAIT) && woken_by_event(
                entry_wait[e], entry_tracker[e], entry_req[e].addr
            )) begin
          entry_state[e] <= ENTRY_WOKEN;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < CQ_ENTRIES; e++) begin
      if (insert_onehot[e]) begin
        entry_req[e] <= insert_req;
      end
    end
  end

endmodule
