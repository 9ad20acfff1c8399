// Memory port checker

module sp_mem_port_checker
  import sp_pkg::*;
#(
    parameter int WRITES     = 8,
    parameter int READ_QUEUE = 8
) (
    input logic clk,
    input logic rst,

    input logic read_ready,
    input logic write_ready,

    input logic [MEM_ID_BITS-1:0] awid,
    input logic [    PA_BITS-1:0] awaddr,
    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic [MEM_ID_BITS-1:0] bid,
    input logic                   bvalid,
    input logic                   bready,
    input logic [MEM_ID_BITS-1:0] arid,
    input logic [    PA_BITS-1:0] araddr,
    input logic                   arvalid,
    input logic                   arready,
    // Read IDs are tracker indexes, below 64
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MEM_ID_BITS-1:0] rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   rvalid,

    input logic [          WRITES-1:0] write_valid,
    input logic [    MEM_READ_IDS-1:0] read_outstanding,
    input logic [$clog2(READ_QUEUE):0] read_count,

    // Only the kind of a report is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input err_report_t err
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int READ_COUNT_BITS = $clog2(READ_QUEUE) + 1;

  // No transfer is taken in reset
  closed_in_reset :
  assert property (@(posedge clk) rst |-> !read_ready && !write_ready)
  else $error("memory port ready in reset");

  quiet_in_reset :
  assert property (@(posedge clk) rst |-> !awvalid && !wvalid && !arvalid)
  else $error("memory port valid in reset");

  // AXI channels hold until taken
  aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ))
  else $error("AW changed before it was taken");

  w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid)
  else $error("W dropped before it was taken");

  ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ))
  else $error("AR changed before it was taken");

  // Responses match what is outstanding
  b_known :
  assert property (@(posedge clk) disable iff (rst) bvalid && bready |-> write_valid[bid[$clog2(
      WRITES
  )-1:0]] && bid < MEM_ID_BITS'(WRITES))
  else $error("write response for no write");

  r_known :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> read_outstanding[rid[$clog2(
      MEM_READ_IDS
  )-1:0]])
  else $error("read data for no read");

  read_queue_bound :
  assert property (@(posedge clk) disable iff (rst) read_count <= READ_COUNT_BITS'(READ_QUEUE))
  else $error("read queue over its depth");

  err_kinds :
  assert property (@(posedge clk) disable iff (rst)
      err.valid |-> err.kind == ERR_MEM_READ || err.kind == ERR_MEM_WRITE)
  else $error("memory port reported kind %0d", err.kind);

`ifdef SP_COVER
  covergroup mem_port_events_cg @(posedge clk iff !rst);
    write_queue_full: coverpoint &write_valid {bins hit = {1'b1};}
    read_queue_full: coverpoint int'(read_count) == READ_QUEUE {bins hit = {1'b1};}
    read_ids_all_out: coverpoint &read_outstanding {bins hit = {1'b1};}
  endgroup

  mem_port_events_cg mem_port_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_mem_port sp_mem_port_checker #(
    .WRITES    (WRITES),
    .READ_QUEUE(READ_QUEUE)
) u_sp_mem_port_checker (
    .clk             (clk),
    .rst             (rst),
    .read_ready      (mem.read_ready),
    .write_ready     (mem.write_ready),
    .awid            (m_axi_awid),
    .awaddr          (m_axi_awaddr),
    .awvalid         (m_axi_awvalid),
    .awready         (m_axi_awready),
    .wvalid          (m_axi_wvalid),
    .wready          (m_axi_wready),
    .bid             (m_axi_bid),
    .bvalid          (m_axi_bvalid),
    .bready          (m_axi_bready),
    .arid            (m_axi_arid),
    .araddr          (m_axi_araddr),
    .arvalid         (m_axi_arvalid),
    .arready         (m_axi_arready),
    .rid             (m_axi_rid),
    .rvalid          (m_axi_rvalid),
    .write_valid     (write_valid),
    .read_outstanding(read_outstanding),
    .read_count      (read_count),
    .err             (err)
);
`endif
