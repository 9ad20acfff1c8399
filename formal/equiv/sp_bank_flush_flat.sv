// Flush walker as the tag pipeline sees it, for equivalence checks

module sp_bank_flush_flat
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter int    BANK = 0
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        enable,
    input  logic       [WAY_GROUPS-1:0] group_enable,
    input  logic                        flush_req,
    input  logic       [WAY_GROUPS-1:0] flush_groups,
    input  logic       [WAY_GROUPS-1:0] group_sleep,
    output logic                        flush_busy,
    output logic                        wake,
    input  logic                        fail_valid,
    input  way_mask_t                   fail_ways,
    input  set_t                        fail_set,
    output logic                        pass_request,
    output line_addr_t                  pass_addr,
    output logic                        pass_clear,
    input  logic                        pass_issue,
    input  logic                        visit_valid,
    input  logic                        visit_done,
    input  logic                        victim_busy,
    output way_mask_t                   walk_ways,
    output way_mask_t                   disabled_ways,
    output way_mask_t                   failed_ways,
    output way_mask_t                   noted_ways,
    output set_t       [      WAYS-1:0] noted_set
);

  logic [WAYS-1:0] noted_valid;

  sp_bank_flush #(
      .SIZE(SIZE),
      .BANK(BANK)
  ) u_flush (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .group_enable (group_enable),
      .flush_req    (flush_req),
      .flush_groups (flush_groups),
      .group_sleep  (group_sleep),
      .flush_busy   (flush_busy),
      .wake         (wake),
      .fail_valid   (fail_valid),
      .fail_ways    (fail_ways),
      .fail_set     (fail_set),
      .pass_request (pass_request),
      .pass_addr    (pass_addr),
      .pass_clear   (pass_clear),
      .pass_issue   (pass_issue),
      .visit_valid  (visit_valid),
      .visit_done   (visit_done),
      .victim_busy  (victim_busy),
      .walk_ways    (walk_ways),
      .disabled_ways(disabled_ways),
      .failed_ways  (failed_ways),
      .noted_valid  (noted_valid),
      .noted_set    (noted_set)
  );

  // The tag pipeline reads a noted way only together with its failed bit (sp_tag_pipe_flush
  // reported), so the wrapper shows the pair as one mask
  assign noted_ways = noted_valid & failed_ways;

endmodule
