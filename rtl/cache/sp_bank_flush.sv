// Cache bank flush walker

module sp_bank_flush
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter int    BANK = 0
) (
    input logic clk,
    input logic rst,
    input logic enable,

    // Power manager
    input  logic [WAY_GROUPS-1:0] group_enable,
    input  logic                  flush_req,
    input  logic [WAY_GROUPS-1:0] flush_groups,
    input  logic [WAY_GROUPS-1:0] group_sleep,
    output logic                  flush_busy,
    output logic                  wake,

    // Ways whose tag failed, from lookups, snoops and walker passes
    input logic      fail_valid,
    input way_mask_t fail_ways,
    input set_t      fail_set,

    // Passes in the tag pipeline
    output logic       pass_request,
    output line_addr_t pass_addr,
    output logic       pass_clear,
    input  logic       pass_issue,
    input  logic       visit_valid,
    input  logic       visit_done,
    input  logic       victim_busy,

    // Ways walked, out of service and closed to allocation
    output way_mask_t            walk_ways,
    output way_mask_t            disabled_ways,
    output way_mask_t            failed_ways,
    output logic      [WAYS-1:0] noted_valid,
    output set_t      [WAYS-1:0] noted_set
);

  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam set_t LAST_SET = set_t'(cfg_sets(SIZE) - 1);
  localparam int FLIGHT_BITS = 2;

  function automatic way_mask_t group_ways(logic [WAY_GROUPS-1:0] groups);
    way_mask_t mask;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      mask[g*WAY_GROUP_WAYS+:WAY_GROUP_WAYS] = {WAY_GROUP_WAYS{groups[g]}};
    end
    return mask;
  endfunction

  function automatic logic [WAY_GROUPS-1:0] whole_groups(way_mask_t mask);
    logic [WAY_GROUPS-1:0] groups;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      groups[g] = &mask[g*WAY_GROUP_WAYS+:WAY_GROUP_WAYS];
    end
    return groups;
  endfunction

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_SWEEP = 2'd1,
    WALK_DRAIN = 2'd2,
    WALK_END   = 2'd3
  } walk_state_e;

  walk_state_e                   state;
  logic                          clearing;
  way_mask_t                     ways;
  set_t                          next_set;
  logic                          issued_all;
  logic                          sweep_again;
  logic        [FLIGHT_BITS-1:0] in_flight;
  way_mask_t                     queued_ways;
  logic        [ WAY_GROUPS-1:0] queued_clear;
  logic        [ WAY_GROUPS-1:0] group_off;
  way_mask_t                     dead_ways;
  logic        [ WAY_GROUPS-1:0] sleep_seen;

  // Groups to clear: flushed, awake, and woken or opened again
  logic        [ WAY_GROUPS-1:0] clear_wanted;
  logic        [ WAY_GROUPS-1:0] clear_active;

  assign clear_active = (state != WALK_IDLE) && clearing ? whole_groups(ways) : '0;
  assign clear_wanted = group_off & ~group_sleep & (sleep_seen | group_enable) & ~clear_active;

  // New ways to walk
  way_mask_t new_ways;

  assign new_ways = (flush_req ? group_ways(
      flush_groups
  ) : '0) | (fail_valid ? (fail_ways & ~failed_ways & ~dead_ways) : '0);

  // Sweep bookkeeping
  logic sweep_end;
  logic last_pass;

  assign last_pass = pass_issue && (next_set == LAST_SET);
  assign sweep_end = (state == WALK_SWEEP) && issued_all && (in_flight == '0);

  // First report of a way, and the ways whose every set a reporting sweep has visited
  way_mask_t first_fails;
  way_mask_t swept_ways;

  assign first_fails = fail_valid ? (fail_ways & ~failed_ways) : '0;
  assign swept_ways  = (sweep_end && !clearing) ? ways : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      state        <= WALK_IDLE;
      clearing     <= 1'b0;
      ways         <= '0;
      next_set     <= '0;
      issued_all   <= 1'b0;
      sweep_again  <= 1'b0;
      in_flight    <= '0;
      queued_ways  <= '0;
      queued_clear <= '0;
      group_off    <= '0;
      dead_ways    <= '0;
      failed_ways  <= '0;
      noted_valid  <= '0;
      sleep_seen   <= '0;
    end else begin
      sleep_seen <= group_sleep;
      queued_ways <= queued_ways | new_ways;
      queued_clear <= queued_clear | clear_wanted;

      // Record the failed ways. A sweep reports every failed word of a way except the noted one,
      // so after a whole sweep the way reports nothing more.
      failed_ways <= failed_ways | first_fails;
      noted_valid <= (noted_valid & ~swept_ways) | first_fails;

      // Count passes between issue and decide
      in_flight <= in_flight + FLIGHT_BITS'(pass_issue) - FLIGHT_BITS'(visit_valid);
      if (visit_valid && !visit_done) begin
        sweep_again <= 1'b1;
      end
      if (pass_issue) begin
        next_set <= next_set + 1'b1;
      end
      if (last_pass) begin
        issued_all <= 1'b1;
      end

      case (state)
        WALK_IDLE: begin
          // Start the clears of woken groups ahead of flushes
          if (enable && (queued_clear != '0)) begin
            state        <= WALK_SWEEP;
            clearing     <= 1'b1;
            ways         <= group_ways(queued_clear);
            queued_clear <= clear_wanted & ~queued_clear;
            next_set     <= '0;
            issued_all   <= 1'b0;
            sweep_again  <= 1'b0;
          end else if (enable && (queued_ways != '0)) begin
            state       <= WALK_SWEEP;
            clearing    <= 1'b0;
            ways        <= queued_ways;
            queued_ways <= new_ways;
            next_set    <= '0;
            issued_all  <= 1'b0;
            sweep_again <= 1'b0;
          end
        end

        WALK_SWEEP: begin
          // Sweep again while a set was left unfinished
          if (sweep_end) begin
            next_set    <= '0;
            issued_all  <= 1'b0;
            sweep_again <= 1'b0;
            if (!sweep_again) begin
              state <= WALK_DRAIN;
            end
          end
        end

        WALK_DRAIN: begin
          // Wait until the last writebacks have reached the buffer
          if (!victim_busy) begin
            state <= WALK_END;
          end
        end

        default: begin
          state <= WALK_IDLE;
          if (clearing) begin
            group_off <= group_off & ~whole_groups(ways);
          end else begin
            group_off <= group_off | whole_groups(ways);
            dead_ways <= dead_ways | (ways & failed_ways);
          end
        end
      endcase
    end
  end

  // Note the set of the first report of each way, which counted every way that failed with it
  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (first_fails[w]) begin
        noted_set[w] <= fail_set;
      end
    end
  end

  // Pass of the next set
  always_comb begin
    pass_addr                      = '0;
    pass_addr[BANK_BITS+:SET_BITS] = next_set[SET_BITS-1:0];
    pass_addr[BANK_BITS-1:0]       = BANK_BITS'(BANK);
  end

  assign pass_request  = (state == WALK_SWEEP) && !issued_all;
  assign pass_clear    = clearing;
  assign walk_ways     = (state == WALK_IDLE) ? '0 : ways;
  assign disabled_ways = dead_ways | group_ways(group_off);

  assign flush_busy    = (state != WALK_IDLE) || (queued_ways != '0) || (queued_clear != '0);
  assign wake          = flush_req || (group_sleep != sleep_seen) || (clear_wanted != '0);

endmodule
