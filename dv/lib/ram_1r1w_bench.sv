// 1R1W RAM bench for one shape

module ram_1r1w_bench #(
    parameter int DEPTH  = 64,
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
  typedef logic [ADDR_BITS-1:0] addr_t;

  logic  ren;
  addr_t raddr;
  word_t rdata;
  logic  wen;
  addr_t waddr;
  word_t wdata;
  logic  sleep;
  logic  shutdown;

  sp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk     (clk),
      .ren     (ren),
      .raddr   (raddr),
      .rdata   (rdata),
      .wen     (wen),
      .waddr   (waddr),
      .wdata   (wdata),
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
  int    collisions;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  1r1w %0dx%0d: %s", DEPTH, WIDTH, message);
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
  task automatic step(logic read, addr_t read_address, logic write, addr_t write_address,
                      word_t data);
    logic awake;
    @(negedge clk);
    if (expect_known && rdata != expected) begin
      fail($sformatf("read data %h, expected %h", rdata, expected));
    end
    if (expect_hold && rdata != last_rdata) begin
      fail($sformatf("output changed to %h while idle, held %h", rdata, last_rdata));
    end
    expect_hold  = (expect_known || expect_hold) && !read;
    last_rdata   = rdata;
    expect_known = 1'b0;
    ren          = read;
    raddr        = read_address;
    wen          = write;
    waddr        = write_address;
    wdata        = data;
    awake        = !sleep && !shutdown;

    // The read sees the contents before this edge's write
    if (read && awake && contents.exists(int'(read_address))) begin
      expected     = contents[int'(read_address)];
      expect_known = 1'b1;
      reads++;
      if (write && read_address == write_address) begin
        collisions++;
      end
    end
    if (write && awake) begin
      contents[int'(write_address)] = data;
      writes++;
    end
  endtask

  task automatic traffic(int cycles);
    addr_t read_address;
    addr_t write_address;
    for (int n = 0; n < cycles; n++) begin
      read_address  = addr_t'($urandom_range(DEPTH - 1));
      write_address = ($urandom_range(7) == 0) ? read_address : addr_t'($urandom_range(DEPTH - 1));
      step($urandom_range(2) != 0, read_address, $urandom_range(1) == 0, write_address,
           random_word());
    end
  endtask

  task automatic idle();
    step(1'b0, '0, 1'b0, '0, '0);
  endtask

  int asleep_accesses;

  initial begin
    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    writes       = 0;
    collisions   = 0;
    expect_known = 1'b0;
    expect_hold  = 1'b0;
    sleep        = 1'b0;
    shutdown     = 1'b0;
    ren          = 1'b0;
    wen          = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;

    // Random reads and writes, some to one address in one cycle
    traffic(CYCLES);

    // Sleep keeps the contents
    idle();
    sleep = 1'b1;
    repeat (20) idle();
    sleep = 1'b0;
    traffic(CYCLES / 4);

    // Shutdown loses them
    idle();
    shutdown = 1'b1;
    repeat (10) idle();
    shutdown = 1'b0;
    contents.delete();
    traffic(CYCLES / 4);

    // One read while asleep must fire the checker
    $display("  1r1w %0dx%0d: one read while asleep, so the checker reports one error next", DEPTH,
             WIDTH);
    idle();
    sleep = 1'b1;
    step(1'b1, '0, 1'b0, '0, '0);
    idle();
    expect_hold = 1'b0;
    sleep = 1'b0;
    idle();
    asleep_accesses = int'(u_ram.u_sp_ram_1r1w_checker.asleep_accesses);
    if (asleep_accesses != 1) begin
      fail($sformatf("checker saw %0d accesses while asleep, expected 1", asleep_accesses));
    end

    $display("  1r1w %0dx%0d: %0d writes, %0d checked reads, %0d same-address, %0d mismatches",
             DEPTH, WIDTH, writes, reads, collisions, errors);
    done = 1'b1;
  end

endmodule
