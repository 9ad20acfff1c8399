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
    output flit_t                  east_out_flit,
    output logic                   east_out_valid,
    output msg_class_e             east_out_class,
    output logic                   east_out_last,
    output logic [NUM_CLASSES-1:0] east_out_credit,
    output logic                   east_out_wake,
    output logic                   east_out_ready,

    // Ring link from the next node, counter-clockwise flits in
    input flit_t                  east_in_flit,
    input logic                   east_in_valid,
    input msg_class_e             east_in_class,
    input logic                   east_in_last,
    input logic [NUM_CLASSES-1:0] east_in_credit,
    input logic                   east_in_wake,
    input logic                   east_in_ready,

    // Ring link to the previous node, counter-clockwise flits out
    output flit_t                  west_out_flit,
    output logic                   west_out_valid,
    output msg_class_e             west_out_class,
    output logic                   west_out_last,
    output logic [NUM_CLASSES-1:0] west_out_credit,
    output logic                   west_out_wake,
    output logic                   west_out_ready,

    // Ring link from the previous node, clockwise flits in
    input flit_t                  west_in_flit,
    input logic                   west_in_valid,
    input msg_class_e             west_in_class,
    input logic                   west_in_last,
    input logic [NUM_CLASSES-1:0] west_in_credit,
    input logic                   west_in_wake,
    input logic                   west_in_ready,

    // Memory AXI4 master, write address
    output logic [MEM_ID_BITS-1:0] m_axi_awid,
    output logic [PA_BITS-1:0]     m_axi_awaddr,
    output logic [7:0]             m_axi_awlen,
    output logic [2:0]             m_axi_awsize,
    output logic [1:0]             m_axi_awburst,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,

    // Memory write data
    output logic [MEM_DATA_BITS-1:0]   m_axi_wdata,
    output logic [MEM_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic [MEM_USER_BITS-1:0]   m_axi_wuser,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,

    // Memory write response
    input  logic [MEM_ID_BITS-1:0] m_axi_bid,
    input  logic [1:0]             m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    // Memory read address
    output logic [MEM_ID_BITS-1:0] m_axi_arid,
    output logic [PA_BITS-1:0]     m_axi_araddr,
    output logic [7:0]             m_axi_arlen,
    output logic [2:0]             m_axi_arsize,
    output logic [1:0]             m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,

    // Memory read data
    input  logic [MEM_ID_BITS-1:0]   m_axi_rid,
    input  logic [MEM_DATA_BITS-1:0] m_axi_rdata,
    input  logic [1:0]               m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic [MEM_USER_BITS-1:0] m_axi_ruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // I/O AXI4 slave, write address
    input  logic [IO_ID_BITS-1:0] s_axi_awid,
    input  logic [PA_BITS-1:0]    s_axi_awaddr,
    input  logic [7:0]            s_axi_awlen,
    input  logic [2:0]            s_axi_awsize,
    input  logic [1:0]            s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // I/O write data
    input  logic [IO_DATA_BITS-1:0]   s_axi_wdata,
    input  logic [IO_DATA_BITS/8-1:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,

    // I/O write response
    output logic [IO_ID_BITS-1:0] s_axi_bid,
    output logic [1:0]            s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // I/O read address
    input  logic [IO_ID_BITS-1:0] s_axi_arid,
    input  logic [PA_BITS-1:0]    s_axi_araddr,
    input  logic [7:0]            s_axi_arlen,
    input  logic [2:0]            s_axi_arsize,
    input  logic [1:0]            s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // I/O read data
    output logic [IO_ID_BITS-1:0]   s_axi_rid,
    output logic [IO_DATA_BITS-1:0] s_axi_rdata,
    output logic [1:0]              s_axi_rresp,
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

  // Drive idle outputs until the units behind them are wired in
  assign core_req_credit = '0;
  assign core_wdata_credit = '0;
  assign core_rsp_credit = '0;
  assign core_snp_valid = '0;
  assign core_snp_op = '{default: CORE_SNP_SHARED};
  assign core_snp_id = '0;
  assign core_snp_addr = '0;
  assign core_fill_valid = '0;
  assign core_fill_kind = '{default: CORE_FILL_DATA};
  assign core_fill_txn = '0;
  assign core_fill_beat = '0;
  assign core_fill_state = '{default: STATE_I};
  assign core_fill_error = '0;
  assign core_fill_poison = '0;
  assign core_fill_data = '0;
  assign core_active = '0;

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

  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wuser = '0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b0;

  assign s_axi_awready = 1'b0;
  assign s_axi_wready = 1'b0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_bvalid = 1'b0;
  assign s_axi_arready = 1'b0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = 1'b0;
  assign s_axi_rvalid = 1'b0;

  assign apb_pready = 1'b0;
  assign apb_prdata = '0;
  assign apb_pslverr = 1'b0;
  assign power_accept = 1'b0;
  assign power_deny = 1'b0;
  assign irq = 1'b0;

  // Collect inputs that no unit reads yet
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst, node_id, test_enable, core_req_valid, core_req_op, core_req_txn,
      core_req_addr, core_wdata_valid, core_wdata_kind, core_wdata_txn, core_wdata_beat,
      core_wdata_data, core_rsp_valid, core_rsp_op, core_rsp_txn, core_rsp_state,
      core_rsp_has_data, core_snp_credit, east_in_flit, east_in_valid, east_in_class,
      east_in_last, east_in_credit, east_in_wake, east_in_ready, west_in_flit, west_in_valid,
      west_in_class, west_in_last, west_in_credit, west_in_wake, west_in_ready, m_axi_awready,
      m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid, m_axi_arready, m_axi_rid, m_axi_rdata,
      m_axi_rresp, m_axi_rlast, m_axi_ruser, m_axi_rvalid, s_axi_awid, s_axi_awaddr, s_axi_awlen,
      s_axi_awsize, s_axi_awburst, s_axi_awlock, s_axi_awvalid, s_axi_wdata, s_axi_wstrb,
      s_axi_wlast, s_axi_wvalid, s_axi_bready, s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize,
      s_axi_arburst, s_axi_arlock, s_axi_arvalid, s_axi_rready, apb_psel, apb_penable, apb_pwrite,
      apb_paddr, apb_pwdata, power_req_valid, power_req_on, RING_EN, SIZE};

endmodule
