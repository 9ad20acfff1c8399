// I/O master bus-functional model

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
  localparam int LINE_BEATS = LINE_BITS / IO_DATA_BITS;
  localparam int SIZE_BEAT = $clog2(IO_LANES);

  typedef struct {
    io_burst_t  burst;
    int         serial;
    int         first_version[line_addr_t];
    poison_t    poison_at_issue[line_addr_t];
    io_beat_t   data[$];
    logic [1:0] resp[$];
    int         beats;
  } open_t;

  typedef struct {
    io_beat_t data;
    io_strb_t strb;
    logic     last;
  } beat_t;

  open_t reads[IDS][$];
  open_t writes[IDS][$];
  beat_t beats[$];
  beat_t next_beat;
  int serial;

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

  // Turn a line command of the older tests into a two-beat INCR burst
  function automatic io_burst_t from_command(io_cmd_t command);
    io_burst_t burst;
    burst.kind = command.kind;
    burst.id = command.id;
    burst.addr = {command.addr, LINE_OFFSET_BITS'(0)};
    burst.len = LINE_BEATS;
    burst.size = SIZE_BEAT;
    burst.burst = AXI_INCR;
    burst.lock = 0;
    burst.resp = AXI_OKAY;
    burst.dropped = 0;
    burst.after_responses = 0;
    for (int beat = 0; beat < LINE_BEATS; beat++) begin
      burst.data.push_back(command.data[beat*IO_DATA_BITS+:IO_DATA_BITS]);
      burst.strb.push_back(command.mask[beat*IO_LANES+:IO_LANES]);
    end
    return burst;
  endfunction

  // Check the bytes of a finished burst against the reference model, line by line
  function automatic void check_read(open_t read);
    io_line_op_t ops[$];
    io_strb_t no_strobes[$];
    io_split(read.burst, read.data, no_strobes, ops);
    foreach (ops[i]) begin
      ref_model.io_read_masked(NODE, ops[i].addr, ops[i].data, ops[i].mask,
                               read.first_version[ops[i].addr]);
      if (ops[i].mask == '1) io_last_read[NODE] = ops[i].data;
    end
  endfunction

  // Check the answer of every beat of a served read against the poison of its half line
  function automatic void check_read_poison(open_t read);
    if (io_expected_resp(read.burst) != AXI_OKAY) return;
    foreach (read.resp[n]) begin
      logic [PA_BITS-1:0] addr = io_beat_addr(read.burst, n);
      line_addr_t line = addr[PA_BITS-1:LINE_OFFSET_BITS];
      ref_model.io_read_answer(NODE, line, int'(addr[LINE_OFFSET_BITS-1]), read.resp[n],
                               read.poison_at_issue[line]);
    end
  endfunction

  // Take the responses of the cycle that ends now
  function automatic void take_responses();
    if (bvalid && bready) begin
      progress_cycle = cycle;
      if (writes[bid].size() == 0) begin
        io_error($sformatf("write response for ID %0d with no write open", bid));
      end else begin
        open_t write = writes[bid].pop_front();
        if (bresp != write.burst.resp)
          io_error($sformatf(
                   "write to %h (ID %0d, %0d beats) answered %0d, expected %0d",
                   write.burst.addr,
                   bid,
                   write.burst.len,
                   bresp,
                   write.burst.resp
                   ));
        if (write.burst.dropped || bresp != AXI_OKAY)
          ref_model.io_burst_drop(NODE, bid, write.serial);
        else ref_model.io_burst_response(NODE, bid, write.serial);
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
        io_burst_t burst = reads[rid][0].burst;
        logic [1:0] expected = (beat < burst.beat_resp.size()) ? burst.beat_resp[beat] : burst.resp;
        reads[rid][0].data.push_back(rdata);
        reads[rid][0].resp.push_back(rresp);
        reads[rid][0].beats++;
        if (rresp != expected)
          io_error($sformatf(
                   "read of %h (ID %0d) beat %0d answered %0d, expected %0d",
                   burst.addr,
                   rid,
                   beat,
                   rresp,
                   expected
                   ));
        if (io_expected_resp(burst) != AXI_OKAY && rdata != '0)
          io_error($sformatf(
                   "read of %h (ID %0d) beat %0d has data with its error", burst.addr, rid, beat));
        if (rlast != (reads[rid][0].beats == burst.len))
          io_error($sformatf("RLAST %0d on beat %0d of %0d, ID %0d", rlast, beat, burst.len, rid));
        if (reads[rid][0].beats == burst.len) begin
          open_t read = reads[rid].pop_front();
          if (burst.resp == AXI_OKAY && burst.beat_resp.size() == 0) check_read(read);
          check_read_poison(read);
          io_reads_done[NODE]++;
          io_open[NODE]--;
        end
      end
    end
  endfunction

  function automatic bit stall_now();
    return bp_phase == PHASE_RANDOM && $urandom_range(3, 0) == 0;
  endfunction

  // Start the next burst when its address channel is free
  function automatic void issue();
    io_burst_t burst;
    open_t open;
    io_line_op_t ops[$];
    if (io_burst_q[NODE].size() == 0 && io_cmd_q[NODE].size() != 0)
      io_burst_q[NODE].push_back(from_command(io_cmd_q[NODE].pop_front()));
    if (io_burst_q[NODE].size() == 0) return;
    burst = io_burst_q[NODE][0];
    if (burst.after_responses && io_open[NODE] != 0) return;
    if (burst.kind == IO_READ && arvalid && !arready) return;
    if (burst.kind == IO_WRITE && awvalid && !awready) return;
    if (stall_now()) return;
    serial++;
    open.burst  = burst;
    open.beats  = 0;
    open.serial = serial;
    io_split(burst, burst.data, burst.strb, ops);

    if (burst.kind == IO_READ) begin
      arvalid <= 1'b1;
      arid <= burst.id;
      araddr <= burst.addr;
      arlen <= 8'(burst.len - 1);
      arsize <= 3'(burst.size);
      arburst <= burst.burst;
      arlock <= burst.lock;
      foreach (ops[i]) begin
        if (!open.first_version.exists(ops[i].addr))
          open.first_version[ops[i].addr] = ref_model.version_count(ops[i].addr);
        open.poison_at_issue[ops[i].addr] = ref_model.poison_of(ops[i].addr);
      end
      reads[burst.id].push_back(open);
    end else begin
      awvalid <= 1'b1;
      awid <= burst.id;
      awaddr <= burst.addr;
      awlen <= 8'(burst.len - 1);
      awsize <= 3'(burst.size);
      awburst <= burst.burst;
      awlock <= burst.lock;
      writes[burst.id].push_back(open);
      for (int beat = 0; beat < burst.len; beat++) begin
        beats.push_back('{data: burst.data[beat], strb: burst.strb[beat],
                        last: beat == burst.len - 1});
      end
      foreach (ops[i]) begin
        if (ops[i].mask != '0 && !burst.dropped && io_expected_resp(burst) == AXI_OKAY)
          ref_model.io_write_start(NODE, burst.id, ops[i].addr, ops[i].data, ops[i].mask, serial);
      end
    end
    io_open[NODE]++;
    void'(io_burst_q[NODE].pop_front());
  endfunction

  // Check the reset rules, counting rising edges since the release
  int edges_in_reset;
  int edges_out_of_reset;

  always @(posedge clk) begin
    if (rst) begin
      edges_in_reset++;
      edges_out_of_reset = 0;
      io_first_take_edge[NODE] = 0;
      if (edges_in_reset > 1 && (awready === 1'b1 || wready === 1'b1 || arready === 1'b1))
        io_error("a ready output is high during reset");
      if (edges_in_reset > 1 && (bvalid === 1'b1 || rvalid === 1'b1))
        io_error("a response is valid during reset");
    end else begin
      edges_in_reset = 0;
      edges_out_of_reset++;
      if (edges_out_of_reset == 1 && (awready === 1'b1 || wready === 1'b1 || arready === 1'b1))
        io_error("a ready output is high in the first cycle after reset");
      if (io_first_take_edge[NODE] == 0 && ((awvalid && awready) || (arvalid && arready)))
        io_first_take_edge[NODE] = edges_out_of_reset;
    end
  end

  // Offer a queued burst in the cycle that the reset falls, then run on the rising edges
  always @(posedge clk or negedge rst) begin
    if (rst) begin
      clear_all();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else if (!clk) begin
      issue();
    end else begin
      take_responses();

      // Drop each address once it is taken
      if (awvalid && awready) awvalid <= 1'b0;
      if (arvalid && arready) arvalid <= 1'b0;
      issue();

      // Write data in address order, which goes on while responses are held
      if (!wvalid || wready) begin
        if (beats.size() != 0 && !stall_now()) begin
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
