// Register block tests

typedef enum {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WC
} access_e;

typedef struct {
  string           name;
  int unsigned     offset;
  logic [31:0]     reset;
  access_e access;
  logic [31:0]     write_mask;
} reg_spec_t;

reg_spec_t reg_table[$];

// Register map of the specification, at the header's offsets
function automatic void build_table();
  reg_table = '{
      '{"ID", SP_NODE_ID_OFFSET, 32'h5350_0100, ACCESS_RO, 0},
      '{"CONFIG", SP_NODE_CONFIG_OFFSET, config_value(), ACCESS_RO, 0},
      '{"STATUS", SP_NODE_STATUS_OFFSET, 0, ACCESS_RO, 0},
      '{"SCRATCH", SP_NODE_SCRATCH_OFFSET, 0, ACCESS_RW, 32'hFFFF_FFFF},
      '{"RETRY", SP_NODE_RETRY_OFFSET, 32'h0000_0804, ACCESS_RW, 32'h0000_FF0F},
      '{"GATE", SP_NODE_GATE_OFFSET, 32'h0100_0008, ACCESS_RW, 32'hFFFF_FFFF},
      '{"WAY_ENABLE", SP_NODE_WAY_ENABLE_OFFSET, 32'hF, ACCESS_RW, 32'hF},
      '{"POWER_CTRL", SP_NODE_POWER_CTRL_OFFSET, 0, ACCESS_RW, 32'h3},
      '{"POWER_STATUS", SP_NODE_POWER_STATUS_OFFSET, 32'hF0, ACCESS_RO, 0},
      '{"IRQ_STATUS", SP_NODE_IRQ_STATUS_OFFSET, 0, ACCESS_W1C, SP_NODE_IRQ_MASK},
      '{"IRQ_ENABLE", SP_NODE_IRQ_ENABLE_OFFSET, 0, ACCESS_RW, SP_NODE_IRQ_MASK},
      '{"UE_LOG", SP_NODE_UE_LOG_OFFSET, 0, ACCESS_W1C, 32'h3},
      '{"UE_ADDR_LO", SP_NODE_UE_ADDR_LO_OFFSET, 0, ACCESS_RO, 0},
      '{"UE_ADDR_HI", SP_NODE_UE_ADDR_HI_OFFSET, 0, ACCESS_RO, 0},
      '{"CE_LOG", SP_NODE_CE_LOG_OFFSET, 0, ACCESS_W1C, 32'h3},
      '{"CE_ADDR_LO", SP_NODE_CE_ADDR_LO_OFFSET, 0, ACCESS_RO, 0},
      '{"CE_ADDR_HI", SP_NODE_CE_ADDR_HI_OFFSET, 0, ACCESS_RO, 0},
      '{"ERR_COUNT_TAG", SP_NODE_ERR_COUNT_TAG_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_DIR", SP_NODE_ERR_COUNT_DIR_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_DATA", SP_NODE_ERR_COUNT_DATA_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_FILTER", SP_NODE_ERR_COUNT_FILTER_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_MEM", SP_NODE_ERR_COUNT_MEM_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_PROTOCOL", SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 0, ACCESS_WC, 0},
      '{"ERR_COUNT_IO", SP_NODE_ERR_COUNT_IO_OFFSET, 0, ACCESS_WC, 0}
  };
endfunction

task automatic tick(int count = 1);
  repeat (count) @(negedge clk);
endtask

