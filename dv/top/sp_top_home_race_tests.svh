// Home agent race tests

localparam int HOME_RACE_WATCH = 600;
localparam int HOME_RACE_WB_WAIT = 400;
localparam int HOME_RACE_NEAR = 4;
localparam int HOME_RACE_SET = 44;
localparam int HOME_RACE_TAG = 20000;
localparam int HOME_RACE_SETTLE = 300;
localparam int HOME_RACE_BACKLOG = 14;
localparam int HOME_RACE_HOP_BACKLOG = 14;
localparam int HOME_RACE_SA_BACKLOG = 8;
localparam int HOME_RACE_TARGETS = 8;
localparam int HOME_RACE_BACKLOG_RELEASE = 500;

// Tags handed out so far, so every line of these tests starts untouched
int home_race_tags;

// Lines of one set per node, and the lines each node took in the last filter round
line_addr_t race_sets[MAX_NODES][$];
line_addr_t race_held[MAX_NODES][$];
line_addr_t race_fresh[MAX_NODES][$];

// Lines of the sets that build a WB backlog at a home
line_addr_t race_filler[$];

class sp_top_home_race_tests extends sp_top_cover_tests;
  static function automatic line_addr_t race_line(int home, int bank, int set_free);
    home_race_tags++;
    return make_line(home, bank % banks, set_free, HOME_RACE_TAG + home_race_tags);
  endfunction

  static function automatic string delays_name(int cw[$], int ccw[$]);
    string name = "clockwise";
    foreach (cw[n]) name = {name, $sformatf(" %0d", cw[n])};
    name = {name, ", counter-clockwise"};
    foreach (ccw[n]) name = {name, $sformatf(" %0d", ccw[n])};
    return name;
  endfunction

  // Change the link delays only while every node is in reset, so no flit or credit is on a link
  // when its delay moves
  static task automatic restart_with_delays(int cw[$], int ccw[$]);
    watchdog_on = 0;
    node_rst = '1;
    tick(MAX_LINK_DELAY + 12);
    for (int n = 0; n < NODES; n++) begin
      delay_cw[n]  = cw[n%cw.size()];
      delay_ccw[n] = ccw[n%ccw.size()];
    end
    if (ring_on()) $display("[%0d] link delays: %s", cycle, delays_name(cw, ccw));
    start_complex();
    snoop_setup();
  endtask

  // Whether a home read or wrote a line since a mark in its memory log
  static function automatic bit read_since(int home, line_addr_t line, int mark);
    for (int i = mark; i < mem_read_log[home].size(); i++)
    if (mem_read_log[home][i] == line) return 1;
    return 0;
  endfunction

  static function automatic bit written_since(int home, line_addr_t line, int mark);
    for (int i = mark; i < mem_write_log[home].size(); i++)
    if (mem_write_log[home][i] == line) return 1;
    return 0;
  endfunction

  // Lines taken unique and stored by a node's cores, written back into the array unless in_core
  static task automatic make_dirty(int node, line_addr_t lines[$], int cores, bit in_core);
    foreach (lines[k]) begin
      int core = k % cores;
      issue(node, core, CMD_RD_UNIQUE, lines[k]);
      issue(node, core, CMD_STORE, lines[k]);
      if (!in_core) issue(node, core, CMD_WB_DIRTY, lines[k]);
    end
    wait_idle();
  endtask

  // Read every line once through an I/O port, which takes any dirty copy to memory, then compare
  // memory with the newest value that the reference model holds
  static task automatic check_memory(int io_node, line_addr_t lines[$]);
    int wrong = 0;
    bit seen[line_addr_t];
    foreach (lines[k]) begin
      if (seen.exists(lines[k])) continue;
      seen[lines[k]] = 1;
      io_issue(io_node, IO_READ, k % 4, lines[k], '0);
    end
    wait_idle();
    foreach (seen[line]) begin
      if (sp_top_tb_pkg::memory_line(line) != ref_model.value(line)) begin
        wrong++;
        ref_model.fail(line, $sformatf(
                       "memory of node %0d holds %s after an I/O read, expected %s",
                       home_node(
                           line
                       ),
                       ref_model.version_name(
                           line, sp_top_tb_pkg::memory_line(line)
                       ),
                       ref_model.version_name(
                           line, ref_model.value(line)
                       )
                       ));
      end
    end
    $display("[%0d] memory of %0d lines checked after I/O reads from node %0d, %0d wrong", cycle,
             seen.size(), io_node, wrong);
  endtask

  // Sort a gap between two arrivals at a home, in cycles, into a few named bands
  static function automatic string gap_band(longint gap);
    if (gap <= 2) return "1 to 2 cycles";
    if (gap <= 5) return "3 to 5 cycles";
    if (gap <= 10) return "6 to 10 cycles";
    return "more than 10 cycles";
  endfunction

  // Fill the home's writeback slots and the memory port with WBs of a node while memory writes
  // are held, from misses into a set of dirty lines in bank 0. Later WBs of that node to the home
  // then wait on the response path, where a request for their line can pass them. A node two hops
  // away also fills the response slots of the home's input link, so that its later WBs wait
  // before that link. The standalone build pushes fewer, because there every miss waits for its
  // writeback count, and a miss whose count the home has not received never takes its Data or
  // sends its victim's WB. Its trial misses then find the slots and the memory port still taking
  // WBs, and the WBs of their last victims wait.
  static task automatic push_backlog(int node, int home, int set_free);
    int count = ring_on() ? HOME_RACE_BACKLOG : HOME_RACE_SA_BACKLOG;
    line_addr_t lines[$];
    if (ring_on() && hops(node, home) == 2) count += HOME_RACE_HOP_BACKLOG;
    for (int k = 0; k < WAYS; k++) lines.push_back(race_line(home, 0, set_free));
    make_dirty(node, lines, NUM_CORES - 2, 0);
    foreach (lines[k]) race_filler.push_back(lines[k]);
    mem_write_hold[home] = 1;
    for (int k = 0; k < count; k++) begin
      line_addr_t fresh = race_line(home, 0, set_free);
      int core = k % 4;
      race_filler.push_back(fresh);
      issue(node, core, CMD_RD_UNIQUE, fresh);
      issue(node, core, CMD_STORE, fresh);
      issue(node, core, CMD_WB_DIRTY, fresh);
    end
    tick(HOME_RACE_SETTLE);
    progress_cycle = cycle;
    $display("[%0d] node %0d: %0d victims pushed towards home %0d with its memory writes held",
             cycle, node, count, home);
  endtask

  // ---------------------------------------------------------------------
  // A node evicts dirty lines and reads each victim again (design review R4)

  // Fresh misses into a set full of dirty lines push out victims. The spare cores read every
  // victim again a fixed delay after its WB leaves the node, or, with no ring view, read every
  // line that the set held. Memory writes at the home are held until release_after (never when it
  // is negative), so WBs queue in front of the home while the rereads go by.
  static task automatic reread_trial(int node, int home, int set_free, int delay, int release_after,
                                     bit in_core, ref line_addr_t used[$]);
    line_addr_t fresh[$];
    line_addr_t reread[$];
    longint unsigned due[$];
    bit taken[line_addr_t];
    bit sorted[line_addr_t];
    longint unsigned start = cycle;
    int scan = ring_log.size();
    int read_mark = mem_read_log[home].size();
    int write_mark = mem_write_log[home].size();
    bit watch_ring = ring_on() && node != home;
    int spare = NUM_CORES - 2;
    int issued = 0;
    int watch = HOME_RACE_WATCH;
    int merged = 0;
    int from_memory = 0;
    if (release_after + 400 > watch) watch = release_after + 400;

    // Take the lines that the set held before this trial as the candidates to read back
    if (!watch_ring) begin
      for (int k = (used.size() > WAYS) ? used.size() - WAYS : 0; k < used.size(); k++) begin
        reread.push_back(used[k]);
        due.push_back(start + longint'(delay) + longint'(2 * reread.size()));
      end
    end

    // Push out a whole set while writes are held, so more WBs queue than the home's writeback
    // slots and the memory port take
    for (int k = 0; k < (release_after >= 0 ? WAYS : WAYS / 2); k++)
      fresh.push_back(race_line(home, 1, set_free));
    if (release_after >= 0) mem_write_hold[home] = 1;
    foreach (fresh[k]) begin
      int core = k % spare;
      issue(node, core, CMD_RD_UNIQUE, fresh[k]);
      issue(node, core, CMD_STORE, fresh[k]);
      if (!in_core) issue(node, core, CMD_WB_DIRTY, fresh[k]);
    end

    for (int t = 0; t < watch; t++) begin
      if (t > 100 && !mem_write_hold[home] && issued == reread.size() && !work_pending()) break;
      if (mem_write_hold[home] && cycle >= start + longint'(release_after)) begin
        mem_write_hold[home] = 0;
        progress_cycle = cycle;
      end

      // Queue a reread for every WB that leaves the node
      if (watch_ring) begin
        for (; scan < ring_log.size(); scan++) begin
          ring_event_t seen = ring_log[scan];
          if (seen.at_input || seen.node != node || seen.header.msg_type != MSG_WB) continue;
          if (taken.exists(seen.header.addr)) continue;
          taken[seen.header.addr] = 1;
          reread.push_back(seen.header.addr);
          due.push_back(seen.cycle + longint'(delay));
        end
      end

      // Send the rereads that are due
      while (issued < reread.size() && cycle >= due[issued]) begin
        issue(node, spare + issued % 2, CMD_READ, reread[issued]);
        issued++;
      end
      tick();
    end
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    for (; issued < reread.size(); issued++)
      issue(node, spare + issued % 2, CMD_READ, reread[issued]);
    wait_idle();

    // Sort the rereads of victims by what the home did with them. Without the ring view a victim
    // is a line written to memory, and a read that found it still in the cache also reads nothing.
    foreach (reread[k]) begin
      line_addr_t line = reread[k];
      if (sorted.exists(line)) continue;
      sorted[line] = 1;
      if (!written_since(home, line, write_mark) && !taken.exists(line)) continue;
      if (read_since(home, line, read_mark)) begin
        from_memory++;
        hit("R4 reread served from memory after its WB");
      end else if (watch_ring) begin
        merged++;
        hit("R4 reread served with its own merged WB");
      end else begin
        merged++;
        hit("R4 victim read again with no memory read");
      end
      if (watch_ring) begin
        int request = find_event(line, MSG_RD_SHARED, home, 1, start);
        int writeback = find_event(line, MSG_WB, home, 1, start);
        if (find_event(line, MSG_RETRY, node, 1, start) >= 0)
          hit("R4 reread retried while its line was busy");
        if (request >= 0 && writeback >= 0) begin
          longint gap = longint'(ring_log[request].cycle) - longint'(ring_log[writeback].cycle);
          if (gap < 0) hit("R4 reread reached the home link ahead of its WB");
          else if (gap <= longint'(HOME_RACE_NEAR))
            hit("R4 reread reached the home link right behind its WB");
          else hit("R4 reread reached the home link well behind its WB");
        end
      end
    end
    foreach (fresh[k]) used.push_back(fresh[k]);
    foreach (reread[k]) if (taken.exists(reread[k])) used.push_back(reread[k]);
    $display(
        "[%0d] node %0d home %0d, reread %0d cycles after the WB, release at %0d: %0d victims read again, %0d merged, %0d from memory",
        cycle, node, home, delay, release_after, merged + from_memory, merged, from_memory);
  endtask

  // Victims of fresh misses leave behind a backlog of WBs at the home. The cores hold the set's
  // lines dirty, so each victim shows as a back-invalidation at its core, and a spare core reads
  // it again at once. The node sends that read right after the WB, which then waits on the
  // response path while the read reaches the home.
  static task automatic reread_backlog_trial(int node, int home, int backlog_set, int set_free,
                                             ref line_addr_t used[$]);
    line_addr_t lines[$];
    line_addr_t victims[$];
    longint unsigned start;
    int read_mark;
    int write_mark;
    int merged = 0;
    int from_memory = 0;
    for (int k = 0; k < WAYS; k++) lines.push_back(race_line(home, 1, set_free));
    make_dirty(node, lines, NUM_CORES - 2, 1);
    foreach (lines[k]) used.push_back(lines[k]);

    push_backlog(node, home, backlog_set);
    start = cycle;
    read_mark = mem_read_log[home].size();
    write_mark = mem_write_log[home].size();
    for (int k = 0; k < HOME_RACE_TARGETS; k++) begin
      line_addr_t fresh = race_line(home, 1, set_free);
      used.push_back(fresh);
      issue(node, k % NUM_CORES, CMD_RD_UNIQUE, fresh);
      issue(node, k % NUM_CORES, CMD_STORE, fresh);
      issue(node, k % NUM_CORES, CMD_WB_DIRTY, fresh);
    end

    // Read every victim again as soon as its core gives it up. A core waits for each fill before
    // its next command, and a merged read is filled only after the release, so every read goes
    // from a core of its own while there are cores left.
    while (cycle < start + longint'(HOME_RACE_BACKLOG_RELEASE)) begin
      line_addr_t found[$];
      invalidated_since(node, lines, start, found);
      for (int k = victims.size(); k < found.size(); k++) begin
        victims.push_back(found[k]);
        issue(node, k % NUM_CORES, CMD_READ, found[k]);
      end
      tick();
    end
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    wait_idle();

    // A dirty victim is written to memory, by a writeback slot or by the read it merged into
    foreach (victims[k]) begin
      if (!written_since(home, victims[k], write_mark))
        tb_error($sformatf("line %h: dirty victim of node %0d never written to memory at home %0d",
                           victims[k], node, home));
      else if (read_since(home, victims[k], read_mark)) begin
        from_memory++;
        hit("R4 reread served from memory after its WB");
      end else begin
        merged++;
        hit(ring_on() ? "R4 reread served with its own merged WB" :
                        "R4 victim read again with no memory read");
      end
    end
    $display("[%0d] node %0d home %0d, %0d victims read again behind a backlog: %0d merged, %0d from memory",
             cycle, node, home, victims.size(), merged, from_memory);
  endtask


  static task automatic test_home_race_wb_reread();
    int fast[$] = '{1};
    int mixed_cw[$] = '{12, 1, 12, 1};
    int mixed_ccw[$] = '{1, 12, 1, 12};
    int delays[$] = '{0, 1, 2, 4, 0, 1, 3, 0};
    int releases[$] = '{-1, -1, -1, -1, 40, 90, 160, 300};
    int requesters[$];
    int homes[$];
    if (ring_on()) begin
      requesters = '{0, 3, 2};
      homes = '{2, 2, 2};
    end else begin
      requesters = '{0, 0};
      homes = '{0, 0};
    end
    for (int config_index = 0; config_index < (ring_on() ? 2 : 1); config_index++) begin
      line_addr_t checked[$];
      if (config_index == 0) restart_with_delays(fast, fast);
      else restart_with_delays(mixed_cw, mixed_ccw);
      race_filler.delete();
      foreach (requesters[p]) begin
        line_addr_t used[$];
        int set_free = HOME_RACE_SET + p;
        reread_backlog_trial(requesters[p], homes[p], HOME_RACE_SET - 4 + p,
                             HOME_RACE_SET + 4 + p, used);
        foreach (used[k]) checked.push_back(used[k]);
        used.delete();
        for (int k = 0; k < WAYS; k++) used.push_back(race_line(homes[p], 1, set_free));
        make_dirty(requesters[p], used, NUM_CORES - 2, bit'(p % 2));
        foreach (delays[t])
        reread_trial(requesters[p], homes[p], set_free, delays[t], releases[t], bit'((p + t) % 2),
                     used);
        foreach (used[k]) checked.push_back(used[k]);
      end
      foreach (race_filler[k]) checked.push_back(race_filler[k]);
      check_memory(ring_on() ? 1 : 0, checked);
    end
    report_rows();
    if (ring_on())
      require_rows('{"R4 reread served with its own merged WB",
                   "R4 reread served from memory after its WB"});
    else
      require_rows('{"R4 victim read again with no memory read",
                   "R4 reread served from memory after its WB"});
  endtask

  // ---------------------------------------------------------------------
  // A WB of the owner meets a transaction that snoops it (rule 5)

  // The owner misses into a set full of dirty lines, and the requester reads or takes the victim a
  // fixed delay after the victim's WB leaves the owner. The owner's path to the home is the long
  // one, so the request can reach the home first.
  static task automatic wb_snoop_trial(int owner, int home, int requester, int set_free, int delay,
                                       bit unique_request, ref line_addr_t used[$]);
    line_addr_t fresh = race_line(home, 1, set_free);
    longint unsigned start = cycle;
    int read_mark = mem_read_log[home].size();
    int core = delay % NUM_CORES;
    msg_type_e kind = unique_request ? MSG_RD_UNIQUE : MSG_RD_SHARED;
    line_addr_t victim;
    int left = -1;

    used.push_back(fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_RD_UNIQUE, fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_STORE, fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_WB_DIRTY, fresh);
    for (int t = 0; t < HOME_RACE_WB_WAIT && left < 0; t++) begin
      tick();
      for (int i = first_at(start); i < ring_log.size(); i++) begin
        if (!ring_log[i].at_input && ring_log[i].node == owner &&
            ring_log[i].header.msg_type == MSG_WB) begin
          left = i;
          break;
        end
      end
    end
    if (left < 0) begin
      wait_idle();
      hit("owner miss sent no WB");
      return;
    end
    victim = ring_log[left].header.addr;
    while (cycle < ring_log[left].cycle + longint'(delay)) tick();
    if (unique_request) begin
      issue(requester, core, CMD_RD_UNIQUE, victim);
      issue(requester, core, CMD_STORE, victim);
    end else begin
      issue(requester, core, CMD_READ, victim);
    end
    wait_idle();
    judge_wb_snoop(victim, owner, home, kind, start, read_mark);
    used.push_back(victim);
  endtask

  // Order of the request, the WB and the owner's snoop response at the home's links, and where
  // the data came from
  static function automatic void judge_wb_snoop(line_addr_t victim, int owner, int home,
                                                msg_type_e kind, longint unsigned start,
                                                int read_mark);
    int request = find_event(victim, kind, home, 1, start);
    int writeback = find_event(victim, MSG_WB, home, 1, start);
    int response = find_event(victim, MSG_SNP_RSP, home, 1, start);
    if (request >= 0 && writeback >= 0) begin
      longint gap = longint'(ring_log[writeback].cycle) - longint'(ring_log[request].cycle);
      if (gap > 0) begin
        hit("rule 5 request reached the home ahead of the owner's WB");
        hit($sformatf("rule 5 owner's WB %s behind the request", gap_band(gap)));
        if (response >= 0) begin
          msg_hdr_t answer = ring_log[response].header;
          if (ring_log[response].cycle < ring_log[writeback].cycle)
            tb_error($sformatf(
                     "line %h: SnpRsp of node %0d reached home %0d ahead of its earlier WB",
                     victim,
                     owner,
                     home
                     ));
          else if (answer.state == STATE_I && !answer.has_data)
            hit("rule 5 owner's RspI followed its merged WB");
        end
      end else begin
        hit("rule 5 owner's WB reached the home ahead of the request");
      end
    end
    if (!read_since(home, victim, read_mark)) hit("rule 5 request served with the owner's WB data");
    else hit("rule 5 request served from memory");
  endfunction

  // The owner's victims leave behind a backlog of its WBs at the home, and the requester reads
  // or takes each one as soon as its WB leaves the owner. The request then reaches the home while
  // the WB waits on the response path.
  static task automatic wb_snoop_backlog_trial(int owner, int home, int requester, int backlog_set,
                                               int set_free, ref line_addr_t used[$]);
    line_addr_t fresh[$];
    line_addr_t victims[$];
    bit unique_request[line_addr_t];
    bit target[line_addr_t];
    longint unsigned start;
    int scan;
    int read_mark;
    int watch = HOME_RACE_WATCH;

    push_backlog(owner, home, backlog_set);
    start = cycle;
    scan = ring_log.size();
    read_mark = mem_read_log[home].size();
    foreach (used[k]) target[used[k]] = 1;
    for (int k = 0; k < HOME_RACE_TARGETS; k++) begin
      line_addr_t line = race_line(home, 1, set_free);
      fresh.push_back(line);
      issue(owner, 4 + k % 2, CMD_RD_UNIQUE, line);
      issue(owner, 4 + k % 2, CMD_STORE, line);
      issue(owner, 4 + k % 2, CMD_WB_DIRTY, line);
    end

    // Send a request for every victim whose WB leaves the owner
    for (int t = 0; t < watch && victims.size() < HOME_RACE_TARGETS; t++) begin
      for (; scan < ring_log.size(); scan++) begin
        ring_event_t seen = ring_log[scan];
        line_addr_t line = seen.header.addr;
        int core = victims.size() % NUM_CORES;
        if (seen.at_input || seen.node != owner || seen.header.msg_type != MSG_WB) continue;
        if (!target.exists(line) || unique_request.exists(line)) continue;
        unique_request[line] = bit'(victims.size() % 2);
        victims.push_back(line);
        if (unique_request[line]) begin
          issue(requester, core, CMD_RD_UNIQUE, line);
          issue(requester, core, CMD_STORE, line);
        end else begin
          issue(requester, core, CMD_READ, line);
        end
      end
      tick();
    end
    while (cycle < start + longint'(HOME_RACE_BACKLOG_RELEASE)) tick();
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    wait_idle();

    foreach (victims[k])
    judge_wb_snoop(victims[k], owner, home,
                   unique_request[victims[k]] ? MSG_RD_UNIQUE : MSG_RD_SHARED, start, read_mark);
    foreach (fresh[k]) used.push_back(fresh[k]);
    $display("[%0d] owner %0d home %0d requester %0d: %0d victims requested behind a backlog",
             cycle, owner, home, requester, victims.size());
  endtask

  // The owner is the local cache and the transactions that snoop it are I/O reads of every line
  // that its set held, a fixed delay after the miss that pushes a victim out
  static task automatic wb_snoop_io_trial(int set_free, int delay, ref line_addr_t used[$]);
    line_addr_t lines [$];
    line_addr_t fresh;
    for (int k = 0; k < WAYS; k++) lines.push_back(race_line(0, 1, set_free));
    make_dirty(0, lines, NUM_CORES - 2, bit'(delay % 2));
    fresh = race_line(0, 1, set_free);
    issue(0, 6, CMD_RD_UNIQUE, fresh);
    issue(0, 6, CMD_STORE, fresh);
    issue(0, 6, CMD_WB_DIRTY, fresh);
    tick(delay);
    foreach (lines[k]) io_issue(0, IO_READ, k % 4, lines[k], '0);
    wait_idle();
    hit("rule 5 I/O reads of a set while its victim leaves");
    foreach (lines[k]) used.push_back(lines[k]);
    used.push_back(fresh);
  endtask

  // The standalone form of the backlog trial. The cores hold a set of dirty lines, so each
  // victim shows as a back-invalidation at its core. Once the WBs have settled, an I/O read of
  // each of the newest victims snoops the cache, and it is served without a memory read either
  // from a WB that waited in the home's response input and merged, or from a writeback buffer
  // entry not yet sent. The writeback buffer checker counts the latter, so the rest merged.
  static task automatic wb_snoop_io_backlog_trial(int backlog_set, int set_free,
                                                  ref line_addr_t used[$]);
    line_addr_t lines[$];
    line_addr_t victims[$];
    line_addr_t reads[$];
    longint unsigned start;
    int read_mark;
    int takes_before;
    int from_node = 0;
    int takes;
    for (int k = 0; k < WAYS; k++) lines.push_back(race_line(0, 1, set_free));
    make_dirty(0, lines, NUM_CORES - 2, 1);
    foreach (lines[k]) used.push_back(lines[k]);

    push_backlog(0, 0, backlog_set);
    start = cycle;
    for (int k = 0; k < HOME_RACE_TARGETS; k++) begin
      line_addr_t fresh = race_line(0, 1, set_free);
      used.push_back(fresh);
      issue(0, k % NUM_CORES, CMD_RD_UNIQUE, fresh);
      issue(0, k % NUM_CORES, CMD_STORE, fresh);
      issue(0, k % NUM_CORES, CMD_WB_DIRTY, fresh);
    end
    tick(HOME_RACE_SETTLE);
    invalidated_since(0, lines, start, victims);

    // Read the newest victims, newest first, so that their reads find free home trackers
    for (int k = victims.size() - 1; k >= 0 && reads.size() < HOME_RACE_TARGETS; k--)
      reads.push_back(victims[k]);
    takes_before = int'(unsent_takes[0]);
    read_mark = mem_read_log[0].size();
    foreach (reads[k]) io_issue(0, IO_READ, k, reads[k], '0);
    tick(HOME_RACE_SETTLE);
    mem_write_hold[0] = 0;
    progress_cycle = cycle;
    wait_idle();

    foreach (reads[k]) begin
      if (read_since(0, reads[k], read_mark)) hit("rule 5 I/O read of a victim served from memory");
      else from_node++;
    end
    takes = int'(unsent_takes[0]) - takes_before;
    repeat (takes) hit("rule 5 I/O read took the data of an unsent WB");
    repeat (from_node - takes) hit("rule 5 WB merged into an I/O read that snooped its node");
    if (takes > from_node)
      tb_error($sformatf("%0d snoop takes counted for %0d victims served without a memory read",
                         takes, from_node));
    $display("[%0d] %0d victims, %0d read by I/O behind a backlog: %0d from memory, %0d from unsent WBs, %0d merged",
             cycle, victims.size(), reads.size(), reads.size() - from_node, takes, from_node - takes);
  endtask

  static task automatic test_home_race_wb_snoop();
    line_addr_t checked[$];
    if (ring_on()) begin
      int owners[$] = '{0, 1, 0};
      int long_cw[$] = '{12, 12, 1, 1};
      int one_cw[$] = '{1, 12, 1, 1};
      int even[$] = '{6};
      int fast[$] = '{1};
      for (int config_index = 0; config_index < 3; config_index++) begin
        line_addr_t used[$];
        int owner = owners[config_index];
        int set_free = HOME_RACE_SET + 4 + config_index;
        checked.delete();
        case (config_index)
          0: restart_with_delays(long_cw, fast);
          1: restart_with_delays(one_cw, fast);
          default: restart_with_delays(even, even);
        endcase
        for (int k = 0; k < WAYS; k++) used.push_back(race_line(2, 1, set_free));
        make_dirty(owner, used, NUM_CORES - 2, bit'(config_index % 2));
        race_filler.delete();
        wb_snoop_backlog_trial(owner, 2, 3, HOME_RACE_SET + config_index, set_free, used);
        for (int delay = 0; delay < 32; delay += 2)
        wb_snoop_trial(owner, 2, 3, set_free, delay, bit'((delay / 2) % 2), used);
        foreach (used[k]) checked.push_back(used[k]);
        foreach (race_filler[k]) checked.push_back(race_filler[k]);
        check_memory(1, checked);
      end
      report_rows();
      require_rows('{"rule 5 request reached the home ahead of the owner's WB",
                   "rule 5 owner's RspI followed its merged WB",
                   "rule 5 owner's WB reached the home ahead of the request",
                   "rule 5 request served with the owner's WB data"});
    end else begin
      line_addr_t used[$];
      restart_with_delays('{1}, '{1});
      for (int delay = 0; delay < 24; delay += 3)
      wb_snoop_io_trial(HOME_RACE_SET + 4 + delay / 3, delay, used);
      race_filler.delete();
      wb_snoop_io_backlog_trial(HOME_RACE_SET, HOME_RACE_SET + 1, used);
      foreach (race_filler[k]) used.push_back(race_filler[k]);
      check_memory(0, used);
      report_rows();
      require_rows('{"rule 5 I/O reads of a set while its victim leaves",
                   "rule 5 WB merged into an I/O read that snooped its node"});
    end
  endtask

  // ---------------------------------------------------------------------
  // Back-to-back WBs and snoop responses at one home, its response input held and released

  // Count response-class arrivals at a home since a cycle: WBs, snoop responses, pairs of them from
  // different nodes one cycle apart or less, and WBs that arrived before the release
  static function automatic void count_responses(int home, longint unsigned since,
                                                 longint unsigned released);
    longint unsigned last_cycle = 0;
    int last_node = -1;
    int wbs = 0;
    int answers = 0;
    int close_pairs = 0;
    int held = 0;
    for (int i = first_at(since); i < ring_log.size(); i++) begin
      msg_hdr_t header = ring_log[i].header;
      if (!ring_log[i].at_input || ring_log[i].node != home) continue;
      if (header.msg_type != MSG_WB && header.msg_type != MSG_SNP_RSP) continue;
      if (header.msg_type == MSG_WB) wbs++;
      else answers++;
      if (header.msg_type == MSG_WB && ring_log[i].cycle < released) held++;
      if (last_node >= 0 && int'(header.src_node) != last_node &&
          ring_log[i].cycle <= last_cycle + 1) begin
        close_pairs++;
        hit("responses of two nodes reached the home one cycle apart or less");
      end
      last_cycle = ring_log[i].cycle;
      last_node  = int'(header.src_node);
    end
    repeat (wbs) hit("WB reached the home");
    repeat (answers) hit("SnpRsp reached the home");
    repeat (held) hit("WB reached the home while its memory writes were held");
    $display(
        "[%0d] home %0d: %0d WBs (%0d while writes were held), %0d snoop responses, %0d close pairs",
        cycle, home, wbs, held, answers, close_pairs);
  endfunction

  static task automatic rsp_burst_round(int release_after, ref line_addr_t checked[$]);
    int home = 0;
    int writers = ring_on() ? 3 : 1;
    line_addr_t shared[$];
    longint unsigned start;
    longint unsigned released;

    // Lines held shared by every writer, or by the cores of the one node
    for (int k = 0; k < 6; k++) shared.push_back(race_line(home, k, HOME_RACE_SET + 12));
    foreach (shared[k]) checked.push_back(shared[k]);
    if (ring_on()) begin
      foreach (shared[k]) issue(1, 6, CMD_READ, shared[k]);
      wait_idle();
      foreach (shared[k]) begin
        issue(2, 6, CMD_READ, shared[k]);
        issue(3, 6, CMD_READ, shared[k]);
      end
    end else begin
      foreach (shared[k]) begin
        issue(0, 4 + k % 2, CMD_RD_UNIQUE, shared[k]);
        issue(0, 4 + k % 2, CMD_STORE, shared[k]);
      end
    end
    wait_idle();

    // Misses of every writer into its set of dirty lines, with unique requests and I/O writes to
    // the shared lines beside them
    start = cycle;
    if (release_after >= 0) mem_write_hold[home] = 1;
    for (int w = 0; w < writers; w++) begin
      int node = ring_on() ? w + 1 : 0;
      for (int k = 0; k < 4; k++) begin
        line_addr_t fresh = race_line(home, 1, HOME_RACE_SET + 8 + w);
        race_sets[w].push_back(fresh);
        checked.push_back(fresh);
        issue(node, k, CMD_RD_UNIQUE, fresh);
        issue(node, k, CMD_STORE, fresh);
        issue(node, k, CMD_WB_DIRTY, fresh);
      end
    end
    if (ring_on()) begin
      for (int k = 0; k < 4; k++) begin
        issue(0, k, CMD_RD_UNIQUE, shared[k]);
        issue(0, k, CMD_STORE, shared[k]);
      end
    end else begin
      io_issue(0, IO_READ, 3, shared[0], '0);
      io_issue(0, IO_READ, 4, shared[1], '0);
      io_issue(0, IO_READ, 5, shared[2], '0);
      io_issue(0, IO_WRITE, 6, shared[3], '1);
    end
    io_issue(0, IO_WRITE, 1, shared[4], 64'h0000_0000_ffff_ffff);
    io_issue(0, IO_WRITE, 2, shared[5], '1);

    released = start + longint'(release_after);
    while (mem_write_hold[home]) begin
      if (cycle >= released) begin
        mem_write_hold[home] = 0;
        progress_cycle = cycle;
      end
      tick();
    end
    if (release_after < 0) released = start;
    wait_idle();
    if (ring_on()) count_responses(home, start, released);
    else hit("WBs and snoop responses of one node with the response input held");
    $display("[%0d] round with release at %0d done", cycle, release_after);
  endtask

  static task automatic test_home_race_rsp_burst();
    line_addr_t checked[$];
    int releases[$] = '{-1, 0, 40, 120, 300, 600};
    int writers = ring_on() ? 3 : 1;
    restart_with_delays('{1, 3, 5, 2}, '{2, 1, 4, 6});
    for (int w = 0; w < writers; w++) begin
      race_sets[w].delete();
      for (int k = 0; k < WAYS; k++) race_sets[w].push_back(race_line(0, 1, HOME_RACE_SET + 8 + w));
      make_dirty(ring_on() ? w + 1 : 0, race_sets[w], NUM_CORES - 2, bit'(w % 2));
      for (int k = 0; k < race_sets[w].size(); k++) checked.push_back(race_sets[w][k]);
    end
    foreach (releases[r]) rsp_burst_round(releases[r], checked);

    // Read everything back on two nodes, then check memory
    foreach (checked[k]) begin
      issue(ring_on() ? 1 : 0, 6, CMD_READ, checked[k]);
      issue(ring_on() ? 2 : 0, 7, CMD_READ, checked[k]);
    end
    wait_idle();
    check_memory(ring_on() ? 3 : 0, checked);
    report_rows();
    if (ring_on())
      require_rows('{"responses of two nodes reached the home one cycle apart or less",
                   "WB reached the home while its memory writes were held"});
    else require_rows('{"WBs and snoop responses of one node with the response input held"});
  endtask

  // ---------------------------------------------------------------------
  // I/O partial writes merged with an owner's dirty data

  static task automatic io_merge_case(string mask_name, byte_mask_t mask, bit in_core,
                                      bit followers, int trial, ref line_addr_t checked[$]);
    int home = ring_on() ? 1 : 0;
    int owner = ring_on() ? 2 : 0;
    int writer = ring_on() ? 3 : 0;
    int reader = 0;
    int owner_core = 1 + trial % 3;
    line_addr_t line = race_line(home, trial, HOME_RACE_SET + 13);
    longint unsigned start;
    int request;
    int response;
    checked.push_back(line);

    issue(owner, owner_core, CMD_RD_UNIQUE, line);
    issue(owner, owner_core, CMD_STORE, line);
    issue(owner, owner_core, CMD_STORE, line);
    if (!in_core) issue(owner, owner_core, CMD_WB_DIRTY, line);
    wait_idle();

    // Partial write, then a full write and reads right behind it from other IDs
    start = cycle;
    io_issue(writer, IO_WRITE, 1, line, mask);
    if (followers) begin
      io_issue(writer, IO_WRITE, 2, line, '1);
      io_issue(writer, IO_READ, 3, line, '0);
      if (ring_on()) io_issue(reader, IO_READ, 4, line, '0);
    end
    wait_idle();

    // Bytes seen by core reads on two nodes, or two cores of the one node
    issue(reader, 5, CMD_READ, line);
    issue(ring_on() ? writer : 0, 6, CMD_READ, line);
    wait_idle();

    if (ring_on()) begin
      request  = find_event(line, MSG_WR_PTL, home, 1, start);
      response = find_event(line, MSG_SNP_RSP, home, 1, start);
      if (request >= 0 && response >= 0 && ring_log[response].header.has_data)
        hit($sformatf("WrPtl merged with the owner's dirty data, mask %s", mask_name));
      else if (mask != '0 && mask != '1)
        hit($sformatf("WrPtl without the owner's data at the home link, mask %s", mask_name));
    end else if (mask != '0 && mask != '1) begin
      hit($sformatf("WrPtl on a line the cache holds dirty, mask %s", mask_name));
    end
    if (mask == '1) hit("WrFull over the owner's dirty data");
    if (mask == '0) hit("write with no byte strobed");
    $display("[%0d] line %h: mask %s, owner dirty in %s, %s", cycle, line, mask_name, pick(
             in_core, "a core", "the array"), pick(
             followers, "WrFull and RdOnce behind it", "alone"));
  endtask

  // A partial write of a victim from the I/O port of a node close to the home, a fixed delay after
  // the victim's WB leaves its owner on the long path, so the WB can merge into the write
  static task automatic io_wb_merge_trial(string mask_name, byte_mask_t mask, int delay,
                                          ref line_addr_t checked[$]);
    int home = 1;
    int owner = 3;
    int writer = 0;
    line_addr_t fresh = race_line(home, 1, HOME_RACE_SET + 15);
    longint unsigned start = cycle;
    line_addr_t victim;
    int left = -1;
    int request;
    int writeback;
    checked.push_back(fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_RD_UNIQUE, fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_STORE, fresh);
    issue(owner, delay % (NUM_CORES - 2), CMD_WB_DIRTY, fresh);
    for (int t = 0; t < HOME_RACE_WB_WAIT && left < 0; t++) begin
      tick();
      for (int i = first_at(start); i < ring_log.size(); i++) begin
        if (!ring_log[i].at_input && ring_log[i].node == owner &&
            ring_log[i].header.msg_type == MSG_WB) begin
          left = i;
          break;
        end
      end
    end
    if (left < 0) begin
      wait_idle();
      hit("owner miss sent no WB");
      return;
    end
    victim = ring_log[left].header.addr;
    checked.push_back(victim);
    while (cycle < ring_log[left].cycle + longint'(delay)) tick();
    io_issue(writer, IO_WRITE, 1, victim, mask);
    wait_idle();
    issue(writer, 5, CMD_READ, victim);
    issue(2, 6, CMD_READ, victim);
    wait_idle();
    request   = find_event(victim, MSG_WR_PTL, home, 1, start);
    writeback = find_event(victim, MSG_WB, home, 1, start);
    if (request >= 0 && writeback >= 0 && ring_log[request].cycle < ring_log[writeback].cycle) begin
      hit("WrPtl merged with the owner's WB");
      hit($sformatf("WrPtl merged with the owner's WB, mask %s", mask_name));
    end else begin
      hit("owner's WB reached the home ahead of the WrPtl");
    end
  endtask

  static task automatic test_home_race_io_merge();
    string names[$] = '{
        "none",
        "one byte",
        "part",
        "low half",
        "high half",
        "all but one byte",
        "all"
    };
    byte_mask_t masks[$] = '{
        64'h0,
        64'h0000_0000_0000_0100,
        64'h00ff_0f00_3c00_00f1,
        64'h0000_0000_ffff_ffff,
        64'hffff_ffff_0000_0000,
        64'hffff_ffff_ffff_fffe,
        '1
    };
    line_addr_t checked[$];
    int trial = 0;
    restart_with_delays('{1, 3, 7, 2}, '{5, 9, 9, 2});
    foreach (masks[m]) begin
      for (int variant = 0; variant < 4; variant++) begin
        io_merge_case(names[m], masks[m], bit'(variant % 2), bit'(variant / 2), trial, checked);
        trial++;
      end
    end

    // Partial writes that meet the owner's WB instead of its snoop data
    if (ring_on()) begin
      line_addr_t dirty[$];
      for (int k = 0; k < WAYS; k++) dirty.push_back(race_line(1, 1, HOME_RACE_SET + 15));
      make_dirty(3, dirty, NUM_CORES - 2, 0);
      foreach (dirty[k]) checked.push_back(dirty[k]);
      for (int delay = 0; delay < 12; delay += 4) begin
        for (int m = 1; m < 6; m++) io_wb_merge_trial(names[m], masks[m], delay + m % 2, checked);
      end
    end
    check_memory(ring_on() ? 2 : 0, checked);
    report_rows();
    if (ring_on())
      require_rows('{"WrPtl merged with the owner's dirty data, mask part",
                   "WrPtl merged with the owner's dirty data, mask low half",
                   "WrPtl merged with the owner's dirty data, mask one byte",
                   "WrFull over the owner's dirty data", "write with no byte strobed",
                   "WrPtl merged with the owner's WB"});
    else
      require_rows('{"WrPtl on a line the cache holds dirty, mask part",
                   "WrFull over the owner's dirty data", "write with no byte strobed"});
  endtask

  // ---------------------------------------------------------------------
  // Requests of every node for lines of one filter set, mixed with WBs of those lines

  static task automatic filter_set_round(int home, int set_free, int release_after,
                                         ref line_addr_t checked[$]);
    bit requested[line_addr_t];
    longint unsigned start = cycle;
    int evictions = 0;
    int retries = 0;
    int wbs = 0;
    for (int n = 0; n < NODES; n++) race_fresh[n].delete();

    // Hold memory writes so that the WBs of the victims queue and their entries stay
    mem_write_hold[home] = 1;
    for (int n = 0; n < NODES; n++) begin
      for (int k = 0; k < 12; k++) begin
        line_addr_t line = race_line(home, 1, set_free);
        int core = k % (NUM_CORES - 2);
        race_fresh[n].push_back(line);
        checked.push_back(line);
        requested[line] = 1;
        if (k % 3 == 2) begin
          issue(n, core, CMD_READ, line);
        end else begin
          issue(n, core, CMD_RD_UNIQUE, line);
          issue(n, core, CMD_STORE, line);
          issue(n, core, CMD_WB_DIRTY, line);
        end
      end

      // Read two lines that the next node held
      for (int k = 0; k < 2 && k < race_held[(n+1)%NODES].size(); k++) begin
        line_addr_t line = race_held[(n+1)%NODES][k];
        requested[line] = 1;
        issue(n, 6 + k, CMD_READ, line);
      end
    end
    while (cycle < start + longint'(release_after)) tick();
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    wait_idle();

    // Snoops for lines that no agent asked for are filter evictions
    for (int i = first_at(start); i < ring_log.size(); i++) begin
      msg_hdr_t header = ring_log[i].header;
      if (ring_log[i].at_input && header.msg_type == MSG_SNP_INV && int'(header.src_node) == home &&
          !requested.exists(
              header.addr
          )) begin
        evictions++;
        hit("filter eviction snoop");
      end
      if (!ring_log[i].at_input && ring_log[i].node == home && header.msg_type == MSG_RETRY) begin
        retries++;
        hit("Retry from the home");
      end
      if (ring_log[i].at_input && ring_log[i].node == home && header.msg_type == MSG_WB) wbs++;
    end
    $display("[%0d] filter set round, release at %0d: %0d eviction snoops, %0d Retries, %0d WBs",
             cycle, release_after, evictions, retries, wbs);
    for (int n = 0; n < NODES; n++) race_held[n] = race_fresh[n];
  endtask

  // Snoops from the home for lines outside a list, which only a filter eviction sends
  static function automatic int eviction_snoops(int home, bit requested[line_addr_t],
                                                longint unsigned since);
    int evictions = 0;
    for (int i = first_at(since); i < ring_log.size(); i++) begin
      msg_hdr_t header = ring_log[i].header;
      if (ring_log[i].at_input && header.msg_type == MSG_SNP_INV && int'(header.src_node) == home &&
          !requested.exists(header.addr))
        evictions++;
    end
    return evictions;
  endfunction

  static task automatic cache_off_and_on(int node);
    import sp_node_regs_pkg::*;
    int waited;
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, waited);
    wait_cache_state(node, 1, 0);
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);
  endtask

  // The set starts full, with clean lines at one node. Each cache-off drops that node's clean
  // lines without a message, so their entries stay in the filter, and the node then reads as many
  // new lines of the set. The first round fills the overflow entries of the set's bank, and the
  // second needs an eviction for every new line.
  static task automatic stale_entry_rounds(int node, int home, int set_free,
                                           ref line_addr_t checked[$]);
    for (int round = 0; round < 2; round++) begin
      bit requested[line_addr_t];
      longint unsigned start;
      int evictions;
      cache_off_and_on(node);
      start = cycle;
      race_held[node].delete();
      for (int k = 0; k < WAYS; k++) begin
        line_addr_t line = race_line(home, 1, set_free);
        race_held[node].push_back(line);
        checked.push_back(line);
        requested[line] = 1;
        issue(node, k % (NUM_CORES - 2), CMD_READ, line);
      end
      wait_idle();
      evictions = eviction_snoops(home, requested, start);
      repeat (evictions) hit("filter eviction snoop");
      if (round > 0) repeat (evictions) hit("filter eviction in a set with stale entries");
      else if (evictions > 0)
        tb_error($sformatf(
                 "home %0d evicted %0d filter entries while the overflow entries had room",
                 home,
                 evictions
                 ));
      $display("[%0d] node %0d read %0d lines after %0d cache-off rounds left stale entries: %0d eviction snoops",
               cycle, node, WAYS, round + 1, evictions);
    end
  endtask

  static task automatic test_home_race_filter_set();
    int home = 1;
    int stale_node = 3;
    int set_free = HOME_RACE_SET + 14;
    line_addr_t checked[$];
    int releases[$] = '{200, 500, 900};
    if (!ring_on()) fatal("needs the four-node ring, the standalone build has no filter");
    restart_with_delays('{2, 6, 1, 11}, '{7, 1, 4, 3});
    for (int n = 0; n < NODES; n++) begin
      race_held[n].delete();
      for (int k = 0; k < WAYS; k++) race_held[n].push_back(race_line(home, 1, set_free));
      for (int k = 0; k < race_held[n].size(); k++) checked.push_back(race_held[n][k]);
    end

    // Dirty lines at every node but one, which holds its lines clean
    for (int n = 0; n < NODES; n++) begin
      for (int k = 0; k < race_held[n].size(); k++) begin
        int core = k % (NUM_CORES - 2);
        if (n == stale_node) begin
          issue(n, core, CMD_READ, race_held[n][k]);
        end else begin
          issue(n, core, CMD_RD_UNIQUE, race_held[n][k]);
          issue(n, core, CMD_STORE, race_held[n][k]);
          issue(n, core, CMD_WB_DIRTY, race_held[n][k]);
        end
      end
    end
    wait_idle();
    $display("[%0d] %0d lines of one filter set at each node, clean at node %0d", cycle, WAYS,
             stale_node);
    stale_entry_rounds(stale_node, home, set_free, checked);
    foreach (releases[r]) filter_set_round(home, set_free, releases[r], checked);

    // Read the last round's lines on two nodes, then check memory
    for (int n = 0; n < NODES; n++) begin
      for (int k = 0; k < race_held[n].size(); k++) begin
        issue((n + 1) % NODES, 6, CMD_READ, race_held[n][k]);
        issue((n + 2) % NODES, 7, CMD_READ, race_held[n][k]);
      end
    end
    wait_idle();
    check_memory(0, checked);
    report_rows();
    require_rows('{"filter eviction snoop", "filter eviction in a set with stale entries",
                   "Retry from the home"});
  endtask
endclass
