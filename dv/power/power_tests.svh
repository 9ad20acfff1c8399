// Power manager tests

localparam int WAIT_LIMIT = 20000;

task automatic tick(int count = 1);
  repeat (count) @(negedge clk);
endtask

task automatic write_reg(int unsigned offset, logic [31:0] data);
  bit error;
  apb.write(12'(offset), data, error);
  if (error) tb_error($sformatf("PSLVERR or no PREADY on a write of %h", offset));
endtask

task automatic read_reg(int unsigned offset, output logic [31:0] data);
  bit error;
  apb.read(12'(offset), data, error);
  if (error) tb_error($sformatf("PSLVERR or no PREADY on a read of %h", offset));
endtask

task automatic expect_reg(int unsigned offset, logic [31:0] expected, string what);
  logic [31:0] data;
  read_reg(offset, data);
  if (data !== expected) tb_error($sformatf("%s reads %h, expected %h", what, data, expected));
endtask

// Poll POWER_STATUS until no sequence runs
task automatic wait_idle(string what);
  logic [31:0] status;
  int polls = 0;
  do begin
    read_reg(SP_NODE_POWER_STATUS_OFFSET, status);
    polls++;
    if (polls * 3 > WAIT_LIMIT) begin
      tb_error($sformatf("%s still busy, POWER_STATUS %h", what, status));
      return;
    end
  end while ((status & SP_NODE_POWER_STATUS_BUSY_MASK) != 0);
endtask

// One SoC request, held until its answer
task automatic soc_request(bit on, output bit accepted);
  int waited = 0;
  @(negedge clk);
  power_req_valid = 1'b1;
  power_req_on = on;
  do begin
    @(negedge clk);
    waited++;
  end while (!(power_accept || power_deny) && waited < 8);
  if (!(power_accept || power_deny)) tb_error("SoC request got no answer");
  accepted = power_accept;
  power_req_valid = 1'b0;
endtask

task automatic expect_soc(bit on, bit accept, string what);
  bit accepted;
  soc_request(on, accepted);
  if (accepted != accept)
    tb_error($sformatf("%s: SoC %s request %s", what, on ? "on" : "off",
                       accepted ? "accepted" : "denied"));
endtask

task automatic clear_event();
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'(1) << SP_NODE_IRQ_POWER);
endtask

task automatic apply_reset(int cycles);
  @(negedge clk);
  rst = 1'b1;
  power_req_valid = 1'b0;
  tick(cycles);
  rst = 1'b0;
endtask

task automatic test_reset_values();
  $display("[%0d] reset values", cycle);
  expect_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF, "WAY_ENABLE");
  expect_reg(SP_NODE_POWER_CTRL_OFFSET, 0, "POWER_CTRL");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_POWER_STATUS_RESET, "POWER_STATUS");
endtask

task automatic test_way_shutdown();
  int flushes = env.flushes;
  $display("[%0d] way shutdown of group 3", cycle);
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 32'(1) << SP_NODE_IRQ_POWER);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h7);
  if (cfg.way_group_enable != 4'h7) tb_error("group 3 still open after its write");
  wait_idle("way shutdown");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'h70, "POWER_STATUS after shutdown");
  if (env.flushes != flushes + 1) tb_error("way shutdown sent no flush");
  if (!irq) tb_error("no interrupt at the end of a way shutdown");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h80, "IRQ_STATUS after shutdown");
  clear_event();

  $display("[%0d] group wake of group 3", cycle);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  if (cfg.way_group_enable != 4'h7) tb_error("group 3 open before its wake ended");
  wait_idle("group wake");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hF0, "POWER_STATUS after wake");
  clear_event();

  $display("[%0d] groups 0 and 1 shut down and woken with 2 and 3 in one write", cycle);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h3);
  wait_idle("shutdown of 2 and 3");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hC);
  wait_idle("swap of the groups");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hC0, "POWER_STATUS after the swap");

  $display("[%0d] a write of 0 and a write with no change start nothing", cycle);
  clear_event();
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 0);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hC);
  tick(3);
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hC0, "POWER_STATUS after empty writes");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS after empty writes");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  wait_idle("wake of 0 and 1");
  clear_event();
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 0);
endtask

task automatic test_write_waits();
  int waits;
  $display("[%0d] a register write waits for a running shutdown", cycle);
  env.flush_max = 300;
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hE);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2);
  waits = apb.last_wait_states;
  if (waits < 2) tb_error($sformatf("POWER_CTRL write during a shutdown waited %0d cycles", waits));
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hE0, "POWER_STATUS after the held write");
  expect_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2, "POWER_CTRL after the held write");

  $display("[%0d] SoC requests during a shutdown are denied", cycle);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hC);
  expect_soc(1'b1, 1'b0, "during a shutdown");
  expect_soc(1'b0, 1'b0, "during a shutdown");
  wait_idle("shutdown of 1");
  env.flush_max = 40;
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  wait_idle("wake");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);
  clear_event();
