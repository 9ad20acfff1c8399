// Power manager as the banks see it, for equivalence checks

module sp_power_flat
  import sp_pkg::*;
  import sp_regs_pkg::*;
#(
    parameter int BANKS = 8
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  way_enable_write,
    input  logic                  power_ctrl_write,
    input  reg_data_t             write_data,
    output logic                  write_grant,
    output power_regs_t           registers,
    input  logic                  power_req_valid,
    input  logic                  power_req_on,
    output logic                  power_accept,
    output logic                  power_deny,
    output logic [WAY_GROUPS:0]   bank_flush,
    output logic [WAY_GROUPS-1:0] group_sleep,
    input  logic [     BANKS-1:0] flush_busy,
    input  logic [     BANKS-1:0] bank_idle,
    input  logic [     BANKS-1:0] init_done,
    input  logic                  engine_idle,
    input  logic                  agent_idle,
    input  logic                  handler_idle,
    output logic                  quiesce,
    input  logic                  quiesced,
    output logic                  core_enable,
    output logic                  cache_off,
    output logic                  cache_isolate,
    output logic                  rst_cache,
    output logic                  ram_shutdown
);

  logic                  flush_req;
  logic [WAY_GROUPS-1:0] flush_groups;

  sp_power #(
      .BANKS(BANKS)
  ) u_power (
      .clk             (clk),
      .rst             (rst),
      .way_enable_write(way_enable_write),
      .power_ctrl_write(power_ctrl_write),
      .write_data      (write_data),
      .write_grant     (write_grant),
      .registers       (registers),
      .power_req_valid (power_req_valid),
      .power_req_on    (power_req_on),
      .power_accept    (power_accept),
      .power_deny      (power_deny),
      .flush_req       (flush_req),
      .flush_groups    (flush_groups),
      .group_sleep     (group_sleep),
      .flush_busy      (flush_busy),
      .bank_idle       (bank_idle),
      .init_done       (init_done),
      .engine_idle     (engine_idle),
      .agent_idle      (agent_idle),
      .handler_idle    (handler_idle),
      .quiesce         (quiesce),
      .quiesced        (quiesced),
      .core_enable     (core_enable),
      .cache_off       (cache_off),
      .cache_isolate   (cache_isolate),
      .rst_cache       (rst_cache),
      .ram_shutdown    (ram_shutdown)
  );

  // A bank reads the groups only with the pulse (sp_bank_flush new_ways), so the pair leaves
  // as one vector and its partition derives flush_req from the sequence state.
  assign bank_flush = {flush_req, flush_req ? flush_groups : '0};

endmodule
