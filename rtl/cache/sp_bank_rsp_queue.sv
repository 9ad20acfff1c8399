// Cache bank response queue

module sp_bank_rsp_queue
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    localparam int COUNT_BITS = $clog2(RSP_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst,

    input  logic                       push_valid,
    input  rsp_item_t                  push_item,
    output logic      [COUNT_BITS-1:0] count,

    sp_bank_rsp_if.bank rsp
);

  localparam int PTR_BITS = $clog2(RSP_QUEUE_DEPTH);

  rsp_item_t                entries   [RSP_QUEUE_DEPTH];
  logic      [PTR_BITS-1:0] read_ptr;
  logic      [PTR_BITS-1:0] write_ptr;
  logic                     queued;
  logic                     pop;
  logic                     bypass;
  logic                     enqueue;
  rsp_item_t                out_item;

  // A line goes straight out when nothing is queued ahead of it
  assign queued   = count != '0;
  assign out_item = queued ? entries[read_ptr] : push_item;
  assign pop      = queued && rsp.ready;
  assign bypass   = !queued && push_valid && rsp.ready;
  assign enqueue  = push_valid && !bypass;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (enqueue) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (enqueue && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !enqueue) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue) begin
      entries[write_ptr] <= push_item;
    end
  end

  assign rsp.valid  = queued || push_valid;
  assign rsp.core   = out_item.core;
  assign rsp.txn    = out_item.txn;
  assign rsp.kind   = out_item.kind;
  assign rsp.state  = out_item.state;
  assign rsp.error  = out_item.error;
  assign rsp.poison = out_item.poison;
  assign rsp.data   = out_item.data;

endmodule
