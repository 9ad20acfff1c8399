// Register block reference model, written from the register specification

typedef struct {
  bit         valid;
  bit         overflow;
  int         kind;
  int         source;
  line_addr_t addr;
} model_log_t;

localparam int unsigned COUNT_OFFSET[CATEGORIES] = '{
    SP_NODE_ERR_COUNT_TAG_OFFSET,
    SP_NODE_ERR_COUNT_DIR_OFFSET,
    SP_NODE_ERR_COUNT_DATA_OFFSET,
    SP_NODE_ERR_COUNT_FILTER_OFFSET,
    SP_NODE_ERR_COUNT_MEM_OFFSET,
    SP_NODE_ERR_COUNT_PROTOCOL_OFFSET,
    SP_NODE_ERR_COUNT_IO_OFFSET
};

localparam int COUNT_LIMIT = 65535;

// Registers as software sees them
logic        [31:0] model_scratch;
logic        [31:0] model_retry;
logic        [31:0] model_gate;
logic        [31:0] model_way;
logic        [31:0] model_power_ctrl;
logic        [31:0] model_irq_status;
logic        [31:0] model_irq_enable;
int                 model_ce         [CATEGORIES];
int                 model_ue         [CATEGORIES];
model_log_t         model_ue_log;
model_log_t         model_ce_log;
err_report_t        model_held       [   SOURCES];

// Outputs expected after the coming edge
bit                 expect_pready;
bit                 expect_pslverr;
logic        [31:0] expect_prdata;
bit                 expect_irq;

bit                 model_on;
int unsigned        model_checks;

function automatic bit source_exists(int source);
  return (source < BANKS) || (source >= 8 && source < SOURCES);
endfunction

function automatic bit is_corrected(err_kind_e kind);
  return kind inside {ERR_TAG_CE, ERR_DIR_CE, ERR_DATA_CE, ERR_FILTER_CE};
endfunction

function automatic int category_of(int source, err_kind_e kind);
  if (source == SP_NODE_SOURCE_IO) return SP_NODE_CATEGORY_IO;
  case (kind)
    ERR_TAG_CE, ERR_TAG_UE: return SP_NODE_CATEGORY_TAG;
    ERR_DIR_CE, ERR_DIR_UE: return SP_NODE_CATEGORY_DIR;
    ERR_DATA_CE, ERR_DATA_UE: return SP_NODE_CATEGORY_DATA;
    ERR_FILTER_CE, ERR_FILTER_UE: return SP_NODE_CATEGORY_FILTER;
    ERR_MEM_READ, ERR_MEM_WRITE: return SP_NODE_CATEGORY_MEM;
    default: return SP_NODE_CATEGORY_PROTOCOL;
  endcase
endfunction

function automatic logic [31:0] config_value();
  return 32'(RING_EN) | (32'(LAYOUT) << 1) | (32'(BANKS) << 4) | (32'(NODE_ID) << 8);
endfunction

function automatic logic [31:0] log_value(model_log_t log);
  return 32'(log.valid) | (32'(log.overflow) << 1) | (32'(log.kind) << 4) | (32'(log.source) << 8);
endfunction

