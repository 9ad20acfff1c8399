// Register block checker

module sp_regs_checker
  import sp_pkg::*;
  import sp_regs_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,

    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic                irq
);

  // Nothing answers in reset
  closed_in_reset :
  assert property (@(posedge clk) rst |=> !apb_pready && !apb_pslverr && !irq)
  else $error("register block answered in reset");

  // APB answers once, in the access phase
  ready_in_access :
  assert property (@(posedge clk) disable iff (rst) apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside an access phase");

  ready_one_cycle :
  assert property (@(posedge clk) disable iff (rst) apb_pready |=> !apb_pready)
  else $error("PREADY held for two cycles");

  error_with_ready :
  assert property (@(posedge clk) disable iff (rst) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  // Interrupt follows the registers
  irq_matches :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable))
  else $error("irq does not match IRQ_STATUS and IRQ_ENABLE");

endmodule

`ifndef SYNTHESIS
bind sp_regs sp_regs_checker u_checker (
    .clk        (clk),
    .rst        (rst),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq_status (irq_status),
    .irq_enable (irq_enable),
    .irq        (irq)
);
`endif
