// Coverage case probes

package sp_top_cover_pkg;
  import sp_pkg::*;

  // Counted over every node and bank since the last clear. A refusal is a cycle in which a miss
  // tracker waits for a writeback buffer reservation that the buffer does not allow its bank.
  int snoop_errors[err_kind_e];
  int response_queue_full;
  int reservations_refused;
  int data_granted[state_e];

  function automatic void clear();
    snoop_errors.delete();
    data_granted.delete();
    response_queue_full = 0;
    reservations_refused = 0;
  endfunction

  function automatic int snoop_errors_of(err_kind_e kind);
    return snoop_errors.exists(kind) ? snoop_errors[kind] : 0;
  endfunction

  function automatic int granted_of(state_e state);
    return data_granted.exists(state) ? data_granted[state] : 0;
  endfunction
endpackage

// Errors that a snoop lookup reports
module sp_top_snoop_error_probe
  import sp_pkg::*;
(
    input logic      clk,
    input logic      lookup,
    input logic      report_valid,
    input err_kind_e report_kind
);

  always @(posedge clk) begin
    if (lookup === 1'b1 && report_valid === 1'b1) begin
      if (!sp_top_cover_pkg::snoop_errors.exists(report_kind))
        sp_top_cover_pkg::snoop_errors[report_kind] = 0;
      sp_top_cover_pkg::snoop_errors[report_kind]++;
    end
  end

endmodule

// A bank response queue that holds its last line
module sp_top_rsp_queue_probe #(
    parameter int COUNT_BITS = 3
) (
    input logic                  clk,
    input logic                  rst,
    input logic [COUNT_BITS-1:0] count
);

  always @(posedge clk) begin
    if (rst === 1'b0 && int'(count) == sp_bank_pkg::RSP_QUEUE_DEPTH)
      sp_top_cover_pkg::response_queue_full++;
  end

endmodule

// The state of every Data taken by the cache agent
module sp_top_agent_probe
  import sp_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input logic     answer_taken,
    input msg_hdr_t answer
);

  always @(posedge clk) begin
    if (rst === 1'b0) begin
      if (answer_taken === 1'b1 && answer.msg_type == MSG_DATA) begin
        if (!sp_top_cover_pkg::data_granted.exists(answer.state))
          sp_top_cover_pkg::data_granted[answer.state] = 0;
        sp_top_cover_pkg::data_granted[answer.state]++;
      end
    end
  end

endmodule

bind sp_tag_pipe sp_top_snoop_error_probe u_cover_probe (
    .clk         (clk),
    .lookup      (is_snoop),
    .report_valid(snoop_report),
    .report_kind (snoop_report_kind)
);

bind sp_bank_rsp_queue sp_top_rsp_queue_probe #(
    .COUNT_BITS(COUNT_BITS)
) u_cover_probe (
    .clk  (clk),
    .rst  (rst),
    .count(count)
);

bind sp_cache_agent sp_top_agent_probe u_cover_probe (
    .clk         (clk),
    .rst         (rst),
    .answer_taken(rsp_valid_q && rsp_drain),
    .answer      (rsp_hdr_q)
);
