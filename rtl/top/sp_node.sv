// Sapelo node controller

module sp_node
  import sp_pkg::*;
#(
    parameter bit    RING_EN = 1'b1,
    parameter size_e SIZE    = SIZE_FULL
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,
    input logic     test_enable,

    // Core request channel
    input  logic       [NUM_CORES-1:0] core_req_valid,
    input  core_op_e   [NUM_CORES-1:0] core_req_op,
    input  core_txn_t  [NUM_CORES-1:0] core_req_txn,
    input  line_addr_t [NUM_CORES-1:0] core_req_addr,
    output logic       [NUM_CORES-1:0] core_req_credit,

    // Core write data channel
    input  logic             [NUM_CORES-1:0] core_wdata_valid,
    input  core_wdata_kind_e [NUM_CORES-1:0] core_wdata_kind,
    input  core_txn_t        [NUM_CORES-1:0] core_wdata_txn,
    input  logic             [NUM_CORES-1:0] core_wdata_beat,
    input  beat_data_t       [NUM_CORES-1:0] core_wdata_data,
    input  logic             [NUM_CORES-1:0] core_wdata_poison,
    output logic             [NUM_CORES-1:0] core_wdata_credit,

    // Core response channel
    input  logic         [NUM_CORES-1:0] core_rsp_valid,
    input  core_rsp_op_e [NUM_CORES-1:0] core_rsp_op,
    input  core_txn_t    [NUM_CORES-1:0] core_rsp_txn,
    input  state_e       [NUM_CORES-1:0] core_rsp_state,
    input  logic         [NUM_CORES-1:0] core_rsp_has_data,
    output logic         [NUM_CORES-1:0] core_rsp_credit,

    // Core snoop channel
    output logic         [NUM_CORES-1:0] core_snp_valid,
    output core_snp_op_e [NUM_CORES-1:0] core_snp_op,
    output core_snp_id_t [NUM_CORES-1:0] core_snp_id,
    output line_addr_t   [NUM_CORES-1:0] core_snp_addr,
    input  logic         [NUM_CORES-1:0] core_snp_credit,

    // Core fill channel
    output logic            [NUM_CORES-1:0] core_fill_valid,
    output core_fill_kind_e [NUM_CORES-1:0] core_fill_kind,
    output core_txn_t       [NUM_CORES-1:0] core_fill_txn,
    output logic            [NUM_CORES-1:0] core_fill_beat,
    output state_e          [NUM_CORES-1:0] core_fill_state,
    output logic            [NUM_CORES-1:0] core_fill_error,
    output logic            [NUM_CORES-1:0] core_fill_poison,
    output beat_data_t      [NUM_CORES-1:0] core_fill_data,

    // Core port state
    output logic [NUM_CORES-1:0] core_active,

    // Ring link to the next node, clockwise flits out
    output flit_t                        east_out_flit,
    output logic                         east_out_valid,
    output msg_class_e                   east_out_class,
    output logic                         east_out_last,
    output logic       [NUM_CLASSES-1:0] east_out_credit,
    output logic                         east_out_wake,
    output logic                         east_out_ready,

    // Ring link from the next node, counter-clockwise flits in
    input flit_t                        east_in_flit,
    input logic                         east_in_valid,
    input msg_class_e                   east_in_class,
    input logic                         east_in_last,
    input logic       [NUM_CLASSES-1:0] east_in_credit,
    input logic                         east_in_wake,
    input logic                         east_in_ready,

    // Ring link to the previous node, counter-clockwise flits out
    output flit_t                        west_out_flit,
    output logic                         west_out_valid,
    output msg_class_e                   west_out_class,
    output logic                         west_out_last,
    output logic       [NUM_CLASSES-1:0] west_out_credit,
    output logic                         west_out_wake,
    output logic                         west_out_ready,

    // Ring link from the previous node, clockwise flits in
    input flit_t                        west_in_flit,
    input logic                         west_in_valid,
    input msg_class_e                   west_in_class,
    input logic                         west_in_last,
    input logic       [NUM_CLASSES-1:0] west_in_credit,
    input logic                         west_in_wake,
    input logic                         west_in_ready,

    // Memory AXI4 master, write address
    output logic [MEM_ID_BITS-1:0] m_axi_awid,
    output logic [    PA_BITS-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,

    // Memory write data
    output logic [  MEM_DATA_BITS-1:0] m_axi_wdata,
    output logic [MEM_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic [  MEM_USER_BITS-1:0] m_axi_wuser,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,

    // Memory write response
    input  logic [MEM_ID_BITS-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    // Memory read address
    output logic [MEM_ID_BITS-1:0] m_axi_arid,
    output logic [    PA_BITS-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,

    // Memory read data
    input  logic [  MEM_ID_BITS-1:0] m_axi_rid,
    input  logic [MEM_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic [MEM_USER_BITS-1:0] m_axi_ruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // I/O AXI4 slave, write address
    input  logic [IO_ID_BITS-1:0] s_axi_awid,
    input  logic [   PA_BITS-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // I/O write data
    input  logic [  IO_DATA_BITS-1:0] s_axi_wdata,
    input  logic [IO_DATA_BITS/8-1:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,

    // I/O write response
    output logic [IO_ID_BITS-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // I/O read address
    input  logic [IO_ID_BITS-1:0] s_axi_arid,
    input  logic [   PA_BITS-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // I/O read data
    output logic [  IO_ID_BITS-1:0] s_axi_rid,
    output logic [IO_DATA_BITS-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // Register APB
    input  logic                     apb_psel,
    input  logic                     apb_penable,
    input  logic                     apb_pwrite,
    input  logic [APB_ADDR_BITS-1:0] apb_paddr,
    input  logic [APB_DATA_BITS-1:0] apb_pwdata,
    output logic                     apb_pready,
    output logic [APB_DATA_BITS-1:0] apb_prdata,
    output logic                     apb_pslverr,

    // SoC power controller handshake
    input  logic power_req_valid,
    input  logic power_req_on,
    output logic power_accept,
    output logic power_deny,

    output logic irq
);

  localparam int BANKS = cfg_banks(SIZE);

  // Settings from the register block
  cfg_t cfg;

  // Cache domain reset and handover, driven by the power manager
  logic rst_cache;
  logic cache_off;
  logic cache_isolate;
  logic ram_shutdown;
  logic quiesce;
  logic quiesced;
  logic core_enable;

  // Core ports and banks
  sp_bank_req_if bank_req[BANKS] ();
  sp_bank_rsp_if bank_rsp[BANKS] ();
  sp_msg_if bank_home_req[BANKS] ();
  sp_msg_if bank_home_rsp[BANKS] ();
  sp_wb_if bank_wb[BANKS] ();
  sp_engine_if bank_engine[BANKS] ();
  sp_msg_if bank_snoop[BANKS] ();
  sp_msg_if bank_snoop_rsp[BANKS] ();
  sp_core_snoop_if core_snoop ();

  logic        [MAX_BANKS-1:0] clean_victim_valid;
  line_addr_t  [MAX_BANKS-1:0] clean_victim_addr;
  err_report_t [    BANKS-1:0] bank_err;
  logic        [    BANKS-1:0] bank_gate_enable;
  logic        [    BANKS-1:0] bank_init_done;
  err_report_t                 core_err;

  // Core port outputs, clamped while the cache domain is isolated
  logic        [NUM_CORES-1:0] port_req_credit;
  logic        [NUM_CORES-1:0] port_wdata_credit;
  logic        [NUM_CORES-1:0] port_rsp_credit;
  logic        [NUM_CORES-1:0] port_snp_valid;
  logic        [NUM_CORES-1:0] port_fill_valid;
  logic        [NUM_CORES-1:0] port_active;
  logic                        port_quiesced;

  assign core_req_credit   = port_req_credit & {NUM_CORES{!cache_isolate}};
  assign core_wdata_credit = port_wdata_credit & {NUM_CORES{!cache_isolate}};
  assign core_rsp_credit   = port_rsp_credit & {NUM_CORES{!cache_isolate}};
  assign core_snp_valid    = port_snp_valid & {NUM_CORES{!cache_isolate}};
  assign core_fill_valid   = port_fill_valid & {NUM_CORES{!cache_isolate}};
  assign core_active       = port_active & {NUM_CORES{!cache_isolate}};
  assign quiesced          = port_quiesced && !cache_isolate;

  sp_core_ports #(
      .SIZE(SIZE)
  ) u_core_ports (
      .clk              (clk),
      .rst              (rst_cache),
      .init_done        ((&bank_init_done) && core_enable),
      .quiesce          (quiesce),
      .quiesced         (port_quiesced),
      .core_req_valid   (core_req_valid),
      .core_req_op      (core_req_op),
      .core_req_txn     (core_req_txn),
      .core_req_addr    (core_req_addr),
      .core_req_credit  (port_req_credit),
      .core_wdata_valid (core_wdata_valid),
      .core_wdata_kind  (core_wdata_kind),
      .core_wdata_txn   (core_wdata_txn),
      .core_wdata_beat  (core_wdata_beat),
      .core_wdata_data  (core_wdata_data),
      .core_wdata_poison(core_wdata_poison),
      .core_wdata_credit(port_wdata_credit),
      .core_rsp_valid   (core_rsp_valid),
      .core_rsp_op      (core_rsp_op),
      .core_rsp_txn     (core_rsp_txn),
      .core_rsp_state   (core_rsp_state),
      .core_rsp_has_data(core_rsp_has_data),
      .core_rsp_credit  (port_rsp_credit),
      .core_snp_valid   (port_snp_valid),
      .core_snp_op      (core_snp_op),
      .core_snp_id      (core_snp_id),
      .core_snp_addr    (core_snp_addr),
      .core_snp_credit  (core_snp_credit),
      .core_fill_valid  (port_fill_valid),
      .core_fill_kind   (core_fill_kind),
      .core_fill_txn    (core_fill_txn),
      .core_fill_beat   (core_fill_beat),
      .core_fill_state  (core_fill_state),
      .core_fill_error  (core_fill_error),
      .core_fill_poison (core_fill_poison),
      .core_fill_data   (core_fill_data),
      .core_active      (port_active),
      .bank_req         (bank_req),
      .bank_rsp         (bank_rsp),
      .snoop            (core_snoop),
      .err              (core_err)
  );

  // Way shutdown between the banks and the power manager
  logic [BANKS-1:0]                 bank_flush_req;
  logic [BANKS-1:0][WAY_GROUPS-1:0] bank_flush_groups;
  logic [BANKS-1:0]                 bank_flush_busy;
  logic [BANKS-1:0][WAY_GROUPS-1:0] bank_group_sleep;
  logic [BANKS-1:0]                 bank_idle;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    sp_bank #(
        .SIZE   (SIZE),
        .BANK   (bank),
        .RING_EN(RING_EN)
    ) u_bank (
        .clk               (clk),
        .rst               (rst_cache),
        .node_id           (node_id),
        .test_enable       (test_enable),
        .cfg               (cfg),
        .req               (bank_req[bank]),
        .rsp               (bank_rsp[bank]),
        .home_req          (bank_home_req[bank]),
        .home_rsp          (bank_home_rsp[bank]),
        .wb                (bank_wb[bank]),
        .engine            (bank_engine[bank]),
        .snoop_in          (bank_snoop[bank]),
        .snoop_rsp         (bank_snoop_rsp[bank]),
        .clean_victim_valid(clean_victim_valid[bank]),
        .clean_victim_addr (clean_victim_addr[bank]),
        .err               (bank_err[bank]),
        .gate_enable       (bank_gate_enable[bank]),
        .init_done         (bank_init_done[bank]),
        .flush_req         (bank_flush_req[bank]),
        .flush_groups      (bank_flush_groups[bank]),
        .flush_busy        (bank_flush_busy[bank]),
        .group_sleep       (bank_group_sleep[bank]),
        .ram_shutdown      (ram_shutdown),
        .idle              (bank_idle[bank])
    );

  end

  for (genvar bank = BANKS; bank < MAX_BANKS; bank++) begin : g_no_bank
    assign clean_victim_valid[bank] = 1'b0;
    assign clean_victim_addr[bank]  = '0;
  end

  // Coherence engine
  logic engine_gate_enable;
  logic engine_idle;

  sp_coherence_engine #(
      .SIZE(SIZE)
  ) u_coherence_engine (
      .clk        (clk),
      .rst        (rst_cache),
      .test_enable(test_enable),
      .entry_idle (cfg.entry_idle),
      .bank_engine(bank_engine),
      .snoop      (core_snoop),
      .gate_enable(engine_gate_enable),
      .idle       (engine_idle)
  );

  // Writeback buffer and cache agent
  sp_msg_if wb_msg ();
  sp_msg_if snoop_rsp ();
  sp_msg_if cache_req ();
  sp_msg_if cache_rsp_out ();
  sp_msg_if cache_rsp_in ();
  sp_msg_if cache_snp_in ();

  logic agent_idle;

  sp_wb_buffer #(
      .SIZE(SIZE)
  ) u_wb_buffer (
      .clk         (clk),
      .rst         (rst_cache),
      .node_id     (node_id),
      .ring_enable (RING_EN),
      .ram_shutdown(ram_shutdown),
      .bank_wb     (bank_wb),
      .wb_out      (wb_msg)
  );

  // Every bank sees the writeback buffer's entries
  logic wb_empty;

  assign wb_empty = (bank_wb[0].entry_valid == '0);

  sp_cache_agent #(
      .SIZE(SIZE)
  ) u_cache_agent (
      .clk               (clk),
      .rst               (rst_cache),
      .rst_always_on     (rst),
      .node_id           (node_id),
      .ring_enable       (RING_EN),
      .bank_req          (bank_home_req),
      .bank_rsp          (bank_home_rsp),
      .clean_victim_valid(clean_victim_valid),
      .clean_victim_addr (clean_victim_addr),
      .wb_in             (wb_msg),
      .snoop_rsp_in      (snoop_rsp),
      .req_out           (cache_req),
      .rsp_in            (cache_rsp_in),
      .rsp_out           (cache_rsp_out),
      .idle              (agent_idle)
  );

  // Snoops from homes. The responder stays up with the always-on domain and
  // answers while the cache is reset, initialized or handed over for cache off.
  sp_msg_if handler_snoop ();
  sp_msg_if handler_rsp ();

  logic        handler_idle;
  err_report_t snoop_err;

  sp_snoop_responder u_snoop_responder (
      .clk          (clk),
      .rst          (rst),
      .node_id      (node_id),
      .cache_reset  (rst_cache),
      .cache_ready  (&bank_init_done),
      .cache_off    (cache_off),
      .snoop_in     (cache_snp_in),
      .handler_snoop(handler_snoop),
      .handler_rsp  (handler_rsp),
      .snoop_rsp    (snoop_rsp),
      .err          (snoop_err)
  );

  sp_snoop_handler #(
      .SIZE(SIZE)
  ) u_snoop_handler (
      .clk       (clk),
      .rst       (rst_cache),
      .snoop_in  (handler_snoop),
      .bank_snoop(bank_snoop),
      .bank_rsp  (bank_snoop_rsp),
      .snoop_rsp (handler_rsp),
      .idle      (handler_idle)
  );

  // I/O coherence port, in the always-on domain
  sp_msg_if io_req ();
  sp_msg_if io_rsp ();
  err_report_t io_err;

  sp_io_port #(
      .RING_EN(RING_EN)
  ) u_io_port (
      .clk          (clk),
      .rst          (rst),
      .test_enable  (test_enable),
      .node_id      (node_id),
      .cfg          (cfg),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .io_req       (io_req),
      .io_rsp       (io_rsp),
      .err          (io_err)
  );

  // Message router
  sp_msg_if home_req ();
  sp_msg_if home_rsp_in ();
  sp_msg_if home_snp ();
  sp_msg_if home_rsp_out ();
  sp_msg_if ring_inject_req ();
  sp_msg_if ring_inject_snp ();
  sp_msg_if ring_inject_rsp ();
  sp_msg_if ring_eject_req ();
  sp_msg_if ring_eject_snp ();
  sp_msg_if ring_eject_rsp ();
  logic home_wake;

  sp_msg_router #(
      .RING_EN(RING_EN)
  ) u_router (
      .clk            (clk),
      .rst            (rst),
      .node_id        (node_id),
      .ring_inject_req(ring_inject_req),
      .ring_inject_snp(ring_inject_snp),
      .ring_inject_rsp(ring_inject_rsp),
      .ring_eject_req (ring_eject_req),
      .ring_eject_snp (ring_eject_snp),
      .ring_eject_rsp (ring_eject_rsp),
      .cache_req_out  (cache_req),
      .cache_rsp_out  (cache_rsp_out),
      .cache_rsp_in   (cache_rsp_in),
      .cache_snp_in   (cache_snp_in),
      .io_req_out     (io_req),
      .io_rsp_in      (io_rsp),
      .home_req_in    (home_req),
      .home_rsp_in    (home_rsp_in),
      .home_snp_out   (home_snp),
      .home_rsp_out   (home_rsp_out),
      .home_wake      (home_wake)
  );

  // Ring stop
  logic ring_gate_enable;

  if (RING_EN) begin : g_ring
    sp_link_if east_out_link ();
    sp_link_if east_in_link ();
    sp_link_if west_out_link ();
    sp_link_if west_in_link ();

    sp_ring_stop u_ring_stop (
        .clk        (clk),
        .rst        (rst),
        .node_id    (node_id),
        .test_enable(test_enable),
        .idle_limit (cfg.ring_idle),
        .east_out   (east_out_link),
        .west_out   (west_out_link),
        .east_in    (east_in_link),
        .west_in    (west_in_link),
        .inject_req (ring_inject_req),
        .inject_snp (ring_inject_snp),
        .inject_rsp (ring_inject_rsp),
        .eject_req  (ring_eject_req),
        .eject_snp  (ring_eject_snp),
        .eject_rsp  (ring_eject_rsp),
        .gate_enable(ring_gate_enable)
    );

    // Link bundles to flat ports
    assign east_out_flit = east_out_link.flit;
    assign east_out_valid = east_out_link.valid;
    assign east_out_class = east_out_link.flit_class;
    assign east_out_last = east_out_link.last;
    assign east_out_credit = east_out_link.credit;
    assign east_out_wake = east_out_link.wake;
    assign east_out_ready = east_out_link.ready;
    assign west_out_flit = west_out_link.flit;
    assign west_out_valid = west_out_link.valid;
    assign west_out_class = west_out_link.flit_class;
    assign west_out_last = west_out_link.last;
    assign west_out_credit = west_out_link.credit;
    assign west_out_wake = west_out_link.wake;
    assign west_out_ready = west_out_link.ready;

    assign east_in_link.flit = east_in_flit;
    assign east_in_link.valid = east_in_valid;
    assign east_in_link.flit_class = east_in_class;
    assign east_in_link.last = east_in_last;
    assign east_in_link.credit = east_in_credit;
    assign east_in_link.wake = east_in_wake;
    assign east_in_link.ready = east_in_ready;
    assign west_in_link.flit = west_in_flit;
    assign west_in_link.valid = west_in_valid;
    assign west_in_link.flit_class = west_in_class;
    assign west_in_link.last = west_in_last;
    assign west_in_link.credit = west_in_credit;
    assign west_in_link.wake = west_in_wake;
    assign west_in_link.ready = west_in_ready;
  end else begin : g_no_ring
    logic unused_ring_inputs;

    assign ring_gate_enable = 1'b0;
    assign unused_ring_inputs = ^{east_in_flit, east_in_valid, east_in_class, east_in_last,
        east_in_credit, east_in_wake, east_in_ready, west_in_flit, west_in_valid, west_in_class,
        west_in_last, west_in_credit, west_in_wake, west_in_ready, ring_inject_req.valid,
        ring_inject_req.hdr, ring_inject_req.data, ring_inject_snp.valid, ring_inject_snp.hdr,
        ring_inject_snp.data, ring_inject_rsp.valid, ring_inject_rsp.hdr, ring_inject_rsp.data,
        ring_eject_req.ready, ring_eject_snp.ready, ring_eject_rsp.ready};

    // Tie the ring side of the router off
    assign ring_inject_req.ready = 1'b0;
    assign ring_inject_snp.ready = 1'b0;
    assign ring_inject_rsp.ready = 1'b0;
    assign ring_eject_req.valid = 1'b0;
    assign ring_eject_req.hdr = '0;
    assign ring_eject_req.data = '0;
    assign ring_eject_snp.valid = 1'b0;
    assign ring_eject_snp.hdr = '0;
    assign ring_eject_snp.data = '0;
    assign ring_eject_rsp.valid = 1'b0;
    assign ring_eject_rsp.hdr = '0;
    assign ring_eject_rsp.data = '0;

    assign east_out_flit = '0;
    assign east_out_valid = 1'b0;
    assign east_out_class = CLASS_REQ;
    assign east_out_last = 1'b0;
    assign east_out_credit = '0;
    assign east_out_wake = 1'b0;
    assign east_out_ready = 1'b0;
    assign west_out_flit = '0;
    assign west_out_valid = 1'b0;
    assign west_out_class = CLASS_REQ;
    assign west_out_last = 1'b0;
    assign west_out_credit = '0;
    assign west_out_wake = 1'b0;
    assign west_out_ready = 1'b0;
  end

  // Home agent and memory port
  sp_mem_if mem ();
  err_report_t home_err;
  err_report_t mem_err;
  logic home_pipe_gate_enable;

  sp_home_agent #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) u_home (
      .clk             (clk),
      .rst             (rst),
      .node_id         (node_id),
      .test_enable     (test_enable),
      .wake            (home_wake),
      .cfg             (cfg),
      .req_in          (home_req),
      .rsp_in          (home_rsp_in),
      .snp_out         (home_snp),
      .rsp_out         (home_rsp_out),
      .mem             (mem),
      .err             (home_err),
      .pipe_gate_enable(home_pipe_gate_enable)
  );

  sp_mem_port #(
      .RING_EN(RING_EN)
  ) u_mem_port (
      .clk          (clk),
      .rst          (rst),
      .mem          (mem),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .err          (mem_err)
  );

  // Power manager and its registers
  logic                                      way_enable_write;
  logic                                      power_ctrl_write;
  logic                                      power_write_grant;
  sp_regs_pkg::power_regs_t                  power_regs;
  logic                                      power_flush_req;
  logic                     [WAY_GROUPS-1:0] power_flush_groups;
  logic                     [WAY_GROUPS-1:0] power_group_sleep;

  // Registers, error logs and power controls, on the always-on reset
  sp_regs #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) u_regs (
      .clk        (clk),
      .rst        (rst),
      .node_id    (node_id),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .init_done  (&bank_init_done),
      .bank_err   (bank_err),
      .core_err   (core_err),
      .home_err   (home_err),
      .mem_err    (mem_err),
      .io_err     (io_err),
      .snoop_err  (snoop_err),
      .way_write  (way_enable_write),
      .ctrl_write (power_ctrl_write),
      .write_grant(power_write_grant),
      .power_regs (power_regs),
      .cfg        (cfg),
      .irq        (irq)
  );

  // Inputs from the cache domain are clamped while it is isolated
  sp_power #(
      .BANKS(BANKS)
  ) u_power (
      .clk             (clk),
      .rst             (rst),
      .way_enable_write(way_enable_write),
      .power_ctrl_write(power_ctrl_write),
      .write_data      (apb_pwdata),
      .write_grant     (power_write_grant),
      .registers       (power_regs),
      .power_req_valid (power_req_valid),
      .power_req_on    (power_req_on),
      .power_accept    (power_accept),
      .power_deny      (power_deny),
      .flush_req       (power_flush_req),
      .flush_groups    (power_flush_groups),
      .group_sleep     (power_group_sleep),
      .flush_busy      (bank_flush_busy & {BANKS{!cache_isolate}}),
      .bank_idle       (bank_idle & {BANKS{!cache_isolate}}),
      .init_done       (bank_init_done & {BANKS{!cache_isolate}}),
      .engine_idle     (engine_idle && !cache_isolate),
      .agent_idle      (agent_idle && wb_empty && !cache_isolate),
      .handler_idle    (handler_idle && !cache_isolate),
      .quiesce         (quiesce),
      .quiesced        (quiesced),
      .core_enable     (core_enable),
      .cache_off       (cache_off),
      .cache_isolate   (cache_isolate),
      .rst_cache       (rst_cache),
      .ram_shutdown    (ram_shutdown)
  );

  // Every bank holds every way group
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_power
    assign bank_flush_req[bank]    = power_flush_req;
    assign bank_flush_groups[bank] = power_flush_groups;
    assign bank_group_sleep[bank]  = power_group_sleep;
  end

  // Collect what the missing units will read
  logic unused_inputs;
  assign unused_inputs = ^{bank_gate_enable, home_pipe_gate_enable, ring_gate_enable,
      engine_gate_enable};

endmodule
