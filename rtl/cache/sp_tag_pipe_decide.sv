// Lookup decision of the tag pipeline

module sp_tag_pipe_decide
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter bit RING_EN = 1'b1
) (
    input logic lookup,

    // Only the request fields of the operation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookup results from the compare stage
    input logic          hit,
    input way_t          hit_way,
    input dir_t          hit_dir,
    input way_mask_t     tag_ue,
    input logic          tag_ce,
    input logic          dir_ue,
    input way_t          dir_ue_way,
    input line_addr_t    dir_ue_addr,
    input logic          victim_found,
    input logic          victim_failed,
    input way_t          victim_way,
    input logic          victim_valid,
    input line_addr_t    victim_addr,
    input dir_t          victim_dir,
    input logic          all_ways_failed,
    input tracker_mask_t tracker_line,
    input tracker_mask_t tracker_victim,
    input tracker_mask_t tracker_mergeable,
    input cq_mask_t      queue_same_line,
    input logic          completion_seen,

    // State in the decide cycle
    input logic           writeback_match,
    input logic           snoop_line,
    input logic           rsp_slot,
    input logic           tracker_free,
    input tracker_index_t tracker_free_index,
    input tracker_mask_t  tracker_busy,

    // Outcome for the request
    output logic           served,
    output logic           requeue,
    output wait_e          wait_kind,
    output tracker_index_t wait_tracker,
    output logic           woken,

    // Response
    output logic            rsp_valid,
    output core_fill_kind_e rsp_kind,
    output state_e          rsp_state,
    output logic            rsp_error,
    output logic            rsp_read,
    output logic            hit_fill,

    // Array updates
    output logic data_write,
    output logic dir_write,
    output dir_t dir_value,
    output logic plru_update,
    output way_t plru_way,

    // Tracker actions
    output logic           alloc_valid,
    output tracker_alloc_t alloc,
    output logic           merge_valid,
    output tracker_index_t merge_index,

    // Errors
    output logic      scrub,
    output way_mask_t disable_ways,
    output logic      report_valid,
    output err_kind_e report_kind
);

  core_op_e       request_op;
  core_mask_t     core_bit;
  logic           legal;
  logic           hint;
  logic           tracker_conflict;
  tracker_index_t conflict_index;
  logic           ordered_behind;

  assign request_op = op.req.op;
  assign core_bit = core_mask_t'(1) << op.req.core;
  assign hint = request_op == CORE_EVICT_CLEAN;
  assign legal = (request_op == CORE_RD_SHARED) || (request_op == CORE_RD_UNIQUE) ||
      (request_op == CORE_UPGRADE) || (request_op == CORE_WB_DIRTY) || hint;

  assign tracker_conflict = |(tracker_line | tracker_victim);
  assign ordered_behind = !op.from_queue && (|queue_same_line);

  always_comb begin
    conflict_index = '0;
    for (int t = TRACKERS_PER_BANK - 1; t >= 0; t--) begin
      if (tracker_line[t] || tracker_victim[t]) begin
        conflict_index = tracker_index_t'(t);
      end
    end
  end

  // Directory state of the hit line
  core_mask_t others;
  logic       holds;
  logic       owner_other;
  logic       writable;

  assign holds       = |(hit_dir.cores & core_bit);
  assign others      = hit_dir.cores & ~core_bit;
  assign owner_other = hit_dir.owner && !holds;
  assign writable    = (hit_dir.state == STATE_E) || (hit_dir.state == STATE_M);

  always_comb begin
    served       = 1'b0;
    requeue      = 1'b0;
    wait_kind    = WAIT_NONE;
    wait_tracker = '0;
    woken        = 1'b0;
    rsp_valid    = 1'b0;
    rsp_kind     = CORE_FILL_DATA;
    rsp_state    = STATE_I;
    rsp_error    = 1'b0;
    rsp_read     = 1'b0;
    hit_fill     = 1'b0;
    data_write   = 1'b0;
    dir_write    = 1'b0;
    dir_value    = hit_dir;
    plru_update  = 1'b0;
    plru_way     = hit_way;
    alloc_valid  = 1'b0;
    alloc        = '0;
    merge_valid  = 1'b0;
    merge_index  = conflict_index;
    scrub        = 1'b0;
    disable_ways = '0;
    report_valid = 1'b0;
    report_kind  = ERR_NONE;

    // Common allocation fields
    alloc.addr   = op.req.addr;
    alloc.core   = op.req.core;
    alloc.op     = request_op;
    alloc.txn    = op.req.txn;
    alloc.way    = hit_way;
    alloc.hit    = 1'b1;
    alloc.dir    = hit_dir;

    if (!lookup) begin
      // Not a lookup

    end else if (!legal) begin
      // Complete an illegal opcode with an error
      if (rsp_slot) begin
        served       = 1'b1;
        rsp_valid    = 1'b1;
        rsp_kind     = CORE_FILL_ERROR;
        report_valid = 1'b1;
        report_kind  = ERR_CORE_OPCODE;
      end else begin
        requeue = 1'b1;
        woken   = 1'b1;
      end

    end else if (|tag_ue) begin
      // Take the way out of service and look again without it
      disable_ways = tag_ue;
      report_valid = 1'b1;
      report_kind  = ERR_TAG_UE;
      served       = hint;
      requeue      = !hint;
      woken        = 1'b1;

    end else if (tag_ce) begin
      // Write the corrected tag back, then look again
      scrub        = 1'b1;
      report_valid = 1'b1;
      report_kind  = ERR_TAG_CE;
      served       = hint;
      requeue      = !hint;
      woken        = 1'b1;

    end else if (tracker_conflict || writeback_match || ordered_behind || snoop_line) begin
      if (hint) begin
        served = 1'b1;
      end else if ((request_op == CORE_RD_SHARED) && tracker_mergeable[conflict_index] &&
                   tracker_line[conflict_index] && !writeback_match && !ordered_behind &&
                   !snoop_line) begin
        // Share the fill of a read miss already in flight
        served      = 1'b1;
        merge_valid = 1'b1;
      end else if (tracker_conflict) begin
        requeue      = 1'b1;
        wait_kind    = WAIT_TRACKER;
        wait_tracker = conflict_index;
        woken        = !tracker_busy[conflict_index];
      end else if (snoop_line) begin
        // A snoop is collecting the line from the cores
        requeue   = 1'b1;
        wait_kind = WAIT_ANY;
      end else if (writeback_match) begin
        requeue   = 1'b1;
        wait_kind = WAIT_WB;
      end else begin
        requeue = 1'b1;
        woken   = 1'b1;
      end

    end else if (dir_ue) begin
      // Recover the line before any request is served from this set
      if (tracker_free) begin
        alloc_valid         = 1'b1;
        alloc.addr          = dir_ue_addr;
        alloc.way           = dir_ue_way;
        alloc.recover       = 1'b1;
        alloc.victim_needed = 1'b1;
        alloc.victim_addr   = dir_ue_addr;
        alloc.victim_dir    = '{state: STATE_M, owner: 1'b1, cores: '1};
        alloc.victim_dirty  = 1'b1;
        alloc.wb_needed     = 1'b1;
        report_valid        = 1'b1;
        report_kind         = ERR_DIR_UE;
        served              = hint;
        requeue             = !hint;
        wait_kind           = WAIT_TRACKER;
        wait_tracker        = tracker_free_index;
      end else begin
        served    = hint;
        requeue   = !hint;
        wait_kind = WAIT_ANY;
        woken     = completion_seen;
      end

    end else if (hit) begin
      case (request_op)
        CORE_RD_SHARED: begin
          if (owner_other) begin
            // Collect the owner's copy first
            if (tracker_free) begin
              served              = 1'b1;
              alloc_valid         = 1'b1;
              alloc.engine_needed = 1'b1;
              alloc.engine_op     = CORE_SNP_SHARED;
              alloc.engine_cores  = hit_dir.cores;
              plru_update         = 1'b1;
            end else begin
              requeue   = 1'b1;
              wait_kind = WAIT_ANY;
              woken     = completion_seen;
            end
          end else if (rsp_slot) begin
            served          = 1'b1;
            rsp_valid       = 1'b1;
            rsp_kind        = CORE_FILL_DATA;
            rsp_read        = 1'b1;
            hit_fill        = 1'b1;
            rsp_state       = (writable && (others == '0)) ? STATE_E : STATE_S;
            dir_write       = 1'b1;
            dir_value.cores = hit_dir.cores | core_bit;
            dir_value.owner = writable && (others == '0);
            plru_update     = 1'b1;
          end else begin
            requeue = 1'b1;
            woken   = 1'b1;
          end
        end

        CORE_RD_UNIQUE, CORE_UPGRADE: begin
          // An Upgrade without the core's bit is served as RdUnique
          alloc.op = ((request_op == CORE_UPGRADE) && holds) ? CORE_UPGRADE : CORE_RD_UNIQUE;
          if (!writable || (others != '0)) begin
            if (tracker_free) begin
              served              = 1'b1;
              alloc_valid         = 1'b1;
              alloc.home_needed   = !writable;
              alloc.home_type     = MSG_UPGRADE;
              alloc.engine_needed = others != '0;
              alloc.engine_op     = CORE_SNP_INV;
              alloc.engine_cores  = others;
              plru_update         = 1'b1;
            end else begin
              requeue   = 1'b1;
              wait_kind = WAIT_ANY;
              woken     = completion_seen;
            end
          end else if (rsp_slot) begin
            served          = 1'b1;
            rsp_valid       = 1'b1;
            rsp_kind        = (alloc.op == CORE_UPGRADE) ? CORE_FILL_GRANT : CORE_FILL_DATA;
            rsp_read        = alloc.op != CORE_UPGRADE;
            rsp_state       = STATE_E;
            hit_fill        = 1'b1;
            dir_write       = 1'b1;
            dir_value.cores = core_bit;
            dir_value.owner = 1'b1;
            plru_update     = 1'b1;
          end else begin
            requeue = 1'b1;
            woken   = 1'b1;
          end
        end

        CORE_WB_DIRTY: begin
          // A writeback from a core that is no longer the owner is stale
          if (rsp_slot) begin
            served    = 1'b1;
            rsp_valid = 1'b1;
            rsp_kind  = CORE_FILL_WB_COMP;
            if (hit_dir.owner && holds) begin
              data_write      = 1'b1;
              dir_write       = 1'b1;
              dir_value.state = STATE_M;
              dir_value.owner = 1'b0;
              dir_value.cores = others;
            end
          end else begin
            requeue = 1'b1;
            woken   = 1'b1;
          end
        end

        default: begin
          served = 1'b1;
          if (holds) begin
            dir_write       = 1'b1;
            dir_value.owner = 1'b0;
            dir_value.cores = others;
          end
        end
      endcase

    end else begin
      case (request_op)
        CORE_EVICT_CLEAN: begin
          served = 1'b1;
        end

        CORE_WB_DIRTY: begin
          if (rsp_slot) begin
            served    = 1'b1;
            rsp_valid = 1'b1;
            rsp_kind  = CORE_FILL_WB_COMP;
          end else begin
            requeue = 1'b1;
            woken   = 1'b1;
          end
        end

        default: begin
          if (all_ways_failed) begin
            // Fail a miss that no way can ever take, without a tracker or any state change
            if (rsp_slot) begin
              served    = 1'b1;
              rsp_valid = 1'b1;
              rsp_kind  = CORE_FILL_ERROR;
              rsp_error = 1'b1;
            end else begin
              requeue = 1'b1;
              woken   = 1'b1;
            end
          end else if (victim_found && victim_failed) begin
            // Look again, because the lookup ahead failed the chosen way after this compare
            requeue = 1'b1;
            woken   = 1'b1;
          end else if (tracker_free && victim_found) begin
            // Miss: request the line and take the chosen way
            served = 1'b1;
            alloc_valid = 1'b1;
            alloc.op = (request_op == CORE_RD_SHARED) ? CORE_RD_SHARED : CORE_RD_UNIQUE;
            alloc.way = victim_way;
            alloc.hit = 1'b0;
            alloc.dir = '0;
            alloc.home_needed = 1'b1;
            alloc.home_type = (request_op == CORE_RD_SHARED) ? MSG_RD_SHARED : MSG_RD_UNIQUE;
            alloc.victim_needed = victim_valid;
            alloc.victim_addr = victim_addr;
            alloc.victim_dir = victim_dir;
            alloc.victim_dirty = victim_dir.state == STATE_M;
            alloc.victim0 = RING_EN && victim_valid && (victim_dir.cores == '0) &&
                (victim_dir.state != STATE_M);
            alloc.victim_report = RING_EN;
            alloc.wb_needed = victim_valid && ((victim_dir.state == STATE_M) || victim_dir.owner);
            plru_update = 1'b1;
            plru_way = victim_way;
          end else begin
            requeue   = 1'b1;
            wait_kind = WAIT_ANY;
            woken     = completion_seen;
          end
        end
      endcase
    end
  end

endmodule
