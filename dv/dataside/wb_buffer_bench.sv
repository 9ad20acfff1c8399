// Writeback buffer bench for one cache size

module wb_buffer_bench
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter string NAME = "full",
    parameter int    SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int ENTRIES = cfg_wb_entries(SIZE);
  localparam int PORT_ENTRIES = FULL_WB_ENTRIES;

  logic     rst;
  node_id_t node_id;
  logic     ring_enable;

  // The strap changes only at the start of a cycle
  logic     ring_request;

  sp_wb_if bank_wb[BANKS] ();
  sp_msg_if wb_out ();

  sp_wb_buffer #(
      .SIZE(SIZE)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .node_id     (node_id),
      .ring_enable (ring_enable),
      .ram_shutdown(rst),
      .bank_wb     (bank_wb),
      .wb_out      (wb_out)
  );

  // Bank-side stimulus and sampled outputs, as flat arrays
  logic       [BANKS-1:0] push_valid;
  line_addr_t             push_addr         [BANKS];
  line_data_t             push_data         [BANKS];
  poison_t                push_poison       [BANKS];
  logic       [BANKS-1:0] take_request;
  logic       [BANKS-1:0] take_allow;
  logic       [BANKS-1:0] take_valid;
  line_addr_t             take_addr         [BANKS];
  logic       [BANKS-1:0] push_ready;
  logic       [BANKS-1:0] take_hit;
  line_data_t             take_data         [BANKS];
  poison_t                take_poison       [BANKS];
  logic       [BANKS-1:0] done_valid;
  line_addr_t             done_addr         [BANKS];
  line_addr_t             entry_addr_sample [BANKS] [PORT_ENTRIES];
  logic                   entry_valid_sample[BANKS] [PORT_ENTRIES];
  logic       [BANKS-1:0] reserve_valid;
  logic       [BANKS-1:0] release_valid;
  logic       [BANKS-1:0] reserve_allow;

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign bank_wb[b].push_valid    = push_valid[b];
    assign bank_wb[b].push_addr     = push_addr[b];
    assign bank_wb[b].push_data     = push_data[b];
    assign bank_wb[b].push_poison   = push_poison[b];
    assign bank_wb[b].take_request  = take_request[b];
    assign bank_wb[b].take_valid    = take_valid[b];
    assign bank_wb[b].take_addr     = take_addr[b];
    assign bank_wb[b].reserve_valid = reserve_valid[b];
    assign bank_wb[b].release_valid = release_valid[b];
    assign reserve_allow[b]         = bank_wb[b].reserve_allow;
    assign push_ready[b]            = bank_wb[b].push_ready;
    assign take_allow[b]            = bank_wb[b].take_allow;
    assign take_hit[b]              = bank_wb[b].take_hit;
    assign take_data[b]             = bank_wb[b].take_data;
    assign take_poison[b]           = bank_wb[b].take_poison;
    assign done_valid[b]            = bank_wb[b].done_valid;
    assign done_addr[b]             = bank_wb[b].done_addr;

    for (genvar e = 0; e < PORT_ENTRIES; e++) begin : gen_entry
      assign entry_addr_sample[b][e]  = bank_wb[b].entry_addr[e];
      assign entry_valid_sample[b][e] = bank_wb[b].entry_valid[e];
    end
  end

  // Reference buffer, oldest first
  typedef struct {
    line_addr_t addr;
    line_data_t data;
    poison_t    poison;
    int         bank;
  } entry_t;

  entry_t                 model            [          $];
  int                     cycle;
  int                     pushes;
  int                     sends;
  int                     take_hits;
  int                     take_misses;
  int                     races;
  int                     holds;
  int                     full_cycles;

  // Pushes accepted at the coming edge, withdrawn after it
  logic       [BANKS-1:0] push_taken;

  // The RAM output holds the oldest line, so the next cycle may offer it
  bit                     loaded;

  // Take port: banks that asked and were allowed last cycle, and the line that a hit reads
  logic       [BANKS-1:0] asked;
  logic       [BANKS-1:0] allowed;
  int                     read_bank;
  entry_t                 read_entry;

  // Takes act one cycle after the bank makes them, and frees wake the banks one cycle later
  logic       [BANKS-1:0] held_take_valid;
  line_addr_t             held_take_addr   [      BANKS];
  logic       [BANKS-1:0] due_done_valid;
  line_addr_t             due_done_addr    [      BANKS];
  int                     refusals;

  // Lines in the buffer or waiting to enter it
  bit                     busy_lines       [line_addr_t];

  // Reservations held by each bank, and how many were taken and given back
  int                     held             [      BANKS];
  int                     reserves;
  int                     releases;
  int                     reserve_refusals;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  %s: cycle %0d: %s", NAME, cycle, message);
    end
  endtask

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  // A line of bank b, from a small space so that lines come back
  function automatic line_addr_t bank_line(int bank);
    line_addr_t addr;
    addr = line_addr_t'($urandom_range(255)) << 3;
    addr[13:12] = 2'($urandom);
    if (SIZE == SIZE_FULL) begin
      addr[2:0] = 3'(bank);
    end else begin
      addr[0] = 1'(bank);
    end
    return addr;
  endfunction

  function automatic int model_find(line_addr_t addr);
    foreach (model[i]) begin
      if (model[i].addr == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int reserved_total();
    int total;
    total = 0;
    for (int b = 0; b < BANKS; b++) begin
      total += held[b];
    end
    return total;
  endfunction

  // Ask for reservations, mostly where allowed, and give some back unused
  task automatic new_reservations(int percent);
    for (int b = 0; b < BANKS; b++) begin
      reserve_valid[b] = ($urandom_range(99) < percent) &&
          (reserve_allow[b] || ($urandom_range(3) == 0));
      release_valid[b] = (held[b] > (push_valid[b] ? 1 : 0)) && ($urandom_range(99) < percent / 4);
    end
  endtask

  // Give each idle bank that holds a reservation a new dirty victim
  task automatic new_pushes(int percent);
    for (int b = 0; b < BANKS; b++) begin
      if (!push_valid[b] && (held[b] > 0) && $urandom_range(99) < percent) begin
        line_addr_t addr;
        do begin
          addr = bank_line(b);
        end while (busy_lines.exists(
            addr
        ));
        busy_lines[addr] = 1'b1;
        push_valid[b] = 1'b1;
        push_addr[b] = addr;
        push_data[b] = random_line();
        push_poison[b] = poison_t'($urandom_range(7) == 0 ? $urandom_range(1, 3) : 0);
      end
    end
  endtask

  // Snoop takes where allowed: held lines, the oldest line, or lines not held
  task automatic new_takes(int percent);
    for (int b = 0; b < BANKS; b++) begin
      take_request[b] = $urandom_range(99) < percent;
      take_valid[b]   = 1'b0;
      if (allowed[b] && $urandom_range(99) < 75) begin
        int choice;
        choice = $urandom_range(3);
        take_valid[b] = 1'b1;
        take_addr[b] = bank_line(b);
        if (choice == 0 && model.size() != 0 && model[0].bank == b) begin
          take_addr[b] = model[0].addr;
        end else if (choice != 3) begin
          foreach (model[i]) begin
            if (model[i].bank == b && $urandom_range(1) == 0) begin
              take_addr[b] = model[i].addr;
            end
          end
        end
      end
    end
  endtask

  // Check one cycle against the reference and advance it
  task automatic check_cycle(logic ready);
    logic                 expect_valid;
    logic                 hold;
    logic                 send;
    logic     [BANKS-1:0] expect_hit;
    int                   hit_index    [BANKS];
    int                   accepted;
    int                   free_count;
    entry_t               oldest;
    node_id_t             home;
    msg_hdr_t             expect_hdr;

    // Outputs stay quiet in reset
    if (rst) begin
      if (wb_out.valid || push_ready != '0 || take_hit != '0 || done_valid != '0 ||
          reserve_allow != '0 || take_allow != '0) begin
        fail("buffer active in reset");
      end
      held_take_valid = '0;
      due_done_valid  = '0;
      return;
    end

    // Entries seen by every bank
    for (int b = 0; b < BANKS; b++) begin
      int held;
      held = 0;
      for (int e = 0; e < PORT_ENTRIES; e++) begin
        if (entry_valid_sample[b][e]) begin
          held++;
          if (e >= ENTRIES) begin
            fail($sformatf("entry %0d valid beyond the buffer size", e));
          end else if (model_find(entry_addr_sample[b][e]) < 0) begin
            fail($sformatf("bank %0d sees entry %h that is not held", b, entry_addr_sample[b][e]));
          end
        end
      end
      if (held != model.size()) begin
        fail($sformatf("bank %0d sees %0d entries, expected %0d", b, held, model.size()));
      end
    end

    // A hit last cycle reads its line now
    if (read_bank >= 0 && (take_data[read_bank] != read_entry.data ||
                           take_poison[read_bank] != read_entry.poison)) begin
      fail($sformatf("bank %0d take of %h returned wrong data", read_bank, read_entry.addr));
    end

    // One bank that asked last cycle may take next cycle
    if ($countones(take_allow) != ((asked != '0) ? 1 : 0) || (take_allow & ~asked) != '0) begin
      fail($sformatf("take allowed to %b after requests %b", take_allow, asked));
    end
    refusals += $countones(asked) - $countones(take_allow);

    // The loaded oldest entry goes out unless its bank takes any entry now
    hold = 1'b0;
    if (model.size() != 0) begin
      oldest = model[0];
      for (int i = 0; i < model.size(); i++) begin
        if (held_take_valid[oldest.bank] && held_take_addr[oldest.bank] == model[i].addr &&
            model[i].bank == oldest.bank) begin
          hold = 1'b1;
        end
      end
    end
    expect_valid = loaded && model.size() != 0 && !hold;
    if (hold) begin
      holds++;
    end
    if (wb_out.valid != expect_valid) begin
      fail($sformatf("WB valid %b, expected %b", wb_out.valid, expect_valid));
    end
    send = expect_valid && ready;
    if (expect_valid) begin
      home = ring_enable ? oldest.addr[HOME_LSB+:NODE_BITS] : node_id;
      expect_hdr = '0;
      expect_hdr.msg_type = MSG_WB;
      expect_hdr.src_node = node_id;
      expect_hdr.dst_node = home;
      expect_hdr.addr = oldest.addr;
      expect_hdr.poison = oldest.poison;
      expect_hdr.has_data = 1'b1;
      if (wb_out.hdr != expect_hdr) begin
        fail($sformatf("WB header %h, expected %h (line %h)", wb_out.hdr, expect_hdr, oldest.addr));
      end
      if (wb_out.data != oldest.data) begin
        fail($sformatf("WB data for %h wrong", oldest.addr));
      end
    end

    // Takes hit unsent entries of their own bank, and win over a send of the oldest
    for (int b = 0; b < BANKS; b++) begin
      hit_index[b]  = -1;
      expect_hit[b] = 1'b0;
      if (held_take_valid[b]) begin
        int i;
        i = model_find(held_take_addr[b]);
        if (i >= 0 && model[i].bank == b) begin
          expect_hit[b] = 1'b1;
          hit_index[b]  = i;
          if (i == 0 && loaded && ready) begin
            races++;
          end
        end
      end
      if (take_hit[b] != expect_hit[b]) begin
        fail($sformatf(
             "bank %0d take of %h: hit %b, expected %b",
             b,
             held_take_addr[b],
             take_hit[b],
             expect_hit[b]
             ));
      end else if (expect_hit[b]) begin
        take_hits++;
      end else if (held_take_valid[b]) begin
        take_misses++;
      end
    end

    // Entries freed last cycle pulse done on their bank
    for (int b = 0; b < BANKS; b++) begin
      if (done_valid[b] != due_done_valid[b] ||
          (due_done_valid[b] && done_addr[b] != due_done_addr[b])) begin
        fail($sformatf(
             "bank %0d done %b %h, expected %b %h",
             b,
             done_valid[b],
             done_addr[b],
             due_done_valid[b],
             due_done_addr[b]
             ));
      end
    end

    // Free entries beyond the reservations are offered, one bank per entry
    free_count = ENTRIES - model.size();
    begin
      int room;
      int expect_allowed;
      room = free_count - reserved_total();
      expect_allowed = (room < BANKS) ? room : BANKS;
      if (room < 0) begin
        fail($sformatf("%0d reservations with %0d free entries", reserved_total(), free_count));
      end else if ($countones(reserve_allow) != expect_allowed) begin
        fail($sformatf(
             "%0d banks allowed to reserve with %0d entries to spare",
             $countones(
                 reserve_allow
             ),
             room
             ));
      end
    end

    // One push per cycle while an entry is free
    accepted = $countones(push_ready);
    if ((push_ready & ~push_valid) != '0) begin
      fail("push ready to a bank that is not pushing");
    end
    if (accepted != ((push_valid != '0 && free_count > 0) ? 1 : 0)) begin
      fail($sformatf("%0d pushes accepted with %0d free entries", accepted, free_count));
    end
    if (free_count == 0) begin
      full_cycles++;
    end

    // Advance the reference
    for (int b = 0; b < BANKS; b++) begin
      due_done_valid[b]  = expect_hit[b] || (send && oldest.bank == b);
      due_done_addr[b]   = expect_hit[b] ? held_take_addr[b] : oldest.addr;
      held_take_valid[b] = take_valid[b];
      if (take_valid[b]) begin
        held_take_addr[b] = take_addr[b];
      end
    end
    read_bank = -1;
    for (int b = 0; b < BANKS; b++) begin
      if (expect_hit[b]) begin
        read_bank  = b;
        read_entry = model[hit_index[b]];
      end
    end
    loaded  = (read_bank < 0) && (loaded ? !send : model.size() != 0);
    asked   = take_request;
    allowed = take_allow;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (expect_hit[b]) begin
        busy_lines.delete(model[hit_index[b]].addr);
        model[hit_index[b]].bank = -1;
      end
    end
    if (send) begin
      sends++;
      busy_lines.delete(model[0].addr);
      model[0].bank = -1;
    end
    for (int i = model.size() - 1; i >= 0; i--) begin
      if (model[i].bank < 0) begin
        model.delete(i);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (release_valid[b]) begin
        held[b]--;
        releases++;
      end
      if (reserve_valid[b] && reserve_allow[b]) begin
        held[b]++;
        reserves++;
      end else if (reserve_valid[b]) begin
        reserve_refusals++;
      end
      if (push_valid[b] && push_ready[b]) begin
        entry_t entry;
        held[b]--;
        entry.addr   = push_addr[b];
        entry.data   = push_data[b];
        entry.poison = push_poison[b];
        entry.bank   = b;
        model.push_back(entry);
        push_taken[b] = 1'b1;
        pushes++;
      end
    end
  endtask

  // One cycle: drive, let the outputs settle, check and advance
  task automatic run_cycle(int push_percent, int take_percent, int ready_percent);
    logic ready;
    @(negedge clk);
    cycle++;
    rst = 1'b0;
    ring_enable = ring_request;
    push_valid &= ~push_taken;
    push_taken = '0;
    ready = $urandom_range(99) < ready_percent;
    new_pushes(push_percent);
    new_takes(take_percent);
    wb_out.ready = ready;
    #1;
    new_reservations(push_percent);
    #1;
    check_cycle(ready);
  endtask

  // Reset in mid-traffic loses every entry and every waiting push
  task automatic reset_cycles(int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      cycle++;
      rst = 1'b1;
      push_valid &= ~push_taken;
      push_taken = '0;
      take_valid = '0;
      take_request = '0;
      reserve_valid = '0;
      release_valid = '0;
      wb_out.ready = 1'b1;
      #1;
      check_cycle(1'b1);
    end
    model.delete();
    busy_lines.delete();
    loaded    = 1'b0;
    asked     = '0;
    allowed   = '0;
    read_bank = -1;
    for (int b = 0; b < BANKS; b++) begin
      held[b] = 0;
    end
    push_valid = '0;
    push_taken = '0;
  endtask

  initial begin
    process::self().srandom(SEED);
    done = 1'b0;
    errors = 0;
    cycle = 0;
    pushes = 0;
    sends = 0;
    take_hits = 0;
    take_misses = 0;
    races = 0;
    holds = 0;
    full_cycles = 0;
    held_take_valid = '0;
    due_done_valid = '0;
    rst = 1'b1;
    node_id = node_id_t'($urandom);
    ring_enable = 1'b1;
    ring_request = 1'b1;
    push_valid = '0;
    push_taken = '0;
    take_valid = '0;
    take_request = '0;
    reserve_valid = '0;
    release_valid = '0;
    loaded = 1'b0;
    asked = '0;
    allowed = '0;
    read_bank = -1;
    refusals = 0;
    reserves = 0;
    releases = 0;
    reserve_refusals = 0;
    for (int b = 0; b < BANKS; b++) begin
      held[b]        = 0;
      push_addr[b]   = '0;
      push_data[b]   = '0;
      push_poison[b] = '0;
      take_addr[b]   = '0;
    end
    wb_out.ready = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    $display("  %s: random stalls", NAME);
    repeat (3000) run_cycle(30, 20, 50);

    $display("  %s: no draining until full", NAME);
    repeat (300) run_cycle(60, 10, 0);

    $display("  %s: full-rate drain", NAME);
    repeat (300) run_cycle(20, 10, 100);

    $display("  %s: takes racing sends", NAME);
    repeat (2000) run_cycle(40, 60, 80);

    $display("  %s: reset in traffic", NAME);
    repeat (200) run_cycle(50, 20, 30);
    reset_cycles(3);
    run_cycle(100, 0, 30);
    repeat (500) run_cycle(50, 20, 30);

    $display("  %s: standalone build", NAME);
    repeat (100) run_cycle(0, 0, 100);
    ring_request = 1'b0;
    repeat (1000) run_cycle(30, 20, 50);

    // Drain what is left
    repeat (200) run_cycle(0, 0, 100);
    if (model.size() != 0) begin
      fail($sformatf("%0d entries never sent", model.size()));
    end

    $display(
        "  %s: %0d pushes, %0d sends, %0d take hits, %0d misses, %0d races, %0d holds, %0d full cycles",
        NAME, pushes, sends, take_hits, take_misses, races, holds, full_cycles);
    $display("  %s: %0d reservations, %0d given back, %0d refused, %0d take requests refused",
             NAME, reserves, releases, reserve_refusals, refusals);
    if (races == 0 || holds == 0 || full_cycles == 0 || releases == 0 || refusals == 0 ||
        reserve_refusals == 0) begin
      fail({
           "a race, a hold, a full buffer, a released reservation, a refused reservation or a ",
           "refused take was never reached"
           });
    end
    done = 1'b1;
  end

endmodule
