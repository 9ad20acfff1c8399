// FIFO bench for one depth

module fifo_bench #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter int TRANSFERS = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int COUNT_BITS = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [WIDTH-1:0] payload;
    logic             tag;
  } entry_t;

  logic                    rst;
  logic                    in_valid;
  logic                    in_ready;
  entry_t                  in_data;
  logic                    out_valid;
  logic                    out_ready;
  entry_t                  out_data;
  logic   [COUNT_BITS-1:0] count;

  sp_fifo #(
      .DEPTH (DEPTH),
      .data_t(entry_t)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Reference queue and stimulus control
  entry_t expected   [$];
  int     pushed;
  int     popped;
  int     phase;
  int     in_rate;
  int     out_rate;
  logic   reset_seen;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  depth %0d: %s", DEPTH, message);
    end
  endtask

  // Compare the outputs with the reference before each edge
  always @(negedge clk) begin
    if (!rst) begin
      if (count != COUNT_BITS'(expected.size())) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      if (out_valid != (expected.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, expected.size()));
      end
      // The input side opens one cycle after reset
      if (in_ready != (expected.size() < DEPTH && !reset_seen)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, expected.size()));
      end
      if (out_valid && expected.size() != 0 && out_data != expected[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, expected[0]));
      end
    end
  end

  // Drive both sides at the rates of the current phase
  always @(posedge clk) begin
    reset_seen <= rst;
    if (rst) begin
      expected.delete();
    end else begin
      if (out_valid && out_ready) begin
        void'(expected.pop_front());
        popped++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushed++;
      end
    end
    in_valid  <= ($urandom_range(99) < in_rate);
    in_data   <= entry_t'({$urandom, $urandom});
    out_ready <= ($urandom_range(99) < out_rate);
  end

  initial begin
    done      = 1'b0;
    errors    = 0;
    pushed    = 0;
    popped    = 0;
    rst       = 1'b1;
    in_rate   = 0;
    out_rate  = 0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    // Random stalls on both sides, then fill without draining, then drain at full rate
    for (phase = 0; phase < 3; phase++) begin
      case (phase)
        0: begin
          in_rate  = 60;
          out_rate = 50;
        end
        1: begin
          in_rate  = 100;
          out_rate = 0;
        end
        default: begin
          in_rate  = 30;
          out_rate = 100;
        end
      endcase
      repeat (TRANSFERS / 3) @(posedge clk);
      if (phase == 1 && count != COUNT_BITS'(DEPTH)) begin
        fail($sformatf("not full after the fill phase, count %0d", count));
      end
    end

    // Reset in mid-traffic and push in the first cycle after it
    in_rate  = 100;
    out_rate = 50;
    repeat (5) @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (in_ready || out_valid) begin
      fail($sformatf("in_ready %b out_valid %b during reset", in_ready, out_valid));
    end
    @(posedge clk);
    rst <= 1'b0;
    repeat (50) @(posedge clk);
    in_rate  = 0;
    out_rate = 100;
    repeat (DEPTH + 5) @(posedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d entries left after draining", expected.size()));
    end

    $display("  depth %0d: %0d pushed, %0d popped, %0d mismatches", DEPTH, pushed, popped, errors);
    done = 1'b1;
  end

endmodule
