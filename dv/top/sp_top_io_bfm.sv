// I/O master bus-functional model, one line per burst

module sp_top_io_bfm
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst,

    output logic [IO_ID_BITS-1:0] awid,
    output logic [   PA_BITS-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic                  awvalid,
    input  logic                  awready,

    output logic [  IO_DATA_BITS-1:0] wdata,
    output logic [IO_DATA_BITS/8-1:0] wstrb,
    output logic                      wlast,
    output logic                      wvalid,
    input  logic                      wready,

    input  logic [IO_ID_BITS-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,

    output logic [IO_ID_BITS-1:0] arid,
    output logic [   PA_BITS-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arlock,
    output logic                  arvalid,
    input  logic                  arready,

    input  logic [  IO_ID_BITS-1:0] rid,
    input  logic [IO_DATA_BITS-1:0] rdata,
    input  logic [             1:0] rresp,
    input  logic                    rlast,
    input  logic                    rvalid,
    output logic                    rready
);

  localparam int IDS = 1 << IO_ID_BITS;
  localparam int IO_BEATS = LINE_BITS / IO_DATA_BITS;
  localparam int IO_BEAT_BYTES = IO_DATA_BITS / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(IO_BEAT_BYTES));

  typedef struct {
    line_addr_t addr;
    int         first_version;
    line_data_t data;
    int         beats;
  } read_t;

  typedef struct {
    logic [IO_DATA_BITS-1:0]   data;
    logic [IO_DATA_BITS/8-1:0] strb;
    logic                      last;
  } beat_t;

  read_t reads[IDS][$];
  line_addr_t writes[IDS][$];
  beat_t beats[$];
  beat_t next_beat;

  function automatic void io_error(string message);
    tb_error($sformatf("I/O master of node %0d: %s", NODE, message));
  endfunction

  function automatic void clear_all();
    for (int id = 0; id < IDS; id++) begin
      reads[id].delete();
      writes[id].delete();
    end
    beats.delete();
    io_open[NODE] = 0;
  endfunction

  // Take the responses of the cycle that ends now
  function automatic void take_responses();
    if (bvalid && bready) begin
      progress_cycle = cycle;
      if (writes[bid].size() == 0) begin
        io_error($sformatf("write response for ID %0d with no write open", bid));
      end else begin
        line_addr_t addr = writes[bid].pop_front();
        if (bresp != RESP_OKAY) io_error($sformatf("write of line %h answered %0d", addr, bresp));
        ref_model.io_write_response(NODE, bid, addr);
        io_writes_done[NODE]++;
        io_open[NODE]--;
      end
    end
    if (rvalid && rready) begin
      progress_cycle = cycle;
      if (reads[rid].size() == 0) begin
        io_error($sformatf("read data for ID %0d with no read open", rid));
      end else begin
        int beat = reads[rid][0].beats;
        reads[rid][0].data[beat*IO_DATA_BITS+:IO_DATA_BITS] = rdata;
        reads[rid][0].beats++;
        if (rresp != RESP_OKAY)
          io_error($sformatf("read of line %h answered %0d", reads[rid][0].addr, rresp));
        if (rlast != (reads[rid][0].beats == IO_BEATS))
          io_error($sformatf("RLAST %0d on beat %0d", rlast, beat));
        if (rlast) begin
          read_t read = reads[rid].pop_front();
          ref_model.io_read(NODE, read.addr, read.data, read.first_version);
          io_last_read[NODE] = read.data;
          io_reads_done[NODE]++;
          io_open[NODE]--;
        end
      end
    end
  endfunction

  // Start the next command when its address channel is free
  function automatic void issue();
    io_cmd_t command;
    if (io_cmd_q[NODE].size() == 0) return;
    command = io_cmd_q[NODE][0];
    if (command.kind == IO_READ) begin
      if (arvalid && !arready) return;
      arvalid <= 1'b1;
      arid <= command.id;
      araddr <= {command.addr, LINE_OFFSET_BITS'(0)};
      reads[command.id].push_back('{addr: command.addr,
                                  first_version: ref_model.version_count(command.addr), data: '0,
                                  beats: 0});
    end else begin
      if (awvalid && !awready) return;
      awvalid <= 1'b1;
      awid <= command.id;
      awaddr <= {command.addr, LINE_OFFSET_BITS'(0)};
      writes[command.id].push_back(command.addr);
      for (int beat = 0; beat < IO_BEATS; beat++) begin
        beats.push_back('{data: command.data[beat*IO_DATA_BITS+:IO_DATA_BITS],
                        strb: command.mask[beat*IO_BEAT_BYTES+:IO_BEAT_BYTES],
                        last: beat == IO_BEATS - 1});
      end
      ref_model.io_write_start(NODE, command.id, command.addr, command.data, command.mask);
    end
    io_open[NODE]++;
    void'(io_cmd_q[NODE].pop_front());
  endfunction

  assign awlen   = 8'(IO_BEATS - 1);
  assign awsize  = SIZE_BEAT;
  assign awburst = BURST_INCR;
  assign awlock  = 1'b0;
  assign arlen   = 8'(IO_BEATS - 1);
  assign arsize  = SIZE_BEAT;
  assign arburst = BURST_INCR;
  assign arlock  = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      take_responses();

      // Drop each address once it is taken
      if (awvalid && awready) awvalid <= 1'b0;
      if (arvalid && arready) arvalid <= 1'b0;
      issue();

      // Write data, in address order
      if (!wvalid || wready) begin
        if (beats.size() != 0 && bp_phase != PHASE_HOLD &&
            !(bp_phase == PHASE_RANDOM && $urandom_range(
                3, 0
            ) == 0)) begin
          next_beat = beats.pop_front();
          wvalid <= 1'b1;
          wdata  <= next_beat.data;
          wstrb  <= next_beat.strb;
          wlast  <= next_beat.last;
        end else begin
          wvalid <= 1'b0;
        end
      end

      bready <= bp_phase == PHASE_FULL_RATE || (bp_phase == PHASE_RANDOM && $urandom_range(
          3, 0
      ) != 0);
      rready <= bp_phase == PHASE_FULL_RATE || (bp_phase == PHASE_RANDOM && $urandom_range(
          3, 0
      ) != 0);
    end
  end

endmodule
