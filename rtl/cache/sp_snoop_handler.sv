// Remote snoop handler

module sp_snoop_handler
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,

    sp_msg_if.sink   snoop_in,
    sp_msg_if.source bank_snoop[cfg_banks(SIZE)],
    sp_msg_if.sink   bank_rsp  [cfg_banks(SIZE)],
    sp_msg_if.source snoop_rsp,
    output logic     idle
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int BANK_INDEX_BITS = (BANKS > 1) ? BANK_BITS : 1;

  typedef logic [BANK_INDEX_BITS-1:0] bank_index_t;

  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  // Steer each snoop to the bank of its line
  bank_index_t            target;
  logic       [BANKS-1:0] bank_ready;

  assign target = bank_index_t'(snoop_in.hdr.addr[BANK_INDEX_BITS-1:0]);
  assign snoop_in.ready = !rst && bank_ready[target];

  for (genvar b = 0; b < BANKS; b++) begin : gen_steer
    assign bank_snoop[b].valid = !rst && snoop_in.valid && (target == bank_index_t'(b));
    assign bank_snoop[b].hdr   = snoop_in.hdr;
    assign bank_snoop[b].data  = '0;
    assign bank_ready[b]       = bank_snoop[b].ready;
  end

  // Collect the banks' answers, round robin, into one register
  logic       [BANKS-1:0] answer_valid;
  logic       [BANKS-1:0] answer_grant;
  message_t   [BANKS-1:0] answer;
  logic                   held_valid;
  message_t               held;
  logic                   load;

  for (genvar b = 0; b < BANKS; b++) begin : gen_collect
    assign answer_valid[b]  = bank_rsp[b].valid;
    assign answer[b].hdr    = bank_rsp[b].hdr;
    assign answer[b].data   = bank_rsp[b].data;
    assign bank_rsp[b].ready = load && answer_grant[b];
  end

  assign load = !rst && (!held_valid || snoop_rsp.ready) && (|answer_valid);

  sp_rr_arb #(
      .N(BANKS)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(answer_valid),
      .accept (load),
      .grant  (answer_grant)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
    end else if (load) begin
      held_valid <= 1'b1;
    end else if (snoop_rsp.ready) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int b = 0; b < BANKS; b++) begin
        if (answer_grant[b]) begin
          held <= answer[b];
        end
      end
    end
  end

  assign snoop_rsp.valid = held_valid && !rst;
  assign idle = !held_valid;
  assign snoop_rsp.hdr   = held.hdr;
  assign snoop_rsp.data  = held.data;

  // Snoops carry no data
  logic unused_data;
  assign unused_data = ^snoop_in.data;

endmodule
