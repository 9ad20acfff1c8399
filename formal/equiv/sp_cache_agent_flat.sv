// Cache agent with flat ports for equivalence checks

module sp_cache_agent_flat
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_LAYOUT,
    localparam int BANKS = cfg_banks(SIZE)
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       rst_always_on,
    input  node_id_t                   node_id,
    input  logic                       ring_enable,
    input  logic       [    BANKS-1:0] bank_req_valid,
    input  msg_hdr_t   [    BANKS-1:0] bank_req_hdr,
    input  line_data_t [    BANKS-1:0] bank_req_data,
    output logic       [    BANKS-1:0] bank_req_ready,
    output logic       [    BANKS-1:0] bank_rsp_valid,
    output msg_hdr_t   [    BANKS-1:0] bank_rsp_hdr,
    output line_data_t [    BANKS-1:0] bank_rsp_data,
    input  logic       [    BANKS-1:0] bank_rsp_ready,
    input  logic       [MAX_BANKS-1:0] clean_victim_valid,
    input  line_addr_t [MAX_BANKS-1:0] clean_victim_addr,
    input  logic                       wb_in_valid,
    input  msg_hdr_t                   wb_in_hdr,
    input  line_data_t                 wb_in_data,
    output logic                       wb_in_ready,
    input  logic                       snoop_rsp_in_valid,
    input  msg_hdr_t                   snoop_rsp_in_hdr,
    input  line_data_t                 snoop_rsp_in_data,
    output logic                       snoop_rsp_in_ready,
    output logic                       req_out_valid,
    output msg_hdr_t                   req_out_hdr,
    output line_data_t                 req_out_data,
    input  logic                       req_out_ready,
    input  logic                       rsp_in_valid,
    input  msg_hdr_t                   rsp_in_hdr,
    input  line_data_t                 rsp_in_data,
    output logic                       rsp_in_ready,
    output logic                       rsp_out_valid,
    output msg_hdr_t                   rsp_out_hdr,
    output line_data_t                 rsp_out_data,
    input  logic                       rsp_out_ready
);

  sp_msg_if bank_req[BANKS] ();
  sp_msg_if bank_rsp[BANKS] ();
  sp_msg_if wb_in ();
  sp_msg_if snoop_rsp_in ();
  sp_msg_if req_out ();
  sp_msg_if rsp_in ();
  sp_msg_if rsp_out ();

  // Bank channels
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign bank_req[b].valid = bank_req_valid[b];
    assign bank_req[b].hdr   = bank_req_hdr[b];
    assign bank_req[b].data  = bank_req_data[b];
    assign bank_req_ready[b] = bank_req[b].ready;
    assign bank_rsp_valid[b] = bank_rsp[b].valid;
    assign bank_rsp_hdr[b]   = bank_rsp[b].hdr;
    assign bank_rsp_data[b]  = bank_rsp[b].data;
    assign bank_rsp[b].ready = bank_rsp_ready[b];
  end

  // Inbound channels
  assign wb_in.valid        = wb_in_valid;
  assign wb_in.hdr          = wb_in_hdr;
  assign wb_in.data         = wb_in_data;
  assign wb_in_ready        = wb_in.ready;
  assign snoop_rsp_in.valid = snoop_rsp_in_valid;
  assign snoop_rsp_in.hdr   = snoop_rsp_in_hdr;
  assign snoop_rsp_in.data  = snoop_rsp_in_data;
  assign snoop_rsp_in_ready = snoop_rsp_in.ready;
  assign rsp_in.valid       = rsp_in_valid;
  assign rsp_in.hdr         = rsp_in_hdr;
  assign rsp_in.data        = rsp_in_data;
  assign rsp_in_ready       = rsp_in.ready;

  // Outbound channels
  assign req_out_valid      = req_out.valid;
  assign req_out_hdr        = req_out.hdr;
  assign req_out_data       = req_out.data;
  assign req_out.ready      = req_out_ready;
  assign rsp_out_valid      = rsp_out.valid;
  assign rsp_out_hdr        = rsp_out.hdr;
  assign rsp_out_data       = rsp_out.data;
  assign rsp_out.ready      = rsp_out_ready;

  sp_cache_agent #(
      .SIZE(SIZE)
  ) u_cache_agent (
      .clk               (clk),
      .rst               (rst),
      .rst_always_on     (rst_always_on),
      .node_id           (node_id),
      .ring_enable       (ring_enable),
      .bank_req          (bank_req),
      .bank_rsp          (bank_rsp),
      .clean_victim_valid(clean_victim_valid),
      .clean_victim_addr (clean_victim_addr),
      .wb_in             (wb_in),
      .snoop_rsp_in      (snoop_rsp_in),
      .req_out           (req_out),
      .rsp_in            (rsp_in),
      .rsp_out           (rsp_out)
  );

endmodule
