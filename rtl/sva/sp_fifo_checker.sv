// FIFO checker

module sp_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [COUNT_BITS-1:0] count
);

  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  // Bounds, where the count can hold more than the depth
  if ((2 ** COUNT_BITS) - 1 > DEPTH) begin : gen_count_range
    count_in_range :
    assert property (@(posedge clk) disable iff (rst) count <= FULL_COUNT)
    else $error("FIFO count %0d over depth %0d", count, DEPTH);
  end

  no_overflow :
  assert property (@(posedge clk) disable iff (rst) in_ready |-> count != FULL_COUNT)
  else $error("FIFO accepts while full");

  no_underflow :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> count != '0)
  else $error("FIFO offers data while empty");

  // Output holds until taken
  out_stable :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("FIFO output changed before it was taken");

  // Data leaves in the order it arrived
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (out_valid && out_ready) begin
        data_order :
        assert (expected.size() != 0 && out_data == expected[0])
        else $error("FIFO data out of order");
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

endmodule

`ifndef SYNTHESIS
bind sp_fifo sp_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH($bits(data_t))
) u_sp_fifo_checker (.*);
`endif
