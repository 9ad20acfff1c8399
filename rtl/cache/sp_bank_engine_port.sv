// Cache bank port to the coherence engine

module sp_bank_engine_port
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,

    input tracker_t   [TRACKERS_PER_BANK-1:0] trackers,
    input core_mask_t                         fills_clear,

    // Core snoop of a snoop from a home
    input  logic         snoop_request,
    input  core_snp_op_e snoop_op,
    input  line_addr_t   snoop_addr,
    input  core_mask_t   snoop_cores,
    output logic         snoop_sent,
    output logic         snoop_done,

    sp_engine_if.bank engine,

    // Request events to the trackers
    output tracker_mask_t engine_sent,
    output tracker_mask_t victim_sent,
    output core_mask_t    engine_hold,

    // Done events to the trackers
    output tracker_mask_t engine_done,
    output core_mask_t    engine_shared,
    output logic          engine_dirty,
    output tracker_mask_t victim_done,
    output logic          victim_dirty,

    // Dirty data of a request snoop, written by the install pass
    output line_data_t done_data,
    output poison_t    done_poison,
    input  logic       done_consume,

    // Dirty victim data into the victim register
    input  logic       victim_free,
    output logic       victim_load_valid,
    output line_addr_t victim_load_addr,
    output line_data_t victim_load_data,
    output poison_t    victim_load_poison,

    // Writeback buffer entry for dirty data of a victim that held none
    input  logic       wb_allow,
    output logic       wb_reserve,
    output logic       wb_wanted,

    output logic busy
);

  localparam int CANDIDATES = 2 * TRACKERS_PER_BANK + 1;
  localparam int SNOOP_CANDIDATE = 2 * TRACKERS_PER_BANK;
  localparam int OUTSTANDING_BITS = $clog2(DONE_DEPTH + 1);

  typedef logic [ENGINE_TAG_BITS-1:0] engine_tag_t;

  typedef struct packed {
    engine_tag_t tag;
    core_mask_t  shared;
    logic        dirty;
    line_data_t  data;
    poison_t     poison;
  } done_t;

  // Request register
  logic                                request_valid;
  logic                                request_armed;
  engine_tag_t                         request_tag;
  core_snp_op_e                        request_op;
  line_addr_t                          request_addr;
  core_mask_t                          request_cores;
  logic         [OUTSTANDING_BITS-1:0] outstanding;
  logic                                request_fire;
  logic                                request_clear;
  logic                                request_load;
  logic                                done_pop;

  // Candidates: request snoops, then victims, then the home snoop
  logic         [      CANDIDATES-1:0] candidates;
  logic         [      CANDIDATES-1:0] candidate_grant;
  engine_tag_t                         pick;

  always_comb begin
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      candidates[t] = trackers[t].busy && (trackers[t].engine == ENGINE_SEND);
      candidates[TRACKERS_PER_BANK+t] = trackers[t].busy && (trackers[t].victim == VICTIM_SNOOP) &&
          !trackers[t].wb_wait;
    end
    candidates[SNOOP_CANDIDATE] = snoop_request;
  end

  // Every done must find room, so requests stop at the depth of the done queue
  assign request_load = !request_valid && (|candidates) &&
      (outstanding < OUTSTANDING_BITS'(DONE_DEPTH));

  sp_rr_arb #(
      .N(CANDIDATES)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(candidates),
      .accept (request_load),
      .grant  (candidate_grant)
  );

  always_comb begin
    pick = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (candidate_grant[i]) begin
        pick = engine_tag_t'(i);
      end
    end
    engine_sent = '0;
    victim_sent = '0;
    snoop_sent  = 1'b0;
    if (request_load) begin
      engine_sent = candidate_grant[TRACKERS_PER_BANK-1:0];
      victim_sent = candidate_grant[SNOOP_CANDIDATE-1:TRACKERS_PER_BANK];
      snoop_sent  = candidate_grant[SNOOP_CANDIDATE];
    end
  end

  // A snoop waits until the named cores have acknowledged every hit fill of
  // this bank, so that it cannot overtake a fill of its line. Requests of
  // those cores are held back meanwhile, so the wait ends.
  assign request_clear = request_valid && ((request_cores & ~fills_clear) == '0);
  assign request_fire  = engine.request_valid && engine.request_ready;
  assign engine_hold   = (request_valid && !request_armed && !request_clear) ? request_cores : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid <= 1'b0;
      request_armed <= 1'b0;
      outstanding   <= '0;
    end else begin
      if (request_load) begin
        request_valid <= 1'b1;
        request_armed <= 1'b0;
      end else if (request_fire) begin
        request_valid <= 1'b0;
        request_armed <= 1'b0;
      end else if (request_clear) begin
        request_armed <= 1'b1;
      end
      if (request_load && !done_pop) begin
        outstanding <= outstanding + 1'b1;
      end else if (done_pop && !request_load) begin
        outstanding <= outstanding - 1'b1;
      end
    end
  end

  // Only the snoop fields of the tracker are read
  /* verilator lint_off UNUSEDSIGNAL */
  tracker_t selected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     victim;
  logic     home_snoop;

  assign selected   = trackers[pick[TRACKER_BITS-1:0]];
  assign victim     = pick[ENGINE_VICTIM_BIT];
  assign home_snoop = pick[ENGINE_SNOOP_BIT];

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_tag <= pick;
      if (home_snoop) begin
        request_op    <= snoop_op;
        request_addr  <= snoop_addr;
        request_cores <= snoop_cores;
      end else begin
        request_op    <= victim ? CORE_SNP_INV : selected.engine_op;
        request_addr  <= victim ? selected.victim_addr : selected.addr;
        request_cores <= victim ? selected.victim_cores : selected.engine_cores;
      end
    end
  end

  assign engine.request_valid = request_valid && (request_armed || request_clear);
  assign engine.request_tag   = request_tag;
  assign engine.request_op    = request_op;
  assign engine.request_addr  = request_addr;
  assign engine.request_cores = request_cores;

  // Done queue. The engine has no backpressure, so its room is reserved by
  // the outstanding limit above.
  done_t done_in;
  done_t done_head;
  logic  done_valid;
  logic  head_claimed;

  always_comb begin
    done_in        = '0;
    done_in.tag    = engine.done_tag;
    done_in.shared = engine.done_shared;
    done_in.dirty  = engine.done_dirty;
    done_in.data   = engine.done_data;
    done_in.poison = engine.done_poison;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (DONE_DEPTH),
      .data_t(done_t)
  ) u_done (
      .clk      (clk),
      .rst      (rst),
      .in_valid (engine.done_valid),
      .in_ready (),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Head processing
  tracker_index_t head_tracker;
  logic           head_victim;
  logic           head_snoop;

  assign head_tracker = done_head.tag[TRACKER_BITS-1:0];
  assign head_victim  = done_head.tag[ENGINE_VICTIM_BIT];
  assign head_snoop   = done_head.tag[ENGINE_SNOOP_BIT];

  always_comb begin
    engine_done       = '0;
    victim_done       = '0;
    engine_shared     = done_head.shared;
    engine_dirty      = done_head.dirty;
    victim_dirty      = done_head.dirty;
    victim_load_valid = 1'b0;
    victim_load_addr  = trackers[head_tracker].victim_addr;
    victim_load_data  = done_head.data;
    done_pop          = 1'b0;
    snoop_done        = 1'b0;
    wb_reserve        = 1'b0;

    if (done_valid && !head_claimed) begin
      if (head_snoop) begin
        // Dirty data stays at the head until the finish pass has used it
        snoop_done = 1'b1;
        done_pop   = !done_head.dirty;
      end else if (head_victim) begin
        // Dirty victim data goes straight to the victim register. A core
        // that held the line only in S has no reservation, so it takes one.
        if (!done_head.dirty) begin
          victim_done[head_tracker] = 1'b1;
          done_pop                  = 1'b1;
        end else if (victim_free && (trackers[head_tracker].wb_held || wb_allow)) begin
          victim_done[head_tracker] = 1'b1;
          victim_load_valid         = 1'b1;
          wb_reserve                = !trackers[head_tracker].wb_held;
          done_pop                  = 1'b1;
        end
      end else begin
        engine_done[head_tracker] = 1'b1;
        done_pop                  = !done_head.dirty;
      end
    end else if (done_valid && head_claimed && done_consume) begin
      done_pop = 1'b1;
    end
  end

  // Ask for another reservation while a dirty victim at the head has none
  assign wb_wanted = done_valid && !head_claimed && !head_snoop && head_victim &&
      done_head.dirty && !trackers[head_tracker].wb_held && !wb_reserve;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_claimed <= 1'b0;
    end else if (done_pop) begin
      head_claimed <= 1'b0;
    end else if ((|engine_done) || snoop_done) begin
      head_claimed <= 1'b1;
    end
  end

  assign done_data          = done_head.data;
  assign done_poison        = done_head.poison;
  assign victim_load_poison = done_head.poison;
  assign busy               = request_valid || done_valid || (outstanding != '0);

endmodule
