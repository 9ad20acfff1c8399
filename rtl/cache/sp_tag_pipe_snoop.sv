// Snoop decision of the tag pipeline

module sp_tag_pipe_snoop
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic lookup,
    input logic finish,

    // Only the line, way and snoop fields of the operation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookup results from the compare stage
    input logic       hit,
    input way_t       hit_way,
    input dir_t       hit_dir,
    input way_mask_t  tag_ue,
    input logic       tag_ce,
    input logic       dir_ue,
    input way_t       dir_ue_way,
    input line_addr_t dir_ue_addr,

    // The owner flag of the finish word is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_t finish_dir,
    /* verilator lint_on UNUSEDSIGNAL */

    // State in the decide cycle
    input tracker_t       [TRACKERS_PER_BANK-1:0] trackers,
    input logic                                   victim_held,
    input logic                                   wb_held,
    input logic                                   take_allow,
    input logic                                   rsp_room,
    input logic                                   worker_free,
    input logic                                   tracker_free,

    // Core snoop results of the finish pass
    input core_mask_t     worker_cores,
    input core_mask_t     worker_shared,
    input logic           worker_dirty,
    input logic           worker_bound,
    input tracker_index_t worker_tracker,

    // Outcome
    output snoop_outcome_e outcome,
    output tracker_index_t hold_tracker,
    output logic           backoff_bound,
    output core_snp_op_e   work_op,
    output core_mask_t     work_cores,
    output tracker_mask_t  lost,

    // Response and array updates
    output state_e rsp_state,
    output logic   rsp_has_data,
    output logic   rsp_read,
    output logic   rsp_take,
    output logic   rsp_from_engine,
    output logic   data_write,
    output logic   dir_write,
    output way_t   dir_way,
    output dir_t   dir_value,

    // Recovery of a directory error
    output logic           alloc_valid,
    output tracker_alloc_t alloc,

    // Errors
    output logic      scrub,
    output way_mask_t disable_ways,
    output logic      report_valid,
    output err_kind_e report_kind
);

  // Trackers of the line and of victims of the line
  tracker_mask_t  line_match;
  logic           victim_busy;
  tracker_index_t line_index;

  always_comb begin
    line_match  = '0;
    victim_busy = 1'b0;
    line_index  = '0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      line_match[t] = trackers[t].busy && (trackers[t].addr == op.addr);
      if (trackers[t].busy && (trackers[t].victim_addr == op.addr) &&
          ((trackers[t].victim == VICTIM_SNOOP) || (trackers[t].victim == VICTIM_WAIT) ||
           (trackers[t].victim == VICTIM_RETIRE))) begin
        victim_busy = 1'b1;
      end
    end
    for (int t = TRACKERS_PER_BANK - 1; t >= 0; t--) begin
      if (line_match[t]) begin
        line_index = tracker_index_t'(t);
      end
    end
  end

  home_state_e line_home;
  logic        line_held;
  logic        line_backoff;
  logic        line_local;

  assign line_home = trackers[line_index].home;
  assign line_held = (|line_match) && ((line_home == HOME_SEND) || (line_home == HOME_SENT) ||
      (line_home == HOME_DATA) || (line_home == HOME_DONE));
  assign line_backoff = (|line_match) && (line_home == HOME_BACKOFF);
  assign line_local = (|line_match) && (line_home == HOME_NONE);

  // Cores that must answer before the node can
  core_mask_t snoop_cores;
  logic       dirty_in_array;

  assign snoop_cores = op.snoop_inv ? hit_dir.cores : (hit_dir.owner ? hit_dir.cores : '0);
  assign dirty_in_array = hit_dir.state == STATE_M;

  always_comb begin
    outcome         = SNOOP_ANSWER;
    hold_tracker    = line_index;
    backoff_bound   = line_backoff;
    work_op         = op.snoop_inv ? CORE_SNP_INV : CORE_SNP_SHARED;
    work_cores      = snoop_cores;
    lost            = '0;
    rsp_state       = STATE_I;
    rsp_has_data    = 1'b0;
    rsp_read        = 1'b0;
    rsp_take        = 1'b0;
    rsp_from_engine = 1'b0;
    data_write      = 1'b0;
    dir_write       = 1'b0;
    dir_way         = hit_way;
    dir_value       = hit_dir;
    alloc_valid     = 1'b0;
    alloc           = '0;
    scrub           = 1'b0;
    disable_ways    = '0;
    report_valid    = 1'b0;
    report_kind     = ERR_NONE;

    if (lookup) begin
      if (|tag_ue) begin
        // Take the way out of service and look again without it
        disable_ways = tag_ue;
        report_valid = 1'b1;
        report_kind  = ERR_TAG_UE;
        outcome      = SNOOP_REPLAY;

      end else if (tag_ce) begin
        scrub        = 1'b1;
        report_valid = 1'b1;
        report_kind  = ERR_TAG_CE;
        outcome      = SNOOP_REPLAY;

      end else if (line_held) begin
        // The request is out, so the answer waits for its fill or its retry
        outcome = SNOOP_HOLD;

      end else if (line_local || victim_busy || victim_held) begin
        // Core snoops and victim moves end without help from the ring
        outcome = SNOOP_SLEEP;

      end else if (dir_ue) begin
        // Write the line back before anything reads its directory word
        outcome = SNOOP_SLEEP;
        if (tracker_free) begin
          alloc_valid         = 1'b1;
          alloc.addr          = dir_ue_addr;
          alloc.way           = dir_ue_way;
          alloc.hit           = 1'b1;
          alloc.recover       = 1'b1;
          alloc.victim_needed = 1'b1;
          alloc.victim_addr   = dir_ue_addr;
          alloc.victim_dir    = '{state: STATE_M, owner: 1'b1, cores: '1};
          alloc.victim_dirty  = 1'b1;
          alloc.wb_needed     = 1'b1;
          report_valid        = 1'b1;
          report_kind         = ERR_DIR_UE;
        end

      end else if (!rsp_room) begin
        outcome = SNOOP_REPLAY;

      end else if (wb_held && !take_allow) begin
        // Another bank has the writeback buffer's read port
        outcome = SNOOP_REPLAY;

      end else if (wb_held) begin
        // The data leaves with the answer and the writeback is cancelled
        rsp_take = 1'b1;

      end else if (!hit) begin
        rsp_state = STATE_I;

      end else if (snoop_cores != '0) begin
        outcome = worker_free ? SNOOP_WORK : SNOOP_SLEEP;

      end else if (op.snoop_inv) begin
        rsp_state    = STATE_I;
        rsp_has_data = dirty_in_array;
        rsp_read     = dirty_in_array;
        dir_write    = 1'b1;
        dir_value    = '0;
        if (line_backoff) begin
          lost[line_index] = 1'b1;
        end

      end else begin
        rsp_state    = STATE_S;
        rsp_has_data = dirty_in_array;
        rsp_read     = dirty_in_array;
        if (hit_dir.state != STATE_S) begin
          dir_write       = 1'b1;
          dir_value.state = STATE_S;
          dir_value.owner = 1'b0;
        end
      end

    end else if (finish) begin
      dir_way = op.way;
      if (!rsp_room) begin
        outcome = SNOOP_REPLAY;
      end else if (op.snoop_inv) begin
        rsp_state       = STATE_I;
        rsp_has_data    = worker_dirty || (finish_dir.state == STATE_M);
        rsp_from_engine = worker_dirty;
        rsp_read        = !worker_dirty && (finish_dir.state == STATE_M);
        dir_write       = 1'b1;
        dir_value       = '0;
        if (worker_bound) begin
          lost[worker_tracker] = 1'b1;
        end
      end else begin
        // A dirty core copy becomes the array's clean copy
        rsp_state       = STATE_S;
        rsp_has_data    = worker_dirty || (finish_dir.state == STATE_M);
        rsp_from_engine = worker_dirty;
        rsp_read        = !worker_dirty && (finish_dir.state == STATE_M);
        data_write      = worker_dirty;
        dir_write       = 1'b1;
        dir_value.state = STATE_S;
        dir_value.owner = 1'b0;
        dir_value.cores = (finish_dir.cores & ~worker_cores) | (worker_shared & worker_cores);
      end
    end
  end

endmodule
