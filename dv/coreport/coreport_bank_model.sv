// Bank model for the core port unit test

module coreport_bank_model
  import sp_pkg::*;
  import coreport_tb_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst,
    sp_bank_req_if.bank req,
    sp_bank_rsp_if.bank rsp
);

  typedef struct {
    int              core;
    core_txn_t       txn;
    core_fill_kind_e kind;
    state_e          state;
    logic            error;
    poison_t         poison;
    line_data_t      data;
    longint          due;
  } line_t;

  line_t                  finished   [$];
  logic   [NUM_CORES-1:0] last_valid;
  logic   [NUM_CORES-1:0] last_wake;
  longint                 offered;

  // Build the answer to one request, as a bank would
  function automatic line_t answer(int core, request_t request);
    line_t line;
    line.core   = core;
    line.txn    = request.txn;
    line.error  = 1'b0;
    line.poison = '0;
    line.data   = '0;
    line.state  = STATE_I;
    line.due    = cycle + between(bank_delay_min, bank_delay_max);
    case (request.op)
      CORE_WB_DIRTY: line.kind = CORE_FILL_WB_COMP;
      CORE_UPGRADE: begin
        line.kind  = chance(bank_grant_percent) ? CORE_FILL_GRANT : CORE_FILL_DATA;
        line.state = chance(50) ? STATE_E : STATE_M;
      end
      CORE_RD_UNIQUE: begin
        line.kind  = CORE_FILL_DATA;
        line.state = chance(50) ? STATE_E : STATE_M;
      end
      default: begin
        line.kind  = CORE_FILL_DATA;
        line.state = reads_only ? STATE_S : state_e'(1 + ($urandom % 3));
      end
    endcase
    if (line.kind == CORE_FILL_DATA) begin
      line.data = random_line();
      if (chance(bank_error_percent)) begin
        line.poison = poison_t'($urandom);
      end
      if (chance(bank_error_percent)) begin
        line.error = 1'b1;
      end
    end else if (line.kind != CORE_FILL_WB_COMP && chance(bank_error_percent)) begin
      line.kind  = CORE_FILL_ERROR;
      line.state = STATE_I;
      line.error = 1'b1;
    end
    if (line.kind == CORE_FILL_DATA && request.op == CORE_RD_SHARED && chance(
            bank_error_percent
        )) begin
      line.kind   = CORE_FILL_ERROR;
      line.state  = STATE_I;
      line.error  = 1'b1;
      line.data   = '0;
      line.poison = '0;
    end
    return line;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      finished.delete();
      req.ready  <= '0;
      rsp.valid  <= 1'b0;
      last_valid <= '0;
      last_wake  <= '0;
    end else begin
      // Latency from acceptance at the port to the first offer
      for (int c = 0; c < NUM_CORES; c++) begin
        if (req.valid[c] && !last_valid[c] && expect_at_bank[c][BANK].size() != 0) begin
          automatic longint latency = cycle - expect_at_bank[c][BANK][0].sent;
          if (expect_at_bank[c][BANK][0].sent != 0) begin
            if (latency > request_latency_max) request_latency_max = latency;
            if (latency < request_latency_min) request_latency_min = latency;
          end
        end
      end

      // Requests taken in the cycle just ended
      for (int c = 0; c < NUM_CORES; c++) begin
        if (req.valid[c] && !last_valid[c] && !last_wake[c]) begin
          wake_misses++;
          fail($sformatf("bank %0d core %0d request without an earlier wake", BANK, c));
        end
        if (req.valid[c] && req.ready[c]) begin
          request_t expected;
          request_t seen;
          if (expect_at_bank[c][BANK].size() == 0) begin
            fail(
                $sformatf(
                "bank %0d core %0d unexpected request %s %h", BANK, c, req.op[c].name(), req.addr[c]
                ));
          end else begin
            expected = expect_at_bank[c][BANK].pop_front();
            if (req.op[c] != expected.op || req.addr[c] != expected.addr ||
                (expected.op != CORE_EVICT_CLEAN && req.txn[c] != expected.txn)) begin
              fail($sformatf(
                   "bank %0d core %0d got %s %h txn %0d, expected %s %h txn %0d",
                   BANK,
                   c,
                   req.op[c].name(),
                   req.addr[c],
                   req.txn[c],
                   expected.op.name(),
                   expected.addr,
                   expected.txn
                   ));
            end else if (expected.op == CORE_WB_DIRTY && req.data[c] != expected.data) begin
              fail($sformatf("bank %0d core %0d writeback data differs", BANK, c));
            end else if (expected.op == CORE_WB_DIRTY && req.poison[c] != expected.poison) begin
              fail($sformatf(
                   "bank %0d core %0d writeback poison %b, expected %b",
                   BANK,
                   c,
                   req.poison[c],
                   expected.poison
                   ));
            end
            seen = expected;
            if (expected.op == CORE_EVICT_CLEAN) begin
              evicts_seen++;
            end else begin
              finished.push_back(answer(c, seen));
            end
          end
        end
        if (req.fill_ack_valid[c]) begin
          int t;
          t = int'(req.fill_ack_txn[c]);
          if (ack_bank[c][t] != BANK) begin
            fail($sformatf(
                 "bank %0d core %0d acknowledgment for txn %0d sent by bank %0d",
                 BANK,
                 c,
                 t,
                 ack_bank[c][t]
                 ));
          end
          ack_bank[c][t] = -1;
        end
      end
      last_valid <= req.valid;
      last_wake  <= req.wake;

      // Line handed to the crossbar in the cycle just ended
      if (rsp.valid && rsp.ready) begin
        line_t line;
        line = finished[0];
        finished.delete(0);
        fill_expected[line.core][line.txn] = '{
            kind: line.kind,
            state: line.state,
            error: line.error,
            poison: line.poison,
            data: line.data,
            bank: BANK,
            offered: offered,
            taken: cycle
        };
        fill_expected_valid[line.core][line.txn] = 1;
        if (line.kind == CORE_FILL_DATA || line.kind == CORE_FILL_GRANT) begin
          ack_bank[line.core][line.txn] = BANK;
        end
      end

      // Offer a finished line, in any order, and hold it until taken
      if (!(rsp.valid && !rsp.ready)) begin
        automatic int pick = -1;
        foreach (finished[i]) begin
          if (finished[i].due <= cycle && (pick < 0 || chance(
                  30
              ) || (hot_core >= 0 && finished[i].core == hot_core))) begin
            pick = i;
          end
        end
        rsp.valid <= 1'b0;
        if (pick >= 0) begin
          line_t line;
          line = finished[pick];
          finished.delete(pick);
          finished.push_front(line);
          rsp.valid  <= 1'b1;
          rsp.core   <= core_id_t'(line.core);
          rsp.txn    <= line.txn;
          rsp.kind   <= line.kind;
          rsp.state  <= line.state;
          rsp.error  <= line.error;
          rsp.poison <= line.poison;
          rsp.data   <= line.data;
          offered    <= cycle + 1;
        end
      end

      // Random room in each core's queue
      for (int c = 0; c < NUM_CORES; c++) begin
        req.ready[c] <= !bank_stalled[BANK] && chance(bank_ready_percent);
      end
    end
  end

endmodule
