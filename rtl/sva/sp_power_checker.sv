// Power manager checker

module sp_power_checker
  import sp_pkg::*;
  import sp_regs_pkg::*;
#(
    parameter int BANKS = 8
) (
    input logic clk,
    input logic rst,

    input logic write_grant,
    input logic busy,

    input logic power_req_valid,
    input logic power_accept,
    input logic power_deny,

    input logic [WAY_GROUPS-1:0] way_enable,
    input logic [WAY_GROUPS-1:0] allocate_groups,
    input logic                  flush_req,
    input logic [WAY_GROUPS-1:0] flush_groups,
    input logic [WAY_GROUPS-1:0] group_sleep,
    input logic [     BANKS-1:0] flush_busy,

    input logic quiesce,
    input logic core_enable,
    input logic cache_off,
    input logic cache_isolate,
    input logic rst_cache,
    input logic ram_shutdown,

    /* verilator lint_off UNUSEDSIGNAL */
    // Sequence step and cache domain activity read by the cover groups
    input power_step_e            step,
    input logic       [BANKS-1:0] bank_idle,
    input logic                   engine_idle,
    input logic                   agent_idle,
    input logic                   handler_idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Nothing answers in reset
  closed_in_reset :
  assert property (@(posedge clk) rst |=> !power_accept && !power_deny)
  else $error("SoC answer in reset");

  // One answer per SoC request
  one_answer :
  assert property (@(posedge clk) disable iff (rst) !(power_accept && power_deny))
  else $error("SoC request accepted and denied at once");

  answer_pulse :
  assert property (@(posedge clk) disable iff (rst) power_accept || power_deny |=> !power_accept &&
      !power_deny)
  else $error("SoC answer held for two cycles");

  answer_after_request :
  assert property (@(posedge clk) disable iff (rst) power_accept || power_deny |-> $past(
      power_req_valid
  ))
  else $error("SoC answer without a request");

  // Writes wait for the running sequence
  write_when_idle :
  assert property (@(posedge clk) disable iff (rst) write_grant |-> !busy)
  else $error("power register write granted during a sequence");

  // One way group stays enabled
  group_enabled :
  assert property (@(posedge clk) disable iff (rst) way_enable != '0)
  else $error("every way group disabled");

  // Flush only closed groups, and never over a running walk
  flush_closed :
  assert property (@(posedge clk) disable iff (rst) flush_req |-> (flush_groups &
      allocate_groups) == '0 && flush_busy == '0)
  else $error("flush of an open group or during a walk");

  // A sleeping group is never open for allocation
  sleep_closed :
  assert property (@(posedge clk) disable iff (rst) (group_sleep & allocate_groups) == '0)
  else $error("sleeping way group open for allocation");

  // The cache domain enters reset quiesced, drained and with the core ports disabled
  reset_after_drain :
  assert property (@(posedge clk) disable iff (rst) rst_cache |-> quiesce && !core_enable &&
      cache_off && cache_isolate)
  else $error("cache domain reset before the cache-off handover");

  core_off_before_reset :
  assert property (@(posedge clk) disable iff (rst) $rose(rst_cache) |-> $past(!core_enable))
  else $error("core ports still enabled in the cycle before the cache domain reset");


  // The RAMs are shut down exactly while the cache domain is held off
  shutdown_while_held :
  assert property (@(posedge clk) disable iff (rst) ram_shutdown == rst_cache)
  else $error("RAM shutdown differs from the held cache domain reset");

`ifdef SP_COVER
  logic traffic;

  assign traffic = !(&bank_idle) || !engine_idle || !agent_idle || !handler_idle;

  // Every sequence step with traffic still in the cache domain
  covergroup power_sequences_cg @(posedge clk iff !rst);
    sequence_step: coverpoint step {
      bins quiesce = {STEP_QUIESCE};
      bins flush = {STEP_FLUSH};
      bins drain = {STEP_DRAIN};
      bins stop = {STEP_STOP};
      bins initialize = {STEP_INITIALIZE};
      bins group_wake = {STEP_GROUP_WAKE};
    }
    activity: coverpoint traffic {bins busy = {1'b1};}
    step_under_traffic: cross sequence_step, activity;
    soc_request_in_sequence: coverpoint power_req_valid && busy {bins hit = {1'b1};}
    soc_denied: coverpoint power_deny {bins hit = {1'b1};}
    write_waits_for_sequence: coverpoint busy && !write_grant && power_req_valid {
      bins hit = {1'b1};
    }
  endgroup

  power_sequences_cg power_sequences = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_power sp_power_checker #(
    .BANKS(BANKS)
) u_checker (
    .clk            (clk),
    .rst            (rst),
    .write_grant    (write_grant),
    .busy           (busy),
    .power_req_valid(power_req_valid),
    .power_accept   (power_accept),
    .power_deny     (power_deny),
    .way_enable     (way_enable),
    .allocate_groups(allocate_groups),
    .flush_req      (flush_req),
    .flush_groups   (flush_groups),
    .group_sleep    (group_sleep),
    .flush_busy     (flush_busy),
    .quiesce        (quiesce),
    .core_enable    (core_enable),
    .cache_off      (cache_off),
    .cache_isolate  (cache_isolate),
    .rst_cache      (rst_cache),
    .ram_shutdown   (ram_shutdown),
    .step           (step),
    .bank_idle      (bank_idle),
    .engine_idle    (engine_idle),
    .agent_idle     (agent_idle),
    .handler_idle   (handler_idle)
);
`endif
