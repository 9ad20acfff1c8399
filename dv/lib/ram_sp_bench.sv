// Single-port RAM bench for one shape

module ram_sp_bench #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int MACRO  = -1,
    parameter int CYCLES = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [WIDTH-1:0] word_t;

  logic                  en;
  logic                  we;
  logic  [ADDR_BITS-1:0] addr;
  word_t                 wdata;
  word_t                 rdata;
  logic                  sleep;
  logic                  shutdown;

  sp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk     (clk),
      .en      (en),
      .we      (we),
      .addr    (addr),
      .wdata   (wdata),
      .rdata   (rdata),
      .sleep   (sleep),
      .shutdown(shutdown)
  );

  // Reference contents, known only where written since the last shutdown
  word_t contents     [int];
  word_t expected;
  logic  expect_known;
  logic  expect_hold;
  word_t last_rdata;
  int    reads;
  int    writes;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  sp %0dx%0d: %s", DEPTH, WIDTH, message);
    end
  endtask

  function automatic word_t random_word();
    word_t value;
    for (int i = 0; i < WIDTH; i++) begin
      value[i] = 1'($urandom);
    end
    return value;
  endfunction

  // Check the result of the previous edge, then drive the next access
  task automatic step(logic access, logic write, logic [ADDR_BITS-1:0] address, word_t data);
    @(negedge clk);
    if (expect_known && rdata != expected) begin
      fail($sformatf("read data %h, expected %h", rdata, expected));
    end
    if (expect_hold && rdata != last_rdata) begin
      fail($sformatf("output changed to %h while idle, held %h", rdata, last_rdata));
    end
    expect_hold  = (expect_known || expect_hold) && !access;
    last_rdata   = rdata;
    expect_known = 1'b0;
    en           = access;
    we           = write;
    addr         = address;
    wdata        = data;
    if (access && !sleep && !shutdown) begin
      if (write) begin
        contents[int'(address)] = data;
        writes++;
      end else if (contents.exists(int'(address))) begin
        expected     = contents[int'(address)];
        expect_known = 1'b1;
        reads++;
      end
    end
  endtask

  task automatic traffic(int cycles);
    for (int n = 0; n < cycles; n++) begin
      step($urandom_range(3) != 0, $urandom_range(1) == 0, ADDR_BITS'($urandom_range(DEPTH - 1)),
           random_word());
    end
  endtask

  int asleep_accesses;

  initial begin
    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    writes       = 0;
    expect_known = 1'b0;
    expect_hold  = 1'b0;
    sleep        = 1'b0;
    shutdown     = 1'b0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;

    // Random reads and writes
    traffic(CYCLES);

    // Sleep keeps the contents
    step(1'b0, 1'b0, '0, '0);
    sleep = 1'b1;
    repeat (20) step(1'b0, 1'b0, '0, '0);
    sleep = 1'b0;
    traffic(CYCLES / 4);

    // Shutdown loses them
    step(1'b0, 1'b0, '0, '0);
    shutdown = 1'b1;
    repeat (10) step(1'b0, 1'b0, '0, '0);
    shutdown = 1'b0;
    contents.delete();
    traffic(CYCLES / 4);

    // One read while asleep must fire the checker
    $display("  sp %0dx%0d: one read while asleep, so the checker reports one error next", DEPTH,
             WIDTH);
    step(1'b0, 1'b0, '0, '0);
    sleep = 1'b1;
    step(1'b1, 1'b0, '0, '0);
    step(1'b0, 1'b0, '0, '0);
    expect_hold = 1'b0;
    sleep = 1'b0;
    step(1'b0, 1'b0, '0, '0);
    asleep_accesses = int'(u_ram.u_sp_ram_sp_checker.asleep_accesses);
    if (asleep_accesses != 1) begin
      fail($sformatf("checker saw %0d accesses while asleep, expected 1", asleep_accesses));
    end

    $display("  sp %0dx%0d: %0d writes, %0d checked reads, %0d mismatches", DEPTH, WIDTH, writes,
             reads, errors);
    done = 1'b1;
  end

endmodule
