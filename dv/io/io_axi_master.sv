// AXI4 master model for the I/O port testbench

module io_axi_master
  import sp_pkg::*;
  import sp_io_pkg::*;
  import io_tb_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic release_now,
    input logic enable,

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

  localparam int MAX_OPEN = 8;
  localparam int POOL_LINES = 12;

  typedef struct {
    logic [IO_DATA_BITS-1:0]   data;
    logic [IO_DATA_BITS/8-1:0] strb;
    logic                      last;
  } w_beat_t;

  typedef struct {
    beat_place_t places[$];
    io_resp_e    class_resp;
    longint      issued;
    int          taken;
  } read_burst_t;

  typedef struct {
    logic [PA_BITS-1:0] addr;
    int                 len;
    int                 size;
    logic [1:0]         kind;
    logic               lock;
  } burst_t;

  io_resp_e    expected_b       [       IDS] [$];
  read_burst_t reads_open       [       IDS] [$];
  w_beat_t     w_queue          [         $];
  w_beat_t     next_beat;
  line_addr_t  pool             [POOL_LINES];
  int          writes_open;
  int          reads_open_count;
  int          id_count;
  int          writes_left;
  int          reads_left;

  // Settings for one run
  function automatic void configure(int writes, int reads, int ids);
    writes_left = writes;
    reads_left = reads;
    id_count = ids;
  endfunction

  function automatic void build_pool();
    for (int i = 0; i < POOL_LINES; i++) begin
      // Two pages of each of two homes, a few lines apart
      pool[i] = line_addr_t'(40'h12_3400) + line_addr_t'((i % 4) * 64) + line_addr_t'(i / 4);
    end
  endfunction

  function automatic void clear_all();
    for (int id = 0; id < IDS; id++) begin
      expected_b[id].delete();
      reads_open[id].delete();
      expected_writes[id].delete();
    end
    w_queue.delete();
    expected_read_ops = 0;
    writes_open = 0;
    reads_open_count = 0;
  endfunction

  function automatic bit outstanding();
    return writes_open != 0 || reads_open_count != 0 || awvalid || arvalid || w_queue.size() != 0;
  endfunction

  // Draw one burst over the pool
  function automatic burst_t draw_burst();
    burst_t b;
    int pick;
    longint unsigned start;
    longint unsigned bytes;
    longint unsigned room;
    int max_len;
    pick   = $urandom_range(99);
    b.size = ($urandom_range(2) == 0) ? $urandom_range(4) : 5;
    b.lock = ($urandom_range(19) == 0);
    start  = {pool[$urandom_range(POOL_LINES-1)], 6'd0} + $urandom_range(63);
    bytes  = 64'd1 << b.size;
    if (pick < 62) begin
      b.kind = BURST_INCR;
      room = (PAGE_BYTES - (start % PAGE_BYTES)) / bytes;
      max_len = (room > 64) ? 63 : int'(room) - 1;
      if (max_len < 0) max_len = 0;
      b.len = ($urandom_range(3) == 0) ? $urandom_range(max_len) :
          $urandom_range((max_len < 3) ? max_len : 3);
      if ($urandom_range(3) == 0) start = start & ~64'h3f;
    end else if (pick < 88) begin
      int lengths[4] = '{1, 3, 7, 15};
      b.kind = BURST_WRAP;
      b.len  = lengths[$urandom_range(3)];
      start  = start & ~(bytes - 1);
    end else if (pick < 93) begin
      b.kind = BURST_FIXED;
      b.len  = $urandom_range(7);
    end else if (pick < 95) begin
      b.kind = BURST_INCR;
      b.size = 6 + $urandom_range(1);
      b.len  = $urandom_range(3);
    end else if (pick < 97) begin
      b.kind = BURST_WRAP;
      b.len  = 2;
    end else begin
      b.kind = BURST_INCR;
      b.len  = $urandom_range(3);
      start  = start | (64'd1 << (MEM_PA_BITS + $urandom_range(PA_BITS - MEM_PA_BITS - 1)));
      start  = start & ~(bytes - 1);
    end
    b.addr = PA_BITS'(start);
    return b;
  endfunction

  // Issue a write burst with its beats and expected line operations
  function automatic void issue_write();
    burst_t b;
    beat_place_t places[$];
    io_resp_e resp;
    write_op_t ops[$];
    int id;
    b = draw_burst();
    id = $urandom_range(id_count - 1);
    resp = burst_class(b.addr, b.len, b.size, b.kind);
    burst_beats(b.addr, b.len, b.size, b.kind, places);
    for (int k = 0; k <= b.len; k++) begin
      w_beat_t beat;
      line_addr_t line;
      int half;
      for (int w = 0; w < IO_DATA_BITS / 32; w++) beat.data[w*32+:32] = $urandom();
      beat.strb = '1;
      if ($urandom_range(3) == 0) beat.strb = $urandom();
      if ($urandom_range(15) == 0) beat.strb = '0;
      beat.last = (k == b.len);
      w_queue.push_back(beat);
      if (resp != RESP_OKAY) continue;
      line = places[k].addr[PA_BITS-1:LINE_OFFSET_BITS];
      half = places[k].addr[LINE_OFFSET_BITS-1];
      if (k == 0 || ops[$].line != line) begin
        ops.push_back('{line: line, mask: '0, data: '0});
      end
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (places[k].lanes[lane] && beat.strb[lane]) begin
          ops[$].mask[half*BEAT_BYTES+lane] = 1'b1;
          ops[$].data[(half*BEAT_BYTES+lane)*8+:8] = beat.data[lane*8+:8];
        end
      end
    end
    if (resp == RESP_OKAY) begin
      foreach (ops[i]) begin
        if (ops[i].mask == '0) continue;
        expected_writes[id].push_back(ops[i]);
        if (write_error_line(ops[i].line)) resp = RESP_SLVERR;
      end
    end
    expected_b[id].push_back(resp);
    writes_open++;
    awvalid <= 1'b1;
    awid <= IO_ID_BITS'(id);
    awaddr <= b.addr;
    awlen <= 8'(b.len);
    awsize <= 3'(b.size);
    awburst <= b.kind;
    awlock <= b.lock;
    if (verbose)
      $display(
          "[%0d] AW id %0d addr %h len %0d size %0d burst %0d expect %0d",
          cycle,
          id,
          b.addr,
          b.len,
          b.size,
          b.kind,
          resp
      );
  endfunction

  // Issue a read burst and note what each beat must show
  function automatic void issue_read();
    burst_t b;
    read_burst_t r;
    int id;
    b = draw_burst();
    id = $urandom_range(id_count - 1);
    r.class_resp = burst_class(b.addr, b.len, b.size, b.kind);
    burst_beats(b.addr, b.len, b.size, b.kind, r.places);
    r.issued = cycle;
    r.taken  = 0;
    if (r.class_resp == RESP_OKAY) begin
      for (int k = 0; k <= b.len; k++) begin
        if (k == 0 || r.places[k].addr[PA_BITS-1:6] != r.places[k-1].addr[PA_BITS-1:6] ||
            r.places[k].addr[11:0] < r.places[k-1].addr[11:0])
          expected_read_ops++;
      end
    end
    reads_open[id].push_back(r);
    reads_open_count++;
    arvalid <= 1'b1;
    arid <= IO_ID_BITS'(id);
    araddr <= b.addr;
    arlen <= 8'(b.len);
    arsize <= 3'(b.size);
    arburst <= b.kind;
    arlock <= b.lock;
    if (verbose)
      $display(
          "[%0d] AR id %0d addr %h len %0d size %0d burst %0d",
          cycle,
          id,
          b.addr,
          b.len,
          b.size,
          b.kind
      );
  endfunction

  // Check the responses of the cycle that ends now
  function automatic void take_responses();
    if (bvalid && bready) begin
      progress_cycle = cycle;
      if (expected_b[bid].size() == 0) begin
        tb_error($sformatf("B for ID %0d with no write open", bid));
      end else begin
        io_resp_e want = expected_b[bid].pop_front();
        if (bresp != want)
          tb_error($sformatf("B for ID %0d is %0d, expected %0d", bid, bresp, want));
        writes_open--;
        bursts_done++;
      end
    end
    if (rvalid && rready) begin
      progress_cycle = cycle;
      if (reads_open[rid].size() == 0) begin
        tb_error($sformatf("R for ID %0d with no read open", rid));
      end else begin
        int k = reads_open[rid][0].taken;
        beat_place_t place = reads_open[rid][0].places[k];
        line_addr_t line = place.addr[PA_BITS-1:LINE_OFFSET_BITS];
        logic half = place.addr[LINE_OFFSET_BITS-1];
        io_resp_e want = reads_open[rid][0].class_resp;
        if (want == RESP_OKAY) begin
          if (read_fail_line(line) || data_error_line(line) || poison_of(line) [half])
            want = RESP_SLVERR;
        end
        if (rresp != want)
          tb_error(
              $sformatf(
              "R beat %0d of ID %0d at %h is %0d, expected %0d", k, rid, place.addr, rresp, want));
        if (rlast != (k == reads_open[rid][0].places.size() - 1))
          tb_error($sformatf("RLAST %0d on beat %0d of ID %0d", rlast, k, rid));
        if (want == RESP_OKAY && !beat_seen(line, half, rdata, reads_open[rid][0].issued))
          tb_error(
              $sformatf(
              "R beat %0d of ID %0d at %h shows data of no version: %h", k, rid, place.addr, rdata
              ));
        if (reads_open[rid][0].class_resp != RESP_OKAY && rdata != '0)
          tb_error($sformatf("R beat %0d of ID %0d of a burst not served carries data", k, rid));
        reads_open[rid][0].taken++;
        if (rlast || reads_open[rid][0].taken == reads_open[rid][0].places.size()) begin
          void'(reads_open[rid].pop_front());
          reads_open_count--;
          bursts_done++;
        end
      end
    end
  endfunction

  function automatic bit go(int percent);
    return bp_phase != PHASE_RANDOM || $urandom_range(99) < percent;
  endfunction

  initial begin
    build_pool();
    writes_left = 0;
    reads_left = 0;
    id_count = 4;
  end

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
      awvalid <= 1'b0;
      arvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
      if (release_now && enable) begin
        // Offer a burst in the first cycle after reset
        if (writes_left > 0) begin
          issue_write();
          writes_left--;
        end
        if (reads_left > 0) begin
          issue_read();
          reads_left--;
        end
        if (w_queue.size() != 0) begin
          next_beat = w_queue.pop_front();
          wvalid <= 1'b1;
          wdata  <= next_beat.data;
          wstrb  <= next_beat.strb;
          wlast  <= next_beat.last;
        end
      end
    end else begin
      take_responses();

      // Addresses
      if (awvalid && awready) awvalid <= 1'b0;
      if (arvalid && arready) arvalid <= 1'b0;
      if (enable && (!awvalid || awready) && writes_left > 0 && writes_open < MAX_OPEN && go(
              60
          )) begin
        issue_write();
        writes_left--;
      end
      if (enable && (!arvalid || arready) && reads_left > 0 && reads_open_count < MAX_OPEN && go(
              60
          )) begin
        issue_read();
        reads_left--;
      end

      // Write data in burst order
      if (!wvalid || wready) begin
        if (w_queue.size() != 0 && go(75)) begin
          next_beat = w_queue.pop_front();
          wvalid <= 1'b1;
          wdata  <= next_beat.data;
          wstrb  <= next_beat.strb;
          wlast  <= next_beat.last;
        end else begin
          wvalid <= 1'b0;
        end
      end

      bready <= (bp_phase == PHASE_FULL_RATE) || (bp_phase == PHASE_RANDOM && $urandom_range(
          3
      ) != 0);
      rready <= (bp_phase == PHASE_FULL_RATE) || (bp_phase == PHASE_RANDOM && $urandom_range(
          3
      ) != 0);
    end
  end

endmodule