task automatic read_reg(int unsigned offset, output logic [31:0] data);
  bit error;
  apb.read(12'(offset), data, error);
  if (error) tb_error($sformatf("PSLVERR on a read of mapped offset %h", offset));
endtask

task automatic write_reg(int unsigned offset, logic [31:0] data);
  bit error;
  apb.write(12'(offset), data, error);
  if (error) tb_error($sformatf("PSLVERR on a write of mapped offset %h", offset));
endtask

task automatic expect_reg(int unsigned offset, logic [31:0] expected, string what);
  logic [31:0] data;
  read_reg(offset, data);
  if (data !== expected) tb_error($sformatf("%s reads %h, expected %h", what, data, expected));
endtask

task automatic expect_field(int unsigned offset, int unsigned mask, int unsigned shift,
                            int unsigned expected, string what);
  logic [31:0] data;
  read_reg(offset, data);
  if (((data & mask) >> shift) !== expected)
    tb_error($sformatf("%s reads %0d, expected %0d", what, (data & mask) >> shift, expected));
endtask

// Present reports for one cycle, from one falling edge to the next
task automatic pulse_reports(err_report_t reports[SOURCES]);
  @(negedge clk);
  for (int s = 0; s < SOURCES; s++) report[s] = source_exists(s) ? reports[s] : '0;
  @(negedge clk);
  report = '0;
endtask

function automatic err_report_t make_report(err_kind_e kind, line_addr_t addr);
  return err_report(kind, addr);
endfunction

function automatic line_addr_t random_line();
  return line_addr_t'({$urandom(), $urandom()});
endfunction

task automatic clear_errors();
  for (int c = 0; c < CATEGORIES; c++) write_reg(COUNT_OFFSET[c], 0);
  write_reg(SP_NODE_UE_LOG_OFFSET, 3);
  write_reg(SP_NODE_CE_LOG_OFFSET, 3);
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h7F);
endtask

task automatic apply_reset(int cycles);
  @(negedge clk);
  rst = 1'b1;
  report = '0;
  stub_busy = 1'b0;
  power_event = 1'b0;
  tick(cycles);
  rst = 1'b0;
endtask

// A read started in reset completes once reset ends
task automatic test_access_after_reset();
  logic [31:0] data;
  bit error;
  $display("[%0d] access across the end of reset", cycle);
  rst = 1'b1;
  fork
    apb.read(12'(SP_NODE_ID_OFFSET), data, error);
    begin
      tick(6);
      if (pready) tb_error("PREADY in reset");
      rst = 1'b0;
    end
  join
  if (error || data !== 32'h5350_0100)
    tb_error($sformatf("read across reset returned %h, error %0d", data, error));
  if (apb.last_wait_states < 5) tb_error("read completed while reset was held");
endtask

task automatic test_reset_values();
  $display("[%0d] reset values of %0d registers", cycle, reg_table.size());
  foreach (reg_table[r]) expect_reg(reg_table[r].offset, reg_table[r].reset, reg_table[r].name);

  // The header's reset values agree with the specification
  if (SP_NODE_ID_RESET != 32'h5350_0100) tb_error("header ID reset value");

  // ID names release 1.0 through the header's fields
  if (((SP_NODE_ID_RESET & SP_NODE_ID_MAJOR_MASK) >> SP_NODE_ID_MAJOR_SHIFT) != 1 ||
      ((SP_NODE_ID_RESET & SP_NODE_ID_MINOR_MASK) >> SP_NODE_ID_MINOR_SHIFT) != 0)
    tb_error("header ID release is not 1.0");
  expect_field(SP_NODE_ID_OFFSET, SP_NODE_ID_MAJOR_MASK, SP_NODE_ID_MAJOR_SHIFT, 1, "ID.MAJOR");
  expect_field(SP_NODE_ID_OFFSET, SP_NODE_ID_MINOR_MASK, SP_NODE_ID_MINOR_SHIFT, 0, "ID.MINOR");
  if (SP_NODE_RETRY_RESET != 32'h0804) tb_error("header RETRY reset value");
  if (SP_NODE_GATE_RESET != 32'h0100_0008) tb_error("header GATE reset value");
  if (SP_NODE_WAY_ENABLE_RESET != 32'hF) tb_error("header WAY_ENABLE reset value");
  if (SP_NODE_POWER_STATUS_RESET != 32'hF0) tb_error("header POWER_STATUS reset value");
endtask

// Writes of ones, zeros and random values, by access type
task automatic test_access_types();
  $display("[%0d] access types", cycle);
  foreach (reg_table[r]) begin
    reg_spec_t spec = reg_table[r];
    logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0, $urandom()};
    foreach (patterns[p]) begin
      logic [31:0] expected;
      write_reg(spec.offset, patterns[p]);
      case (spec.access)
        ACCESS_RW: begin
          expected = patterns[p] & spec.write_mask;
          if (spec.offset == SP_NODE_WAY_ENABLE_OFFSET && expected == 0) expected = 32'hF;
        end
        default: expected = spec.reset;
      endcase
      expect_reg(spec.offset, expected, $sformatf("%s after writing %h", spec.name, patterns[p]));
      if (spec.offset == SP_NODE_WAY_ENABLE_OFFSET && expected != 32'hF)
        write_reg(spec.offset, 32'hF);
    end
    if (spec.access == ACCESS_RW) write_reg(spec.offset, spec.reset);
  end

  // A write of zero leaves one way group open
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h4);
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h0);
  expect_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'h4, "WAY_ENABLE after writing 0");
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'h40, "POWER_STATUS with group 2 open");
  write_reg(SP_NODE_WAY_ENABLE_OFFSET, 32'hF);

  // Settings reach cfg
  write_reg(SP_NODE_RETRY_OFFSET, 32'h0000_3A07);
  write_reg(SP_NODE_GATE_OFFSET, 32'h5ABC_0011);
  tick();
  if (cfg.retry_limit != 7 || cfg.retry_backoff != 8'h3A || cfg.gate_idle != 8'h11 ||
      cfg.sleep_idle != 12'hABC || cfg.home_idle != 4'h5)
    tb_error($sformatf("cfg after writing the settings: %p", cfg));
  write_reg(SP_NODE_RETRY_OFFSET, SP_NODE_RETRY_RESET);
  write_reg(SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET);

  // STATUS follows the banks' initialization
  init_done = 1'b1;
  expect_reg(SP_NODE_STATUS_OFFSET, 1, "STATUS with init_done");
endtask

task automatic test_unmapped();
  logic [31:0] saved[$];
  $display("[%0d] PSLVERR on %0d unmapped offsets", cycle, UNMAPPED_COUNT);
  foreach (reg_table[r]) begin
    logic [31:0] data;
    read_reg(reg_table[r].offset, data);
    saved.push_back(data);
  end
  foreach (UNMAPPED[u]) begin
    logic [31:0] data;
    bit error;
    apb.write(12'(UNMAPPED[u]), 32'hFFFF_FFFF, error);
    if (!error) tb_error($sformatf("no PSLVERR on a write of %h", UNMAPPED[u]));
    apb.read(12'(UNMAPPED[u]), data, error);
    if (!error || data !== 0)
      tb_error($sformatf("read of %h returned %h, PSLVERR %0d", UNMAPPED[u], data, error));
  end
  foreach (reg_table[r])
    expect_reg(reg_table[r].offset, saved[r], {reg_table[r].name, " after unmapped writes"});

  // The low address bits are ignored
  begin
    logic [31:0] data;
    bit error;
    apb.read(12'(SP_NODE_ID_OFFSET + 3), data, error);
    if (error || data !== 32'h5350_0100) tb_error("read of ID at a byte offset");
  end
endtask

// Every kind from every source, one at a time
task automatic test_each_kind();
  $display("[%0d] every kind from every source", cycle);
  clear_errors();
  for (int s = 0; s < SOURCES; s++) begin
    if (!source_exists(s)) continue;
    for (int k = 0; k < 16; k++) begin
      err_report_t reports[SOURCES] = '{default: '0};
      int category = category_of(s, err_kind_e'(k));
      bit corrected = is_corrected(err_kind_e'(k));
      logic [31:0] count_before;
      logic [31:0] after;
      read_reg(COUNT_OFFSET[category], count_before);
      reports[s] = make_report(err_kind_e'(k), random_line());
      pulse_reports(reports);
      read_reg(COUNT_OFFSET[category], after);
      if (after !== count_before + (corrected ? 32'h1 : 32'h1_0000))
        tb_error($sformatf("source %0d kind %0d: count %h to %h", s, k, count_before, after));
    end
  end

  // Each log holds its first report
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_NONE) << 4), "UE_LOG after single reports");
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h3 | (32'(ERR_TAG_CE) << 4), "CE_LOG after single reports");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h7F, "IRQ_STATUS after every kind");
endtask

// Every source reports in one cycle
task automatic test_same_cycle_sources();
  err_report_t reports[SOURCES];
  int present = 0;
  line_addr_t first_line;
  $display("[%0d] reports from every source in one cycle", cycle);
  clear_errors();
  for (int s = 0; s < SOURCES; s++) if (source_exists(s) && s != SP_NODE_SOURCE_IO) present++;

  // One category from every source
  reports = '{default: '0};
  for (int s = 0; s < SOURCES; s++) reports[s] = make_report(ERR_DATA_CE, random_line());
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_DATA_OFFSET, 32'(present), "data corrected count");
  expect_reg(SP_NODE_ERR_COUNT_IO_OFFSET, 32'h1, "I/O corrected count");

  // Mixed kinds, and the lowest source is logged
  reports = '{default: '0};
  first_line = random_line();
  reports[0] = make_report(ERR_TAG_UE, first_line);
  reports[BANKS-1] = make_report(ERR_DIR_UE, random_line());
  reports[8] = make_report(ERR_CORE_OPCODE, random_line());
  reports[9] = make_report(ERR_FILTER_UE, random_line());
  reports[10] = make_report(ERR_MEM_WRITE, random_line());
  reports[11] = make_report(ERR_PROTOCOL, random_line());
  reports[SP_NODE_SOURCE_SNOOP] = make_report(ERR_PROTOCOL, random_line());
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_TAG_OFFSET, 32'h1_0000, "tag count");
  expect_reg(SP_NODE_ERR_COUNT_DIR_OFFSET, 32'h1_0000, "directory count");
  expect_reg(SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 32'h2_0000, "protocol count");
  expect_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 32'h1_0000, "filter count");
  expect_reg(SP_NODE_ERR_COUNT_MEM_OFFSET, 32'h1_0000, "memory count");
  expect_reg(SP_NODE_ERR_COUNT_IO_OFFSET, 32'h1_0001, "I/O count");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h7B, "IRQ_STATUS after mixed reports");
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_TAG_UE) << 4), "UE_LOG after mixed reports");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {first_line[25:0], 6'b0}, "UE_ADDR_LO");
  expect_reg(SP_NODE_UE_ADDR_HI_OFFSET, 32'(first_line[39:26]), "UE_ADDR_HI");
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h3 | (32'(ERR_DATA_CE) << 4), "CE_LOG after every source");
endtask

// The snoop responder's protocol errors, alone and with another unit's
task automatic test_snoop_source();
  err_report_t reports[SOURCES];
  line_addr_t  line;
  $display("[%0d] protocol errors from the snoop responder", cycle);
  clear_errors();

  // Alone, it fills the log with its own source
  reports = '{default: '0};
  line = random_line();
  reports[SP_NODE_SOURCE_SNOOP] = make_report(ERR_PROTOCOL, line);
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 32'h1_0000, "protocol count of one responder report");
  expect_reg(SP_NODE_UE_LOG_OFFSET,
             32'h1 | (32'(ERR_PROTOCOL) << 4) | (32'(SP_NODE_SOURCE_SNOOP) << 8),
             "UE_LOG of a responder report");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO of the responder report");
  expect_reg(SP_NODE_UE_ADDR_HI_OFFSET, 32'(line[39:26]), "UE_ADDR_HI of the responder report");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << SP_NODE_CATEGORY_PROTOCOL,
             "IRQ_STATUS after a responder report");

  // With a bank's protocol error in the same cycle, both are counted and the bank is logged
  write_reg(SP_NODE_UE_LOG_OFFSET, 32'h3);
  line = random_line();
  reports[0] = make_report(ERR_PROTOCOL, line);
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 32'h3_0000, "protocol count with a bank report");
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_PROTOCOL) << 4), "UE_LOG with a bank report");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO of the bank report");
endtask

// Overflow of a held log, and of a log filled by two reports at once
task automatic test_overflow();
  err_report_t reports[SOURCES];
  line_addr_t  line;
  $display("[%0d] log overflow", cycle);
  clear_errors();

  reports = '{default: '0};
  line = random_line();
  reports[9] = make_report(ERR_FILTER_CE, line);
  pulse_reports(reports);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h1 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG, one report");
  reports[9]  = '0;
  reports[10] = make_report(ERR_MEM_READ, random_line());
  pulse_reports(reports);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h1 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG after a UE");
  reports = '{default: '0};
  reports[0] = make_report(ERR_TAG_CE, random_line());
  pulse_reports(reports);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h3 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG held, overflow");
  expect_reg(SP_NODE_CE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "CE_ADDR_LO held");
  expect_reg(SP_NODE_CE_ADDR_HI_OFFSET, 32'(line[39:26]), "CE_ADDR_HI held");
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h1 | (32'(ERR_MEM_READ) << 4) | (32'd10 << 8),
             "UE_LOG, one report");

  // Clearing VALID alone keeps OVERFLOW and the contents
  write_reg(SP_NODE_CE_LOG_OFFSET, 32'h1);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h2 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG after clearing VALID");
  write_reg(SP_NODE_CE_LOG_OFFSET, 32'h2);

  // Two uncorrected reports in one cycle into an empty log
  write_reg(SP_NODE_UE_LOG_OFFSET, 32'h3);
  reports = '{default: '0};
  line = random_line();
  reports[11] = make_report(ERR_DATA_UE, random_line());
  reports[BANKS-1] = make_report(ERR_DATA_UE, line);
  pulse_reports(reports);
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_DATA_UE) << 4) | (32'(BANKS - 1) << 8),
             "UE_LOG after two reports at once");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO of the lower source");
endtask

// Several errors of one source in one cycle, counted in the report's more
task automatic test_one_source_several();
  err_report_t reports[SOURCES];
  line_addr_t  line;
  $display("[%0d] several errors of one source in one cycle", cycle);
  clear_errors();

  // A data UE named, a tag UE of two more ways and a directory CE behind them
  reports = '{default: '0};
  line = random_line();
  reports[BANKS-1] = make_report(ERR_DATA_UE, line);
  reports[BANKS-1].more[ERR_TAG_UE] = 2;
  reports[BANKS-1].more[ERR_DIR_CE] = 1;
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_TAG_OFFSET, 32'h2_0000, "tag count of one bank's report");
  expect_reg(SP_NODE_ERR_COUNT_DIR_OFFSET, 32'h1, "directory count of one bank's report");
  expect_reg(SP_NODE_ERR_COUNT_DATA_OFFSET, 32'h1_0000, "data count of one bank's report");
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_DATA_UE) << 4) | (32'(BANKS - 1) << 8),
             "UE_LOG filled by one report of three UEs");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO of the named report");
  begin
    logic [31:0] data;
    read_reg(SP_NODE_CE_LOG_OFFSET, data);
    if (data[1:0] != 2'b00) tb_error($sformatf("CE_LOG flags %b with the CE behind a UE", data[1:0]));
  end

  // Three I/O errors together
  reports = '{default: '0};
  reports[SP_NODE_SOURCE_IO] = make_report(ERR_IO_SLVERR, random_line());
  reports[SP_NODE_SOURCE_IO].more[ERR_IO_SLVERR] = 1;
  reports[SP_NODE_SOURCE_IO].more[ERR_IO_EXCLUSIVE] = 1;
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_IO_OFFSET, 32'h3_0000, "I/O count of one report");

  // A held CE log overflows on a CE counted behind a UE
  write_reg(SP_NODE_UE_LOG_OFFSET, 32'h3);
  reports = '{default: '0};
  line = random_line();
  reports[9] = make_report(ERR_FILTER_CE, line);
  pulse_reports(reports);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h1 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG, one report");
  reports[9] = make_report(ERR_PROTOCOL, random_line());
  reports[9].more[ERR_FILTER_CE] = 1;
  pulse_reports(reports);
  expect_reg(SP_NODE_CE_LOG_OFFSET, 32'h3 | (32'(ERR_FILTER_CE) << 4) | (32'd9 << 8),
             "CE_LOG held, overflow from a counted CE");
  expect_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 32'h2, "filter corrected count");
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h1 | (32'(ERR_PROTOCOL) << 4) | (32'd9 << 8),
             "UE_LOG, one protocol report");

  // A second UE while the log is held
  reports = '{default: '0};
  reports[10] = make_report(ERR_MEM_READ, random_line());
  reports[10].more[ERR_MEM_WRITE] = 1;
  pulse_reports(reports);
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_PROTOCOL) << 4) | (32'd9 << 8),
             "UE_LOG held, overflow");
  expect_reg(SP_NODE_ERR_COUNT_MEM_OFFSET, 32'h2_0000, "memory count of one report");
endtask

// Write the register in the cycle in which the reports are applied
task automatic write_meeting_reports(int unsigned offset, logic [31:0] data,
                                     err_report_t reports[SOURCES]);
  fork
    write_reg(offset, data);
    pulse_reports(reports);
  join
endtask

task automatic test_write_meets_report();
  err_report_t reports[SOURCES];
  line_addr_t  line;
  $display("[%0d] register writes meeting reports", cycle);
  clear_errors();

  // W1C of IRQ_STATUS loses to a new report of its category
  reports = '{default: '0};
  reports[10] = make_report(ERR_MEM_READ, random_line());
  pulse_reports(reports);
  write_meeting_reports(SP_NODE_IRQ_STATUS_OFFSET, 32'h7F, reports);
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h10, "IRQ_STATUS cleared as a report arrives");
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h10);
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h0, "IRQ_STATUS cleared");

  // A count cleared as reports arrive holds those reports
  reports = '{default: '0};
  for (int s = 0; s < BANKS; s++) reports[s] = make_report(ERR_TAG_CE, random_line());
  pulse_reports(reports);
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_TAG_OFFSET, 32'(2 * BANKS), "tag count before the clear");
  reports[0] = make_report(ERR_TAG_UE, random_line());
  write_meeting_reports(SP_NODE_ERR_COUNT_TAG_OFFSET, 0, reports);
  expect_reg(SP_NODE_ERR_COUNT_TAG_OFFSET, 32'h1_0000 | 32'(BANKS - 1),
             "tag count cleared as reports arrive");

  // A log cleared as a report arrives takes that report
  clear_errors();
  reports = '{default: '0};
  reports[8] = make_report(ERR_CORE_OPCODE, random_line());
  pulse_reports(reports);
  line = random_line();
  reports[8] = '0;
  reports[9] = make_report(ERR_PROTOCOL, line);
  write_meeting_reports(SP_NODE_UE_LOG_OFFSET, 32'h3, reports);
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h1 | (32'(ERR_PROTOCOL) << 4) | (32'd9 << 8),
             "UE_LOG cleared as a report arrives");
  expect_reg(SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO of the new report");

  // Clearing OVERFLOW alone as a further report arrives leaves it set
  write_meeting_reports(SP_NODE_UE_LOG_OFFSET, 32'h2, reports);
  expect_reg(SP_NODE_UE_LOG_OFFSET, 32'h3 | (32'(ERR_PROTOCOL) << 4) | (32'd9 << 8),
             "UE_LOG overflow cleared as a report arrives");
endtask

// Counts stop at 0xFFFF
task automatic test_saturation();
  err_report_t reports[SOURCES];
  int corrected_per_cycle = 0;
  int uncorrected_per_cycle = 0;
  int cycles;
  $display("[%0d] counts at their limit", cycle);
  clear_errors();
  reports = '{default: '0};
  for (int s = 0; s < SOURCES; s++) begin
    if (source_exists(s) && s != SP_NODE_SOURCE_IO) begin
      reports[s] = make_report((s % 2 == 0) ? ERR_FILTER_CE : ERR_FILTER_UE, random_line());
      if (s % 2 == 0) corrected_per_cycle++;
      else uncorrected_per_cycle++;
    end
  end

  // Run until the slower of the two counts has passed its limit
  cycles = COUNT_LIMIT / ((corrected_per_cycle < uncorrected_per_cycle) ?
      corrected_per_cycle : uncorrected_per_cycle) + 2;
  @(negedge clk);
  for (int s = 0; s < SOURCES; s++) report[s] = reports[s];
  tick(cycles);
  report = '0;
  expect_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 32'hFFFF_FFFF, "filter counts at the limit");
  pulse_reports(reports);
  expect_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 32'hFFFF_FFFF, "filter counts past the limit");
  write_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 32'h1234);
  expect_reg(SP_NODE_ERR_COUNT_FILTER_OFFSET, 0, "filter counts cleared");
endtask

task automatic test_interrupt();
  err_report_t reports[SOURCES];
  $display("[%0d] interrupt raised and cleared", cycle);
  clear_errors();
  tick(2);
  if (irq) tb_error("irq high with IRQ_STATUS clear");

  // A disabled category raises nothing
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 32'h7F & ~(32'h1 << SP_NODE_CATEGORY_DIR));
  reports = '{default: '0};
  reports[0] = make_report(ERR_DIR_UE, random_line());
  pulse_reports(reports);
  tick(3);
  if (irq) tb_error("irq raised by a disabled category");
  reports[0] = make_report(ERR_DIR_CE, random_line());
  pulse_reports(reports);
  tick(3);
  if (irq) tb_error("irq raised by a corrected error");

  // An enabled category raises it, and W1C lowers it
  reports[0] = make_report(ERR_DATA_UE, random_line());
  pulse_reports(reports);
  tick(1);
  if (!irq) tb_error("irq not raised by an enabled category");
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << SP_NODE_CATEGORY_DATA);
  tick(1);
  if (irq) tb_error("irq still high after clearing its status bit");

  // Enabling a pending bit raises it, and disabling lowers it
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 32'h7F);
  tick(1);
  if (!irq) tb_error("irq not raised when its pending category was enabled");
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 0);
  tick(1);
  if (irq) tb_error("irq still high with every category disabled");
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'h7F);
endtask

