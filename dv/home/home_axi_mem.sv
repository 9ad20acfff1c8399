// AXI4 memory model for the home testbench

module home_axi_mem
  import sp_pkg::*;
  import home_tb_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [MEM_ID_BITS-1:0] awid,
    input logic [PA_BITS-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    output logic awready,

    input logic [MEM_DATA_BITS-1:0] wdata,
    input logic [MEM_DATA_BITS/8-1:0] wstrb,
    input logic wlast,
    input logic [MEM_USER_BITS-1:0] wuser,
    input logic wvalid,
    output logic wready,

    output logic [MEM_ID_BITS-1:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input logic bready,

    input logic [MEM_ID_BITS-1:0] arid,
    input logic [PA_BITS-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    output logic arready,

    output logic [MEM_ID_BITS-1:0] rid,
    output logic [MEM_DATA_BITS-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [MEM_USER_BITS-1:0] ruser,
    output logic rvalid,
    input logic rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int BEAT_BYTES_AXI = MEM_DATA_BITS / 8;

  // Knobs, written by the testbench
  int ready_pct;
  int latency_min;
  int latency_max;
  bit hold_reads;
  bit hold_writes;
  bit hold_responses;
  bit read_error[line_addr_t];
  bit write_error[line_addr_t];

  // Storage and statistics
  line_data_t store_data[line_addr_t];
  poison_t store_poison[line_addr_t];
  longint reads;
  longint writes;
  longint read_errors;
  longint write_errors;
  int protocol_errors;
  string last_protocol_error;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t line;
    int beats;
    int sent;
    longint due;
    line_data_t data[$];
    poison_t poison[$];
    bit error;
  } read_t;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_addr_t line;
    int beats;
    int taken;
    bit error;
    longint due;
    line_addr_t lines[$];
    line_data_t data[$];
    logic [MEM_DATA_BITS/8-1:0] strb[$];
    poison_t poison[$];
  } write_t;

  read_t reads_open[$];
  logic [MEM_DATA_BITS-1:0] w_data[$];
  logic [MEM_DATA_BITS/8-1:0] w_strb[$];
  logic [MEM_USER_BITS-1:0] w_user[$];
  bit w_last[$];
  write_t aw_open[$];
  write_t b_open[$];
  longint now;
  int r_index;
  int b_index;
  bit trace;

  initial trace = $test$plusargs("trace");

  function automatic line_data_t peek_data(line_addr_t line);
    if (store_data.exists(line)) return store_data[line];
    return init_line(line);
  endfunction

  function automatic poison_t peek_poison(line_addr_t line);
    if (store_poison.exists(line)) return store_poison[line];
    return '0;
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    last_protocol_error = text;
    $display("[%0d] memory model: %s", now, text);
  endfunction

  function automatic longint pick_due();
    int span;
    span = latency_max - latency_min;
    if (span < 0) span = 0;
    return now + latency_min + $urandom_range(span, 0);
  endfunction

  // Apply a write when its response is sent, so a read accepted earlier sees the old line
  function automatic void apply_write(write_t w);
    line_data_t data;
    poison_t poison;
    for (int i = 0; i < w.lines.size(); i++) begin
      data   = peek_data(w.lines[i]);
      poison = peek_poison(w.lines[i]);
      for (int byte_index = 0; byte_index < BEAT_BYTES_AXI; byte_index++) begin
        if (w.strb[i][byte_index]) data[8*byte_index+:8] = w.data[i][8*byte_index+:8];
      end
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        logic any;
        logic all;
        any = |w.strb[i][BEAT_BYTES*beat+:BEAT_BYTES];
        all = &w.strb[i][BEAT_BYTES*beat+:BEAT_BYTES];
        if (any) poison[beat] = w.poison[i][beat] | (poison[beat] & !all);
      end
      store_data[w.lines[i]]   = data;
      store_poison[w.lines[i]] = poison;
    end
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  // Check that a held valid keeps its payload
  logic                           aw_held;
  logic [MEM_ID_BITS+PA_BITS+7:0] aw_last;
  logic                           ar_held;
  logic [MEM_ID_BITS+PA_BITS+7:0] ar_last;
  logic                           w_held;
  logic [      MEM_DATA_BITS-1:0] w_last_data;

  always @(posedge clk) begin
    now <= now + 1;
    if (rst) begin
      reads_open.delete();
      aw_open.delete();
      w_data.delete();
      w_strb.delete();
      w_user.delete();
      w_last.delete();
      b_open.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      aw_held <= 1'b0;
      ar_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      // Check payload stability under backpressure
      if (aw_held && awvalid && aw_last != {awid, awaddr, awlen})
        protocol_error("AW payload changed while valid and not ready");
      if (ar_held && arvalid && ar_last != {arid, araddr, arlen})
        protocol_error("AR payload changed while valid and not ready");
      if (w_held && wvalid && w_last_data != wdata)
        protocol_error("W payload changed while valid and not ready");
      if (aw_held && !awvalid) protocol_error("AWVALID dropped before AWREADY");
      if (ar_held && !arvalid) protocol_error("ARVALID dropped before ARREADY");
      if (w_held && !wvalid) protocol_error("WVALID dropped before WREADY");
      aw_held <= awvalid && !awready;
      ar_held <= arvalid && !arready;
      w_held <= wvalid && !wready;
      aw_last <= {awid, awaddr, awlen};
      ar_last <= {arid, araddr, arlen};
      w_last_data <= wdata;

      // Take a read address
      if (arvalid && arready) begin
        automatic read_t r;
        if (araddr[LINE_OFFSET_BITS-1:0] != '0) protocol_error("unaligned read address");
        if (arburst != 2'b01 && arlen != 0) protocol_error("read burst is not INCR");
        if (arsize != 3'($clog2(BEAT_BYTES_AXI))) protocol_error("read size is not the bus width");
        r.id = arid;
        r.line = araddr[PA_BITS-1:LINE_OFFSET_BITS];
        r.beats = arlen + 1;
        r.sent = 0;
        r.due = pick_due();
        r.error = 0;
        for (int i = 0; i < r.beats; i++) begin
          automatic line_addr_t line;
          line = r.line + line_addr_t'(i);
          r.data.push_back(peek_data(line));
          r.poison.push_back(peek_poison(line));
          if (read_error.exists(line)) r.error = 1;
        end
        reads++;
        reads_open.push_back(r);
        if (trace) $display("[%0d] AR id %0d line %h", now, arid, r.line);
      end

      // Take a write address
      if (awvalid && awready) begin
        automatic write_t w;
        if (awaddr[LINE_OFFSET_BITS-1:0] != '0) protocol_error("unaligned write address");
        if (awburst != 2'b01 && awlen != 0) protocol_error("write burst is not INCR");
        if (awsize != 3'($clog2(BEAT_BYTES_AXI))) protocol_error("write size is not the bus width");
        w.id = awid;
        w.line = awaddr[PA_BITS-1:LINE_OFFSET_BITS];
        w.beats = awlen + 1;
        w.taken = 0;
        w.error = 0;
        aw_open.push_back(w);
        if (trace) $display("[%0d] AW id %0d line %h", now, awid, w.line);
      end

      // Take write data, which may come ahead of its address
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_user.push_back(wuser);
        w_last.push_back(wlast);
      end

      // Match write data to addresses in order
      while (aw_open.size() > 0 && w_data.size() > 0) begin
        automatic line_addr_t line;
        automatic bit last;
        line = aw_open[0].line + line_addr_t'(aw_open[0].taken);
        aw_open[0].lines.push_back(line);
        aw_open[0].data.push_back(w_data.pop_front());
        aw_open[0].strb.push_back(w_strb.pop_front());
        aw_open[0].poison.push_back(w_user.pop_front());
        last = w_last.pop_front();
        if (write_error.exists(line)) aw_open[0].error = 1;
        aw_open[0].taken++;
        if ((aw_open[0].taken == aw_open[0].beats) != last)
          protocol_error("WLAST does not match the burst length");
        if (aw_open[0].taken == aw_open[0].beats) begin
          automatic write_t done;
          done = aw_open.pop_front();
          done.due = pick_due();
          b_open.push_back(done);
          writes++;
        end
      end

      // Retire a write response
      if (bvalid && bready) begin
        automatic write_t done;
        if (trace) $display("[%0d] B id %0d resp %0d", now, bid, bresp);
        done = b_open[b_index];
        b_open.delete(b_index);
        if (done.error) write_errors++;
        else apply_write(done);
        bvalid <= 1'b0;
      end

      // Retire a read beat
      if (rvalid && rready) begin
        if (trace) $display("[%0d] R id %0d resp %0d", now, rid, rresp);
        reads_open[r_index].sent++;
        if (reads_open[r_index].sent == reads_open[r_index].beats) begin
          if (reads_open[r_index].error) read_errors++;
          reads_open.delete(r_index);
        end
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end

      // Offer a write response, oldest first per ID
      if (!(bvalid && !bready) && !hold_responses && !hold_writes) begin
        automatic int choice;
        automatic int candidates[$];
        choice = -1;
        foreach (b_open[i]) begin
          automatic bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (b_open[j].id == b_open[i].id) older_same_id = 1;
          if (!older_same_id && b_open[i].due <= now) candidates.push_back(i);
        end
        if (candidates.size() > 0 && chance(ready_pct))
          choice = candidates[$urandom_range(candidates.size()-1, 0)];
        if (choice >= 0) begin
          b_index <= choice;
          bvalid <= 1'b1;
          bid <= b_open[choice].id;
          bresp <= b_open[choice].error ? RESP_SLVERR : RESP_OKAY;
        end
      end

      // Offer a read beat: bursts finish in order per ID, IDs interleave freely
      if (!(rvalid && !rready) && !hold_responses && !hold_reads) begin
        automatic int choice;
        automatic int candidates[$];
        choice = -1;
        foreach (reads_open[i]) begin
          automatic bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (reads_open[j].id == reads_open[i].id) older_same_id = 1;
          if (!older_same_id && reads_open[i].due <= now) candidates.push_back(i);
        end
        if (candidates.size() > 0 && chance(ready_pct))
          choice = candidates[$urandom_range(candidates.size()-1, 0)];
        if (choice >= 0) begin
          automatic int beat;
          beat = reads_open[choice].sent;
          r_index <= choice;
          rvalid <= 1'b1;
          rid <= reads_open[choice].id;
          rdata <= reads_open[choice].data[beat];
          ruser <= reads_open[choice].poison[beat];
          rresp <= reads_open[choice].error ? RESP_SLVERR : RESP_OKAY;
          rlast <= (beat == reads_open[choice].beats - 1);
        end
      end

      // Channel readiness
      awready <= !hold_writes && chance(ready_pct);
      wready  <= !hold_writes && chance(ready_pct);
      arready <= !hold_reads && chance(ready_pct);
    end
  end

  // Reads and writes in flight, for the quiet check
  function automatic int busy();
    return reads_open.size() + aw_open.size() + b_open.size() + w_data.size();
  endfunction

endmodule
