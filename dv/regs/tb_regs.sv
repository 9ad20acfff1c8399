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
  localparam int SOURCES = 12;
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

  logic                                clk;
  logic                                rst;
  logic                                init_done;
  err_report_t     [      SOURCES-1:0] report;
  logic                                power_req_valid;
  logic                                power_req_on;
  logic                                power_accept;
  logic                                power_deny;
  cfg_t                                cfg;
  logic                                irq;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic            [APB_ADDR_BITS-1:0] paddr;
  logic            [APB_DATA_BITS-1:0] pwdata;
  logic                                pready;
  logic            [APB_DATA_BITS-1:0] prdata;
  logic                                pslverr;
  err_report_t     [        BANKS-1:0] bank_err;

  longint unsigned                     cycle;
  int                                  errors;
  string                               first_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_err
    assign bank_err[b] = report[b];
  end

  sp_regs #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .node_id        (NODE_ID),
      .apb_psel       (psel),
      .apb_penable    (penable),
      .apb_pwrite     (pwrite),
      .apb_paddr      (paddr),
      .apb_pwdata     (pwdata),
      .apb_pready     (pready),
      .apb_prdata     (prdata),
      .apb_pslverr    (pslverr),
      .init_done      (init_done),
      .bank_err       (bank_err),
      .core_err       (report[8]),
      .home_err       (report[9]),
      .mem_err        (report[10]),
      .io_err         (report[11]),
      .power_req_valid(power_req_valid),
      .power_req_on   (power_req_on),
      .power_accept   (power_accept),
      .power_deny     (power_deny),
      .cfg            (cfg),
      .irq            (irq)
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
