// Cache bank RAM sleep tests, included in the testbench module

localparam int SLEEP_IDLE_CYCLES = 1000;
localparam int SLEEP_FOLLOW_CYCLES = 2;
localparam int SLEEP_IDLE_SLACK = 4;
localparam int WAKE_EXTRA_CYCLES = 2;
localparam int SLEEP_HISTORY = 8;

// An unloaded hit reads its data macros two cycles before its response, and its tags five
localparam int DATA_READ_TO_RESPONSE = 2;
localparam int TAG_READ_TO_RESPONSE = 5;

// Sleep inputs of the bank's RAM wrappers
logic [WAY_GROUPS-1:0] data_sleep;
logic [      WAYS-1:0] tag_sleep;
logic [WAY_GROUPS-1:0] dir_sleep;

assign data_sleep[0] = u_bank.u_data.gen_group[0].u_ram.sleep;
assign data_sleep[1] = u_bank.u_data.gen_group[1].u_ram.sleep;
assign data_sleep[2] = u_bank.u_data.gen_group[2].u_ram.sleep;
assign data_sleep[3] = u_bank.u_data.gen_group[3].u_ram.sleep;

for (genvar w = 0; w < WAYS; w++) begin : gen_tag_sleep
  assign tag_sleep[w] = u_bank.u_pipe.u_array.gen_way[w].u_tag.sleep;
end

for (genvar g = 0; g < WAY_GROUPS; g++) begin : gen_dir_sleep
  assign dir_sleep[g] = u_bank.u_pipe.u_array.gen_group[g].u_dir.sleep;
end

// Recent sleep inputs, and what one watched core's hit saw
logic   [WAY_GROUPS-1:0] data_sleep_past       [SLEEP_HISTORY];
logic   [      WAYS-1:0] tag_sleep_past        [SLEEP_HISTORY];
logic   [WAY_GROUPS-1:0] dir_sleep_past        [SLEEP_HISTORY];
int                      watch_core = -1;
longint                  watch_wake;
longint                  watch_offer;
longint                  watch_response;
longint                  watch_data_awake;
logic   [WAY_GROUPS-1:0] watch_data_read_sleep;
logic   [      WAYS-1:0] watch_tag_read_sleep;
logic   [WAY_GROUPS-1:0] watch_dir_read_sleep;

function automatic int past_index(longint now, int back);
  return int'((now + longint'(SLEEP_HISTORY) - longint'(back)) % longint'(SLEEP_HISTORY));
endfunction

