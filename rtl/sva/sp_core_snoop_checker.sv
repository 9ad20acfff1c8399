// Core port snoop slot checker

module sp_core_snoop_checker
  import sp_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int CREDIT_MAX = 8,
    localparam int CREDIT_BITS = $clog2(CREDIT_MAX + 1)
) (
    input logic                                               clk,
    input logic                                               rst,
    input logic                                               active,
    input logic                                               engine_valid,
    input logic                                               engine_ready,
    input core_snp_op_e                                       engine_op,
    input line_addr_t                                         engine_addr,
    input core_snp_id_t                                       engine_id,
    input logic                                               answer_valid,
    input logic                                               answer_ready,
    input core_snp_id_t                                       answer_id,
    input logic                                               rsp_valid,
    input core_snp_id_t                                       rsp_id,
    input logic                                               rsp_has_data,
    input logic                                               data_valid,
    input core_snp_id_t                                       data_id,
    input logic                                               data_beat,
    input logic                                               data_beat_poison,
    input logic                                               answer_has_data,
    input poison_t                                            answer_poison,
    input logic         [      SLOTS-1:0]                     answer_slot,
    input logic                                               send,
    input logic         [      SLOTS-1:0]                     busy,
    input logic         [      SLOTS-1:0]                     sent,
    input logic         [      SLOTS-1:0]                     answered,
    input logic         [      SLOTS-1:0]                     has_data,
    input logic         [      SLOTS-1:0]                     blocked,
    input logic         [      SLOTS-1:0][BEATS_PER_LINE-1:0] beats,
    input logic         [CREDIT_BITS-1:0]                     credits
);

  localparam int ID_VALUES = 2 ** CORE_SNP_ID_BITS;

  credits_in_range :
  assert property (@(posedge clk) disable iff (rst) credits <= CREDIT_BITS'(CREDIT_MAX))
  else $error("snoop credits %0d over %0d", credits, CREDIT_MAX);

  send_with_credit :
  assert property (@(posedge clk) disable iff (rst) send |-> credits != '0)
  else $error("snoop sent without a credit");

  // Engine handshake holds until taken
  engine_held :
  assert property (@(posedge clk) disable iff (rst)
      engine_valid && !engine_ready |=> engine_valid && $stable(
      engine_addr
  ) && $stable(
      engine_id
  ) && $stable(
      engine_op
  ))
  else $error("engine withdrew a snoop");

  answer_held :
  assert property (@(posedge clk) disable iff (rst)
      answer_valid && !answer_ready |=> answer_valid && $stable(
      answer_id
  ))
  else $error("snoop answer withdrawn before it was taken");

  // Core answers and data go to a slot whose snoop was sent
  for (genvar s = 0; s < ID_VALUES; s++) begin : gen_id
    if (s < SLOTS) begin : gen_slot
      response_for_sent :
      assert property (@(posedge clk) disable iff (rst)
          rsp_valid && active && rsp_id == core_snp_id_t'(s) |-> busy[s] && sent[s] && !answered[s])
      else $error("snoop answer for slot %0d that is not waiting", s);

      data_for_sent :
      assert property (@(posedge clk) disable iff (rst)
          data_valid && active && data_id == core_snp_id_t'(s) |->
          busy[s] && sent[s] && !beats[s][data_beat])
      else $error("snoop data for slot %0d that is not waiting", s);

      data_after_beat0 :
      assert property (@(posedge clk) disable iff (rst)
          data_valid && active && data_id == core_snp_id_t'(s) && data_beat |-> beats[s][0])
      else $error("snoop data beat 1 before beat 0 for slot %0d", s);

      data_only_dirty :
      assert property (@(posedge clk) disable iff (rst)
          data_valid && active && data_id == core_snp_id_t'(s) && answered[s] |-> has_data[s])
      else $error("snoop data for slot %0d answered without data", s);

      clean_without_data :
      assert property (@(posedge clk) disable iff (rst)
          rsp_valid && active && rsp_id == core_snp_id_t'(s) && !rsp_has_data |-> beats[s] == '0)
      else $error("slot %0d answered clean after sending data", s);
    end else begin : gen_unused_id
      id_in_range :
      assert property (@(posedge clk) disable iff (rst)
          !(rsp_valid && active && rsp_id == core_snp_id_t'(s)) &&
          !(data_valid && active && data_id == core_snp_id_t'(s)))
      else $error("snoop id %0d was never sent", s);
    end
  end

  // Poison of the beats each slot received
  poison_t slot_poison[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!busy[s]) begin
        slot_poison[s] <= '0;
      end else if (data_valid && active && data_id == core_snp_id_t'(s)) begin
        slot_poison[s][data_beat] <= data_beat_poison;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_poison
    answer_poison_kept :
    assert property (@(posedge clk) disable iff (rst)
        answer_valid && answer_ready && answer_slot[s] && answer_has_data |->
        answer_poison == slot_poison[s])
    else $error("snoop answer of slot %0d left with poison %b, its beats carried %b", s,
                answer_poison, slot_poison[s]);
  end

  // A sent snoop was never held back
  sent_not_blocked :
  assert property (@(posedge clk) disable iff (rst) send |-> (|(busy & ~sent & ~blocked)))
  else $error("snoop sent while every waiting slot is held");

endmodule

`ifndef SYNTHESIS
bind sp_core_snoop sp_core_snoop_checker #(
    .SLOTS(SLOTS),
    .CREDIT_MAX(CREDIT_MAX)
) u_sp_core_snoop_checker (.*);
`endif