endtask

task automatic test_hold();
  $display("[%0d] HOLD_ON denies SoC off requests", cycle);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2);
  expect_soc(1'b0, 1'b0, "with HOLD_ON");
  expect_soc(1'b1, 1'b1, "with HOLD_ON and the cache on");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hF0, "POWER_STATUS after requests with HOLD_ON");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);
endtask

task automatic test_cache_off_register();
  $display("[%0d] cache off by POWER_CTRL", cycle);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h1);
  expect_soc(1'b0, 1'b0, "during cache off");
  wait_idle("cache off");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS when off");
  if (!rst_cache || !ram_shutdown || core_enable || !cache_off || !cache_isolate)
    tb_error("cache domain not held off");
  if (env.resets == 0) tb_error("the cache domain was never reset");

  $display("[%0d] requests while off", cycle);
  expect_soc(1'b0, 1'b1, "off request with the cache off");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h5);
  tick(3);
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS after a write while off");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h3);
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS with HOLD_ON while off");
  expect_soc(1'b0, 1'b0, "off request with HOLD_ON while off");

  $display("[%0d] cache on by POWER_CTRL", cycle);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2);
  expect_soc(1'b1, 1'b0, "during cache on");
  wait_idle("cache on");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'h50, "POWER_STATUS after cache on with groups 0 and 2");
  if (cfg.way_group_enable != 4'h5 || group_sleep != 4'hA) tb_error("groups after cache on");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  wait_idle("wake of 1 and 3");
  clear_event();
endtask

// Every bank takes new work in the cycle after it reads idle, as under steady remote snoops
task automatic test_cache_off_busy();
  longint unsigned start;
  $display("[%0d] cache off and on with every bank busy between single idle cycles", cycle);
  env.activity_rate = 1000;
  start = cycle;
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h1);
  wait_idle("cache off with busy banks");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS when off");
  $display("[%0d] cache off took %0d cycles", cycle, cycle - start);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h0);
  wait_idle("cache on with busy banks");
  env.activity_rate = 10;
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hF0, "POWER_STATUS after cache on");
  clear_event();
endtask

task automatic test_soc_cycle();
  logic [31:0] data;
  $display("[%0d] cache off and on by the SoC", cycle);
  expect_soc(1'b0, 1'b1, "off request");
  read_reg(SP_NODE_POWER_CTRL_OFFSET, data);
  if (data != 1) tb_error("CACHE_OFF not set by the accepted SoC request");
  expect_soc(1'b1, 1'b0, "on request during cache off");
  wait_idle("cache off");
  expect_soc(1'b1, 1'b1, "on request");
  expect_soc(1'b0, 1'b0, "off request during cache on");
  wait_idle("cache on");
  expect_reg(SP_NODE_POWER_CTRL_OFFSET, 0, "POWER_CTRL after the SoC turned the cache on");
  expect_soc(1'b1, 1'b1, "on request with the cache on");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hF0, "POWER_STATUS after the SoC cycle");
  clear_event();
endtask

// SoC request first valid in the first access cycle of a power register write
task automatic same_cycle(bit on, int unsigned offset, logic [31:0] data, output bit accepted);
  int meetings = seen_same_cycle;
  fork
    write_reg(offset, data);
    begin
      @(negedge clk);
      @(negedge clk);
      power_req_valid = 1'b1;
      power_req_on = on;
      do @(negedge clk); while (!(power_accept || power_deny));
      accepted = power_accept;
      power_req_valid = 1'b0;
    end
  join
  if (seen_same_cycle != meetings + 1) tb_error("request and write did not meet in one cycle");
endtask

task automatic test_same_cycle();
  bit accepted;
  $display("[%0d] SoC off request and a HOLD_ON write in one cycle", cycle);
  same_cycle(1'b0, SP_NODE_POWER_CTRL_OFFSET, 32'h2, accepted);
  if (accepted) tb_error("off request accepted against a HOLD_ON written in the same cycle");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);

  $display("[%0d] SoC off request and a way shutdown write in one cycle", cycle);
  same_cycle(1'b0, SP_NODE_WAY_ENABLE_OFFSET, 32'h7, accepted);
  if (accepted) tb_error("off request accepted against a shutdown started in the same cycle");
  wait_idle("shutdown");

  $display("[%0d] SoC off request and a write clearing HOLD_ON in one cycle", cycle);
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2);
  same_cycle(1'b0, SP_NODE_POWER_CTRL_OFFSET, 32'h0, accepted);
  if (!accepted) tb_error("off request denied after HOLD_ON was cleared in the same cycle");
  wait_idle("cache off");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS when off");

  $display("[%0d] SoC on request and a CACHE_OFF write in one cycle", cycle);
  same_cycle(1'b1, SP_NODE_POWER_CTRL_OFFSET, 32'h1, accepted);
  if (!accepted) tb_error("on request denied after a CACHE_OFF write that changed nothing");
  wait_idle("cache on");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'h70, "POWER_STATUS after cache on");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  wait_idle("wake");
  clear_event();