always @(posedge clk) begin
  if (!rst && (watch_core >= 0)) begin
    if (req.wake[watch_core] && (watch_wake < 0)) begin
      watch_wake = cycle;
    end
    if ((watch_wake >= 0) && (watch_data_awake < 0) && (data_sleep == '0)) begin
      watch_data_awake = cycle;
    end
    if (req.valid[watch_core] && (watch_offer < 0)) begin
      watch_offer = cycle;
    end

    // Collect the sleep inputs from each read of the hit to its response
    if (rsp.valid && rsp.ready && (int'(rsp.core) == watch_core) && (watch_response < 0)) begin
      watch_response        = cycle;
      watch_data_read_sleep = data_sleep;
      watch_tag_read_sleep  = tag_sleep;
      watch_dir_read_sleep  = dir_sleep;
      for (int back = 1; back <= TAG_READ_TO_RESPONSE; back++) begin
        if (back <= DATA_READ_TO_RESPONSE) begin
          watch_data_read_sleep |= data_sleep_past[past_index(cycle, back)];
        end
        watch_tag_read_sleep |= tag_sleep_past[past_index(cycle, back)];
        watch_dir_read_sleep |= dir_sleep_past[past_index(cycle, back)];
      end
    end
  end

  data_sleep_past[past_index(cycle, 0)] = data_sleep;
  tag_sleep_past[past_index(cycle, 0)]  = tag_sleep;
  dir_sleep_past[past_index(cycle, 0)]  = dir_sleep;
end

// Read a line that the bank holds, timed from its offer to its response
task automatic timed_hit(int c, line_addr_t line, output int latency);
  int requests;
  requests         = home_requests;
  watch_wake       = -1;
  watch_offer      = -1;
  watch_response   = -1;
  watch_data_awake = -1;
  watch_core       = c;
  single_request(c, CORE_RD_SHARED, line, 1'b0);
  watch_core = -1;
  if (home_requests != requests) begin
    fail($sformatf("read of %h by core %0d went to the home", line, c));
  end
  if ((watch_offer < 0) || (watch_response < 0)) begin
    fail($sformatf("read of %h by core %0d was not seen", line, c));
    latency = 1000;
    return;
  end
  latency = int'(watch_response - watch_offer);
endtask

// Sleep of one kind of RAM during an idle span
typedef struct {
  string  name;
  int     count;
  longint first_sleep[WAYS];
  int     woke[WAYS];
} ram_sleep_t;

function automatic ram_sleep_t new_ram_sleep(string name, int count);
  ram_sleep_t rams;
  rams.name  = name;
  rams.count = count;
  for (int i = 0; i < WAYS; i++) begin
    rams.first_sleep[i] = -1;
    rams.woke[i]        = 0;
  end
  return rams;
endfunction

function automatic void sample_ram_sleep(ref ram_sleep_t rams, input logic [WAYS-1:0] sleep,
                                         input longint now);
  for (int i = 0; i < rams.count; i++) begin
    if (sleep[i] && (rams.first_sleep[i] < 0)) begin
      rams.first_sleep[i] = now;
    end else if (!sleep[i] && (rams.first_sleep[i] >= 0)) begin
      rams.woke[i]++;
    end
  end
endfunction

// Each RAM must follow the bank's sleep within the limit and stay asleep
task automatic check_ram_sleep(string label, ram_sleep_t rams, longint bank_sleep);
  string  never;
  string  late;
  string  woke;
  longint delay;
  int     delay_max;
  never     = "";
  late      = "";
  woke      = "";
  delay_max = 0;
  for (int i = 0; i < rams.count; i++) begin
    if (rams.first_sleep[i] < 0) begin
      never = {never, $sformatf(" %0d", i)};
      continue;
    end
    delay = rams.first_sleep[i] - bank_sleep;
    delay_max = (int'(delay) > delay_max) ? int'(delay) : delay_max;
    if ((delay < 0) || (delay > longint'(SLEEP_FOLLOW_CYCLES))) begin
      late = {late, $sformatf(" %0d (%0d)", i, delay)};
    end
    if (rams.woke[i] != 0) begin
      woke = {woke, $sformatf(" %0d (%0d cycles)", i, rams.woke[i])};
    end
  end
  if (never == "") begin
    $display("  %s: %s RAMs asleep, the last %0d cycles after the bank sleep", label, rams.name,
             delay_max);
  end else begin
    fail($sformatf(
         "%s: %s RAMs%s never slept in %0d idle cycles", label, rams.name, never, SLEEP_IDLE_CYCLES
         ));
  end
  if (late != "") begin
    fail($sformatf(
         "%s: %s RAMs outside %0d cycles of the bank sleep, by index (cycles):%s",
         label,
         rams.name,
         SLEEP_FOLLOW_CYCLES,
         late
         ));
  end
  if (woke != "") begin
    fail($sformatf("%s: %s RAMs woke while the bank idled:%s", label, rams.name, woke));
  end
endtask

// Miss, awake hit, a long idle, then the same hit again
task automatic sleep_case(string label, bit test_mode, int gate_idle, int sleep_idle,
                          line_addr_t line);
  int         awake_latency;
  int         asleep_latency;
  longint     idle_start;
  longint     gate_closed;
  longint     bank_sleep;
  int         bank_woke;
  int         errors_before;
  string      outcome;
  ram_sleep_t data_rams;
  ram_sleep_t tag_rams;
  ram_sleep_t dir_rams;

  $display("[%0d] %s: gate idle %0d, sleep idle %0d, test_enable %0d", cycle, label, gate_idle,
           sleep_idle, test_mode);
  errors_before = errors;

  // Change test_enable only across a reset, as the top-level tests do
  if (test_enable != test_mode) begin
    @(negedge clk);
    test_enable = test_mode;
    reset_bank();
  end
  cfg.gate_idle  = 8'(gate_idle);
  cfg.sleep_idle = 12'(sleep_idle);
  repeat (2) @(posedge clk);

  // Fill the line, then hit it while the bank is awake
  single_request(0, CORE_RD_SHARED, line, 1'b0);
  timed_hit(1, line, awake_latency);
  if (watch_data_read_sleep != '0) begin
    fail($sformatf("%s: data RAMs %b asleep during the awake hit", label, watch_data_read_sleep));
  end
  $display("  %s: awake hit %0d cycles from offer to response", label, awake_latency);

  // Idle, watching the bank sleep and every RAM follow it
  idle_start  = last_activity;
  gate_closed = -1;
  bank_sleep  = -1;
  bank_woke   = 0;
  data_rams   = new_ram_sleep("data", WAY_GROUPS);
  tag_rams    = new_ram_sleep("tag", WAYS);
  dir_rams    = new_ram_sleep("directory", WAY_GROUPS);
  while (cycle - idle_start < longint'(SLEEP_IDLE_CYCLES)) begin
    @(posedge clk);
    if (!gate_enable && (gate_closed < 0)) begin
      gate_closed = cycle;
    end
    if (u_bank.sleep && (bank_sleep < 0)) begin
      bank_sleep = cycle;
    end else if (!u_bank.sleep && (bank_sleep >= 0)) begin
      bank_woke++;
    end
    sample_ram_sleep(data_rams, WAYS'(data_sleep), cycle);
    sample_ram_sleep(tag_rams, tag_sleep, cycle);
    sample_ram_sleep(dir_rams, WAYS'(dir_sleep), cycle);
  end
  if (last_activity != idle_start) begin
    fail($sformatf("%s: traffic during the idle span", label));
  end
  if (gate_closed >= 0) begin
    $display("  %s: gate closed %0d cycles after the last transfer", label,
             gate_closed - idle_start);
  end else begin
    $display("  %s: gate enable stayed high", label);
  end

  if (bank_sleep < 0) begin
    fail($sformatf("%s: bank never slept in %0d idle cycles", label, SLEEP_IDLE_CYCLES));
  end else begin
    $display("  %s: bank slept %0d cycles after the last transfer", label, bank_sleep - idle_start);
    if ((bank_sleep - idle_start < longint'(sleep_idle)) ||
        (bank_sleep - idle_start > longint'(sleep_idle) + longint'(SLEEP_IDLE_SLACK))) begin
      fail($sformatf(
           "%s: bank slept %0d cycles after the last transfer, idle count %0d",
           label,
           bank_sleep - idle_start,
           sleep_idle
           ));
    end
    if (bank_woke != 0) begin
      fail($sformatf("%s: bank sleep fell for %0d cycles while idle", label, bank_woke));
    end
    check_ram_sleep(label, data_rams, bank_sleep);
    check_ram_sleep(label, tag_rams, bank_sleep);
    check_ram_sleep(label, dir_rams, bank_sleep);
  end

  // Hit that wakes the bank
  timed_hit(2, line, asleep_latency);
  $display("  %s: hit after the idle %0d cycles from offer to response, %0d awake", label,
           asleep_latency, awake_latency);
  if (watch_data_awake >= 0) begin
    $display("  %s: data RAMs awake %0d cycles after the wake", label,
             watch_data_awake - watch_wake);
  end
  if (asleep_latency > awake_latency + WAKE_EXTRA_CYCLES) begin
    fail($sformatf("%s: waking added %0d cycles to a hit", label, asleep_latency - awake_latency));
  end
  if (watch_data_read_sleep != '0) begin
    fail($sformatf("%s: data RAMs %b asleep when the hit read them", label, watch_data_read_sleep));
  end
  if ((watch_tag_read_sleep != '0) || (watch_dir_read_sleep != '0)) begin
    fail($sformatf(
         "%s: tag RAMs %b, directory RAMs %b asleep when the hit looked up",
         label,
         watch_tag_read_sleep,
         watch_dir_read_sleep
         ));
  end

  outcome = (errors == errors_before) ? "done" : "failed";
  $display("[%0d] %s: %s", cycle, label, outcome);
endtask

task automatic test_data_sleep();
  grant_s_pct   = 100;
  rsp_ready_pct = 100;
  ack_delay_max = 1;
  if ((CFG_DEFAULT.gate_idle != 8'd8) || (CFG_DEFAULT.sleep_idle != 12'd256)) begin
    fail($sformatf(
         "GATE resets to gate idle %0d, sleep idle %0d",
         CFG_DEFAULT.gate_idle,
         CFG_DEFAULT.sleep_idle
         ));
  end

  sleep_case("reset counts", 1'b0, 8, 256, make_line(80, 'h900));
  sleep_case("reset counts, test_enable", 1'b1, 8, 256, make_line(81, 'h901));
  sleep_case("sleep idle below gate idle", 1'b0, 8, 4, make_line(82, 'h902));
  sleep_case("sleep idle above gate idle 20", 1'b0, 20, 64, make_line(83, 'h903));
endtask
