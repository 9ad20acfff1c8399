// Cache power manager

module sp_power
  import sp_pkg::*;
  import sp_regs_pkg::*;
#(
    parameter int BANKS = 8
) (
    input logic clk,
    input logic rst,

    // Power register writes, held until granted
    input  logic      way_enable_write,
    input  logic      power_ctrl_write,
    // Only the power fields of the write data are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_data_t write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      write_grant,

    // Register values, allocation groups and the end-of-sequence pulse
    output power_regs_t registers,

    // SoC power controller
    input  logic power_req_valid,
    input  logic power_req_on,
    output logic power_accept,
    output logic power_deny,

    // Banks
    output logic                  flush_req,
    output logic [WAY_GROUPS-1:0] flush_groups,
    output logic [WAY_GROUPS-1:0] group_sleep,
    input  logic [     BANKS-1:0] flush_busy,
    input  logic [     BANKS-1:0] bank_idle,
    input  logic [     BANKS-1:0] init_done,

    // Other cache domain units
    input logic engine_idle,
    input logic agent_idle,
    input logic handler_idle,

    // Core ports
    output logic quiesce,
    input  logic quiesced,
    output logic core_enable,

    // Cache domain
    output logic cache_off,
    output logic cache_isolate,
    output logic rst_cache,
    output logic ram_shutdown
);

  // Registers
  logic         [WAY_GROUPS-1:0] way_enable;
  power_ctrl_t                   power_ctrl;
  logic         [WAY_GROUPS-1:0] allocate_groups;
  logic                          power_event;

  // Sequence state
  cache_state_e                  cache_state;
  power_step_e                   step;
  logic                          step_first;
  logic         [WAY_GROUPS-1:0] wake_groups;
  logic                          reset_hold;
  logic                          flush_arm;

  logic                          busy;
  logic                          flush_done;
  logic                          drained;

  // Quiesce and drain state
  logic                          ports_stopped;
  logic         [     BANKS-1:0] banks_drained;
  logic         [     BANKS-1:0] banks_done;

  assign busy = (step != STEP_IDLE);

  // A tag error can start a walk at any time, so the pulse waits for every walk to end
  assign flush_req = flush_arm && (flush_busy == '0);

  // The banks raise flush_busy the cycle after a flush_req or a wake, so the
  // first cycle of a wake never reads it
  assign flush_done = !flush_arm && !step_first && (flush_busy == '0);
  assign banks_done = banks_drained | bank_idle;
  assign drained = (&banks_done) && engine_idle && agent_idle && handler_idle && quiesced;

  // Arbitrate, a register write going ahead of a SoC request in the same cycle
  logic write_pending;
  logic soc_pending;
  logic soc_grant;

  assign write_pending = way_enable_write || power_ctrl_write;
  assign write_grant = write_pending && !busy;
  assign soc_pending = power_req_valid && !power_accept && !power_deny;
  assign soc_grant = soc_pending && !write_grant;

  // Decide the SoC request
  logic soc_deny;
  logic soc_start_off;
  logic soc_start_on;

  assign soc_deny = busy || (!power_req_on && power_ctrl.hold_on);
  assign soc_start_off = soc_grant && !soc_deny && !power_req_on && (cache_state == CACHE_ON);
  assign soc_start_on = soc_grant && !soc_deny && power_req_on && (cache_state == CACHE_OFF);

  // Decode the register write
  logic                  new_cache_off;
  logic [WAY_GROUPS-1:0] new_way_enable;
  logic                  way_write;
  logic [WAY_GROUPS-1:0] closing;
  logic [WAY_GROUPS-1:0] opening;
  logic                  write_start_off;
  logic                  write_start_on;

  assign new_cache_off = write_data[0];
  assign new_way_enable = write_data[WAY_GROUPS-1:0];

  // A write of 0 is ignored, so one group always stays enabled
  assign way_write = write_grant && way_enable_write && (new_way_enable != '0);
  assign closing = (way_write && cache_state == CACHE_ON) ? (way_enable & ~new_way_enable) : '0;
  assign opening = (way_write && cache_state == CACHE_ON) ? (new_way_enable & ~way_enable) : '0;
  assign write_start_off = write_grant && power_ctrl_write && new_cache_off &&
      (cache_state == CACHE_ON);
  assign write_start_on = write_grant && power_ctrl_write && !new_cache_off &&
      (cache_state == CACHE_OFF);

  // Registers and sequences
  always_ff @(posedge clk) begin
    if (rst) begin
      way_enable      <= '1;
      power_ctrl      <= '0;
      cache_state     <= CACHE_ON;
      step            <= STEP_IDLE;
      step_first      <= 1'b0;
      wake_groups     <= '0;
      allocate_groups <= '1;
      group_sleep     <= '0;
      flush_arm       <= 1'b0;
      flush_groups    <= '0;
      quiesce         <= 1'b0;
      core_enable     <= 1'b1;
      cache_off       <= 1'b0;
      cache_isolate   <= 1'b0;
      reset_hold      <= 1'b0;
      power_event     <= 1'b0;
      ports_stopped   <= 1'b0;
      banks_drained   <= '0;
    end else begin
      step_first  <= 1'b0;
      power_event <= 1'b0;
      if (flush_req) flush_arm <= 1'b0;

      // Register writes
      if (write_grant && power_ctrl_write) begin
        power_ctrl <= power_ctrl_t'(write_data[$bits(power_ctrl_t)-1:0]);
      end
      if (way_write) begin
        way_enable <= new_way_enable;
      end

      // Accepted SoC requests move CACHE_OFF
      if (soc_start_off) power_ctrl.cache_off <= 1'b1;
      if (soc_start_on) power_ctrl.cache_off <= 1'b0;

      // Start a way shutdown, a group wake or both
      if (closing != '0) begin
        allocate_groups <= allocate_groups & ~closing;
        flush_arm       <= 1'b1;
        flush_groups    <= closing;
        wake_groups     <= opening;
        step            <= STEP_FLUSH;
      end else if (opening != '0) begin
        group_sleep <= group_sleep & ~opening;
        wake_groups <= opening;
        step        <= STEP_GROUP_WAKE;
        step_first  <= 1'b1;
      end

      // Start cache off
      if (write_start_off || soc_start_off) begin
        quiesce     <= 1'b1;
        cache_state <= CACHE_FLUSHING;
        step        <= STEP_QUIESCE;
        step_first  <= 1'b1;
      end

      // Start cache on
      if (write_start_on || soc_start_on) begin
        group_sleep   <= '0;
        cache_isolate <= 1'b0;
        reset_hold    <= 1'b0;
        cache_state   <= CACHE_WAKING;
        step          <= STEP_INITIALIZE;
        step_first    <= 1'b1;
      end

      // Advance the running sequence
      case (step)
        // Remote snoops keep banks busy at random, so each bank is marked drained in the
        // first cycle it reads idle once the ports have stopped passing requests on. A bank
        // gets no core request after that, so its mark stays true.
        STEP_QUIESCE: begin
          if (quiesced) ports_stopped <= 1'b1;
          if (ports_stopped) banks_drained <= banks_done;
          if (quiesced && ports_stopped && (&banks_done)) begin
            allocate_groups <= '0;
            flush_arm       <= 1'b1;
            flush_groups    <= ~group_sleep;
            wake_groups     <= '0;
            ports_stopped   <= 1'b0;
            banks_drained   <= '0;
            step            <= STEP_FLUSH;
          end
        end

        STEP_FLUSH: begin
          if (flush_done) begin
            if (cache_state == CACHE_FLUSHING) begin
              cache_off <= 1'b1;
              step      <= STEP_DRAIN;
            end else begin
              group_sleep <= (group_sleep | flush_groups) & ~wake_groups;
              if (wake_groups != '0) begin
                step       <= STEP_GROUP_WAKE;
                step_first <= 1'b1;
              end else begin
                step        <= STEP_IDLE;
                power_event <= 1'b1;
              end
            end
          end
        end

        STEP_GROUP_WAKE: begin
          if (flush_done) begin
            allocate_groups <= allocate_groups | wake_groups;
            wake_groups     <= '0;
            step            <= STEP_IDLE;
            power_event     <= 1'b1;
          end
        end

        // The responder takes every new snoop from the first drain cycle, so a bank that reads
        // idle in this step stays idle
        STEP_DRAIN: begin
          banks_drained <= banks_done;
          if (drained) begin
            core_enable   <= 1'b0;
            banks_drained <= '0;
            step          <= STEP_STOP;
            step_first    <= 1'b1;
          end
        end

        // Two cycles, so core_active is low for one cycle before the reset
        STEP_STOP: begin
          if (!step_first) begin
            cache_isolate <= 1'b1;
            reset_hold    <= 1'b1;
            cache_state   <= CACHE_OFF;
            step          <= STEP_IDLE;
            power_event   <= 1'b1;
          end
        end

        STEP_INITIALIZE: begin
          if (!step_first && (&init_done)) begin
            allocate_groups <= way_enable;
            quiesce         <= 1'b0;
            core_enable     <= 1'b1;
            cache_off       <= 1'b0;
            cache_state     <= CACHE_ON;

            // A bank leaves reset with every group in service, so the groups left out of
            // WAY_ENABLE are flushed, though empty, before they may sleep
            if (way_enable != '1) begin
              flush_arm    <= 1'b1;
              flush_groups <= ~way_enable;
              wake_groups  <= '0;
              step         <= STEP_FLUSH;
            end else begin
              step        <= STEP_IDLE;
              power_event <= 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // The RAMs are shut down exactly while the cache domain is held in reset, because the bank
  // walkers start in the first cycle after it
  assign rst_cache = rst || reset_hold;
  assign ram_shutdown = reset_hold;

  // SoC answer in the cycle after the grant
  always_ff @(posedge clk) begin
    if (rst) begin
      power_accept <= 1'b0;
      power_deny   <= 1'b0;
    end else begin
      power_accept <= soc_grant && !soc_deny;
      power_deny   <= soc_grant && soc_deny;
    end
  end

  // Register values as read
  always_comb begin
    registers                     = '0;
    registers.way_enable          = way_enable;
    registers.ctrl                = power_ctrl;
    registers.status.cache_state  = cache_state;
    registers.status.busy         = busy;
    registers.status.group_active = (cache_state == CACHE_OFF) ? '0 : ~group_sleep;
    registers.status.step         = step;
    registers.allocate_groups     = allocate_groups;
    registers.done                = power_event;
  end

endmodule
