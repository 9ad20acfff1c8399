// Node testbench top, four nodes on a ring or one standalone node

module sp_top_tb
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
#(
    parameter int NODES   = 4,
    parameter bit RING_EN = 1'b1,
    parameter bit LAYOUT  = 1'b1
);

  localparam size_e SIZE = LAYOUT ? SIZE_LAYOUT : SIZE_FULL;
  localparam int LINKS = 2 * NODES;
  localparam int WATCHDOG_CYCLES = 5000;

  logic clk;
  logic [NODES-1:0] node_rst;

  // Scan enable of each node, which holds every clock gate open
  logic [NODES-1:0] node_test_enable = '0;
  logic [NODES-1:0] node_irq;

  // Register port of each node, driven by the APB tasks
  logic [NODES-1:0] node_apb_psel;
  logic [NODES-1:0] node_apb_penable;
  logic [NODES-1:0] node_apb_pwrite;
  logic [APB_ADDR_BITS-1:0] node_apb_paddr[NODES];
  logic [APB_DATA_BITS-1:0] node_apb_pwdata[NODES];
  logic [NODES-1:0] node_apb_pready;
  logic [APB_DATA_BITS-1:0] node_apb_prdata[NODES];
  logic [NODES-1:0] node_apb_pslverr;

  // SoC power port of each node
  logic [NODES-1:0] node_power_req_valid;
  logic [NODES-1:0] node_power_req_on;
  logic [NODES-1:0] node_power_accept;
  logic [NODES-1:0] node_power_deny;
  link_bundle_t east_out[NODES];
  link_bundle_t west_out[NODES];
  link_bundle_t east_in[NODES];
  link_bundle_t west_in[NODES];
  int delay_cw[NODES];
  int delay_ccw[NODES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Count cycles on the falling edge, so every model reads one value per rising edge
  always @(negedge clk) cycle <= cycle + 1;

  for (genvar n = 0; n < NODES; n++) begin : nodes
    logic             [      NUM_CORES-1:0] core_req_valid;
    core_op_e         [      NUM_CORES-1:0] core_req_op;
    core_txn_t        [      NUM_CORES-1:0] core_req_txn;
    line_addr_t       [      NUM_CORES-1:0] core_req_addr;
    logic             [      NUM_CORES-1:0] core_req_credit;
    logic             [      NUM_CORES-1:0] core_wdata_valid;
    core_wdata_kind_e [      NUM_CORES-1:0] core_wdata_kind;
    core_txn_t        [      NUM_CORES-1:0] core_wdata_txn;
    logic             [      NUM_CORES-1:0] core_wdata_beat;
    beat_data_t       [      NUM_CORES-1:0] core_wdata_data;
    logic             [      NUM_CORES-1:0] core_wdata_poison;
    logic             [      NUM_CORES-1:0] core_wdata_credit;
    logic             [      NUM_CORES-1:0] core_rsp_valid;
    core_rsp_op_e     [      NUM_CORES-1:0] core_rsp_op;
    core_txn_t        [      NUM_CORES-1:0] core_rsp_txn;
    state_e           [      NUM_CORES-1:0] core_rsp_state;
    logic             [      NUM_CORES-1:0] core_rsp_has_data;
    logic             [      NUM_CORES-1:0] core_rsp_credit;
    logic             [      NUM_CORES-1:0] core_snp_valid;
    core_snp_op_e     [      NUM_CORES-1:0] core_snp_op;
    core_snp_id_t     [      NUM_CORES-1:0] core_snp_id;
    line_addr_t       [      NUM_CORES-1:0] core_snp_addr;
    logic             [      NUM_CORES-1:0] core_snp_credit;
    logic             [      NUM_CORES-1:0] core_fill_valid;
    core_fill_kind_e  [      NUM_CORES-1:0] core_fill_kind;
    core_txn_t        [      NUM_CORES-1:0] core_fill_txn;
    logic             [      NUM_CORES-1:0] core_fill_beat;
    state_e           [      NUM_CORES-1:0] core_fill_state;
    logic             [      NUM_CORES-1:0] core_fill_error;
    logic             [      NUM_CORES-1:0] core_fill_poison;
    beat_data_t       [      NUM_CORES-1:0] core_fill_data;
    logic             [      NUM_CORES-1:0] core_active;

    flit_t                                  east_out_flit;
    logic                                   east_out_valid;
    msg_class_e                             east_out_class;
    logic                                   east_out_last;
    logic             [    NUM_CLASSES-1:0] east_out_credit;
    logic                                   east_out_wake;
    logic                                   east_out_ready;
    flit_t                                  west_out_flit;
    logic                                   west_out_valid;
    msg_class_e                             west_out_class;
    logic                                   west_out_last;
    logic             [    NUM_CLASSES-1:0] west_out_credit;
    logic                                   west_out_wake;
    logic                                   west_out_ready;

    logic             [    MEM_ID_BITS-1:0] m_axi_awid;
    logic             [        PA_BITS-1:0] m_axi_awaddr;
    logic             [                7:0] m_axi_awlen;
    logic             [                2:0] m_axi_awsize;
    logic             [                1:0] m_axi_awburst;
    logic                                   m_axi_awvalid;
    logic                                   m_axi_awready;
    logic             [  MEM_DATA_BITS-1:0] m_axi_wdata;
    logic             [MEM_DATA_BITS/8-1:0] m_axi_wstrb;
    logic                                   m_axi_wlast;
    logic             [  MEM_USER_BITS-1:0] m_axi_wuser;
    logic                                   m_axi_wvalid;
    logic                                   m_axi_wready;
    logic             [    MEM_ID_BITS-1:0] m_axi_bid;
    logic             [                1:0] m_axi_bresp;
    logic                                   m_axi_bvalid;
    logic                                   m_axi_bready;
    logic             [    MEM_ID_BITS-1:0] m_axi_arid;
    logic             [        PA_BITS-1:0] m_axi_araddr;
    logic             [                7:0] m_axi_arlen;
    logic             [                2:0] m_axi_arsize;
    logic             [                1:0] m_axi_arburst;
    logic                                   m_axi_arvalid;
    logic                                   m_axi_arready;
    logic             [    MEM_ID_BITS-1:0] m_axi_rid;
    logic             [  MEM_DATA_BITS-1:0] m_axi_rdata;
    logic             [                1:0] m_axi_rresp;
    logic                                   m_axi_rlast;
    logic             [  MEM_USER_BITS-1:0] m_axi_ruser;
    logic                                   m_axi_rvalid;
    logic                                   m_axi_rready;

    logic             [     IO_ID_BITS-1:0] s_axi_awid;
    logic             [        PA_BITS-1:0] s_axi_awaddr;
    logic             [                7:0] s_axi_awlen;
    logic             [                2:0] s_axi_awsize;
    logic             [                1:0] s_axi_awburst;
    logic                                   s_axi_awlock;
    logic                                   s_axi_awvalid;
    logic                                   s_axi_awready;
    logic             [   IO_DATA_BITS-1:0] s_axi_wdata;
    logic             [ IO_DATA_BITS/8-1:0] s_axi_wstrb;
    logic                                   s_axi_wlast;
    logic                                   s_axi_wvalid;
    logic                                   s_axi_wready;
    logic             [     IO_ID_BITS-1:0] s_axi_bid;
    logic             [                1:0] s_axi_bresp;
    logic                                   s_axi_bvalid;
    logic                                   s_axi_bready;
    logic             [     IO_ID_BITS-1:0] s_axi_arid;
    logic             [        PA_BITS-1:0] s_axi_araddr;
    logic             [                7:0] s_axi_arlen;
    logic             [                2:0] s_axi_arsize;
    logic             [                1:0] s_axi_arburst;
    logic                                   s_axi_arlock;
    logic                                   s_axi_arvalid;
    logic                                   s_axi_arready;
    logic             [     IO_ID_BITS-1:0] s_axi_rid;
    logic             [   IO_DATA_BITS-1:0] s_axi_rdata;
    logic             [                1:0] s_axi_rresp;
    logic                                   s_axi_rlast;
    logic                                   s_axi_rvalid;
    logic                                   s_axi_rready;

    // Outputs of the idle power port
    logic                                   power_accept;
    logic                                   power_deny;

    sp_node #(
        .RING_EN(RING_EN),
        .SIZE   (SIZE)
    ) dut (
        .clk              (clk),
        .rst              (node_rst[n]),
        .node_id          (node_id_t'(n)),
        .test_enable      (node_test_enable[n]),
        .core_req_valid   (core_req_valid),
        .core_req_op      (core_req_op),
        .core_req_txn     (core_req_txn),
        .core_req_addr    (core_req_addr),
        .core_req_credit  (core_req_credit),
        .core_wdata_valid (core_wdata_valid),
        .core_wdata_kind  (core_wdata_kind),
        .core_wdata_txn   (core_wdata_txn),
        .core_wdata_beat  (core_wdata_beat),
        .core_wdata_data  (core_wdata_data),
        .core_wdata_poison(core_wdata_poison),
        .core_wdata_credit(core_wdata_credit),
        .core_rsp_valid   (core_rsp_valid),
        .core_rsp_op      (core_rsp_op),
        .core_rsp_txn     (core_rsp_txn),
        .core_rsp_state   (core_rsp_state),
        .core_rsp_has_data(core_rsp_has_data),
        .core_rsp_credit  (core_rsp_credit),
        .core_snp_valid   (core_snp_valid),
        .core_snp_op      (core_snp_op),
        .core_snp_id      (core_snp_id),
        .core_snp_addr    (core_snp_addr),
        .core_snp_credit  (core_snp_credit),
        .core_fill_valid  (core_fill_valid),
        .core_fill_kind   (core_fill_kind),
        .core_fill_txn    (core_fill_txn),
        .core_fill_beat   (core_fill_beat),
        .core_fill_state  (core_fill_state),
        .core_fill_error  (core_fill_error),
        .core_fill_poison (core_fill_poison),
        .core_fill_data   (core_fill_data),
        .core_active      (core_active),
        .east_out_flit    (east_out_flit),
        .east_out_valid   (east_out_valid),
        .east_out_class   (east_out_class),
        .east_out_last    (east_out_last),
        .east_out_credit  (east_out_credit),
        .east_out_wake    (east_out_wake),
        .east_out_ready   (east_out_ready),
        .east_in_flit     (east_in[n].flit),
        .east_in_valid    (east_in[n].valid),
        .east_in_class    (east_in[n].flit_class),
        .east_in_last     (east_in[n].last),
        .east_in_credit   (east_in[n].credit),
        .east_in_wake     (east_in[n].wake),
        .east_in_ready    (east_in[n].ready),
        .west_out_flit    (west_out_flit),
        .west_out_valid   (west_out_valid),
        .west_out_class   (west_out_class),
        .west_out_last    (west_out_last),
        .west_out_credit  (west_out_credit),
        .west_out_wake    (west_out_wake),
        .west_out_ready   (west_out_ready),
        .west_in_flit     (west_in[n].flit),
        .west_in_valid    (west_in[n].valid),
        .west_in_class    (west_in[n].flit_class),
        .west_in_last     (west_in[n].last),
        .west_in_credit   (west_in[n].credit),
        .west_in_wake     (west_in[n].wake),
        .west_in_ready    (west_in[n].ready),
        .m_axi_awid       (m_axi_awid),
        .m_axi_awaddr     (m_axi_awaddr),
        .m_axi_awlen      (m_axi_awlen),
        .m_axi_awsize     (m_axi_awsize),
        .m_axi_awburst    (m_axi_awburst),
        .m_axi_awvalid    (m_axi_awvalid),
        .m_axi_awready    (m_axi_awready),
        .m_axi_wdata      (m_axi_wdata),
        .m_axi_wstrb      (m_axi_wstrb),
        .m_axi_wlast      (m_axi_wlast),
        .m_axi_wuser      (m_axi_wuser),
        .m_axi_wvalid     (m_axi_wvalid),
        .m_axi_wready     (m_axi_wready),
        .m_axi_bid        (m_axi_bid),
        .m_axi_bresp      (m_axi_bresp),
        .m_axi_bvalid     (m_axi_bvalid),
        .m_axi_bready     (m_axi_bready),
        .m_axi_arid       (m_axi_arid),
        .m_axi_araddr     (m_axi_araddr),
        .m_axi_arlen      (m_axi_arlen),
        .m_axi_arsize     (m_axi_arsize),
        .m_axi_arburst    (m_axi_arburst),
        .m_axi_arvalid    (m_axi_arvalid),
        .m_axi_arready    (m_axi_arready),
        .m_axi_rid        (m_axi_rid),
        .m_axi_rdata      (m_axi_rdata),
        .m_axi_rresp      (m_axi_rresp),
        .m_axi_rlast      (m_axi_rlast),
        .m_axi_ruser      (m_axi_ruser),
        .m_axi_rvalid     (m_axi_rvalid),
        .m_axi_rready     (m_axi_rready),
        .s_axi_awid       (s_axi_awid),
        .s_axi_awaddr     (s_axi_awaddr),
        .s_axi_awlen      (s_axi_awlen),
        .s_axi_awsize     (s_axi_awsize),
        .s_axi_awburst    (s_axi_awburst),
        .s_axi_awlock     (s_axi_awlock),
        .s_axi_awvalid    (s_axi_awvalid),
        .s_axi_awready    (s_axi_awready),
        .s_axi_wdata      (s_axi_wdata),
        .s_axi_wstrb      (s_axi_wstrb),
        .s_axi_wlast      (s_axi_wlast),
        .s_axi_wvalid     (s_axi_wvalid),
        .s_axi_wready     (s_axi_wready),
        .s_axi_bid        (s_axi_bid),
        .s_axi_bresp      (s_axi_bresp),
        .s_axi_bvalid     (s_axi_bvalid),
        .s_axi_bready     (s_axi_bready),
        .s_axi_arid       (s_axi_arid),
        .s_axi_araddr     (s_axi_araddr),
        .s_axi_arlen      (s_axi_arlen),
        .s_axi_arsize     (s_axi_arsize),
        .s_axi_arburst    (s_axi_arburst),
        .s_axi_arlock     (s_axi_arlock),
        .s_axi_arvalid    (s_axi_arvalid),
        .s_axi_arready    (s_axi_arready),
        .s_axi_rid        (s_axi_rid),
        .s_axi_rdata      (s_axi_rdata),
        .s_axi_rresp      (s_axi_rresp),
        .s_axi_rlast      (s_axi_rlast),
        .s_axi_rvalid     (s_axi_rvalid),
        .s_axi_rready     (s_axi_rready),
        .apb_psel         (node_apb_psel[n]),
        .apb_penable      (node_apb_penable[n]),
        .apb_pwrite       (node_apb_pwrite[n]),
        .apb_paddr        (node_apb_paddr[n]),
        .apb_pwdata       (node_apb_pwdata[n]),
        .apb_pready       (node_apb_pready[n]),
        .apb_prdata       (node_apb_prdata[n]),
        .apb_pslverr      (node_apb_pslverr[n]),
        .power_req_valid  (node_power_req_valid[n]),
        .power_req_on     (node_power_req_on[n]),
        .power_accept     (power_accept),
        .power_deny       (power_deny),
        .irq              (node_irq[n])
    );

    // Cores
    for (genvar c = 0; c < NUM_CORES; c++) begin : cores
      sp_top_core_bfm #(
          .NODE(n),
          .CORE(c)
      ) bfm (
          .clk         (clk),
          .rst         (node_rst[n]),
          .active      (core_active[c]),
          .req_valid   (core_req_valid[c]),
          .req_op      (core_req_op[c]),
          .req_txn     (core_req_txn[c]),
          .req_addr    (core_req_addr[c]),
          .req_credit  (core_req_credit[c]),
          .wdata_valid (core_wdata_valid[c]),
          .wdata_kind  (core_wdata_kind[c]),
          .wdata_txn   (core_wdata_txn[c]),
          .wdata_beat  (core_wdata_beat[c]),
          .wdata_data  (core_wdata_data[c]),
          .wdata_poison(core_wdata_poison[c]),
          .wdata_credit(core_wdata_credit[c]),
          .rsp_valid   (core_rsp_valid[c]),
          .rsp_op      (core_rsp_op[c]),
          .rsp_txn     (core_rsp_txn[c]),
          .rsp_state   (core_rsp_state[c]),
          .rsp_has_data(core_rsp_has_data[c]),
          .rsp_credit  (core_rsp_credit[c]),
          .snp_valid   (core_snp_valid[c]),
          .snp_op      (core_snp_op[c]),
          .snp_id      (core_snp_id[c]),
          .snp_addr    (core_snp_addr[c]),
          .snp_credit  (core_snp_credit[c]),
          .fill_valid  (core_fill_valid[c]),
          .fill_kind   (core_fill_kind[c]),
          .fill_txn    (core_fill_txn[c]),
          .fill_beat   (core_fill_beat[c]),
          .fill_state  (core_fill_state[c]),
          .fill_error  (core_fill_error[c]),
          .fill_poison (core_fill_poison[c]),
          .fill_data   (core_fill_data[c])
      );
    end

    // Memory
    sp_top_mem_model #(
        .NODE(n)
    ) memory (
        .clk    (clk),
        .rst    (node_rst[n]),
        .awid   (m_axi_awid),
        .awaddr (m_axi_awaddr),
        .awlen  (m_axi_awlen),
        .awsize (m_axi_awsize),
        .awburst(m_axi_awburst),
        .awvalid(m_axi_awvalid),
        .awready(m_axi_awready),
        .wdata  (m_axi_wdata),
        .wstrb  (m_axi_wstrb),
        .wlast  (m_axi_wlast),
        .wuser  (m_axi_wuser),
        .wvalid (m_axi_wvalid),
        .wready (m_axi_wready),
        .bid    (m_axi_bid),
        .bresp  (m_axi_bresp),
        .bvalid (m_axi_bvalid),
        .bready (m_axi_bready),
        .arid   (m_axi_arid),
        .araddr (m_axi_araddr),
        .arlen  (m_axi_arlen),
        .arsize (m_axi_arsize),
        .arburst(m_axi_arburst),
        .arvalid(m_axi_arvalid),
        .arready(m_axi_arready),
        .rid    (m_axi_rid),
        .rdata  (m_axi_rdata),
        .rresp  (m_axi_rresp),
        .rlast  (m_axi_rlast),
        .ruser  (m_axi_ruser),
        .rvalid (m_axi_rvalid),
        .rready (m_axi_rready)
    );

    assign east_out[n] = '{
            flit: east_out_flit,
            valid: east_out_valid,
            flit_class: east_out_class,
            last: east_out_last,
            credit: east_out_credit,
            wake: east_out_wake,
            ready: east_out_ready
        };
    assign west_out[n] = '{
            flit: west_out_flit,
            valid: west_out_valid,
            flit_class: west_out_class,
            last: west_out_last,
            credit: west_out_credit,
            wake: west_out_wake,
            ready: west_out_ready
        };

    // I/O master
    sp_top_io_bfm #(
        .NODE(n)
    ) io (
        .clk    (clk),
        .rst    (node_rst[n]),
        .awid   (s_axi_awid),
        .awaddr (s_axi_awaddr),
        .awlen  (s_axi_awlen),
        .awsize (s_axi_awsize),
        .awburst(s_axi_awburst),
        .awlock (s_axi_awlock),
        .awvalid(s_axi_awvalid),
        .awready(s_axi_awready),
        .wdata  (s_axi_wdata),
        .wstrb  (s_axi_wstrb),
        .wlast  (s_axi_wlast),
        .wvalid (s_axi_wvalid),
        .wready (s_axi_wready),
        .bid    (s_axi_bid),
        .bresp  (s_axi_bresp),
        .bvalid (s_axi_bvalid),
        .bready (s_axi_bready),
        .arid   (s_axi_arid),
        .araddr (s_axi_araddr),
        .arlen  (s_axi_arlen),
        .arsize (s_axi_arsize),
        .arburst(s_axi_arburst),
        .arlock (s_axi_arlock),
        .arvalid(s_axi_arvalid),
        .arready(s_axi_arready),
        .rid    (s_axi_rid),
        .rdata  (s_axi_rdata),
        .rresp  (s_axi_rresp),
        .rlast  (s_axi_rlast),
        .rvalid (s_axi_rvalid),
        .rready (s_axi_rready)
    );

    assign node_power_accept[n] = power_accept;
    assign node_power_deny[n] = power_deny;

    // The power port stays idle without a request
    always @(posedge clk) begin
      if (!node_rst[n] && (power_accept || power_deny) && !node_power_req_valid[n])
        tb_error($sformatf("node %0d: power port answered no request", n));
    end
  end

  // Ring links, clockwise east to west and counter-clockwise west to east
  if (RING_EN && NODES == MAX_NODES) begin : ring
    for (genvar n = 0; n < NODES; n++) begin : hop
      sp_top_link_model clockwise (
          .clk       (clk),
          .delay     (delay_cw[n]),
          .upstream  (east_out[n]),
          .downstream(west_in[(n+1)%NODES])
      );
      sp_top_link_model counter_clockwise (
          .clk       (clk),
          .delay     (delay_ccw[n]),
          .upstream  (west_out[(n+1)%NODES]),
          .downstream(east_in[n])
      );
    end
  end else begin : no_ring
    for (genvar n = 0; n < NODES; n++) begin : idle
      assign east_in[n] = '0;
      assign west_in[n] = '0;
    end
  end

  // Ring monitor, counting messages per link and direction
  bit in_message[LINKS];

  function automatic void watch_link(int link, link_bundle_t bundle, bit in_reset);
    msg_hdr_t header;
    if (in_reset) begin
      in_message[link] = 0;
      return;
    end
    if (!bundle.valid) return;
    progress_cycle = cycle;
    link_flits[link]++;
    if (!in_message[link]) begin
      header = msg_hdr_t'(bundle.flit[HDR_BITS-1:0]);
      link_messages[link]++;
      if (bundle.flit_class == CLASS_SNP) link_snoops[link]++;
      if (header.msg_type == MSG_RETRY) link_retries[link]++;
      if (header.msg_type == MSG_RETRY && header.requester.io) link_io_retries[link]++;
      if (header.msg_type == MSG_RETRY && header.requester.io && header.reserved)
        link_io_reserved[link]++;
      if (header.msg_type == MSG_WB && int'(header.src_node) == link / 2)
        wb_lines_sent.push_back(header.addr);
      if (verbose)
        $display(
            "[%0d] link %0d: %s from %0d to %0d, line %h",
            cycle,
            link,
            header.msg_type.name(),
            header.src_node,
            header.dst_node,
            header.addr
        );
    end
    in_message[link] = !bundle.last;
  endfunction

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      watch_link(2 * n, east_out[n], node_rst[n]);
      watch_link(2 * n + 1, west_out[n], node_rst[n]);
    end
  end

  // Interrupts are errors in every test that injects none
  bit irq_expected;

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!node_rst[n] && node_irq[n] === 1'b1 && !irq_expected)
        tb_error($sformatf("node %0d raised its interrupt", n));
    end
  end

  // Cycle watchdog
  bit watchdog_on;
  string test_name;
  bit test_matched;

  function automatic bit work_pending();
    for (int slot = 0; slot < NODES * NUM_CORES; slot++) begin
      if (cmd_q[slot].size() != 0 || outstanding[slot] != 0 || snoops_open[slot] != 0) return 1;
    end
    for (int n = 0; n < NODES; n++) begin
      if (mem_reads_open[n] != 0 || mem_writes_open[n] != 0) return 1;
      if (io_cmd_q[n].size() != 0 || io_open[n] != 0) return 1;
      if (io_burst_q[n].size() != 0) return 1;
    end
    return 0;
  endfunction

  function automatic void show_pending();
    for (int slot = 0; slot < NODES * NUM_CORES; slot++) begin
      if (cmd_q[slot].size() != 0 || outstanding[slot] != 0 || snoops_open[slot] != 0)
        $display(
            "  %s: %0d commands queued, %0d requests and %0d snoops open",
            slot_name(
                slot
            ),
            cmd_q[slot].size(),
            outstanding[slot],
            snoops_open[slot]
        );
    end
    for (int n = 0; n < NODES; n++) begin
      if (mem_reads_open[n] != 0 || mem_writes_open[n] != 0)
        $display(
            "  memory of node %0d: %0d reads and %0d writes open",
            n,
            mem_reads_open[n],
            mem_writes_open[n]
        );
      if (io_cmd_q[n].size() != 0 || io_open[n] != 0)
        $display(
            "  I/O master of node %0d: %0d commands queued, %0d open",
            n,
            io_cmd_q[n].size(),
            io_open[n]
        );
      if (io_burst_q[n].size() != 0)
        $display("  I/O master of node %0d: %0d bursts queued", n, io_burst_q[n].size());
    end
  endfunction

  // Turn on the event trace at a given cycle
  longint unsigned verbose_from;

  always @(negedge clk) begin
    if (verbose_from != 0 && cycle == verbose_from) verbose = 1;
    if (watchdog_on && bp_phase != PHASE_HOLD && work_pending() &&
        cycle - progress_cycle > longint'(WATCHDOG_CYCLES)) begin
      tb_error($sformatf("no progress for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle));
      show_pending();
      finish_test();
    end
    if (bp_phase == PHASE_HOLD) progress_cycle = cycle;
  end

  // Test classes, each extending the one above
  `include "sp_top_tests.svh"
  `include "sp_top_perf_tests.svh"
  `include "sp_top_regs_tests.svh"
  `include "sp_top_io_tests.svh"
  `include "sp_top_snoop_tests.svh"
  `include "sp_top_error_tests.svh"
  `include "sp_top_power_tests.svh"
  `include "sp_top_power_ram_tests.svh"
  `include "sp_top_gate_tests.svh"
  `include "sp_top_power_write_tests.svh"
  `include "sp_top_snoop_off_tests.svh"
  `include "sp_top_poison_tests.svh"
  `include "sp_top_cover_tests.svh"
  `include "sp_top_home_race_tests.svh"
  `include "sp_top_way_tests.svh"
  `include "sp_top_enable_tests.svh"
  `include "sp_top_sleep_tests.svh"

  `include "sp_top_select.svh"

endmodule
