// Bank snoop checker

module sp_bank_snoop_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic enable,

    input logic       snoop_in_valid,
    input logic       snoop_in_ready,
    input msg_type_e  snoop_in_type,
    input logic       snoop_rsp_valid,
    input logic       snoop_rsp_ready,
    input msg_hdr_t   snoop_rsp_hdr,
    input line_data_t snoop_rsp_data,

    input logic           [SNOOP_ENTRIES-1:0][2:0] entry_state,
    input logic           [SNOOP_ENTRIES-1:0]      entry_bound,
    input tracker_index_t [SNOOP_ENTRIES-1:0]      entry_tracker,
    input line_addr_t     [SNOOP_ENTRIES-1:0]      entry_addr
);

  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_HELD = 3'd3;

  // Nothing enters before the tags are initialized
  closed_until_init :
  assert property (@(posedge clk) !enable || rst |-> !snoop_in_ready)
  else $error("snoop taken before the bank could look it up");

  only_snoops :
  assert property (@(posedge clk) disable iff (rst)
      snoop_in_valid && snoop_in_ready |->
      (snoop_in_type == MSG_SNP_SHARED) || (snoop_in_type == MSG_SNP_INV))
  else $error("bank took a %s as a snoop", snoop_in_type.name());

  rsp_stable :
  assert property (@(posedge clk) disable iff (rst)
      snoop_rsp_valid && !snoop_rsp_ready |=> snoop_rsp_valid && $stable(
      {snoop_rsp_hdr, snoop_rsp_data}
  ))
  else $error("snoop answer changed before it was taken");

  rsp_form :
  assert property (@(posedge clk) disable iff (rst)
      snoop_rsp_valid |-> (snoop_rsp_hdr.msg_type == MSG_SNP_RSP) &&
      ((snoop_rsp_hdr.state == STATE_I) || (snoop_rsp_hdr.state == STATE_S)))
  else $error("snoop answer is not SnpRsp S or I");

  // A home has one transaction per line, so a line has one snoop at a node,
  // and a tracker holds at most one snoop
  logic one_per_line;
  logic one_per_tracker;

  always_comb begin
    one_per_line    = 1'b1;
    one_per_tracker = 1'b1;
    for (int i = 0; i < SNOOP_ENTRIES; i++) begin
      for (int j = i + 1; j < SNOOP_ENTRIES; j++) begin
        if ((entry_state[i] != ENTRY_FREE) && (entry_state[j] != ENTRY_FREE)) begin
          if (entry_addr[i] == entry_addr[j]) begin
            one_per_line = 1'b0;
          end
          if ((entry_state[i] == ENTRY_HELD) && (entry_state[j] == ENTRY_HELD) &&
              entry_bound[i] && entry_bound[j] && (entry_tracker[i] == entry_tracker[j])) begin
            one_per_tracker = 1'b0;
          end
        end
      end
    end
  end

  line_once :
  assert property (@(posedge clk) disable iff (rst) one_per_line)
  else $error("two snoops for one line at one bank");

  tracker_once :
  assert property (@(posedge clk) disable iff (rst) one_per_tracker)
  else $error("two snoops held by one tracker");

endmodule

`ifndef SYNTHESIS
bind sp_bank_snoop sp_bank_snoop_checker u_sp_bank_snoop_checker (
    .clk            (clk),
    .rst            (rst),
    .enable         (enable),
    .snoop_in_valid (snoop_in.valid),
    .snoop_in_ready (snoop_in.ready),
    .snoop_in_type  (snoop_in.hdr.msg_type),
    .snoop_rsp_valid(snoop_rsp.valid),
    .snoop_rsp_ready(snoop_rsp.ready),
    .snoop_rsp_hdr  (snoop_rsp.hdr),
    .snoop_rsp_data (snoop_rsp.data),
    .entry_state    (entry_state),
    .entry_bound    (entry_bound),
    .entry_tracker  (entry_tracker),
    .entry_addr     (entry_addr)
);
`endif
