// RAM with one read port and one write port

module sp_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int MACRO = -1,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 ren,
    input  logic [ADDR_BITS-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 wen,
    input  logic [ADDR_BITS-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata,
    input  logic                 sleep,
    input  logic                 shutdown
);

  // A read and a write of one address in one cycle return the old data. The output holds
  // while no read is made. The macros have no sleep pins, so sleep and shutdown only block
  // access.
  logic read_access;
  logic write_access;

  assign read_access  = ren && !sleep && !shutdown;
  assign write_access = wen && !sleep && !shutdown;

`ifdef SP_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > sp_lib_pkg::FLOP_RAM_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
    localparam int TILE = (MACRO >= 0) ? MACRO : sp_lib_pkg::ram_1r1w_macro(DEPTH, WIDTH);
    localparam int TILE_DEPTH = sp_lib_pkg::RAM_1R1W_DEPTH[TILE];
    localparam int TILE_WIDTH = sp_lib_pkg::RAM_1R1W_WIDTH[TILE];
    localparam int TILE_ADDR_BITS = $clog2(TILE_DEPTH);
    localparam int ROWS = sp_lib_pkg::ceil_div(DEPTH, TILE_DEPTH);
    localparam int COLUMNS = sp_lib_pkg::ceil_div(WIDTH, TILE_WIDTH);
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_BITS-1:0] tile_raddr;
    logic [TILE_ADDR_BITS-1:0] tile_waddr;
    logic [      ROW_BITS-1:0] read_row;
    logic [      ROW_BITS-1:0] write_row;
    logic [      ROW_BITS-1:0] last_read_row;
    logic [  PADDED_WIDTH-1:0] padded_wdata;
    logic [  PADDED_WIDTH-1:0] row_rdata     [ROWS];

    // Split the addresses into row and tile address
    if (ROWS > 1) begin : gen_rows
      assign read_row  = raddr[ADDR_BITS-1:TILE_ADDR_BITS];
      assign write_row = waddr[ADDR_BITS-1:TILE_ADDR_BITS];
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    if (ADDR_BITS >= TILE_ADDR_BITS) begin : gen_full_addr
      assign tile_raddr = raddr[TILE_ADDR_BITS-1:0];
      assign tile_waddr = waddr[TILE_ADDR_BITS-1:0];
    end else begin : gen_short_addr
      assign tile_raddr = TILE_ADDR_BITS'(raddr);
      assign tile_waddr = TILE_ADDR_BITS'(waddr);
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    // Tile the array
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        sp_ram_1r1w_macro #(
            .MACRO(TILE)
        ) u_tile (
            .clk  (clk),
            .ren  (read_access && (read_row == ROW_BITS'(r))),
            .raddr(tile_raddr),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wen  (write_access && (write_row == ROW_BITS'(r))),
            .waddr(tile_waddr),
            .wdata(padded_wdata[c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Hold the row of the last read to steer the output
    always_ff @(posedge clk) begin
      if (read_access) begin
        last_read_row <= read_row;
      end
    end

    assign rdata = row_rdata[last_read_row][WIDTH-1:0];

  end else begin : gen_array
    logic [WIDTH-1:0] mem[DEPTH];

`ifndef SYNTHESIS
    logic shutdown_seen;

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] bits;
      bits = '0;
      for (int i = 0; i < WIDTH; i += 32) begin
        bits = WIDTH'({bits, $urandom});
      end
      return bits;
    endfunction

    // Start with random contents
    initial begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] = random_word();
      end
    end
`endif

    // Plain always, because the initial fill writes the array too
    always @(posedge clk) begin
      if (write_access) begin
        mem[waddr] <= wdata;
      end
      if (read_access) begin
        rdata <= mem[raddr];
      end

`ifndef SYNTHESIS
      // Leave the output undefined after a read while asleep
      if (ren && !read_access) begin
        rdata <= 'x;
      end

      // Lose the contents on shutdown
      shutdown_seen <= shutdown;
      if (shutdown && !shutdown_seen) begin
        for (int i = 0; i < DEPTH; i++) begin
          mem[i] <= random_word();
        end
      end
`endif
    end
  end

endmodule
