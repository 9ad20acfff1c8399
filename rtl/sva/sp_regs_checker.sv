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

    input logic power_req_valid,
    input logic power_accept,
    input logic power_deny,

    input logic [CATEGORIES-1:0] irq_status,
    input logic [CATEGORIES-1:0] irq_enable,
    input logic                  irq,
    input logic [WAY_GROUPS-1:0] way_group_enable
);

  // Nothing answers in reset
  closed_in_reset :
  assert property (@(posedge clk) rst |=> !apb_pready && !apb_pslverr && !power_accept &&
      !power_deny && !irq)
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

  // One answer per SoC request
  one_answer :
  assert property (@(posedge clk) disable iff (rst) !(power_accept && power_deny))
  else $error("SoC request accepted and denied at once");

  answer_pulse :
  assert property (@(posedge clk) disable iff (rst) power_accept || power_deny |=> !power_accept &&
      !power_deny)
  else $error("SoC answer held for two cycles");

  answer_after_request :
  assert property (@(posedge clk) disable iff (rst) power_accept || power_deny |-> $past(
      power_req_valid
  ))
  else $error("SoC answer without a request");

  // Interrupt follows the registers
  irq_matches :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable))
  else $error("irq does not match IRQ_STATUS and IRQ_ENABLE");

  // One way group stays open
  group_open :
  assert property (@(posedge clk) disable iff (rst) way_group_enable != '0)
  else $error("every way group closed");

endmodule

`ifndef SYNTHESIS
bind sp_regs sp_regs_checker u_checker (
    .clk             (clk),
    .rst             (rst),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .power_req_valid (power_req_valid),
    .power_accept    (power_accept),
    .power_deny      (power_deny),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .irq             (irq),
    .way_group_enable(cfg.way_group_enable)
);
`endif
