// Coherence engine model for the core port unit test

module coreport_engine_model
  import sp_pkg::*;
  import coreport_tb_pkg::*;
(
    input logic clk,
    input logic rst,
    sp_core_snoop_if.engine snoop
);

  typedef struct {
    bit           busy;
    core_snp_op_e op;
    line_addr_t   addr;
  } outstanding_t;

  outstanding_t outstanding[NUM_CORES][ENGINE_IDS];

  function automatic int free_id(int core);
    int start = int'($urandom % ENGINE_IDS);
    for (int i = 0; i < ENGINE_IDS; i++) begin
      int id = (start + i) % ENGINE_IDS;
      if (!outstanding[core][id].busy) begin
        return id;
      end
    end
    return -1;
  endfunction

  // Snoop a line the core recently filled, or any line of its pool
  function automatic line_addr_t pick_addr(int core);
    if (recent_fill[core].size() != 0 && chance(snoop_recent_percent)) begin
      return recent_fill[core][$urandom%recent_fill[core].size()];
    end
    return pool_addr(core, $urandom % pool_lines);
  endfunction

  // The k-th open snoop for a line pairs with the k-th answer the core gave for it
  function automatic void check_answer(int core);
    int id;
    int position;
    int earlier;
    int found;
    line_addr_t addr;
    answer_t expected;
    id = int'(snoop.response_id[core]);
    position = -1;
    foreach (issued[core][i]) begin
      if (issued[core][i].id == id) begin
        position = i;
        break;
      end
    end
    if (!outstanding[core][id].busy || position < 0) begin
      fail($sformatf("engine: core %0d answer for idle id %0d", core, id));
      return;
    end
    addr = issued[core][position].addr;
    earlier = 0;
    for (int i = 0; i < position; i++) begin
      if (issued[core][i].addr == addr) begin
        earlier++;
      end
    end
    issued[core].delete(position);
    found = -1;
    foreach (answers[core][i]) begin
      if (answers[core][i].addr == addr) begin
        if (earlier == 0) begin
          found = i;
          break;
        end
        earlier--;
      end
    end
    if (found < 0) begin
      fail($sformatf("engine: core %0d answer for %h that the core never gave", core, addr));
    end else begin
      expected = answers[core][found];
      answers[core].delete(found);
      if (snoop.response_state[core] != expected.state ||
          snoop.response_has_data[core] != expected.has_data ||
          (expected.has_data && snoop.response_data[core] != expected.data) ||
          (expected.has_data && snoop.response_poison[core] != expected.poison)) begin
        fail($sformatf(
             "engine: core %0d answer for %h differs (state %s data %0d)",
             core,
             addr,
             snoop.response_state[core].name(),
             snoop.response_has_data[core]
             ));
      end
      if (outstanding[core][id].op == CORE_SNP_INV && expected.state != STATE_I) begin
        fail($sformatf("engine: core %0d kept %h after SnpInv", core, addr));
      end
    end
    outstanding[core][id].busy = 0;
    snoops_answered++;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int i = 0; i < ENGINE_IDS; i++) begin
          outstanding[c][i].busy = 0;
        end
      end
      snoop.snoop_valid    <= '0;
      snoop.response_ready <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snoop.response_valid[c] && snoop.response_ready[c]) begin
          check_answer(c);
        end

        // Snoop handed over in the cycle just ended
        if (snoop.snoop_valid[c] && snoop.snoop_ready[c]) begin
          int id;
          id = int'(snoop.snoop_id[c]);
          outstanding[c][id].busy = 1;
          outstanding[c][id].op = snoop.snoop_op[c];
          outstanding[c][id].addr = snoop.snoop_addr[c];
          issued[c].push_back('{id: id, addr: snoop.snoop_addr[c]});
          if (fill_out[c].exists(snoop.snoop_addr[c])) begin
            snoops_held++;
          end
          snoops_sent++;
        end

        // Start another snoop, and hold it until taken
        if (!(snoop.snoop_valid[c] && !snoop.snoop_ready[c])) begin
          int id;
          id = free_id(c);
          snoop.snoop_valid[c] <= 1'b0;
          if (id >= 0 && chance(snoop_percent) && traffic_on[c]) begin
            outstanding[c][id].busy = 1;
            snoop.snoop_valid[c] <= 1'b1;
            snoop.snoop_id[c]    <= core_snp_id_t'(id);
            snoop.snoop_op[c]    <= chance(50) ? CORE_SNP_INV : CORE_SNP_SHARED;
            snoop.snoop_addr[c]  <= pick_addr(c);
          end
        end

        snoop.response_ready[c] <= chance(engine_ready_percent);
      end
    end
  end

  function automatic int busy_count();
    int count = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int i = 0; i < ENGINE_IDS; i++) begin
        count += int'(outstanding[c][i].busy);
      end
    end
    return count;
  endfunction

endmodule
