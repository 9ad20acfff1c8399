// Cache domain model for the power manager

module power_env
  import sp_pkg::*;
#(
    parameter int BANKS = 8
) (
    input logic clk,
    input logic rst,

    input  logic                  flush_req,
    input  logic [WAY_GROUPS-1:0] flush_groups,
    input  logic [WAY_GROUPS-1:0] group_sleep,
    input  logic [WAY_GROUPS-1:0] allocate_groups,
    output logic [     BANKS-1:0] flush_busy,
    output logic [     BANKS-1:0] bank_idle,
    output logic [     BANKS-1:0] init_done,
    output logic                  engine_idle,
    output logic                  agent_idle,
    output logic                  handler_idle,

    input  logic quiesce,
    output logic quiesced,
    input  logic core_enable,

    input logic cache_off,
    input logic cache_isolate,
    input logic rst_cache,
    input logic ram_shutdown
);

  // Knobs the tests set
  int unsigned flush_max = 40;
  int unsigned wake_max = 12;
  int unsigned init_max = 30;
  int unsigned drain_max = 30;
  int unsigned activity_rate = 10;
  int unsigned error_walk_rate = 0;
  bit          checks_on = 1'b1;
  int unsigned errors;
  int unsigned flushes;
  int unsigned wakes;
  int unsigned resets;

  initial begin
    errors  = 0;
    flushes = 0;
    wakes   = 0;
    resets  = 0;
  end

  // Per-bank countdowns
  int unsigned                  flush_left   [BANKS];
  int unsigned                  work_left    [BANKS];
  int unsigned                  init_left    [BANKS];
  int unsigned                  quiesce_left;
  int unsigned                  engine_left;
  int unsigned                  agent_left;
  int unsigned                  handler_left;
  logic        [WAY_GROUPS-1:0] sleep_seen;
  logic                         started;

  // Groups that may hold lines: allocatable at some time since their last flush
  logic        [WAY_GROUPS-1:0] holds_lines;
  logic        [WAY_GROUPS-1:0] flushing;
  logic                         core_active;

  function automatic int unsigned pick(int unsigned most);
    return (most == 0) ? 0 : $urandom_range(most);
  endfunction

  task automatic env_error(string message);
    errors++;
    $display("[%0t] ERROR env: %s", $time, message);
  endtask

  // Outputs, isolated while the cache domain is held in reset
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      flush_busy[b] = !rst_cache && (flush_left[b] != 0);
      init_done[b]  = !rst_cache && (init_left[b] == 0);
      bank_idle[b]  = !rst_cache && init_done[b] && !flush_busy[b] && (work_left[b] == 0);
    end
    engine_idle  = !rst_cache && (engine_left == 0);
    agent_idle   = !rst_cache && (agent_left == 0);
    handler_idle = !rst_cache && (handler_left == 0);
    quiesced     = !rst_cache && quiesce && started && (quiesce_left == 0);
  end

  // State moves with nonblocking updates, so the manager and the model see the same values
  logic prev_rst;
  logic prev_rst_cache;
  logic prev_cache_off;

  always @(posedge clk) begin
    int unsigned next_flush[BANKS];
    int unsigned next_work[BANKS];
    int unsigned next_init[BANKS];
    int unsigned next_quiesce;
    int unsigned next_engine;
    int unsigned next_agent;
    int unsigned next_handler;
    logic next_started;
    logic [WAY_GROUPS-1:0] next_holds;
    logic [WAY_GROUPS-1:0] next_flushing;
    logic waking;

    prev_rst <= rst;
    prev_rst_cache <= rst_cache;
    prev_cache_off <= cache_off;
    if (rst) begin
      for (int b = 0; b < BANKS; b++) begin
        flush_left[b] <= 0;
        work_left[b]  <= 0;
        init_left[b]  <= 1 + pick(init_max);
      end
      quiesce_left <= 0;
      started      <= 1'b0;
      engine_left  <= 0;
      agent_left   <= 0;
      handler_left <= 0;
      sleep_seen   <= '0;
      holds_lines  <= '1;
      flushing     <= '0;
      core_active  <= 1'b0;
    end else begin
      next_flush    = flush_left;
      next_work     = work_left;
      next_init     = init_left;
      next_quiesce  = quiesce_left;
      next_engine   = engine_left;
      next_agent    = agent_left;
      next_handler  = handler_left;
      next_started  = started;
      next_holds    = holds_lines;
      next_flushing = flushing;
      waking        = ((sleep_seen & ~group_sleep) != '0) && !rst_cache;

      // Safety checks of the sequence, from the cache side
      if (checks_on) begin
        for (int g = 0; g < WAY_GROUPS; g++) begin
          if (group_sleep[g] && !sleep_seen[g] && holds_lines[g] && !rst_cache)
            env_error($sformatf("group %0d put to sleep before its flush", g));
          if (group_sleep[g] && allocate_groups[g])
            env_error($sformatf("group %0d asleep and open for allocation", g));
        end
        if (flush_req && (flush_busy != '0)) env_error("flush_req during flush_busy");
        if (!rst_cache && !(&init_done) && group_sleep != '0)
          env_error("RAMs asleep while the reset walker writes them");
        if (ram_shutdown !== (rst_cache && !rst))
          env_error($sformatf("ram_shutdown %b with the cache domain %s", ram_shutdown,
                              rst_cache ? (rst ? "in node reset" : "held in reset") :
                                          "out of reset"));
        if (flush_req && ((flush_groups & allocate_groups) != '0))
          env_error("flush of a group still open for allocation");
        if (rst_cache && !prev_rst_cache && !prev_rst) begin
          if (holds_lines != '0)
            env_error($sformatf("cache reset with groups %b unflushed", holds_lines));
          if (core_active) env_error("cache reset while core_active was high");
          if (!cache_off || !cache_isolate) env_error("cache reset before the handover");
        end
        if (cache_off && !prev_cache_off && holds_lines != '0)
          env_error("snoop responder handed over with lines in the cache");
      end

      // core_active follows core_enable and init_done one cycle late
      core_active <= core_enable && !rst_cache && (&init_done);

      // Track what the groups may hold
      next_holds = next_holds | (allocate_groups & ~group_sleep);
      if (flush_req) begin
        next_flushing = next_flushing | flush_groups;
        flushes++;
      end

      // Walks end, and a flushed group is empty once every walk is over
      for (int b = 0; b < BANKS; b++) begin
        if (next_flush[b] != 0) next_flush[b]--;
      end
      if (flushing != '0 && flush_busy == '0 && !flush_req) begin
        next_holds = next_holds & ~(flushing & ~allocate_groups);
        next_flushing = '0;
      end

      // Start walks: a flush, a group wake, or a tag error walk at any time
      for (int b = 0; b < BANKS; b++) begin
        if (flush_req) next_flush[b] = 1 + pick(flush_max);
        if (waking) next_flush[b] = 1 + pick(wake_max);
        if (!rst_cache && init_done[b] && error_walk_rate != 0 && $urandom_range(
                999
            ) < error_walk_rate)
          next_flush[b] = next_flush[b] + 1 + pick(8);
      end
      if (waking) wakes++;
      sleep_seen <= group_sleep;

      // Reset walk of the tags
      for (int b = 0; b < BANKS; b++) begin
        if (rst_cache) next_init[b] = 1 + pick(init_max);
        else if (next_init[b] != 0) next_init[b]--;
      end

      if (rst_cache) begin
        for (int b = 0; b < BANKS; b++) begin
          next_flush[b] = 0;
          next_work[b]  = 0;
        end
        next_engine   = 0;
        next_agent    = 0;
        next_handler  = 0;
        next_quiesce  = 0;
        next_started  = 1'b0;
        next_flushing = '0;
        // A cache held in reset comes back empty
        next_holds    = '0;
        if (!prev_rst_cache) resets++;
      end else begin
        // Work keeps arriving from remote snoops until the responder takes them over
        for (int b = 0; b < BANKS; b++) begin
          if (next_work[b] != 0) next_work[b]--;
          else if (!cache_off && $urandom_range(999) < activity_rate)
            next_work[b] = 1 + pick(6);
        end
        if (next_engine != 0) next_engine--;
        else if (!cache_off && $urandom_range(999) < activity_rate) next_engine = 1 + pick(4);
        if (next_agent != 0) next_agent--;
        else if (!cache_off && $urandom_range(999) < activity_rate) next_agent = 1 + pick(4);
        if (next_handler != 0) next_handler--;
        else if (!cache_off && $urandom_range(999) < activity_rate) next_handler = 1 + pick(4);

        // Core ports drain after quiesce
        if (!quiesce) begin
          next_started = 1'b0;
        end else if (!started) begin
          next_started = 1'b1;
          next_quiesce = pick(drain_max);
        end else if (next_quiesce != 0) begin
          next_quiesce--;
        end
      end

      flush_left   <= next_flush;
      work_left    <= next_work;
      init_left    <= next_init;
      quiesce_left <= next_quiesce;
      engine_left  <= next_engine;
      agent_left   <= next_agent;
      handler_left <= next_handler;
      started      <= next_started;
      holds_lines  <= next_holds;
      flushing     <= next_flushing;
    end
  end

endmodule
