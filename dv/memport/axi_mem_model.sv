// AXI4 memory model over a sparse array

module axi_mem_model
  import sp_pkg::*;
#(
    parameter int SEED = 1
) (
    input logic clk,
    input logic rst,

    // Error injection, in percent of responses
    input int read_error_rate,
    input int write_error_rate,

    // Return no read data while set
    input logic read_hold,

    input  logic [MEM_ID_BITS-1:0] awid,
    input  logic [    PA_BITS-1:0] awaddr,
    input  logic [            7:0] awlen,
    input  logic [            2:0] awsize,
    input  logic [            1:0] awburst,
    input  logic                   awvalid,
    output logic                   awready,

    input  logic [  MEM_DATA_BITS-1:0] wdata,
    input  logic [MEM_DATA_BITS/8-1:0] wstrb,
    input  logic                       wlast,
    input  logic [  MEM_USER_BITS-1:0] wuser,
    input  logic                       wvalid,
    output logic                       wready,

    output logic [MEM_ID_BITS-1:0] bid,
    output logic [            1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,

    input  logic [MEM_ID_BITS-1:0] arid,
    input  logic [    PA_BITS-1:0] araddr,
    input  logic [            7:0] arlen,
    input  logic [            2:0] arsize,
    input  logic [            1:0] arburst,
    input  logic                   arvalid,
    output logic                   arready,

    output logic [  MEM_ID_BITS-1:0] rid,
    output logic [MEM_DATA_BITS-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     rlast,
    output logic [MEM_USER_BITS-1:0] ruser,
    output logic                     rvalid,
    input  logic                     rready,

    output int errors
);

  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  typedef logic [PA_BITS-1:0] pa_t;
  typedef logic [MEM_DATA_BITS-1:0] data_t;

  // Contents and poison per line, written when the write response is sent and read when
  // the read data is sent, so a port that lets accesses to one line overlap returns stale data
  data_t                     lines [pa_t];
  logic  [MEM_USER_BITS-1:0] poison[pa_t];

  typedef struct {
    logic [MEM_ID_BITS-1:0]     id;
    pa_t                        addr;
    data_t                      data;
    logic [MEM_DATA_BITS/8-1:0] strb;
    logic [MEM_USER_BITS-1:0]   user;
    int                         due;
  } write_t;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    pa_t                    addr;
    int                     due;
  } read_t;

  write_t aw_queue[$];
  write_t w_queue [$];
  write_t writes  [$];
  read_t  reads   [$];
  int     cycle;

  function automatic data_t initial_line(pa_t addr);
    data_t value;
    for (int i = 0; i < MEM_DATA_BITS / 64; i++) begin
      value[i*64+:64] = {addr[31:0], 32'(i) ^ 32'h5a5a0000};
    end
    return value;
  endfunction

  function automatic void check_beat(pa_t addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, string channel);
    if (len != 0 || size != 3'd6 || burst != 2'b01 || addr[5:0] != 0) begin
      $display("axi_mem_model: %s burst fields wrong at %h", channel, addr);
      errors++;
    end
  endfunction

  initial begin
    errors = 0;
    cycle  = 0;
    void'($urandom(SEED));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      writes.delete();
      reads.delete();
    end else begin
      // Address and data channels with random backpressure
      if (awvalid && awready) begin
        write_t entry;
        check_beat(awaddr, awlen, awsize, awburst, "AW");
        entry.id   = awid;
        entry.addr = awaddr;
        aw_queue.push_back(entry);
      end
      if (wvalid && wready) begin
        write_t entry;
        if (!wlast) begin
          $display("axi_mem_model: W without WLAST");
          errors++;
        end
        entry.data = wdata;
        entry.strb = wstrb;
        entry.user = wuser;
        w_queue.push_back(entry);
      end
      if (arvalid && arready) begin
        read_t entry;
        check_beat(araddr, arlen, arsize, arburst, "AR");
        foreach (reads[i]) begin
          if (reads[i].id == arid) begin
            $display("axi_mem_model: read ID %0d reused while outstanding", arid);
            errors++;
          end
        end
        entry.id   = arid;
        entry.addr = araddr;
        entry.due  = cycle + 2 + $urandom_range(0, 30);
        reads.push_back(entry);
      end
      awready <= ($urandom_range(0, 99) < 70);
      wready  <= ($urandom_range(0, 99) < 70);
      arready <= ($urandom_range(0, 99) < 70);

      // Pair addresses with data
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t entry;
        entry = aw_queue.pop_front();
        entry.data = w_queue[0].data;
        entry.strb = w_queue[0].strb;
        entry.user = w_queue[0].user;
        entry.due = cycle + 2 + $urandom_range(0, 30);
        void'(w_queue.pop_front());
        writes.push_back(entry);
      end

      // Write responses in any order once due
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick[$];
        pick.delete();
        foreach (writes[i]) begin
          if (writes[i].due <= cycle) pick.push_back(i);
        end
        if (pick.size() > 0 && $urandom_range(0, 99) < 80) begin
          int index;
          write_t entry;
          index = pick[$urandom_range(0, pick.size()-1)];
          entry = writes[index];
          writes.delete(index);
          if (!lines.exists(entry.addr)) begin
            lines[entry.addr]  = initial_line(entry.addr);
            poison[entry.addr] = '0;
          end
          for (int b = 0; b < MEM_DATA_BITS / 8; b++) begin
            if (entry.strb[b]) lines[entry.addr][b*8+:8] = entry.data[b*8+:8];
          end
          poison[entry.addr] = entry.user;
          bvalid <= 1'b1;
          bid <= entry.id;
          bresp <= ($urandom_range(0, 99) < write_error_rate) ? SLVERR : 2'b00;
        end
      end

      // Read data out of order across IDs once due
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        int pick[$];
        pick.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= cycle) pick.push_back(i);
        end
        if (pick.size() > 0 && !read_hold && $urandom_range(0, 99) < 80) begin
          int index;
          read_t entry;
          index = pick[$urandom_range(0, pick.size()-1)];
          entry = reads[index];
          reads.delete(index);
          rvalid <= 1'b1;
          rid <= entry.id;
          rlast <= 1'b1;
          rdata <= lines.exists(entry.addr) ? lines[entry.addr] : initial_line(entry.addr);
          ruser <= poison.exists(entry.addr) ? poison[entry.addr] : '0;
          if ($urandom_range(0, 99) < read_error_rate) begin
            rresp <= ($urandom_range(0, 1) != 0) ? SLVERR : DECERR;
          end else begin
            rresp <= 2'b00;
          end
        end
      end
    end
  end

endmodule
