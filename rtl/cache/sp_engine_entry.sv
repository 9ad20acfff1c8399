// Coherence engine table entry

module sp_engine_entry
  import sp_pkg::*;
#(
    parameter int TAG_BITS = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       test_enable,
    input logic [IDLE_COUNT_BITS-1:0] idle_limit,

    // New request from the entry's bank
    input logic                         alloc_valid,
    input logic         [ TAG_BITS-1:0] alloc_tag,
    input core_snp_op_e                 alloc_op,
    input line_addr_t                   alloc_addr,
    input logic         [NUM_CORES-1:0] alloc_cores,

    // Snoops taken by the issue stages, and answers from the response stage
    input logic       [NUM_CORES-1:0] sent,
    input logic       [NUM_CORES-1:0] answered,
    input logic       [NUM_CORES-1:0] answered_shared,
    input logic                       data_valid,
    input line_data_t                 data_in,
    input poison_t                    poison_in,

    // Done taken by the bank
    input logic release_entry,

    output logic                         valid,
    output logic         [ TAG_BITS-1:0] tag,
    output core_snp_op_e                 op,
    output line_addr_t                   addr,
    output logic         [NUM_CORES-1:0] unsent,
    output logic         [NUM_CORES-1:0] shared,
    output logic                         dirty,
    output line_data_t                   data,
    output poison_t                      poison,
    output logic                         complete,
    output logic                         gate_enable
);

  typedef struct packed {
    logic                 valid;
    logic [TAG_BITS-1:0]  tag;
    core_snp_op_e         op;
    line_addr_t           addr;
    logic [NUM_CORES-1:0] unsent;
    logic [NUM_CORES-1:0] pending;
    logic [NUM_CORES-1:0] shared;
    logic                 dirty;
  } entry_t;

  entry_t entry;
  entry_t next;
  logic   write;
  logic   entry_clk;
  logic   data_clk;

  // Next state
  always_comb begin
    next = entry;
    if (alloc_valid) begin
      next.valid   = 1'b1;
      next.tag     = alloc_tag;
      next.op      = alloc_op;
      next.addr    = alloc_addr;
      next.unsent  = alloc_cores;
      next.pending = alloc_cores;
      next.shared  = '0;
      next.dirty   = 1'b0;
    end else begin
      next.unsent  = entry.unsent & ~sent;
      next.pending = entry.pending & ~answered;
      next.shared  = entry.shared | (answered & answered_shared);
      if (data_valid) begin
        next.dirty = 1'b1;
      end
      if (release_entry) begin
        next.valid = 1'b0;
      end
    end
  end

  // Clock the entry only in cycles that change it. A line always arrives with
  // its core's answer, so data_valid needs no term of its own.
  assign write = rst || alloc_valid || (|sent) || (|answered) || release_entry;
  sp_idle_gate #(
      .IDLE_BITS(IDLE_COUNT_BITS)
  ) u_gate (
      .clk        (clk),
      .rst        (rst),
      .test_enable(test_enable),
      .active     (write),
      .idle_limit (idle_limit),
      .gate_enable(gate_enable),
      .gated_clk  (entry_clk)
  );

  always_ff @(posedge entry_clk) begin
    if (rst) begin
      entry <= '0;
    end else begin
      entry <= next;
    end
  end

  // Clock the line only when dirty data arrives, and give it no reset
  // The load keeps its own enable, because test_enable holds the gate open in every cycle.
  sp_clock_gate u_data_gate (
      .clk        (clk),
      .enable     (data_valid),
      .test_enable(test_enable),
      .gated_clk  (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (data_valid) begin
      data   <= data_in;
      poison <= poison_in;
    end
  end

  assign valid    = entry.valid;
  assign tag      = entry.tag;
  assign op       = entry.op;
  assign addr     = entry.addr;
  assign unsent   = entry.unsent;
  assign shared   = entry.shared;
  assign dirty    = entry.dirty;
  assign complete = entry.valid && (entry.pending == '0);

endmodule