endtask

task automatic test_request_after_reset();
  $display("[%0d] SoC off request in the first cycle after reset", cycle);
  @(negedge clk);
  rst = 1'b1;
  power_req_valid = 1'b1;
  power_req_on = 1'b0;
  tick(4);
  rst = 1'b0;
  @(negedge clk);
  if (!power_accept) tb_error("off request in the first cycle after reset not accepted");
  power_req_valid = 1'b0;
  wait_idle("cache off after reset");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, SP_NODE_CACHE_STATE_OFF, "POWER_STATUS when off");
  expect_soc(1'b1, 1'b1, "on request");
  wait_idle("cache on");
  clear_event();
endtask

task automatic test_reset_mid_sequence();
  $display("[%0d] reset in the middle of cache off", cycle);
  env.flush_max = 200;
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h1);
  tick(60);
  apply_reset(3);
  env.flush_max = 40;
  test_reset_values();
  if (rst_cache) tb_error("cache domain still held after reset");
endtask

// Random writes and SoC requests against random cache timing
task automatic test_random(int transfers);
  int unsigned offsets[4] = '{
      SP_NODE_WAY_ENABLE_OFFSET,
      SP_NODE_POWER_CTRL_OFFSET,
      SP_NODE_POWER_STATUS_OFFSET,
      SP_NODE_IRQ_STATUS_OFFSET
  };
  $display("[%0d] random writes and SoC requests, %0d transfers", cycle, transfers);
  env.error_walk_rate = 5;
  env.activity_rate = 60;
  fork
    begin
      repeat (transfers) begin
        int unsigned offset = offsets[$urandom_range(3)];
        logic [31:0] data;
        if ($urandom_range(1) == 0) begin
          logic [31:0] value = $urandom();
          if (offset == SP_NODE_POWER_CTRL_OFFSET && $urandom_range(3) != 0) value[1] = 1'b0;
          write_reg(offset, value);
        end else begin
          read_reg(offset, data);
        end
        tick($urandom_range(40));
      end
    end
    begin
      repeat (transfers / 2) begin
        bit accepted;
        tick($urandom_range(60));
        soc_request(1'($urandom()), accepted);
      end
    end
  join
  env.error_walk_rate = 0;
  env.activity_rate = 10;
  wait_idle("random traffic");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);
  wait_idle("cache on after random traffic");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);
  wait_idle("wake after random traffic");
endtask

initial begin
  string name;
  errors = 0;
  cycle = 0;
  model_checks = 0;
  model_on = 0;
  rst = 1'b1;
  power_req_valid = 1'b0;
  power_req_on = 1'b0;
  name = LAYOUT ? "power_unit_layout" : "power_unit";
  void'($urandom(LAYOUT ? 11 : 5));
  $display("%s: %0d banks", name, BANKS);
  tick(4);
  model_on = 1;
  rst = 1'b0;
  fork
    begin
      test_reset_values();
      test_way_shutdown();
      test_write_waits();
      test_hold();
      test_cache_off_register();
      test_cache_off_busy();
      test_soc_cycle();
      test_same_cycle();
      test_request_after_reset();
      test_reset_mid_sequence();
      test_random(400);
    end
    begin
      repeat (CYCLE_LIMIT) @(posedge clk);
      tb_error($sformatf("watchdog after %0d cycles", CYCLE_LIMIT));
    end
  join_any
  if (apb.timeouts != 0) tb_error($sformatf("%0d transfers got no PREADY", apb.timeouts));
  if (env.errors != 0) tb_error($sformatf("%0d cache-side errors", env.errors));
  $display("[%0d] %0d transfers, %0d model checks, %0d sequences, %0d accepts, %0d denies",
           cycle, apb.transfers, model_checks, seen_sequences, seen_accepts, seen_denies);
  $display("[%0d] %0d writes waited, %0d same-cycle meetings, %0d flushes, %0d wakes, %0d resets",
           cycle, seen_grants_waited, seen_same_cycle, env.flushes, env.wakes, env.resets);
  if (errors == 0) $display("PASS %s", name);
  else $display("FAIL %s: %s", name, first_error);
  $finish;
end
