// APB master model

module regs_apb_master
  import sp_pkg::*;
#(
    parameter int WAIT_LIMIT = 64
) (
    input  logic                     clk,
    output logic                     psel,
    output logic                     penable,
    output logic                     pwrite,
    output logic [APB_ADDR_BITS-1:0] paddr,
    output logic [APB_DATA_BITS-1:0] pwdata,
    input  logic                     pready,
    input  logic [APB_DATA_BITS-1:0] prdata,
    input  logic                     pslverr
);

  int unsigned transfers;
  int unsigned timeouts;
  int          last_wait_states;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    transfers = 0;
    timeouts = 0;
    last_wait_states = 0;
  end

  // Drive on falling edges and return with the bus idle
  task automatic transfer(input bit is_write, input logic [APB_ADDR_BITS-1:0] addr,
                          input logic [APB_DATA_BITS-1:0] data,
                          output logic [APB_DATA_BITS-1:0] rdata, output bit error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = is_write ? data : $urandom();
    @(negedge clk);
    penable = 1'b1;
    last_wait_states = 0;
    while (pready !== 1'b1) begin
      if (last_wait_states == WAIT_LIMIT) begin
        timeouts++;
        rdata = 'x;
        error = 1'b1;
        idle();
        return;
      end
      last_wait_states++;
      @(negedge clk);
    end
    rdata = prdata;
    error = pslverr;
    transfers++;
    idle();
  endtask

  task automatic idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_BITS-1:0] addr, input logic [APB_DATA_BITS-1:0] data,
                       output bit error);
    logic [APB_DATA_BITS-1:0] unused;
    transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic read(input logic [APB_ADDR_BITS-1:0] addr, output logic [APB_DATA_BITS-1:0] data,
                      output bit error);
    transfer(1'b0, addr, '0, data, error);
  endtask

endmodule
