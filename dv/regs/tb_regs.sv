// Register block testbench

module tb_regs
  import sp_pkg::*;
  import sp_node_regs_pkg::*;
#(
    parameter bit RING_EN = 1'b1,
    parameter bit LAYOUT  = 1'b0
);

  localparam size_e SIZE = LAYOUT ? SIZE_LAYOUT : SIZE_FULL;
  localparam int BANKS = cfg_banks(SIZE);
  localparam int SOURCES = SP_NODE_SOURCE_SNOOP + 1;
  localparam int CATEGORIES = 7;
  localparam int CYCLE_LIMIT = 400000;
  localparam node_id_t NODE_ID = 2'd2;
  localparam int UNMAPPED_COUNT = 12;
  localparam logic [31:0] UNMAPPED[UNMAPPED_COUNT] = '{
      32'h018,
      32'h01C,
      32'h02C,
      32'h038,
      32'h03C,
      32'h04C,
      32'h05C,
      32'h07C,
      32'h080,
      32'h100,
      32'h800,
      32'hFFC
  };

  logic                                         clk;
  logic                                         rst;
  logic                                         init_done;
  err_report_t              [      SOURCES-1:0] report;
  logic                                         way_enable_write;
  logic                                         power_ctrl_write;
  logic                                         power_write_grant;
  logic                     [   WAY_GROUPS-1:0] stub_way;
  logic                     [              1:0] stub_ctrl;
  logic                                         stub_busy;
  sp_regs_pkg::power_regs_t                     stub_regs;
  logic                                         power_event;
  cfg_t                                         cfg;
  logic                                         irq;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic                     [APB_ADDR_BITS-1:0] paddr;
  logic                     [APB_DATA_BITS-1:0] pwdata;
  logic                                         pready;
  logic                     [APB_DATA_BITS-1:0] prdata;
  logic                                         pslverr;
  err_report_t              [        BANKS-1:0] bank_err;

  longint unsigned                              cycle;
  int                                           errors;
  string                                        first_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_err
    assign bank_err[b] = report[b];
  end

  // Stand-in for the power manager: a write waits while stub_busy is high and
  // is then applied at once
  assign power_write_grant = !stub_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      stub_way  <= '1;
      stub_ctrl <= '0;
    end else if (power_write_grant) begin
      if (way_enable_write && pwdata[WAY_GROUPS-1:0] != '0) stub_way <= pwdata[WAY_GROUPS-1:0];
      if (power_ctrl_write) stub_ctrl <= pwdata[1:0];
    end
  end

  always_comb begin
    stub_regs                     = '0;
    stub_regs.way_enable          = stub_way;
    stub_regs.ctrl                = stub_ctrl;
    stub_regs.status.group_active = stub_way;
    stub_regs.allocate_groups     = stub_way;
    stub_regs.done                = power_event;
  end

  sp_regs #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .node_id    (NODE_ID),
      .apb_psel   (psel),
      .apb_penable(penable),
      .apb_pwrite (pwrite),
      .apb_paddr  (paddr),
      .apb_pwdata (pwdata),
      .apb_pready (pready),
      .apb_prdata (prdata),
      .apb_pslverr(pslverr),
      .init_done  (init_done),
      .bank_err   (bank_err),
      .core_err   (report[SP_NODE_SOURCE_CORE_PORTS]),
      .home_err   (report[SP_NODE_SOURCE_HOME]),
      .mem_err    (report[SP_NODE_SOURCE_MEMORY]),
      .io_err     (report[SP_NODE_SOURCE_IO]),
      .snoop_err  (report[SP_NODE_SOURCE_SNOOP]),
      .way_write  (way_enable_write),
      .ctrl_write (power_ctrl_write),
      .write_grant(power_write_grant),
      .power_regs (stub_regs),
      .cfg        (cfg),
      .irq        (irq)
  );

  regs_apb_master apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  function automatic void tb_error(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  `include "regs_model.svh"
  `include "regs_tests.svh"

endmodule
