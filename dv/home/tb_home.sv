// Home agent testbench

module tb_home;
  import sp_pkg::*;
  import home_tb_pkg::*;

  parameter bit RING_EN = 1'b1;
  parameter bit LAYOUT = 1'b1;
  localparam size_e SIZE = LAYOUT ? SIZE_LAYOUT : SIZE_FULL;
  localparam int HOME_TRACKERS = cfg_home_trackers(SIZE);
  localparam int SET_KEY_BITS = LAYOUT ? 9 : 12;

  // Clock and reset
  logic        clk;
  logic        rst;
  logic        test_enable;
  node_id_t    home;
  cfg_t        cfg;
  err_report_t home_err;
  err_report_t mem_err;
  logic        pipe_gate_enable;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Home agent and memory port
  sp_msg_if req_in ();
  sp_msg_if rsp_in ();
  sp_msg_if snp_out ();
  sp_msg_if rsp_out ();
  sp_mem_if mem ();

  logic [    MEM_ID_BITS-1:0] m_axi_awid;
  logic [        PA_BITS-1:0] m_axi_awaddr;
  logic [                7:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [  MEM_DATA_BITS-1:0] m_axi_wdata;
  logic [MEM_DATA_BITS/8-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic [  MEM_USER_BITS-1:0] m_axi_wuser;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [    MEM_ID_BITS-1:0] m_axi_bid;
  logic [                1:0] m_axi_bresp;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic [    MEM_ID_BITS-1:0] m_axi_arid;
  logic [        PA_BITS-1:0] m_axi_araddr;
  logic [                7:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [    MEM_ID_BITS-1:0] m_axi_rid;
  logic [  MEM_DATA_BITS-1:0] m_axi_rdata;
  logic [                1:0] m_axi_rresp;
  logic                       m_axi_rlast;
  logic [  MEM_USER_BITS-1:0] m_axi_ruser;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;

  sp_home_agent #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) u_home (
      .clk        (clk),
      .rst        (rst),
      .node_id    (home),
      .test_enable(test_enable),
      .wake       (1'b0),
      .cfg        (cfg),
      .req_in     (req_in),
      .rsp_in     (rsp_in),
      .snp_out    (snp_out),
      .rsp_out    (rsp_out),
      .mem        (mem),
      .err             (home_err),
      .pipe_gate_enable(pipe_gate_enable)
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

  home_axi_mem u_memory (
      .clk    (clk),
      .rst    (rst),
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

  // Port values at the clock edge
  typedef struct {
    logic req_valid;
    logic req_ready;
    logic rsp_valid;
    logic rsp_ready;
    logic snp_valid;
    logic snp_ready;
    msg_hdr_t snp_hdr;
    line_data_t snp_data;
    logic out_valid;
    logic out_ready;
    msg_hdr_t out_hdr;
    line_data_t out_data;
    logic read_valid;
    logic read_ready;
    line_addr_t read_addr;
    logic [MEM_ID_BITS-1:0] read_id;
    logic read_data_valid;
    logic [MEM_ID_BITS-1:0] read_data_id;
    logic read_data_error;
    logic write_valid;
    logic write_ready;
    line_addr_t write_addr;
    line_data_t write_data;
    byte_mask_t write_mask;
    poison_t write_poison;
    err_report_t home_err;
    err_report_t mem_err;
    logic axi_arvalid;
    logic axi_awvalid;
    logic axi_wvalid;
  } ports_t;

  ports_t port;

  // Testbench functions stay out of line, because inlining them into the test sequence makes
  // the generated code too large to compile
  `include "home_state.svh"
  // Filter row access for error injection
  localparam int FILTER_ROW_BITS = 4096;
  int                         filter_access_count;
  int                         filter_access_set;
  int                         filter_flip_bit;
  logic [FILTER_ROW_BITS-1:0] filter_row_seen;

  `include "home_model.svh"
  `include "home_nodes.svh"
  `include "home_ports.svh"
  `include "home_tests.svh"

  // Run the testbench on every clock edge. The ports are copied first, because functions kept out
  // of line may otherwise read values that the edge has already updated.
  always @(posedge clk) begin
    port.req_valid = req_in.valid;
    port.req_ready = req_in.ready;
    port.rsp_valid = rsp_in.valid;
    port.rsp_ready = rsp_in.ready;
    port.snp_valid = snp_out.valid;
    port.snp_ready = snp_out.ready;
    port.snp_hdr = snp_out.hdr;
    port.snp_data = snp_out.data;
    port.out_valid = rsp_out.valid;
    port.out_ready = rsp_out.ready;
    port.out_hdr = rsp_out.hdr;
    port.out_data = rsp_out.data;
    port.read_valid = mem.read_valid;
    port.read_ready = mem.read_ready;
    port.read_addr = mem.read_addr;
    port.read_id = mem.read_id;
    port.read_data_valid = mem.read_data_valid;
    port.read_data_id = mem.read_data_id;
    port.read_data_error = mem.read_data_error;
    port.write_valid = mem.write_valid;
    port.write_ready = mem.write_ready;
    port.write_addr = mem.write_addr;
    port.write_data = mem.write_data;
    port.write_mask = mem.write_mask;
    port.write_poison = mem.write_poison;
    port.home_err = home_err;
    port.mem_err = mem_err;
    port.axi_arvalid = m_axi_arvalid;
    port.axi_awvalid = m_axi_awvalid;
    port.axi_wvalid = m_axi_wvalid;
    cycle++;
    if (rst) reset_step();
    else begin
      if (reset_cycles > 0) release_cycle = cycle;
      reset_cycles = 0;
      step();
    end
  end

  // Copy a filter row out of its RAM, flipping one stored bit first when asked
  if (RING_EN) begin : gen_filter_access
    always @(filter_access_count) begin
      int row;
      row = filter_access_set / FILTER_BANKS;
      case (filter_access_set % FILTER_BANKS)
        0: begin
          if (filter_flip_bit >= 0)
            u_home.gen_filter.u_filter.gen_bank[0].u_ram.gen_array.mem[row][filter_flip_bit] ^= 1'b1;
          filter_row_seen = FILTER_ROW_BITS'(u_home.gen_filter.u_filter.gen_bank[0].u_ram.gen_array.mem[row]);
        end
        1: begin
          if (filter_flip_bit >= 0)
            u_home.gen_filter.u_filter.gen_bank[1].u_ram.gen_array.mem[row][filter_flip_bit] ^= 1'b1;
          filter_row_seen = FILTER_ROW_BITS'(u_home.gen_filter.u_filter.gen_bank[1].u_ram.gen_array.mem[row]);
        end
        2: begin
          if (filter_flip_bit >= 0)
            u_home.gen_filter.u_filter.gen_bank[2].u_ram.gen_array.mem[row][filter_flip_bit] ^= 1'b1;
          filter_row_seen = FILTER_ROW_BITS'(u_home.gen_filter.u_filter.gen_bank[2].u_ram.gen_array.mem[row]);
        end
        default: begin
          if (filter_flip_bit >= 0)
            u_home.gen_filter.u_filter.gen_bank[3].u_ram.gen_array.mem[row][filter_flip_bit] ^= 1'b1;
          filter_row_seen = FILTER_ROW_BITS'(u_home.gen_filter.u_filter.gen_bank[3].u_ram.gen_array.mem[row]);
        end
      endcase
    end
  end

endmodule
