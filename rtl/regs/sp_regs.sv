// Register block

module sp_regs
  import sp_pkg::*;
  import sp_regs_pkg::*;
#(
    parameter bit    RING_EN = 1'b1,
    parameter size_e SIZE    = SIZE_FULL
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,

    input  logic      apb_psel,
    input  logic      apb_penable,
    input  logic      apb_pwrite,
    // Registers are word aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_addr_t apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  reg_data_t apb_pwdata,
    output logic      apb_pready,
    output reg_data_t apb_prdata,
    output logic      apb_pslverr,

    input logic                              init_done,
    input err_report_t [cfg_banks(SIZE)-1:0] bank_err,
    input err_report_t                       core_err,
    input err_report_t                       home_err,
    input err_report_t                       mem_err,
    input err_report_t                       io_err,
    input err_report_t                       snoop_err,

    output logic        way_write,
    output logic        ctrl_write,
    input  logic        write_grant,
    input  power_regs_t power_regs,

    output cfg_t cfg,
    output logic irq
);

  localparam int BANKS = cfg_banks(SIZE);

  // APB access phase, first cycle
  logic      access;
  logic      write;
  reg_addr_t offset;
  logic      write_wait;

  assign access = apb_psel && apb_penable && !apb_pready;
  assign write  = access && apb_pwrite;
  assign offset = {apb_paddr[APB_ADDR_BITS-1:2], 2'b00};

  // Writable state
  reg_data_t                    scratch;
  cfg_t                         settings;
  logic        [  IRQ_BITS-1:0] irq_status;
  logic        [  IRQ_BITS-1:0] irq_enable;

  // Error counters and logs
  err_report_t [   SOURCES-1:0] report;
  logic        [CATEGORIES-1:0] count_clear;
  count_t      [CATEGORIES-1:0] ce_count;
  count_t      [CATEGORIES-1:0] ue_count;
  logic        [CATEGORIES-1:0] ue_seen;
  err_log_t                     ue_log;
  err_log_t                     ce_log;

  always_comb begin
    report = '0;
    for (int b = 0; b < BANKS; b++) report[b] = bank_err[b];
    report[SOURCE_CORE_PORTS] = core_err;
    report[SOURCE_HOME]       = home_err;
    report[SOURCE_MEMORY]     = mem_err;
    report[SOURCE_IO]         = io_err;
    report[SOURCE_SNOOP]      = snoop_err;
  end

  for (genvar c = 0; c < CATEGORIES; c++) begin : g_count_clear
    assign count_clear[c] = write && (offset == REG_ERR_COUNT + reg_addr_t'(4 * c));
  end

  sp_regs_errors u_errors (
      .clk              (clk),
      .rst              (rst),
      .report           (report),
      .count_clear      (count_clear),
      .ue_clear_valid   (write && (offset == REG_UE_LOG) && apb_pwdata[0]),
      .ue_clear_overflow(write && (offset == REG_UE_LOG) && apb_pwdata[1]),
      .ce_clear_valid   (write && (offset == REG_CE_LOG) && apb_pwdata[0]),
      .ce_clear_overflow(write && (offset == REG_CE_LOG) && apb_pwdata[1]),
      .ce_count         (ce_count),
      .ue_count         (ue_count),
      .ue_seen          (ue_seen),
      .ue_log           (ue_log),
      .ce_log           (ce_log)
  );

  // Register writes
  logic [IRQ_BITS-1:0] irq_status_next;
  logic [IRQ_BITS-1:0] irq_enable_next;

  always_comb begin
    irq_status_next = irq_status;
    irq_enable_next = irq_enable;
    if (write && (offset == REG_IRQ_STATUS)) begin
      irq_status_next = irq_status & ~apb_pwdata[IRQ_BITS-1:0];
    end
    if (write && (offset == REG_IRQ_ENABLE)) begin
      irq_enable_next = apb_pwdata[IRQ_BITS-1:0];
    end
    irq_status_next = irq_status_next | {power_regs.done, ue_seen};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      settings   <= CFG_DEFAULT;
      scratch    <= '0;
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
      if (write) begin
        case (offset)
          REG_SCRATCH: scratch <= apb_pwdata;
          REG_RETRY: begin
            settings.retry_limit   <= apb_pwdata[0+:$bits(cfg.retry_limit)];
            settings.retry_backoff <= apb_pwdata[8+:$bits(cfg.retry_backoff)];
          end
          REG_GATE: begin
            settings.gate_idle  <= apb_pwdata[0+:$bits(cfg.gate_idle)];
            settings.entry_idle <= apb_pwdata[8+:$bits(cfg.entry_idle)];
            settings.ring_idle  <= apb_pwdata[12+:$bits(cfg.ring_idle)];
            settings.sleep_idle <= apb_pwdata[16+:$bits(cfg.sleep_idle)];
            settings.home_idle  <= apb_pwdata[28+:$bits(cfg.home_idle)];
          end
          default: ;
        endcase
      end
    end
  end

  // Settings, with the groups open for allocation from the power manager
  always_comb begin
    cfg = settings;
    cfg.way_group_enable = power_regs.allocate_groups;
  end

  // Writes to the power registers wait for the power manager's grant
  assign way_write  = write && (offset == REG_WAY_ENABLE);
  assign ctrl_write = write && (offset == REG_POWER_CTRL);
  assign write_wait = (way_write || ctrl_write) && !write_grant;

  // Register reads
  reg_data_t read_data;
  logic      mapped;

  always_comb begin
    id_reg_t           id_value;
    config_reg_t       config_value;
    retry_reg_t        retry_value;
    gate_reg_t         gate_value;
    power_status_reg_t power_value;
    log_reg_t          ue_value;
    log_reg_t          ce_value;

    id_value                 = '{part: ID_PART, major: ID_MAJOR, minor: ID_MINOR};
    config_value             = '0;
    config_value.ring_en     = RING_EN;
    config_value.layout      = (SIZE == SIZE_LAYOUT);
    config_value.banks       = 4'(BANKS);
    config_value.node_id     = node_id;
    retry_value              = '0;
    retry_value.limit        = cfg.retry_limit;
    retry_value.backoff      = cfg.retry_backoff;
    gate_value               = '0;
    gate_value.gate_idle     = cfg.gate_idle;
    gate_value.entry_idle    = cfg.entry_idle;
    gate_value.ring_idle     = cfg.ring_idle;
    gate_value.sleep_idle    = cfg.sleep_idle;
    gate_value.home_idle     = cfg.home_idle;
    power_value              = '0;
    power_value.cache_state  = power_regs.status.cache_state;
    power_value.busy         = power_regs.status.busy;
    power_value.group_active = power_regs.status.group_active;
    power_value.step         = power_regs.status.step;
    ue_value                 = '0;
    ue_value.valid           = ue_log.valid;
    ue_value.overflow        = ue_log.overflow;
    ue_value.kind            = ue_log.kind;
    ue_value.source          = ue_log.source;
    ce_value                 = '0;
    ce_value.valid           = ce_log.valid;
    ce_value.overflow        = ce_log.overflow;
    ce_value.kind            = ce_log.kind;
    ce_value.source          = ce_log.source;


    read_data                = '0;
    mapped                   = 1'b1;
    case (offset)
      REG_ID: read_data = id_value;
      REG_CONFIG: read_data = config_value;
      REG_STATUS: read_data[0] = init_done;
      REG_SCRATCH: read_data = scratch;
      REG_RETRY: read_data = retry_value;
      REG_GATE: read_data = gate_value;
      REG_WAY_ENABLE: read_data[WAY_GROUPS-1:0] = power_regs.way_enable;
      REG_POWER_CTRL: read_data[$bits(power_ctrl_t)-1:0] = power_regs.ctrl;
      REG_POWER_STATUS: read_data = power_value;
      REG_IRQ_STATUS: read_data[IRQ_BITS-1:0] = irq_status;
      REG_IRQ_ENABLE: read_data[IRQ_BITS-1:0] = irq_enable;
      REG_UE_LOG: read_data = ue_value;
      REG_UE_ADDR_LO: read_data = addr_low_reg_t'{addr: ue_log.addr[25:0], reserved: '0};
      REG_UE_ADDR_HI:
      read_data = addr_high_reg_t'{addr: ue_log.addr[LINE_ADDR_BITS-1:26], reserved: '0};
      REG_CE_LOG: read_data = ce_value;
      REG_CE_ADDR_LO: read_data = addr_low_reg_t'{addr: ce_log.addr[25:0], reserved: '0};
      REG_CE_ADDR_HI:
      read_data = addr_high_reg_t'{addr: ce_log.addr[LINE_ADDR_BITS-1:26], reserved: '0};
      default: begin
        mapped = 1'b0;
        for (int c = 0; c < CATEGORIES; c++) begin
          if (offset == REG_ERR_COUNT + reg_addr_t'(4 * c)) begin
            read_data = count_reg_t'{ue: ue_count[c], ce: ce_count[c]};
            mapped    = 1'b1;
          end
        end
      end
    endcase
  end

  // Answer in the second access cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      apb_pready  <= access && !write_wait;
      apb_pslverr <= access && !write_wait && !mapped;
      apb_prdata  <= (access && !apb_pwrite) ? read_data : '0;
    end
  end

endmodule
