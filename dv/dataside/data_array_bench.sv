// Data array bench for one cache size

module data_array_bench
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter string NAME = "full"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int SETS = cfg_sets(SIZE);
  localparam int WORD_DATA_BITS = 64;
  localparam int WORD_CHECK_BITS = 8;
  localparam int WORD_BITS = WORD_DATA_BITS + WORD_CHECK_BITS;
  localparam int WORDS_PER_BEAT = 4;
  localparam int BEAT_STORE_BITS = WORDS_PER_BEAT * WORD_BITS;
  localparam int SET_PORT_BITS = $clog2(FULL_SETS);

  typedef logic [WORD_CHECK_BITS-1:0] check_t;

  logic rst;
  logic reset_request;
  logic reset_sampled;

  always @(posedge clk) begin
    reset_sampled <= rst;
  end

  // Gate the datapath clock, which stays open except in the stopped-clock sleep steps
  logic gate_open;
  logic gated_clk;

  sp_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_open),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  sp_data_array_if port ();

  sp_data_array #(
      .SIZE(SIZE)
  ) u_dut (
      .clk      (clk),
      .gated_clk(gated_clk),
      .rst      (rst),
      .port     (port)
  );

  // Reference parity-check columns of the (72,64) Hsiao code, by weight and then by value
  check_t column[WORD_BITS];

  function automatic void build_columns();
    int index = 0;
    for (int weight = 3; weight <= WORD_CHECK_BITS; weight += 2) begin
      for (int value = 0; value < (1 << WORD_CHECK_BITS); value++) begin
        if ($countones(value) == weight && index < WORD_DATA_BITS) begin
          column[index] = check_t'(value);
          index++;
        end
      end
    end
    for (int i = 0; i < WORD_CHECK_BITS; i++) begin
      column[WORD_DATA_BITS+i] = check_t'(1) << i;
    end
  endfunction

  // Reference contents, known only where written since the last shutdown
  line_data_t contents[int];
  poison_t    contents_poison[int];

  typedef struct {
    int         due;
    logic       known;
    line_data_t data;
    line_data_t data_mask;
    poison_t    poison;
    logic       check_flags;
    logic       corrected;
    logic       uncorrected;
  } expect_t;

  expect_t expected      [$];
  expect_t next_expect;
  int      step_count;
  int      checked_reads;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  %s: step %0d: %s", NAME, step_count, message);
    end
  endtask

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int location(int set, int way);
    return set * WAYS + way;
  endfunction

  // Check the outputs of the last edge, then drive the next request
  task automatic step(logic valid, logic write, int set, int way, line_data_t data,
                      poison_t poison);
    int enabled;
    @(negedge clk);
    step_count++;

    // Reads in flight are dropped by a reset
    if (reset_sampled) begin
      expected.delete();
      if (port.read_valid) begin
        fail("read data while in reset");
      end
    end else if (expected.size() != 0 && expected[0].due == step_count) begin
      expect_t front;
      front = expected.pop_front();
      if (!port.read_valid) begin
        fail("read data missing two cycles after the request");
      end else if (front.known) begin
        checked_reads++;
        if (((port.read_data ^ front.data) & front.data_mask) != '0) begin
          fail($sformatf(
               "read data mismatch, diff %h", (port.read_data ^ front.data) & front.data_mask));
        end
        if (port.read_poison != front.poison) begin
          fail($sformatf("poison %b, expected %b", port.read_poison, front.poison));
        end
        if (front.check_flags && (port.read_corrected != front.corrected ||
                                  port.read_uncorrected != front.uncorrected)) begin
          fail($sformatf(
               "corrected %b uncorrected %b, expected %b %b",
               port.read_corrected,
               port.read_uncorrected,
               front.corrected,
               front.uncorrected
               ));
        end
      end
    end else if (port.read_valid) begin
      fail("read data without a request two cycles before");
    end

    // Only the addressed way group is enabled
    enabled = 0;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      if (group_enable(g)) begin
        enabled++;
        if (!port.request_valid || g != int'(port.request_way) / WAY_GROUP_WAYS) begin
          fail($sformatf("way group %0d enabled without an access to it", g));
        end
      end
    end
    if (port.request_valid && !rst && enabled != 1) begin
      fail($sformatf("%0d way groups enabled for one access", enabled));
    end

    rst                 = reset_request;
    port.request_valid  = valid;
    port.request_write  = write;
    port.request_set    = SET_PORT_BITS'(set);
    port.request_way    = WAY_BITS'(way);
    port.request_data   = data;
    port.request_poison = poison;

    if (valid && !reset_request) begin
      if (write) begin
        contents[location(set, way)] = data;
        contents_poison[location(set, way)] = poison;
      end else begin
        next_expect.due = step_count + DATA_READ_LATENCY;
        next_expect.known = contents.exists(location(set, way));
        next_expect.data = next_expect.known ? contents[location(set, way)] : '0;
        next_expect.data_mask = '1;
        next_expect.poison = next_expect.known ? contents_poison[location(set, way)] : '0;
        next_expect.check_flags = 1'b1;
        next_expect.corrected = 1'b0;
        next_expect.uncorrected = 1'b0;
        for (int b = 0; b < BEATS_PER_LINE; b++) begin
          if (next_expect.poison[b]) begin
            next_expect.data_mask[b*BEAT_BITS+:BEAT_BITS] = '0;
          end
        end
        expected.push_back(next_expect);
      end
    end
  endtask

  task automatic idle(int steps = 1);
    repeat (steps) step(1'b0, 1'b0, 0, 0, '0, '0);
  endtask

  // Let the last request reach the macros, which take it on the second edge
  task automatic settle();
    idle(2);
  endtask

  task automatic write_line(int set, int way, line_data_t data, poison_t poison = '0);
    step(1'b1, 1'b1, set, way, data, poison);
  endtask

  // Read with the expectation adjusted for injected errors
  task automatic read_line(int set, int way, poison_t poison, logic corrected, logic uncorrected,
                           logic check_flags = 1'b1);
    step(1'b1, 1'b0, set, way, '0, '0);
    expected[$].poison = poison | expected[$].poison;
    expected[$].check_flags = check_flags;
    expected[$].corrected = corrected;
    expected[$].uncorrected = uncorrected;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      if (expected[$].poison[b]) begin
        expected[$].data_mask[b*BEAT_BITS+:BEAT_BITS] = '0;
      end
    end
  endtask

  // Storage of one way group's macros, reached through the RAM model
  function automatic logic group_enable(int group);
    case (group)
      0: return u_dut.gen_group[0].u_ram.en;
      1: return u_dut.gen_group[1].u_ram.en;
      2: return u_dut.gen_group[2].u_ram.en;
      default: return u_dut.gen_group[3].u_ram.en;
    endcase
  endfunction

  function automatic logic group_macro_sleep(int group);
    case (group)
      0: return u_dut.gen_group[0].u_ram.sleep;
      1: return u_dut.gen_group[1].u_ram.sleep;
      2: return u_dut.gen_group[2].u_ram.sleep;
      default: return u_dut.gen_group[3].u_ram.sleep;
    endcase
  endfunction

  task automatic check_macro_sleep(logic [WAY_GROUPS-1:0] expected_sleep, string when);
    for (int g = 0; g < WAY_GROUPS; g++) begin
      logic seen;
      seen = group_macro_sleep(g);
      if (seen !== expected_sleep[g]) begin
        fail($sformatf("way group %0d macro sleep %b %s", g, seen, when));
      end
    end
  endtask

  task automatic flip_stored(int set, int way, int position);
    int row;
    row = set * WAY_GROUP_WAYS + way % WAY_GROUP_WAYS;
    case (way / WAY_GROUP_WAYS)
      0:
      u_dut.gen_group[0].u_ram.gen_array.mem[row][position] =
          !u_dut.gen_group[0].u_ram.gen_array.mem[row][position];
      1:
      u_dut.gen_group[1].u_ram.gen_array.mem[row][position] =
          !u_dut.gen_group[1].u_ram.gen_array.mem[row][position];
      2:
      u_dut.gen_group[2].u_ram.gen_array.mem[row][position] =
          !u_dut.gen_group[2].u_ram.gen_array.mem[row][position];
      default:
      u_dut.gen_group[3].u_ram.gen_array.mem[row][position] =
          !u_dut.gen_group[3].u_ram.gen_array.mem[row][position];
    endcase
  endtask

  // A line left with an injected error is no longer a known reference
  function automatic void forget(int set, int way);
    contents.delete(location(set, way));
    contents_poison.delete(location(set, way));
  endfunction

  function automatic int stored_position(int beat, int word, int bit_index);
    return beat * BEAT_STORE_BITS + word * WORD_BITS + bit_index;
  endfunction

  // Random traffic over a few sets so that reads find written lines
  task automatic traffic(int steps, int sleeping_group = -1);
    for (int n = 0; n < steps; n++) begin
      int way;
      int set;
      set = $urandom_range(7) * (SETS / 8) + $urandom_range(1);
      do begin
        way = $urandom_range(WAYS - 1);
      end while (way / WAY_GROUP_WAYS == sleeping_group);
      if ($urandom_range(3) == 0) begin
        idle();
      end else begin
        step(1'b1, $urandom_range(1) == 0, set, way, random_line(), '0);
      end
    end
  endtask

  // Flip one bit of every stored position in turn
  task automatic single_errors();
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      for (int position = 0; position < BEAT_STORE_BITS; position++) begin
        int set;
        int way;
        set = $urandom_range(SETS - 1);
        way = $urandom_range(WAYS - 1);
        write_line(set, way, random_line());
        settle();
        flip_stored(set, way, beat * BEAT_STORE_BITS + position);
        read_line(set, way, '0, 1'b1, 1'b0);
        forget(set, way);
      end
    end
  endtask

  // Flip a pair of bits in one word and predict the syndrome
  task automatic double_error(int beat, int word, int first, int second);
    int      set;
    int      way;
    check_t  syndrome;
    poison_t poison;
    set = $urandom_range(SETS - 1);
    way = $urandom_range(WAYS - 1);
    syndrome = column[first] ^ column[second];
    poison = '0;
    poison[beat] = 1'b1;
    write_line(set, way, random_line());
    settle();
    flip_stored(set, way, stored_position(beat, word, first));
    flip_stored(set, way, stored_position(beat, word, second));
    read_line(set, way, poison, 1'b0, syndrome != '1);
    forget(set, way);
  endtask

  task automatic double_errors(int random_pairs);
    int pairs;
    pairs = 0;
    for (int first = 0; first < WORD_BITS; first++) begin
      for (int second = first + 1; second < WORD_BITS; second++) begin
        double_error(0, 0, first, second);
        double_error(1, WORDS_PER_BEAT - 1, first, second);
        pairs += 2;
      end
    end
    for (int n = 0; n < random_pairs; n++) begin
      int first;
      int second;
      first  = $urandom_range(WORD_BITS - 1);
      second = $urandom_range(WORD_BITS - 2);
      if (second >= first) begin
        second++;
      end
      double_error($urandom_range(1), $urandom_range(WORDS_PER_BEAT - 1), first, second);
      pairs++;
    end
    $display("  %s: %0d double errors", NAME, pairs);
  endtask

  // Two single errors in different words are both corrected
  task automatic spread_errors(int count);
    for (int n = 0; n < count; n++) begin
      int set;
      int way;
      int first_word;
      int second_word;
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      first_word = $urandom_range(2 * WORDS_PER_BEAT - 1);
      second_word = (first_word + 1 + $urandom_range(2 * WORDS_PER_BEAT - 2)) %
          (2 * WORDS_PER_BEAT);
      write_line(set, way, random_line());
      settle();
      flip_stored(set, way, first_word * WORD_BITS + $urandom_range(WORD_BITS - 1));
      flip_stored(set, way, second_word * WORD_BITS + $urandom_range(WORD_BITS - 1));
      read_line(set, way, '0, 1'b1, 1'b0);
      forget(set, way);
    end
  endtask

  // Poisoned writes read back poisoned, and stay so after a further single error
  task automatic poisoned_writes(int count);
    for (int n = 0; n < count; n++) begin
      int      set;
      int      way;
      poison_t poison;
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      poison = poison_t'($urandom_range(1, 3));
      write_line(set, way, random_line(), poison);
      read_line(set, way, '0, 1'b0, 1'b0);
      if (n % 2 == 1) begin
        int beat;
        settle();
        beat = poison[0] ? 0 : 1;
        flip_stored(set, way, stored_position(
                    beat, $urandom_range(WORDS_PER_BEAT - 1), $urandom_range(WORD_BITS - 1)));
        read_line(set, way, '0, 1'b0, 1'b0, 1'b0);
        forget(set, way);
      end
    end
  endtask

  // Sleep and wake a group while the gated clock is stopped. The group wakes in the cycle of a
  // read, as a bank does when a request ends its idle time.
  task automatic sleep_gate_closed(int group);
    int                    set;
    int                    way;
    logic [WAY_GROUPS-1:0] asleep;
    set = $urandom_range(SETS - 1);
    way = group * WAY_GROUP_WAYS + $urandom_range(WAY_GROUP_WAYS - 1);
    asleep = '0;
    asleep[group] = 1'b1;
    write_line(set, way, random_line());
    idle(DATA_READ_LATENCY + 1);

    // Stop the clock, then sleep the group and wake it again
    gate_open = 1'b0;
    idle(2);
    port.group_sleep[group] = 1'b1;
    idle();
    check_macro_sleep(asleep, "a cycle after sleep with the gate closed");
    idle(40);
    check_macro_sleep(asleep, "40 cycles later");
    port.group_sleep[group] = 1'b0;
    idle();
    check_macro_sleep('0, "a cycle after wake with the gate closed");

    // Sleep again, then wake with the gate and a read in one cycle
    port.group_sleep[group] = 1'b1;
    idle(20);
    check_macro_sleep(asleep, "before the waking read");
    read_line(set, way, '0, 1'b0, 1'b0);
    port.group_sleep[group] = 1'b0;
    gate_open = 1'b1;
    idle();
    check_macro_sleep('0, "when the macros take the waking read");
    idle(DATA_READ_LATENCY);
  endtask

  // Requests while in reset are ignored, and reads in flight are dropped
  task automatic reset_in_traffic();
    int set;
    int way;
    line_data_t original;
    set = 3;
    way = 9;
    original = random_line();
    write_line(set, way, original);
    traffic(20);
    step(1'b1, 1'b0, set, way, '0, '0);
    step(1'b1, 1'b0, set, way, '0, '0);
    reset_request = 1'b1;
    step(1'b1, 1'b1, set, way, random_line(), '0);
    step(1'b1, 1'b0, set, way, '0, '0);
    idle(3);

    // Read in the first cycle after reset
    reset_request = 1'b0;
    step(1'b1, 1'b0, set, way, '0, '0);
    idle(4);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    step_count = 0;
    checked_reads = 0;
    build_columns();
    rst = 1'b1;
    reset_request = 1'b1;
    port.request_valid = 1'b0;
    port.request_write = 1'b0;
    port.request_set = '0;
    port.request_way = '0;
    port.request_data = '0;
    port.request_poison = '0;
    port.group_sleep = '0;
    port.shutdown = 1'b0;
    gate_open = 1'b1;
    idle(4);
    reset_request = 1'b0;
    idle(2);

    $display("  %s: random traffic", NAME);
    traffic(3000);

    $display("  %s: single-bit errors at every position", NAME);
    single_errors();

    $display("  %s: double-bit errors", NAME);
    double_errors(1000);

    $display("  %s: single errors in two words", NAME);
    spread_errors(200);

    $display("  %s: poisoned writes", NAME);
    poisoned_writes(200);

    $display("  %s: way group sleep", NAME);
    for (int group = 0; group < WAY_GROUPS; group++) begin
      idle();
      port.group_sleep[group] = 1'b1;
      traffic(300, group);
      idle();
      port.group_sleep[group] = 1'b0;
      traffic(200);
    end

    $display("  %s: way group sleep with the gated clock stopped", NAME);
    for (int group = 0; group < WAY_GROUPS; group++) begin
      sleep_gate_closed(group);
      traffic(100);
    end

    $display("  %s: shutdown", NAME);
    idle(2);
    port.shutdown = 1'b1;
    idle(10);
    port.shutdown = 1'b0;
    contents.delete();
    contents_poison.delete();
    traffic(500);

    $display("  %s: reset in traffic", NAME);
    reset_in_traffic();
    traffic(300);
    idle(4);

    if (expected.size() != 0) begin
      fail($sformatf("%0d reads never returned", expected.size()));
    end
    $display("  %s: %0d steps, %0d checked reads, %0d mismatches", NAME, step_count, checked_reads,
             errors);
    done = 1'b1;
  end

endmodule