function automatic logic [31:0] model_read(int unsigned offset, output bit mapped);
  mapped = 1;
  for (int c = 0; c < CATEGORIES; c++)
  if (offset == COUNT_OFFSET[c]) return (32'(model_ue[c]) << 16) | 32'(model_ce[c]);
  case (offset)
    SP_NODE_ID_OFFSET: return 32'h5350_0100;
    SP_NODE_CONFIG_OFFSET: return config_value();
    SP_NODE_STATUS_OFFSET: return 32'(init_done);
    SP_NODE_SCRATCH_OFFSET: return model_scratch;
    SP_NODE_RETRY_OFFSET: return model_retry;
    SP_NODE_GATE_OFFSET: return model_gate;
    SP_NODE_WAY_ENABLE_OFFSET: return model_way;
    SP_NODE_POWER_CTRL_OFFSET: return model_power_ctrl;
    SP_NODE_POWER_STATUS_OFFSET: return model_way << 4;
    SP_NODE_IRQ_STATUS_OFFSET: return model_irq_status;
    SP_NODE_IRQ_ENABLE_OFFSET: return model_irq_enable;
    SP_NODE_UE_LOG_OFFSET: return log_value(model_ue_log);
    SP_NODE_UE_ADDR_LO_OFFSET: return {model_ue_log.addr[25:0], 6'b0};
    SP_NODE_UE_ADDR_HI_OFFSET: return 32'(model_ue_log.addr[39:26]);
    SP_NODE_CE_LOG_OFFSET: return log_value(model_ce_log);
    SP_NODE_CE_ADDR_LO_OFFSET: return {model_ce_log.addr[25:0], 6'b0};
    SP_NODE_CE_ADDR_HI_OFFSET: return 32'(model_ce_log.addr[39:26]);
    default: begin
      mapped = 0;
      return 0;
    end
  endcase
endfunction

function automatic void model_write(int unsigned offset, logic [31:0] data);
  for (int c = 0; c < CATEGORIES; c++) begin
    if (offset == COUNT_OFFSET[c]) begin
      model_ce[c] = 0;
      model_ue[c] = 0;
    end
  end
  case (offset)
    SP_NODE_SCRATCH_OFFSET: model_scratch = data;
    SP_NODE_RETRY_OFFSET: model_retry = data & 32'h0000_FF0F;
    SP_NODE_GATE_OFFSET: model_gate = data;
    SP_NODE_WAY_ENABLE_OFFSET: if ((data & 32'hF) != 0) model_way = data & 32'hF;
    SP_NODE_POWER_CTRL_OFFSET: model_power_ctrl = data & 32'h3;
    SP_NODE_IRQ_STATUS_OFFSET: model_irq_status = model_irq_status & ~data;
    SP_NODE_IRQ_ENABLE_OFFSET: model_irq_enable = data & SP_NODE_IRQ_MASK;
    SP_NODE_UE_LOG_OFFSET: begin
      if (data[0]) model_ue_log.valid = 0;
      if (data[1]) model_ue_log.overflow = 0;
    end
    SP_NODE_CE_LOG_OFFSET: begin
      if (data[0]) model_ce_log.valid = 0;
      if (data[1]) model_ce_log.overflow = 0;
    end
    default: ;
  endcase
endfunction

// The log takes the named report of the lowest source, and a cycle with more
// than one report of its class, or any report while it is held, overflows it
function automatic void log_reports(ref model_log_t log, input int sources[$], input int total);
  if (total == 0) return;
  if (!log.valid) begin
    if (sources.size() == 0) return;
    log.valid  = 1;
    log.kind   = int'(model_held[sources[0]].kind);
    log.source = sources[0];
    log.addr   = model_held[sources[0]].addr;
    if (total > 1) log.overflow = 1;
  end else begin
    log.overflow = 1;
  end
endfunction

function automatic void model_apply_reports();
  int ue_sources[$];
  int ce_sources[$];
  int ue_total;
  int ce_total;
  ue_total = 0;
  ce_total = 0;
  for (int s = 0; s < SOURCES; s++) begin
    if (!model_held[s].valid) continue;
    for (int k = 0; k < ERR_KINDS; k++) begin
      int category;
      int count;
      count = int'(model_held[s].valid && (int'(model_held[s].kind) == k)) +
          int'(model_held[s].more[k]);
      if (count == 0) continue;
      category = category_of(s, err_kind_e'(k));
      if (is_corrected(err_kind_e'(k))) begin
        model_ce[category] = (model_ce[category] + count > COUNT_LIMIT) ? COUNT_LIMIT :
            model_ce[category] + count;
        ce_total += count;
      end else begin
        model_ue[category] = (model_ue[category] + count > COUNT_LIMIT) ? COUNT_LIMIT :
            model_ue[category] + count;
        model_irq_status[category] = 1'b1;
        ue_total += count;
      end
    end
    if (is_corrected(model_held[s].kind)) begin
      ce_sources.push_back(s);
    end else begin
      ue_sources.push_back(s);
    end
  end
  log_reports(model_ue_log, ue_sources, ue_total);
  log_reports(model_ce_log, ce_sources, ce_total);
endfunction

function automatic void model_reset();
  model_scratch = 0;
  model_retry = 32'h0000_0804;
  model_gate = 32'h0100_0008;
  model_way = 32'hF;
  model_power_ctrl = 0;
  model_irq_status = 0;
  model_irq_enable = 0;
  for (int c = 0; c < CATEGORIES; c++) begin
    model_ce[c] = 0;
    model_ue[c] = 0;
  end
  model_ue_log = '{default: 0};
  model_ce_log = '{default: 0};
  for (int s = 0; s < SOURCES; s++) model_held[s] = '0;
  expect_pready = 0;
  expect_pslverr = 0;
  expect_prdata = 0;
  expect_irq = 0;
endfunction

function automatic void compare(string what, logic [31:0] seen, logic [31:0] expected);
  model_checks++;
  if (seen !== expected) tb_error($sformatf("%s is %h, expected %h", what, seen, expected));
endfunction

// Check the outputs against the model, then step the model over this edge
always @(posedge clk) begin
  if (model_on) begin
    compare("apb_pready", 32'(pready), 32'(expect_pready));
    compare("apb_pslverr", 32'(pslverr), 32'(expect_pslverr));
    compare("apb_prdata", prdata, expect_prdata);
    compare("irq", 32'(irq), 32'(expect_irq));
    compare("cfg.retry_limit", 32'(cfg.retry_limit), 32'(model_retry[3:0]));
    compare("cfg.retry_backoff", 32'(cfg.retry_backoff), 32'(model_retry[15:8]));
    compare("cfg.gate_idle", 32'(cfg.gate_idle), 32'(model_gate[7:0]));
    compare("cfg.entry_idle", 32'(cfg.entry_idle), 32'(model_gate[11:8]));
    compare("cfg.ring_idle", 32'(cfg.ring_idle), 32'(model_gate[15:12]));
    compare("cfg.sleep_idle", 32'(cfg.sleep_idle), 32'(model_gate[27:16]));
    compare("cfg.way_group_enable", 32'(cfg.way_group_enable), model_way);
  end

  if (rst) begin
    model_reset();
  end else begin
    bit access;
    bit mapped;
    bit held;
    int unsigned offset;
    logic [31:0] value;
    access = psel && penable && !pready;
    offset = int'(paddr) & ~3;
    held = access && pwrite && stub_busy &&
        (offset == SP_NODE_WAY_ENABLE_OFFSET || offset == SP_NODE_POWER_CTRL_OFFSET);
    value = model_read(offset, mapped);
    expect_pready = access && !held;
    expect_pslverr = access && !held && !mapped;
    expect_prdata = (access && !pwrite && mapped) ? value : 0;
    if (access && pwrite && !held) model_write(offset, pwdata);
    model_apply_reports();
    if (power_event) model_irq_status |= 32'(1) << SP_NODE_IRQ_POWER;
    for (int s = 0; s < SOURCES; s++) model_held[s] = source_exists(s) ? report[s] : '0;
    expect_irq = (model_irq_status & model_irq_enable) != 0;
  end
end
