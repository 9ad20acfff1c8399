// Single-port RAM

module sp_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int MACRO = -1,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 sleep,
    input  logic                 shutdown
);

  // The output holds while idle and is undefined after a write. The macros have no sleep
  // pins, so sleep and shutdown only block access.
  logic access;

  assign access = en && !sleep && !shutdown;

`ifdef SP_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > sp_lib_pkg::FLOP_RAM_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
    localparam int TILE = (MACRO >= 0) ? MACRO : sp_lib_pkg::ram_sp_macro(DEPTH, WIDTH);
    localparam int TILE_DEPTH = sp_lib_pkg::RAM_SP_DEPTH[TILE];
    localparam int TILE_WIDTH = sp_lib_pkg::RAM_SP_WIDTH[TILE];
    localparam int TILE_ADDR_BITS = $clog2(TILE_DEPTH);
    localparam int ROWS = sp_lib_pkg::ceil_div(DEPTH, TILE_DEPTH);
    localparam int COLUMNS = sp_lib_pkg::ceil_div(WIDTH, TILE_WIDTH);
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_BITS-1:0] tile_addr;
    logic [      ROW_BITS-1:0] row;
    logic [      ROW_BITS-1:0] read_row;
    logic [  PADDED_WIDTH-1:0] padded_wdata;
    logic [  PADDED_WIDTH-1:0] row_rdata    [ROWS];

    // Split the address into row and tile address
    if (ROWS > 1) begin : gen_rows
      assign row = addr[ADDR_BITS-1:TILE_ADDR_BITS];
    end else begin : gen_one_row
      assign row = '0;
    end

    if (ADDR_BITS >= TILE_ADDR_BITS) begin : gen_full_addr
      assign tile_addr = addr[TILE_ADDR_BITS-1:0];
    end else begin : gen_short_addr
      assign tile_addr = TILE_ADDR_BITS'(addr);
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    // Tile the array
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        sp_ram_sp_macro #(
            .MACRO(TILE)
        ) u_tile (
            .clk  (clk),
            .ce   (access && (row == ROW_BITS'(r))),
            .we   (we),
            .addr (tile_addr),
            .wdata(padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Hold the row of the last read to steer the output
    always_ff @(posedge clk) begin
      if (access && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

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
      if (access) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end

`ifndef SYNTHESIS
      // Leave the output undefined after a write or an access while asleep
      if (en && (we || !access)) begin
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
