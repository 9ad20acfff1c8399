// Cache bank tag pipeline

module sp_tag_pipe
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE    = SIZE_FULL,
    parameter int    BANK    = 0,
    parameter bit    RING_EN = 1'b1
) (
    input logic clk,
    input logic rst,

    // Each unit reads its own settings
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic sleep,
    input logic ram_shutdown,

    // Reset walker
    input logic walk_valid,
    input set_t walk_set,

    // Input queues
    input  logic       [NUM_CORES-1:0] head_valid,
    input  core_req_t  [NUM_CORES-1:0] head,
    output logic       [NUM_CORES-1:0] head_pop,
    input  logic       [NUM_CORES-1:0] hint_valid,
    input  line_addr_t [NUM_CORES-1:0] hint_addr,
    output logic       [NUM_CORES-1:0] hint_pop,
    output wb_slot_t                   slot_read,
    input  line_data_t                 slot_data,
    input  poison_t                    slot_poison,
    output logic                       slot_free,
    output wb_slot_t                   slot_free_index,

    // Snoops from homes
    input  logic                                           finish_request,
    input  pipe_op_t                                       finish_op,
    output logic                                           finish_issue,
    input  snoop_mask_t                                    snoop_ready,
    input  line_addr_t     [            SNOOP_ENTRIES-1:0] snoop_addr,
    input  logic           [            SNOOP_ENTRIES-1:0] snoop_inv,
    input  node_id_t       [            SNOOP_ENTRIES-1:0] snoop_home,
    input  txn_t           [            SNOOP_ENTRIES-1:0] snoop_home_txn,
    output logic                                           snoop_issue_valid,
    output snoop_index_t                                   snoop_issue_index,
    output logic                                           snoop_decide_valid,
    output snoop_index_t                                   snoop_decide_index,
    output logic                                           snoop_decide_finish,
    output snoop_outcome_e                                 snoop_outcome,
    output tracker_index_t                                 snoop_tracker,
    output logic                                           snoop_bound,
    output way_t                                           snoop_way,
    output core_snp_op_e                                   snoop_op,
    output core_mask_t                                     snoop_cores,
    output tracker_mask_t                                  snoop_lost,
    input  logic                                           worker_free,
    input  logic                                           worker_active,
    input  line_addr_t                                     worker_addr,
    input  way_t                                           worker_way,
    input  core_mask_t                                     worker_cores,
    input  core_mask_t                                     worker_shared,
    input  logic                                           worker_dirty,
    input  logic                                           worker_bound,
    input  tracker_index_t                                 worker_tracker,
    output logic                                           snoop_push_valid,
    output msg_hdr_t                                       snoop_push_hdr,
    output line_data_t                                     snoop_push_data,
    output snoop_index_t                                   snoop_push_index,
    input  logic           [$clog2(SNOOP_RSP_DEPTH+1)-1:0] snoop_rsp_count,
    output logic                                           take_request,
    input  logic                                           take_allow,
    output logic                                           take_valid,
    output line_addr_t                                     take_addr,
    input  logic                                           take_hit,
    input  line_data_t                                     take_data,
    input  poison_t                                        take_poison,

    // Conflict queue
    input  cq_mask_t                         queue_valid,
    input  core_req_t      [ CQ_ENTRIES-1:0] queue_req,
    input  cq_mask_t                         queue_ready,
    input  logic           [CQ_INDEX_BITS:0] queue_free_count,
    output cq_mask_t                         queue_eligible,
    input  cq_mask_t                         queue_oldest,
    output logic                             queue_issue_valid,
    output cq_index_t                        queue_issue_index,
    output logic                             queue_insert_valid,
    output core_req_t                        queue_insert_req,
    output wait_e                            queue_insert_wait,
    output tracker_index_t                   queue_insert_tracker,
    output logic                             queue_insert_woken,
    output cq_mask_t                         queue_insert_same_line,
    output logic                             queue_update_valid,
    output cq_index_t                        queue_update_index,
    output logic                             queue_update_free,
    output wait_e                            queue_update_wait,
    output tracker_index_t                   queue_update_tracker,
    output logic                             queue_update_woken,

    // Trackers
    input  tracker_t        [TRACKERS_PER_BANK-1:0] trackers,
    input  tracker_mask_t                           tracker_busy,
    input  line_addr_t      [TRACKERS_PER_BANK-1:0] tracker_addr,
    input  way_t            [TRACKERS_PER_BANK-1:0] tracker_way,
    input  tracker_mask_t                           tracker_victim_valid,
    input  line_addr_t      [TRACKERS_PER_BANK-1:0] tracker_victim_addr,
    input  tracker_mask_t                           tracker_mergeable,
    input  tracker_mask_t                           tracker_complete,
    input  tracker_mask_t                           pass_request,
    input  pipe_op_t        [TRACKERS_PER_BANK-1:0] pass_op,
    input  dir_t            [TRACKERS_PER_BANK-1:0] install_dir,
    input  core_id_t        [TRACKERS_PER_BANK-1:0] install_core,
    input  core_txn_t       [TRACKERS_PER_BANK-1:0] install_txn,
    input  core_fill_kind_e [TRACKERS_PER_BANK-1:0] install_kind,
    input  state_e          [TRACKERS_PER_BANK-1:0] install_state,
    output logic                                    pass_issue_valid,
    output tracker_index_t                          pass_issue_index,
    output logic                                    pass_end_valid,
    output tracker_index_t                          pass_end_index,
    output pass_e                                   pass_end_kind,
    output logic                                    pass_end_abort,
    output core_id_t                                pass_end_core,
    output logic                                    alloc_valid,
    output tracker_index_t                          alloc_index,
    output tracker_alloc_t                          alloc,
    output logic                                    merge_valid,
    output tracker_index_t                          merge_index,
    output core_id_t                                merge_core,
    output core_txn_t                               merge_txn,
    output logic                                    hit_fill_valid,
    output core_id_t                                hit_fill_core,
    input  core_mask_t                              engine_hold,

    // Fill data held at the inputs until the install pass takes it
    input  line_data_t home_data,
    input  poison_t    home_poison,
    input  logic       home_error,
    output logic       home_consume,
    input  line_data_t done_data,
    input  poison_t    done_poison,
    output logic       done_consume,

    // Writeback conflicts and the victim register
    input  logic       [FULL_WB_ENTRIES-1:0] wb_entry_valid,
    input  line_addr_t [FULL_WB_ENTRIES-1:0] wb_entry_addr,
    input  logic       [                1:0] victim_hold_valid,
    input  line_addr_t [                1:0] victim_hold_addr,
    input  logic                             victim_free,
    output logic                             victim_reserve,
    output logic                             victim_load_valid,
    output line_addr_t                       victim_load_addr,
    output line_data_t                       victim_load_data,
    output poison_t                          victim_load_poison,

    // Clean victim whose cores have given it up
    output logic       clean_report_valid,
    output line_addr_t clean_report_addr,

    sp_data_array_if.pipeline data,

    // Response queue
    output logic                                      rsp_push_valid,
    output rsp_item_t                                 rsp_push_item,
    input  logic      [$clog2(RSP_QUEUE_DEPTH+1)-1:0] rsp_count,

    // Flush walker
    input  logic                        flush_request,
    input  line_addr_t                  flush_addr,
    input  logic                        flush_clear,
    output logic                        flush_issue,
    output logic                        flush_visit_valid,
    output logic                        flush_visit_done,
    input  way_mask_t                   walk_ways,
    input  way_mask_t                   disabled_ways,
    input  way_mask_t                   failed_ways,
    input  logic       [      WAYS-1:0] noted_valid,
    input  set_t       [      WAYS-1:0] noted_set,
    input  logic       [WAY_GROUPS-1:0] group_sleep,
    output logic                        fail_valid,
    output way_mask_t                   fail_ways,
    output set_t                        fail_set,

    output err_report_t [1:0] decide_err,
    output err_report_t       data_err,
    output logic              busy
);

  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int ARRAY_SET_BITS = $clog2(FULL_SETS);
  localparam int TAG_BITS = cfg_tag_bits(SIZE);
  localparam int TAG_DATA_BITS = TAG_BITS + 1;
  localparam int TAG_CHECK_BITS = sp_lib_pkg::secded_check_bits(TAG_DATA_BITS);

  typedef logic [TAG_BITS-1:0] tag_t;

  // Answer queue counts with their in-flight entries, one bit wider than the queue's own count
  typedef logic [$clog2(RSP_QUEUE_DEPTH+1):0] rsp_sum_t;
  typedef logic [$clog2(SNOOP_RSP_DEPTH+1):0] snoop_sum_t;

  // Field helpers take a whole line address and read only their own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_index(line_addr_t addr);
    return set_t'(addr[BANK_BITS+:SET_BITS]);
  endfunction

  function automatic tag_t tag_of(line_addr_t addr);
    return addr[LINE_ADDR_BITS-1-:TAG_BITS];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline stage registers
  pipe_op_t    op_a;
  pipe_op_t    op_r;
  pipe_op_t    op_c;
  pipe_op_t    op_d;
  look_t       look_c;
  look_t       look_d;
  data_stage_t stage_d;
  data_stage_t stage_e1;
  data_stage_t stage_e2;
  data_stage_t stage_e3;

  // Scrub request
  logic        scrub_valid;
  line_addr_t  scrub_addr;
  way_t        scrub_way;
  tag_word_t   scrub_word;
  logic        scrub_take;

  // ---------------------------------------------------------------------
  // Arbitration

  sp_tag_pipe_arb #(
      .SIZE(SIZE)
  ) u_arb (
      .clk              (clk),
      .rst              (rst),
      .walk_valid       (walk_valid),
      .op_r             (op_r),
      .op_c             (op_c),
      .op_d             (op_d),
      .scrub_valid      (scrub_valid),
      .scrub_addr       (scrub_addr),
      .scrub_way        (scrub_way),
      .scrub_word       (scrub_word),
      .scrub_take       (scrub_take),
      .pass_request     (pass_request),
      .pass_op          (pass_op),
      .pass_issue_valid (pass_issue_valid),
      .pass_issue_index (pass_issue_index),
      .finish_request   (finish_request),
      .finish_op        (finish_op),
      .finish_issue     (finish_issue),
      .snoop_ready      (snoop_ready),
      .snoop_addr       (snoop_addr),
      .snoop_inv        (snoop_inv),
      .snoop_home       (snoop_home),
      .snoop_home_txn   (snoop_home_txn),
      .snoop_issue_valid(snoop_issue_valid),
      .snoop_issue_index(snoop_issue_index),
      .victim_free      (victim_free),
      .victim_reserve   (victim_reserve),
      .queue_ready      (queue_ready),
      .queue_req        (queue_req),
      .queue_free_count (queue_free_count),
      .queue_eligible   (queue_eligible),
      .queue_oldest     (queue_oldest),
      .queue_issue_valid(queue_issue_valid),
      .queue_issue_index(queue_issue_index),
      .flush_request    (flush_request),
      .flush_addr       (flush_addr),
      .flush_clear      (flush_clear),
      .flush_issue      (flush_issue),
      .head_valid       (head_valid),
      .head             (head),
      .head_pop         (head_pop),
      .hint_valid       (hint_valid),
      .hint_addr        (hint_addr),
      .hint_pop         (hint_pop),
      .engine_hold      (engine_hold),
      .op_a             (op_a)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      op_r <= '0;
      op_c <= '0;
      op_d <= '0;
    end else begin
      op_r <= op_a;
      op_c <= op_r;
      op_d <= op_c;
    end
  end

  // ---------------------------------------------------------------------
  // Read stage

  way_mask_t                      tag_write_mask;
  set_t                           tag_write_set;
  tag_word_t                      tag_write_word;
  logic      [TAG_CHECK_BITS-1:0] install_check;
  logic      [    WAY_GROUPS-1:0] dir_write_groups;
  set_t                           dir_write_set;
  dir_t      [          WAYS-1:0] dir_write_words;
  way_mask_t                      dir_write_uncorrectable;
  logic                           plru_write;
  set_t                           plru_write_set;
  plru_t                          plru_write_bits;

  tag_word_t [          WAYS-1:0] tag_raw;
  tag_word_t [          WAYS-1:0] tag_corrected;
  way_mask_t                      tag_single;
  way_mask_t                      tag_double;
  dir_t      [          WAYS-1:0] dir_corrected;
  way_mask_t                      dir_single;
  way_mask_t                      dir_double;
  plru_t                          plru_bits;

  sp_secded_enc #(
      .DATA_BITS(TAG_DATA_BITS)
  ) u_install_enc (
      .data ({1'b1, tag_of(op_r.addr)}),
      .check(install_check)
  );

  always_comb begin
    tag_write_mask = '0;
    tag_write_set  = set_index(op_r.addr);
    tag_write_word = '0;
    if (walk_valid) begin
      tag_write_mask = '1;
      tag_write_set  = walk_set;
    end else if (op_r.valid) begin
      case (op_r.kind)
        PASS_INSTALL: begin
          if (op_r.tag_write) begin
            tag_write_mask[op_r.way] = 1'b1;
            tag_write_word = tag_word_t'({install_check, 1'b1, tag_of(op_r.addr)});
          end
        end
        PASS_RETIRE: begin
          tag_write_mask[op_r.way] = op_r.tag_write;
        end
        PASS_SCRUB: begin
          tag_write_mask[op_r.way] = 1'b1;
          tag_write_word = op_r.scrub_word;
        end
        PASS_FLUSH: begin
          tag_write_mask = op_r.tag_write ? walk_ways : '0;
        end
        default: begin
        end
      endcase
    end
  end

  sp_tag_pipe_array #(
      .SIZE(SIZE)
  ) u_array (
      .clk(clk),
      .sleep(sleep),
      .shutdown(ram_shutdown),
      .group_sleep(group_sleep),
      .read_valid      (op_r.valid && ((op_r.kind == PASS_LOOKUP) || (op_r.kind == PASS_INSTALL) ||
                                       (op_r.kind == PASS_SNOOP) || (op_r.kind == PASS_FINISH) ||
                                       (op_r.kind == PASS_FLUSH))),
      .read_set(set_index(op_r.addr)),
      .tag_write_mask(tag_write_mask),
      .tag_write_set(tag_write_set),
      .tag_write_word(tag_write_word),
      .dir_write_groups(dir_write_groups),
      .dir_write_set(dir_write_set),
      .dir_write_words(dir_write_words),
      .dir_write_uncorrectable(dir_write_uncorrectable),
      .plru_write(plru_write),
      .plru_write_set(plru_write_set),
      .plru_write_bits(plru_write_bits),
      .tag_raw(tag_raw),
      .tag_corrected(tag_corrected),
      .tag_single(tag_single),
      .tag_double(tag_double),
      .dir_corrected(dir_corrected),
      .dir_single(dir_single),
      .dir_double(dir_double),
      .plru_bits(plru_bits)
  );

  // ---------------------------------------------------------------------
  // Compare stage

  way_mask_t way_valid;
  way_mask_t way_pending;

  sp_tag_pipe_compare #(
      .SIZE(SIZE),
      .BANK(BANK)
  ) u_compare (
      .op_c                (op_c),
      .group_enable        (cfg.way_group_enable),
      .disabled_ways       (disabled_ways),
      .failed_ways         (failed_ways),
      .tag_raw             (tag_raw),
      .tag_corrected       (tag_corrected),
      .tag_single          (tag_single),
      .tag_double          (tag_double),
      .dir_corrected       (dir_corrected),
      .dir_single          (dir_single),
      .dir_double          (dir_double),
      .plru_bits           (plru_bits),
      .tracker_busy        (tracker_busy),
      .tracker_addr        (tracker_addr),
      .tracker_way         (tracker_way),
      .tracker_victim_valid(tracker_victim_valid),
      .tracker_victim_addr (tracker_victim_addr),
      .tracker_mergeable   (tracker_mergeable),
      .tracker_complete    (tracker_complete),
      .worker_active       (worker_active),
      .worker_addr         (worker_addr),
      .worker_way          (worker_way),
      .queue_valid         (queue_valid),
      .queue_req           (queue_req),
      .look_c              (look_c),
      .way_valid           (way_valid),
      .way_pending         (way_pending)
  );

  // Match the writeback buffer a stage early
  // Only entries already valid are matched here, because a free entry's address is stale. An
  // entry that the buffer fills during this cycle holds a line of the bank that pushed it, and
  // this bank's own push shows in victim_hold_addr[1] at the decide stage, so nothing is lost.
  logic [FULL_WB_ENTRIES-1:0] wb_match_c;
  logic [FULL_WB_ENTRIES-1:0] wb_match_d;

  always_comb begin
    for (int e = 0; e < FULL_WB_ENTRIES; e++) begin
      wb_match_c[e] = wb_entry_valid[e] && (wb_entry_addr[e] == op_c.addr);
    end
  end

  always_ff @(posedge clk) begin
    look_d     <= look_c;
    wb_match_d <= wb_match_c;
  end

  // ---------------------------------------------------------------------
  // Decide stage

  logic           rsp_slot;
  logic           flush_tracker_hold;
  logic           writeback_match;
  logic           tracker_free;
  tracker_index_t tracker_free_index;

  assign rsp_slot = rsp_sum_t'(rsp_count) + rsp_sum_t'(stage_e1.to_rsp) +
      rsp_sum_t'(stage_e2.to_rsp) + rsp_sum_t'(stage_e3.to_rsp) < rsp_sum_t'(RSP_QUEUE_DEPTH);

  logic wb_held;
  logic victim_held;
  logic snoop_line;

  always_comb begin
    wb_held     = 1'b0;
    victim_held = 1'b0;
    // Drop entries freed since the compare stage
    for (int e = 0; e < FULL_WB_ENTRIES; e++) begin
      if (wb_entry_valid[e] && wb_match_d[e]) begin
        wb_held = 1'b1;
      end
    end
    for (int h = 0; h < 2; h++) begin
      if (victim_hold_valid[h] && (victim_hold_addr[h] == op_d.addr)) begin
        victim_held = 1'b1;
      end
    end
    writeback_match    = wb_held || victim_held;
    snoop_line         = worker_active && (worker_addr == op_d.addr);

    tracker_free       = !(&tracker_busy);
    tracker_free_index = '0;
    for (int t = TRACKERS_PER_BANK - 1; t >= 0; t--) begin
      if (!tracker_busy[t]) begin
        tracker_free_index = tracker_index_t'(t);
      end
    end
  end

  logic            is_lookup;
  logic            is_install;
  logic            is_retire;
  logic            is_reply;
  logic            is_snoop;
  logic            is_finish;
  logic            served;
  logic            requeue;
  wait_e           wait_kind;
  tracker_index_t  wait_tracker;
  logic            woken;
  logic            decide_rsp_valid;
  core_fill_kind_e decide_rsp_kind;
  state_e          decide_rsp_state;
  logic            decide_rsp_error;
  logic            decide_rsp_read;
  logic            decide_hit_fill;
  logic            decide_data_write;
  logic            decide_dir_write;
  dir_t            decide_dir_value;
  logic            decide_plru_touch;
  way_t            decide_plru_way;
  logic            decide_scrub;
  way_mask_t       decide_disable;
  logic            decide_report;
  err_kind_e       decide_report_kind;
  logic            reply_sent;
  logic            request_alloc_valid;
  tracker_alloc_t  request_alloc;

  assign is_lookup = op_d.valid && (op_d.kind == PASS_LOOKUP);
  assign is_install = op_d.valid && (op_d.kind == PASS_INSTALL);
  assign is_retire = op_d.valid && (op_d.kind == PASS_RETIRE);
  assign is_reply = op_d.valid && (op_d.kind == PASS_REPLY);
  assign is_snoop = op_d.valid && (op_d.kind == PASS_SNOOP);
  assign is_finish = op_d.valid && (op_d.kind == PASS_FINISH);
  // An install pass answers a requester unless the request failed, whose
  // errors go out in reply passes
  assign reply_sent = (is_reply || (is_install && (install_kind[op_d.tracker] != CORE_FILL_ERROR)))
      && rsp_slot;

  sp_tag_pipe_decide #(
      .RING_EN(RING_EN)
  ) u_decide (
      .lookup            (is_lookup),
      .op                (op_d),
      .hit               (look_d.hit),
      .hit_way           (look_d.hit_way),
      .hit_dir           (look_d.dir_words[look_d.hit_way]),
      .tag_ue            (look_d.tag_ue),
      .tag_ce            (look_d.tag_ce),
      .dir_ue            (look_d.dir_ue),
      .dir_ue_way        (look_d.dir_ue_way),
      .dir_ue_addr       (look_d.dir_ue_addr),
      .victim_found      (look_d.victim_found),
      .victim_failed     (failed_ways[look_d.victim_way]),
      .victim_way        (look_d.victim_way),
      .victim_valid      (look_d.victim_valid),
      .victim_addr       (look_d.victim_addr),
      .victim_dir        (look_d.dir_words[look_d.victim_way]),
      .all_ways_failed   (look_d.all_ways_failed),
      .tracker_line      (look_d.tracker_line),
      .tracker_victim    (look_d.tracker_victim),
      .tracker_mergeable (look_d.tracker_mergeable),
      .queue_same_line   (look_d.queue_same_line),
      .completion_seen   (look_d.completion_seen || (|tracker_complete)),
      .writeback_match   (writeback_match),
      .snoop_line        (snoop_line),
      .rsp_slot          (rsp_slot),
      .tracker_free      (tracker_free && !flush_tracker_hold),
      .tracker_free_index(tracker_free_index),
      .tracker_busy      (tracker_busy),
      .served            (served),
      .requeue           (requeue),
      .wait_kind         (wait_kind),
      .wait_tracker      (wait_tracker),
      .woken             (woken),
      .rsp_valid         (decide_rsp_valid),
      .rsp_kind          (decide_rsp_kind),
      .rsp_state         (decide_rsp_state),
      .rsp_error         (decide_rsp_error),
      .rsp_read          (decide_rsp_read),
      .hit_fill          (decide_hit_fill),
      .data_write        (decide_data_write),
      .dir_write         (decide_dir_write),
      .dir_value         (decide_dir_value),
      .plru_update       (decide_plru_touch),
      .plru_way          (decide_plru_way),
      .alloc_valid       (request_alloc_valid),
      .alloc             (request_alloc),
      .merge_valid       (merge_valid),
      .merge_index       (merge_index),
      .scrub             (decide_scrub),
      .disable_ways      (decide_disable),
      .report_valid      (decide_report),
      .report_kind       (decide_report_kind)
  );

  // Snoop lookups and finish passes
  logic           snoop_room;
  logic           snoop_alloc_valid;
  tracker_alloc_t snoop_alloc;
  state_e         snoop_state;
  logic           snoop_has_data;
  logic           snoop_read;
  logic           snoop_take;
  logic           snoop_from_engine;
  logic           snoop_data_write;
  logic           snoop_dir_write;
  way_t           snoop_dir_way;
  dir_t           snoop_dir_value;
  logic           snoop_scrub;
  way_mask_t      snoop_disable;
  logic           snoop_report;
  err_kind_e      snoop_report_kind;

  // Keep one answer slot for the worker while it is active, so its finish
  // pass, which holds dirty data at the head of the engine done queue, never
  // waits for the ring to drain the answer queue.
  assign snoop_room = snoop_sum_t'(snoop_rsp_count) + snoop_sum_t'(stage_e1.to_snoop) +
      snoop_sum_t'(stage_e2.to_snoop) + snoop_sum_t'(stage_e3.to_snoop) +
      snoop_sum_t'(worker_active && !is_finish) < snoop_sum_t'(SNOOP_RSP_DEPTH);

  sp_tag_pipe_snoop u_snoop (
      .lookup         (is_snoop),
      .finish         (is_finish),
      .op             (op_d),
      .hit            (look_d.hit),
      .hit_way        (look_d.hit_way),
      .hit_dir        (look_d.dir_words[look_d.hit_way]),
      .tag_ue         (look_d.tag_ue),
      .tag_ce         (look_d.tag_ce),
      .dir_ue         (look_d.dir_ue),
      .dir_ue_way     (look_d.dir_ue_way),
      .dir_ue_addr    (look_d.dir_ue_addr),
      .finish_dir     (look_d.dir_words[op_d.way]),
      .trackers       (trackers),
      .victim_held    (victim_held),
      .wb_held        (wb_held),
      .take_allow     (take_allow),
      .rsp_room       (snoop_room),
      .worker_free    (worker_free),
      .tracker_free   (tracker_free),
      .worker_cores   (worker_cores),
      .worker_shared  (worker_shared),
      .worker_dirty   (worker_dirty),
      .worker_bound   (worker_bound),
      .worker_tracker (worker_tracker),
      .outcome        (snoop_outcome),
      .hold_tracker   (snoop_tracker),
      .backoff_bound  (snoop_bound),
      .work_op        (snoop_op),
      .work_cores     (snoop_cores),
      .lost           (snoop_lost),
      .rsp_state      (snoop_state),
      .rsp_has_data   (snoop_has_data),
      .rsp_read       (snoop_read),
      .rsp_take       (snoop_take),
      .rsp_from_engine(snoop_from_engine),
      .data_write     (snoop_data_write),
      .dir_write      (snoop_dir_write),
      .dir_way        (snoop_dir_way),
      .dir_value      (snoop_dir_value),
      .alloc_valid    (snoop_alloc_valid),
      .alloc          (snoop_alloc),
      .scrub          (snoop_scrub),
      .disable_ways   (snoop_disable),
      .report_valid   (snoop_report),
      .report_kind    (snoop_report_kind)
  );

  // Flush walker passes
  logic           is_flush;
  logic           flush_visit_done_set;
  logic           flush_alloc_valid;
  tracker_alloc_t flush_alloc;
  logic           flush_dir_clear;
  way_t           flush_dir_way;
  logic           flush_report_valid;
  line_addr_t     flush_report_addr;
  err_report_t    flush_err;
  logic           flush_fail_valid;
  way_mask_t      flush_fail_ways;

  assign is_flush = op_d.valid && (op_d.kind == PASS_FLUSH);

  sp_tag_pipe_flush #(
      .SIZE   (SIZE),
      .BANK   (BANK),
      .RING_EN(RING_EN)
  ) u_flush (
      .clk               (clk),
      .rst               (rst),
      .compare_valid     (op_c.valid && (op_c.kind == PASS_FLUSH) && !op_c.tag_write),
      .compare_addr      (op_c.addr),
      .walk_ways         (walk_ways),
      .disabled_ways     (disabled_ways),
      .failed_ways       (failed_ways),
      .noted_valid       (noted_valid),
      .noted_set         (noted_set),
      .valid_ways        (way_valid),
      .pending_ways      (way_pending),
      .tag_raw           (tag_raw),
      .tag_corrected     (tag_corrected),
      .tag_double        (tag_double),
      .dir_corrected     (dir_corrected),
      .dir_double        (dir_double),
      .decide_valid      (is_flush && !op_d.tag_write),
      .tracker_busy      (tracker_busy),
      .visit_done        (flush_visit_done_set),
      .tracker_hold      (flush_tracker_hold),
      .alloc_valid       (flush_alloc_valid),
      .alloc             (flush_alloc),
      .dir_clear         (flush_dir_clear),
      .dir_way           (flush_dir_way),
      .clean_report_valid(flush_report_valid),
      .clean_report_addr (flush_report_addr),
      .report            (flush_err),
      .fail_valid        (flush_fail_valid),
      .fail_ways         (flush_fail_ways)
  );

  assign flush_visit_valid = is_flush;
  assign flush_visit_done = op_d.tag_write || flush_visit_done_set;

  // A failed tag takes its way out of allocation and starts a walk of it
  assign fail_valid = (is_lookup && (|decide_disable)) || (is_snoop && (|snoop_disable)) ||
      flush_fail_valid;
  assign fail_ways = flush_fail_valid ? flush_fail_ways : (decide_disable | snoop_disable);
  assign fail_set = set_index(op_d.addr);

  assign snoop_decide_valid = is_snoop;
  assign snoop_decide_index = op_d.snoop_index;
  assign snoop_decide_finish = is_finish;
  assign snoop_way = look_d.hit_way;

  assign alloc_valid = request_alloc_valid || snoop_alloc_valid || flush_alloc_valid;
  assign alloc = snoop_alloc_valid ? snoop_alloc : flush_alloc_valid ? flush_alloc : request_alloc;
  assign alloc_index = tracker_free_index;
  assign merge_core = op_d.req.core;
  assign merge_txn = op_d.req.txn;
  assign hit_fill_valid = decide_hit_fill;
  assign hit_fill_core = op_d.req.core;

  // Conflict queue insert and replay outcome
  assign queue_insert_valid = is_lookup && !op_d.from_queue && requeue;
  assign queue_insert_req = op_d.req;
  assign queue_insert_wait = wait_kind;
  assign queue_insert_tracker = wait_tracker;
  assign queue_insert_woken = woken;
  assign queue_insert_same_line = look_d.queue_same_line;
  assign queue_update_valid = is_lookup && op_d.from_queue;
  assign queue_update_index = op_d.cq_index;
  assign queue_update_free = served;
  assign queue_update_wait = wait_kind;
  assign queue_update_tracker = wait_tracker;
  assign queue_update_woken = woken;

  assign slot_read = op_d.req.slot;
  assign slot_free = is_lookup && served && (op_d.req.op == CORE_WB_DIRTY);
  assign slot_free_index = op_d.req.slot;

  // Tracker pass ends
  assign pass_end_valid = is_install || is_retire || is_reply;
  assign pass_end_index = op_d.tracker;
  assign pass_end_kind = op_d.kind;
  assign pass_end_abort = (is_reply || is_install) && !reply_sent;
  assign pass_end_core = is_install ? install_core[op_d.tracker] : op_d.req.core;

  // Held fill data leaves its input once the install pass has used it
  assign home_consume = stage_e3.valid && stage_e3.from_home;
  assign done_consume = stage_e3.valid && stage_e3.from_engine;
  assign clean_report_valid = (is_retire && op_d.victim_report) || flush_report_valid;
  assign clean_report_addr = flush_report_valid ? flush_report_addr : op_d.addr;

  // Directory writes merge into the group word read by the same pass, which
  // also rewrites any corrected words of that group. A word of the group that
  // read uncorrectable and is not replaced is written back uncorrectable, so a
  // write to one way never hides the failure of another.
  always_comb begin
    dir_write_groups        = '0;
    dir_write_set           = set_index(op_d.addr);
    dir_write_words         = look_d.dir_words;
    dir_write_uncorrectable = look_d.dir_double;
    if (walk_valid) begin
      dir_write_groups        = '1;
      dir_write_set           = walk_set;
      dir_write_words         = '0;
      dir_write_uncorrectable = '0;
    end else if (is_lookup) begin
      for (int w = 0; w < WAYS; w++) begin
        if (look_d.dir_ce[w]) begin
          dir_write_groups[w/WAY_GROUP_WAYS] = 1'b1;
        end
      end
      if (decide_dir_write) begin
        dir_write_words[look_d.hit_way] = decide_dir_value;
        dir_write_uncorrectable[look_d.hit_way] = 1'b0;
        dir_write_groups[look_d.hit_way[WAY_BITS-1-:GROUP_BITS]] = 1'b1;
      end
    end else if (is_install) begin
      // Readers can still merge while the install pass is in flight
      dir_write_words[op_d.way] = install_dir[op_d.tracker];
      dir_write_uncorrectable[op_d.way] = 1'b0;
      dir_write_groups[op_d.way[WAY_BITS-1-:GROUP_BITS]] = 1'b1;
    end else if (is_flush && op_d.tag_write) begin
      for (int w = 0; w < WAYS; w++) begin
        if (walk_ways[w]) begin
          dir_write_words[w] = '0;
          dir_write_uncorrectable[w] = 1'b0;
          dir_write_groups[w/WAY_GROUP_WAYS] = 1'b1;
        end
      end
    end else if (is_flush && flush_dir_clear) begin
      dir_write_words[flush_dir_way] = '0;
      dir_write_uncorrectable[flush_dir_way] = 1'b0;
      dir_write_groups[flush_dir_way[WAY_BITS-1-:GROUP_BITS]] = 1'b1;
    end else if (is_snoop || is_finish) begin
      for (int w = 0; w < WAYS; w++) begin
        if (is_snoop && look_d.dir_ce[w]) begin
          dir_write_groups[w/WAY_GROUP_WAYS] = 1'b1;
        end
      end
      if (snoop_dir_write) begin
        dir_write_words[snoop_dir_way] = snoop_dir_value;
        dir_write_uncorrectable[snoop_dir_way] = 1'b0;
        dir_write_groups[snoop_dir_way[WAY_BITS-1-:GROUP_BITS]] = 1'b1;
      end
    end
  end

  // Replacement bits
  always_comb begin
    plru_write      = walk_valid || (is_lookup && decide_plru_touch);
    plru_write_set  = walk_valid ? walk_set : set_index(op_d.addr);
    plru_write_bits = walk_valid ? '0 : plru_touch(look_d.plru, decide_plru_way);
  end

  // Data array request and the read stages behind it
  always_comb begin
    data.request_valid  = 1'b0;
    data.request_write  = 1'b0;
    data.request_set    = ARRAY_SET_BITS'(op_d.addr[BANK_BITS+:SET_BITS]);
    data.request_way    = op_d.way;
    data.request_data   = '0;
    data.request_poison = '0;
    data.group_sleep    = {WAY_GROUPS{sleep}} | group_sleep;
    data.shutdown       = ram_shutdown;

    stage_d             = '0;
    stage_d.addr        = op_d.addr;
    stage_d.core        = op_d.req.core;
    stage_d.txn         = op_d.req.txn;

    if (is_lookup) begin
      data.request_way = look_d.hit_way;
      if (decide_rsp_valid) begin
        stage_d.valid  = 1'b1;
        stage_d.to_rsp = 1'b1;
        stage_d.read   = decide_rsp_read;
        stage_d.kind   = decide_rsp_kind;
        stage_d.state  = decide_rsp_state;
        stage_d.error  = decide_rsp_error;
      end
      if (decide_rsp_read) begin
        data.request_valid = 1'b1;
      end else if (decide_data_write) begin
        data.request_valid  = 1'b1;
        data.request_write  = 1'b1;
        data.request_data   = slot_data;
        data.request_poison = slot_poison;
      end
    end else if (is_install) begin
      // The fill answers its first requester in the same pass, with the data
      // from the held input, or read from the array when nothing new arrived
      stage_d.valid       = op_d.data_from_home || op_d.data_from_engine || reply_sent;
      stage_d.from_home   = op_d.data_from_home;
      stage_d.from_engine = op_d.data_from_engine;
      stage_d.to_rsp      = reply_sent;
      stage_d.core        = install_core[op_d.tracker];
      stage_d.txn         = install_txn[op_d.tracker];
      stage_d.kind        = install_kind[op_d.tracker];
      stage_d.state       = install_state[op_d.tracker];
      stage_d.error       = op_d.data_from_home && home_error;
      if (op_d.data_from_home) begin
        data.request_valid  = 1'b1;
        data.request_write  = 1'b1;
        data.request_data   = home_data;
        data.request_poison = home_poison;
      end else if (op_d.data_from_engine) begin
        data.request_valid  = 1'b1;
        data.request_write  = 1'b1;
        data.request_data   = done_data;
        data.request_poison = done_poison;
      end else if (reply_sent && (install_kind[op_d.tracker] == CORE_FILL_DATA)) begin
        data.request_valid = 1'b1;
        stage_d.read       = 1'b1;
      end
    end else if (is_retire && op_d.victim_read) begin
      data.request_valid = 1'b1;
      stage_d.valid      = 1'b1;
      stage_d.to_victim  = 1'b1;
      stage_d.read       = 1'b1;
    end else if ((is_snoop || is_finish) && (snoop_outcome == SNOOP_ANSWER)) begin
      // Snoop answers leave through the data stages, with array data when dirty
      data.request_way       = snoop_dir_way;
      data.request_valid     = snoop_read || snoop_data_write;
      data.request_write     = snoop_data_write;
      data.request_data      = done_data;
      data.request_poison    = done_poison;
      stage_d.valid          = 1'b1;
      stage_d.to_snoop       = 1'b1;
      stage_d.read           = snoop_read;
      stage_d.from_engine    = snoop_from_engine;
      stage_d.snoop.index    = op_d.snoop_index;
      stage_d.snoop.home     = op_d.snoop_home;
      stage_d.snoop.home_txn = op_d.snoop_home_txn;
      stage_d.snoop.state    = snoop_state;
      stage_d.snoop.has_data = snoop_has_data;
      stage_d.snoop.take     = snoop_take;
    end else if (is_reply && reply_sent) begin
      data.request_valid = op_d.fill_kind == CORE_FILL_DATA;
      stage_d.valid      = 1'b1;
      stage_d.to_rsp     = 1'b1;
      stage_d.read       = op_d.fill_kind == CORE_FILL_DATA;
      stage_d.kind       = op_d.fill_kind;
      stage_d.state      = op_d.fill_state;
      stage_d.error      = op_d.fill_error;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_e1 <= '0;
      stage_e2 <= '0;
      stage_e3 <= '0;
    end else begin
      stage_e1 <= stage_d;
      stage_e2 <= stage_e1;
      stage_e3 <= stage_e2;
    end
  end

  // Ask for the writeback buffer's read port while a snoop is in compare. Only the bank
  // allowed in decide may take, because the buffer reads one taken line a cycle.
  assign take_request = op_c.valid && (op_c.kind == PASS_SNOOP);

  // A snoop takes its line from the writeback buffer one cycle after the
  // decision, so a WB sent meanwhile is already ahead of the answer. The buffer
  // registers the take, answers the hit a cycle later and the line from its RAM
  // in the cycle after the hit.
  logic take_hit_e3;

  assign take_valid = stage_e1.valid && stage_e1.to_snoop && stage_e1.snoop.take;
  assign take_addr  = stage_e1.addr;

  always_ff @(posedge clk) begin
    if (rst) begin
      take_hit_e3 <= 1'b0;
    end else begin
      take_hit_e3 <= stage_e2.valid && stage_e2.to_snoop && stage_e2.snoop.take && take_hit;
    end
  end

  // Snoop answers
  always_comb begin
    snoop_push_valid        = stage_e3.valid && stage_e3.to_snoop;
    snoop_push_hdr          = '0;
    snoop_push_hdr.msg_type = MSG_SNP_RSP;
    snoop_push_hdr.dst_node = stage_e3.snoop.home;
    snoop_push_hdr.home_txn = stage_e3.snoop.home_txn;
    snoop_push_hdr.addr     = stage_e3.addr;
    snoop_push_hdr.state    = stage_e3.snoop.state;
    snoop_push_hdr.has_data = stage_e3.snoop.has_data;
    snoop_push_data         = '0;
    snoop_push_index        = stage_e3.snoop.index;
    if (stage_e3.snoop.take) begin
      snoop_push_hdr.has_data = take_hit_e3;
      if (take_hit_e3) begin
        snoop_push_hdr.poison = take_poison;
        snoop_push_data       = take_data;
      end
    end else if (stage_e3.from_engine) begin
      snoop_push_hdr.poison = done_poison;
      snoop_push_data       = done_data;
    end else if (stage_e3.read) begin
      snoop_push_hdr.poison = data.read_poison;
      snoop_push_data       = data.read_data;
    end
  end

  // Finished lines leave for the response queue or the victim register
  always_comb begin
    rsp_push_valid      = stage_e3.valid && stage_e3.to_rsp;
    rsp_push_item       = '0;
    rsp_push_item.core  = stage_e3.core;
    rsp_push_item.txn   = stage_e3.txn;
    rsp_push_item.kind  = stage_e3.kind;
    rsp_push_item.state = stage_e3.state;
    rsp_push_item.error = stage_e3.error;
    if (stage_e3.from_home) begin
      rsp_push_item.poison = home_poison;
      rsp_push_item.data   = home_data;
    end else if (stage_e3.from_engine) begin
      rsp_push_item.poison = done_poison;
      rsp_push_item.data   = done_data;
    end else if (stage_e3.read) begin
      rsp_push_item.poison = data.read_poison;
      rsp_push_item.data   = data.read_data;
    end

    victim_load_valid  = stage_e3.valid && stage_e3.to_victim;
    victim_load_addr   = stage_e3.addr;
    victim_load_data   = data.read_data;
    victim_load_poison = data.read_poison;
  end

  // ---------------------------------------------------------------------
  // Errors, scrubbing and disabled ways

  err_report_t lookup_err;
  err_report_t dir_ce_err;
  err_report_t data_ue_err;
  err_report_t data_ce_err;

  always_comb begin
    lookup_err = '0;
    if (is_snoop && snoop_report) begin
      lookup_err.valid = 1'b1;
      lookup_err.kind  = snoop_report_kind;
      case (snoop_report_kind)
        ERR_TAG_UE: lookup_err.addr = look_d.tag_ue_addr;
        ERR_TAG_CE: lookup_err.addr = look_d.tag_ce_addr;
        default:    lookup_err.addr = look_d.dir_ue_addr;
      endcase
    end else if (is_lookup && decide_report) begin
      lookup_err.valid = 1'b1;
      lookup_err.kind  = decide_report_kind;
      case (decide_report_kind)
        ERR_TAG_UE: lookup_err.addr = look_d.tag_ue_addr;
        ERR_TAG_CE: lookup_err.addr = look_d.tag_ce_addr;
        ERR_DIR_UE: lookup_err.addr = look_d.dir_ue_addr;
        default:    lookup_err.addr = op_d.req.addr;
      endcase
    end

    // Count every way that failed. Leave out a way that the operation ahead has just failed,
    // because the walker reports its word here and must not count it twice.
    if (lookup_err.valid && (lookup_err.kind == ERR_TAG_UE)) begin
      if ((look_d.tag_ue & ~failed_ways) == '0) begin
        lookup_err = '0;
      end else begin
        lookup_err.more[ERR_TAG_UE] = ERR_MORE_BITS'($countones(look_d.tag_ue & ~failed_ways) - 1);
      end
    end

    dir_ce_err = '0;
    if ((is_lookup || is_snoop) && (|look_d.dir_ce)) begin
      dir_ce_err = err_report(ERR_DIR_CE, look_d.dir_ce_addr);
      dir_ce_err.more[ERR_DIR_CE] = ERR_MORE_BITS'($countones(look_d.dir_ce) - 1);
    end

    // Hand the lookup report over unmerged, because it settles late in the decide stage
    decide_err[0] = lookup_err;
    decide_err[1] = err_merge(dir_ce_err, flush_err);

    // A line can have corrected and uncorrected words at once
    data_ue_err   = '0;
    data_ce_err   = '0;
    if (stage_e3.valid && stage_e3.read && data.read_uncorrected) begin
      data_ue_err = err_report(ERR_DATA_UE, stage_e3.addr);
    end
    if (stage_e3.valid && stage_e3.read && data.read_corrected) begin
      data_ce_err = err_report(ERR_DATA_CE, stage_e3.addr);
    end
    data_err = err_merge(data_ue_err, data_ce_err);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      scrub_valid <= 1'b0;
    end else begin
      if (scrub_take) begin
        scrub_valid <= 1'b0;
      end else if (((is_lookup && decide_scrub) || (is_snoop && snoop_scrub)) && !scrub_valid) begin
        scrub_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (((is_lookup && decide_scrub) || (is_snoop && snoop_scrub)) && !scrub_valid) begin
      scrub_addr <= op_d.addr;
      scrub_way  <= look_d.tag_ce_way;
      scrub_word <= look_d.tag_ce_word;
    end
  end

  assign busy = op_r.valid || op_c.valid || op_d.valid || stage_e1.valid || stage_e2.valid ||
      stage_e3.valid ||
      scrub_valid;

endmodule