// A power register write waits for the power manager, and a power event sets IRQ_STATUS.POWER
task automatic test_power_registers();
  bit error;
  int waited;
  $display("[%0d] power register writes and the power event", cycle);
  @(negedge clk);
  stub_busy = 1'b1;
  fork
    apb.write(12'(SP_NODE_POWER_CTRL_OFFSET), 32'h2, error);
    begin
      tick(10);
      if (stub_ctrl != 0) tb_error("POWER_CTRL written before its grant");
      stub_busy = 1'b0;
    end
  join
  waited = apb.last_wait_states;
  if (waited < 9) tb_error($sformatf("POWER_CTRL write waited %0d cycles, expected 9", waited));
  expect_reg(SP_NODE_POWER_CTRL_OFFSET, 32'h2, "POWER_CTRL after a held write");
  write_reg(SP_NODE_POWER_CTRL_OFFSET, 0);

  // Other registers never wait
  stub_busy = 1'b1;
  write_reg(SP_NODE_SCRATCH_OFFSET, 32'h1234);
  expect_reg(SP_NODE_POWER_STATUS_OFFSET, 32'hF0, "POWER_STATUS read during a held state");
  stub_busy = 1'b0;

  // Power event raises irq through IRQ_ENABLE.POWER
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 32'(1) << SP_NODE_IRQ_POWER);
  @(negedge clk);
  power_event = 1'b1;
  @(negedge clk);
  power_event = 1'b0;
  tick(1);
  if (!irq) tb_error("irq not raised by a power event");
  expect_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'(1) << SP_NODE_IRQ_POWER, "IRQ_STATUS after a power event");
  write_reg(SP_NODE_IRQ_STATUS_OFFSET, 32'(1) << SP_NODE_IRQ_POWER);
  tick(1);
  if (irq) tb_error("irq still high after IRQ_STATUS.POWER was cleared");
  write_reg(SP_NODE_IRQ_ENABLE_OFFSET, 0);
endtask

// Random reports, transfers, power grants and power events, all checked by the model
task automatic random_traffic(int cycles, int report_rate);
  int unsigned offsets[$];
  foreach (reg_table[r]) offsets.push_back(reg_table[r].offset);
  foreach (UNMAPPED[u]) offsets.push_back(UNMAPPED[u]);
  fork
    begin
      repeat (cycles) begin
        @(negedge clk);
        for (int s = 0; s < SOURCES; s++) begin
          report[s] = '0;
          if (source_exists(s) && $urandom_range(99) < report_rate)
            report[s] = make_report(err_kind_e'($urandom_range(15)), random_line());
          if (report[s].valid && $urandom_range(3) == 0) begin
            // A unit names an uncorrected error whenever it has one
            int k = $urandom_range(15);
            if (!is_corrected(report[s].kind) || is_corrected(err_kind_e'(k)))
              report[s].more[k] = ERR_MORE_BITS'($urandom_range(3));
          end
        end
        if ($urandom_range(7) == 0) stub_busy = !stub_busy;
        power_event = ($urandom_range(49) == 0);
        if ($urandom_range(199) == 0) init_done = !init_done;
      end
      report = '0;
      stub_busy = 1'b0;
      power_event = 1'b0;
    end
    begin
      int unsigned start = int'(cycle);
      while (int'(cycle) - start < cycles - 8) begin
        int unsigned offset = offsets[$urandom_range(offsets.size()-1)];
        logic [31:0] data;
        bit error;
        if ($urandom_range(2) == 0) begin
          logic [31:0] value = $urandom();
          if (offset == SP_NODE_IRQ_ENABLE_OFFSET || offset == SP_NODE_WAY_ENABLE_OFFSET)
            value = value & 32'h7F;
          apb.write(12'(offset), value, error);
        end else begin
          apb.read(12'(offset), data, error);
        end
        if ($urandom_range(3) == 0) tick($urandom_range(3));
      end
    end
  join
  tick(4);
endtask

task automatic test_random();
  $display("[%0d] random traffic", cycle);
  random_traffic(20000, 6);
  $display("[%0d] random traffic, heavy reports", cycle);
  random_traffic(5000, 40);
endtask

// Reset in the middle of traffic, then the reset values again
task automatic test_reset_mid_traffic();
  $display("[%0d] reset in mid-traffic", cycle);
  fork
    random_traffic(600, 20);
    begin
      tick(301);
      rst = 1'b1;
      tick(5);
      rst = 1'b0;
    end
  join
  apply_reset(4);
  init_done = 1'b0;
  test_reset_values();
endtask

initial begin
  string name;
  errors = 0;
  cycle = 0;
  model_checks = 0;
  model_on = 0;
  rst = 1'b1;
  init_done = 1'b0;
  report = '0;
  stub_busy = 1'b0;
  power_event = 1'b0;
  name = LAYOUT ? "regs_unit_layout" : "regs_unit";
  void'($urandom(LAYOUT ? 7 : 3));
  $display("%s: %s build, %0d banks", name, RING_EN ? "ring" : "standalone", BANKS);
  build_table();
  tick(4);
  model_on = 1;
  fork
    begin
      test_access_after_reset();
      test_reset_values();
      test_access_types();
      test_unmapped();
      test_each_kind();
      test_same_cycle_sources();
      test_snoop_source();
      test_overflow();
      test_one_source_several();
      test_write_meets_report();
      test_saturation();
      test_interrupt();
      test_power_registers();
      test_random();
      test_reset_mid_traffic();
    end
    begin
      repeat (CYCLE_LIMIT) @(posedge clk);
      tb_error($sformatf("watchdog after %0d cycles", CYCLE_LIMIT));
    end
  join_any
  if (apb.timeouts != 0) tb_error($sformatf("%0d transfers got no PREADY", apb.timeouts));
  $display("[%0d] %0d transfers, %0d model checks", cycle, apb.transfers, model_checks);
  if (errors == 0) $display("PASS %s", name);
  else $display("FAIL %s: %s", name, first_error);
  $finish;
end
