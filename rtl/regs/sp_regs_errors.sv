// Error counters and logs

module sp_regs_errors
  import sp_pkg::*;
  import sp_regs_pkg::*;
(
    input logic clk,
    input logic rst,

    input err_report_t [SOURCES-1:0] report,

    // Register writes, applied ahead of the reports of the same cycle
    input logic [CATEGORIES-1:0] count_clear,
    input logic                  ue_clear_valid,
    input logic                  ue_clear_overflow,
    input logic                  ce_clear_valid,
    input logic                  ce_clear_overflow,

    output count_t   [CATEGORIES-1:0] ce_count,
    output count_t   [CATEGORIES-1:0] ue_count,
    output logic     [CATEGORIES-1:0] ue_seen,
    output err_log_t                  ue_log,
    output err_log_t                  ce_log
);

  localparam int ADD_BITS = $clog2(SOURCES * (1 + ERR_KINDS * ((1 << ERR_MORE_BITS) - 1)) + 1);

  typedef logic [ADD_BITS-1:0] add_t;

  err_report_t [SOURCES-1:0] held;
  logic        [SOURCES-1:0] held_ce;
  logic        [SOURCES-1:0] held_ue;
  add_t                      ce_add  [CATEGORIES];
  add_t                      ue_add  [CATEGORIES];
  logic        [SOURCES-1:0] ce_one;
  logic        [SOURCES-1:0] ce_two;
  logic        [SOURCES-1:0] ue_one;
  logic        [SOURCES-1:0] ue_two;

  // Register every source's report
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (rst) begin
        held[s] <= '0;
      end else begin
        held[s] <= report[s];
      end
    end
  end

  // Class of the report that each source names
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      held_ce[s] = held[s].valid && kind_corrected(held[s].kind);
      held_ue[s] = held[s].valid && !held_ce[s];
    end
  end

  // Count every report of each category, those in more included
  always_comb begin
    for (int c = 0; c < CATEGORIES; c++) begin
      ce_add[c] = '0;
      ue_add[c] = '0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      for (int k = 0; k < ERR_KINDS; k++) begin
        add_t      count;
        category_e category;
        count = held[s].valid ? add_t'(err_count(held[s], err_kind_e'(k))) : '0;
        category = kind_category(err_kind_e'(k), s == SOURCE_IO);
        if (kind_corrected(err_kind_e'(k))) begin
          ce_add[category] = ce_add[category] + count;
        end else begin
          ue_add[category] = ue_add[category] + count;
        end
      end
    end
  end

  // Find one and more than one report of each class in every source
  // These are decided from the named kind and the nonzero further counts, not from the sums
  // above, because the adder tree was too slow to feed the log and the interrupt in one cycle.
  always_comb begin
    ue_seen = '0;
    for (int s = 0; s < SOURCES; s++) begin
      ue_one[s] = held_ue[s];
      ue_two[s] = 1'b0;
      ce_one[s] = held_ce[s];
      ce_two[s] = 1'b0;
      for (int k = 0; k < ERR_KINDS; k++) begin
        logic      some;
        logic      many;
        category_e category;
        some = held[s].valid && (held[s].more[k] != '0);
        many = held[s].valid && (held[s].more[k] > ERR_MORE_BITS'(1));
        category = kind_category(err_kind_e'(k), s == SOURCE_IO);
        if (kind_corrected(err_kind_e'(k))) begin
          ce_two[s] = ce_two[s] || many || (ce_one[s] && some);
          ce_one[s] = ce_one[s] || some;
        end else begin
          ue_two[s] = ue_two[s] || many || (ue_one[s] && some);
          ue_one[s] = ue_one[s] || some;
          if (held[s].valid && ((held[s].kind == err_kind_e'(k)) || some)) begin
            ue_seen[category] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CATEGORIES; c++) begin : g_count
    logic [COUNT_BITS:0] ce_sum;
    logic [COUNT_BITS:0] ue_sum;

    // Apply a clear after the add
    // The clear comes late from the APB address decode, so it selects the result instead of
    // zeroing an adder input. The reports of one cycle never reach the limit.
    assign ce_sum = {1'b0, ce_count[c]} + (COUNT_BITS + 1)'(ce_add[c]);
    assign ue_sum = {1'b0, ue_count[c]} + (COUNT_BITS + 1)'(ue_add[c]);

    // Hold each count at its limit
    always_ff @(posedge clk) begin
      if (rst) begin
        ce_count[c] <= '0;
        ue_count[c] <= '0;
      end else if (count_clear[c]) begin
        ce_count[c] <= COUNT_BITS'(ce_add[c]);
        ue_count[c] <= COUNT_BITS'(ue_add[c]);
      end else begin
        ce_count[c] <= ce_sum[COUNT_BITS] ? '1 : ce_sum[COUNT_BITS-1:0];
        ue_count[c] <= ue_sum[COUNT_BITS] ? '1 : ue_sum[COUNT_BITS-1:0];
      end
    end
  end

  // Pick the lowest source of each class for the logs
  logic       ue_any;
  logic       ue_multiple;
  err_kind_e  ue_kind;
  source_t    ue_source;
  line_addr_t ue_addr;
  logic       ce_any;
  logic       ce_multiple;
  err_kind_e  ce_kind;
  source_t    ce_source;
  line_addr_t ce_addr;
  logic       ue_seen_before;
  logic       ce_seen_before;

  always_comb begin
    ue_any         = 1'b0;
    ue_multiple    = 1'b0;
    ue_kind        = ERR_NONE;
    ue_source      = '0;
    ue_addr        = '0;
    ce_any         = 1'b0;
    ce_multiple    = 1'b0;
    ce_kind        = ERR_NONE;
    ce_source      = '0;
    ce_addr        = '0;
    ue_seen_before = 1'b0;
    ce_seen_before = 1'b0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (held_ue[s]) begin
        ue_any    = 1'b1;
        ue_kind   = held[s].kind;
        ue_source = source_t'(s);
        ue_addr   = held[s].addr;
      end
      if (held_ce[s]) begin
        ce_any    = 1'b1;
        ce_kind   = held[s].kind;
        ce_source = source_t'(s);
        ce_addr   = held[s].addr;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      ue_multiple = ue_multiple || ue_two[s] || (ue_seen_before && ue_one[s]);
      ce_multiple = ce_multiple || ce_two[s] || (ce_seen_before && ce_one[s]);
      ue_seen_before = ue_seen_before || ue_one[s];
      ce_seen_before = ce_seen_before || ce_one[s];
    end
  end

  sp_regs_log u_ue_log (
      .clk           (clk),
      .rst           (rst),
      .clear_valid   (ue_clear_valid),
      .clear_overflow(ue_clear_overflow),
      .event_valid   (ue_any),
      .event_seen    (ue_one != '0),
      .event_multiple(ue_multiple),
      .event_kind    (ue_kind),
      .event_source  (ue_source),
      .event_addr    (ue_addr),
      .log           (ue_log)
  );

  sp_regs_log u_ce_log (
      .clk           (clk),
      .rst           (rst),
      .clear_valid   (ce_clear_valid),
      .clear_overflow(ce_clear_overflow),
      .event_valid   (ce_any),
      .event_seen    (ce_one != '0),
      .event_multiple(ce_multiple),
      .event_kind    (ce_kind),
      .event_source  (ce_source),
      .event_addr    (ce_addr),
      .log           (ce_log)
  );

endmodule
