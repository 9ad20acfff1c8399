// Power manager testbench

module tb_power
  import sp_pkg::*;
  import sp_regs_pkg::*;
  import sp_node_regs_pkg::*;
#(
    parameter bit LAYOUT = 1'b0
);

  localparam size_e SIZE = LAYOUT ? SIZE_LAYOUT : SIZE_FULL;
  localparam int BANKS = cfg_banks(SIZE);
  localparam int CYCLE_LIMIT = 300000;

  logic                                clk;
  logic                                rst;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic            [APB_ADDR_BITS-1:0] paddr;
  logic            [APB_DATA_BITS-1:0] pwdata;
  logic                                pready;
  logic            [APB_DATA_BITS-1:0] prdata;
  logic                                pslverr;
  logic                                irq;
  cfg_t                                cfg;
  err_report_t     [        BANKS-1:0] bank_err;

  logic                                power_req_valid;
  logic                                power_req_on;
  logic                                power_accept;
  logic                                power_deny;

  logic                                way_enable_write;
  logic                                power_ctrl_write;
  logic                                write_grant;
  power_regs_t                         power_regs;

  logic                                flush_req;
  logic            [   WAY_GROUPS-1:0] flush_groups;
  logic            [   WAY_GROUPS-1:0] group_sleep;
  logic            [        BANKS-1:0] flush_busy;
  logic            [        BANKS-1:0] bank_idle;
  logic            [        BANKS-1:0] init_done;
  logic                                engine_idle;
  logic                                agent_idle;
  logic                                handler_idle;
  logic                                quiesce;
  logic                                quiesced;
  logic                                core_enable;
  logic                                cache_off;
  logic                                cache_isolate;
  logic                                rst_cache;
  logic                                ram_shutdown;

  longint unsigned                     cycle;
  int                                  errors;
  string                               first_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign bank_err = '0;

  sp_regs #(
      .RING_EN(1'b1),
      .SIZE   (SIZE)
  ) u_regs (
      .clk        (clk),
      .rst        (rst),
      .node_id    (2'd1),
      .apb_psel   (psel),
      .apb_penable(penable),
      .apb_pwrite (pwrite),
      .apb_paddr  (paddr),
      .apb_pwdata (pwdata),
      .apb_pready (pready),
      .apb_prdata (prdata),
      .apb_pslverr(pslverr),
      .init_done  (&init_done),
      .bank_err   (bank_err),
      .core_err   ('0),
      .home_err   ('0),
      .mem_err    ('0),
      .io_err     ('0),
      .snoop_err  ('0),
      .way_write  (way_enable_write),
      .ctrl_write (power_ctrl_write),
      .write_grant(write_grant),
      .power_regs (power_regs),
      .cfg        (cfg),
      .irq        (irq)
  );

  sp_power #(
      .BANKS(BANKS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .way_enable_write(way_enable_write),
      .power_ctrl_write(power_ctrl_write),
      .write_data      (pwdata),
      .write_grant     (write_grant),
      .registers       (power_regs),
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

  power_env #(
      .BANKS(BANKS)
  ) env (
      .clk            (clk),
      .rst            (rst),
      .flush_req      (flush_req),
      .flush_groups   (flush_groups),
      .group_sleep    (group_sleep),
      .allocate_groups(cfg.way_group_enable),
      .flush_busy     (flush_busy),
      .bank_idle      (bank_idle),
      .init_done      (init_done),
      .engine_idle    (engine_idle),
      .agent_idle     (agent_idle),
      .handler_idle   (handler_idle),
      .quiesce        (quiesce),
      .quiesced       (quiesced),
      .core_enable    (core_enable),
      .cache_off      (cache_off),
      .cache_isolate  (cache_isolate),
      .rst_cache      (rst_cache),
      .ram_shutdown   (ram_shutdown)
  );

  regs_apb_master #(
      .WAIT_LIMIT(4000)
  ) apb (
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

  `include "power_model.svh"
  `include "power_tests.svh"

endmodule
