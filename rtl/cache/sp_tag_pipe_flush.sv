// Flush walker passes of the tag pipeline

module sp_tag_pipe_flush
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE    = SIZE_FULL,
    parameter int    BANK    = 0,
    parameter bit    RING_EN = 1'b1
) (
    input logic clk,
    input logic rst,

    // Pass in the compare stage, of which only the line is read
    input logic compare_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input line_addr_t compare_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walker state
    input way_mask_t            walk_ways,
    input way_mask_t            disabled_ways,
    input way_mask_t            failed_ways,
    input logic      [WAYS-1:0] noted_valid,
    input set_t      [WAYS-1:0] noted_set,

    // Set read for the pass
    input way_mask_t            valid_ways,
    input way_mask_t            pending_ways,
    // Only the tag bits of each word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_word_t [WAYS-1:0] tag_raw,
    input tag_word_t [WAYS-1:0] tag_corrected,
    /* verilator lint_on UNUSEDSIGNAL */
    input way_mask_t            tag_double,
    input dir_t      [WAYS-1:0] dir_corrected,
    input way_mask_t            dir_double,

    // Pass in the decide stage
    input logic          decide_valid,
    input tracker_mask_t tracker_busy,

    output logic           visit_done,
    output logic           tracker_hold,
    output logic           alloc_valid,
    output tracker_alloc_t alloc,
    output logic           dir_clear,
    output way_t           dir_way,
    output logic           clean_report_valid,
    output line_addr_t     clean_report_addr,
    output err_report_t    report,
    output logic           fail_valid,
    output way_mask_t      fail_ways
);

  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int FREE_BITS = $clog2(TRACKERS_PER_BANK + 1);

  // Field helpers take a whole line address and read only their own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_index(line_addr_t addr);
    return set_t'(addr[BANK_BITS+:SET_BITS]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic                     done;
    logic                     target_valid;
    logic                     target_clean;
    logic                     target_dir_ue;
    way_t                     target_way;
    line_addr_t               target_addr;
    dir_t                     target_dir;
    way_mask_t                ue_ways;
    logic [ERR_MORE_BITS-1:0] ue_more;
    line_addr_t               ue_addr;
  } visit_t;

  visit_t visit_c;
  visit_t visit_d;

  // Choose the line and the error of the pass
  always_comb begin
    set_t      set;
    way_mask_t live;
    way_mask_t held;
    way_mask_t reported;
    way_mask_t unreported;
    way_mask_t target_mask;

    set  = set_index(compare_addr);
    live = valid_ways & walk_ways & ~pending_ways;
    held = walk_ways & pending_ways & ~disabled_ways;

    // A failed way whose note has been cleared was reported in every set by an earlier sweep
    for (int w = 0; w < WAYS; w++) begin
      reported[w] = failed_ways[w] && (!noted_valid[w] || (noted_set[w] == set));
    end
    unreported = tag_double & walk_ways & ~disabled_ways & ~reported;

    visit_c = '0;
    visit_c.target_valid = |live;
    visit_c.target_way = lowest_way(live);
    visit_c.target_addr = line_of(SIZE, BANK, tag_corrected[visit_c.target_way], set);
    visit_c.target_dir = dir_corrected[visit_c.target_way];
    visit_c.target_dir_ue = dir_double[visit_c.target_way];
    visit_c.target_clean = !visit_c.target_dir_ue && (visit_c.target_dir.state != STATE_M) &&
        (visit_c.target_dir.cores == '0);

    // Report every failed word of the set in this pass
    visit_c.ue_ways = unreported;
    if (unreported != '0) begin
      visit_c.ue_more = ERR_MORE_BITS'($countones(unreported) - 1);
    end
    visit_c.ue_addr = line_of(SIZE, BANK, tag_raw[lowest_way(unreported)], set);

    // A clean line is dropped in this pass, anything else needs another visit
    target_mask = way_mask_t'(1) << visit_c.target_way;
    visit_c.done = (held == '0) &&
        (!visit_c.target_valid || (visit_c.target_clean && ((live & ~target_mask) == '0)));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      visit_d <= '0;
    end else if (compare_valid) begin
      visit_d <= visit_c;
    end
  end

  // Act on the chosen line in the decide stage
  logic [FREE_BITS-1:0] free_count;
  logic                 tracker_wanted;
  logic                 dir_ue_report;

  always_comb begin
    free_count = '0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      free_count = free_count + FREE_BITS'(!tracker_busy[t]);
    end
  end

  always_comb begin
    visit_done          = visit_d.done;
    alloc_valid         = 1'b0;
    alloc               = '0;
    dir_clear           = 1'b0;
    dir_way             = visit_d.target_way;
    clean_report_valid  = 1'b0;
    clean_report_addr   = visit_d.target_addr;
    report              = '0;
    fail_valid          = 1'b0;
    fail_ways           = '0;
    dir_ue_report       = 1'b0;

    // Take the line as the victim of a tracker that requests nothing
    alloc.addr          = visit_d.target_addr;
    alloc.way           = visit_d.target_way;
    alloc.hit           = 1'b1;
    alloc.dir           = visit_d.target_dir;
    alloc.recover       = 1'b1;
    alloc.victim_needed = 1'b1;
    alloc.victim_addr   = visit_d.target_addr;
    alloc.victim_dir    = visit_d.target_dir;
    alloc.victim_dirty  = visit_d.target_dir.state == STATE_M;
    alloc.victim_report = RING_EN;
    if (visit_d.target_dir_ue) begin
      alloc.victim_dir   = '{state: STATE_M, owner: 1'b1, cores: '1};
      alloc.victim_dirty = 1'b1;
    end
    alloc.wb_needed = alloc.victim_dirty || alloc.victim_dir.owner;

    if (decide_valid && visit_d.target_valid) begin
      if (visit_d.target_clean) begin
        dir_clear          = 1'b1;
        clean_report_valid = RING_EN;
      end else if (free_count != '0) begin
        alloc_valid   = 1'b1;
        dir_ue_report = visit_d.target_dir_ue;
      end
    end

    // Give the tag errors the address and count the directory error with them
    if (decide_valid && (visit_d.ue_ways != '0)) begin
      report.valid            = 1'b1;
      report.kind             = ERR_TAG_UE;
      report.addr             = visit_d.ue_addr;
      report.more[ERR_TAG_UE] = visit_d.ue_more;
      report.more[ERR_DIR_UE] = ERR_MORE_BITS'(dir_ue_report);
      fail_valid              = 1'b1;
      fail_ways               = visit_d.ue_ways;
    end else if (dir_ue_report) begin
      report.valid = 1'b1;
      report.kind  = ERR_DIR_UE;
      report.addr  = visit_d.target_addr;
    end
  end

  // A pass that found no free tracker keeps the next one that frees, so a
  // stream of misses cannot starve the walk
  always_ff @(posedge clk) begin
    if (rst || (walk_ways == '0)) begin
      tracker_wanted <= 1'b0;
    end else if (decide_valid && visit_d.target_valid && !visit_d.target_clean) begin
      tracker_wanted <= !alloc_valid;
    end
  end

  assign tracker_hold = tracker_wanted && (free_count == FREE_BITS'(1));

endmodule
