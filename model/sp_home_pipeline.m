-- Home agent pipeline, cycle by cycle

const
  NODES: 2;
  ADDRS: 1;
  WAYS: 1;
  TRACKERS: 2;
  SLOTS: 1;
  RETRY_LIMIT: 1;
  WB_COUNT_MOD: 4;
  CHAN: 2;
  RSP_CHAN: 3;
  RETRY_SLOTS: 2;
  NODE_OUTSTANDING: 1;
  STORE_ADDRS: 1;
  RESERVE: true;
  UNIQUE: true;
  SET_STALL: true;
  WB_STALL: true;

type
  node_t: 0..NODES-1;
  node_or_none_t: 0..NODES;
  addr_t: 0..ADDRS-1;
  val_t: 0..1;
  trk_t: 0..TRACKERS-1;
  slot_t: 0..SLOTS-1;
  way_t: 0..WAYS-1;
  wb_count_t: 0..WB_COUNT_MOD-1;
  retry_t: 0..RETRY_LIMIT;

  cstate_t: enum { C_I, C_S, C_E, C_M };
  rtype_t: enum { RD_SHARED, RD_UNIQUE, UPGRADE };
  snp_t: enum { SNP_SHARED, SNP_INV };
  grant_t: enum { G_S, G_E, G_M, G_GRANT_E, G_NONE };
  trk_kind_t: enum { T_RD_SHARED, T_RD_UNIQUE, T_UPGRADE, T_EVICT };
  op_kind_t: enum { OP_REQ, OP_VICTIM, OP_WB, OP_DONE };
  done_t: enum { D_NONE, D_NEED, D_SENT, D_DONE };
  mem_read_t: enum { MR_NONE, MR_NOW, MR_AFTER };
  to_node_kind_t: enum { M_DATA, M_GRANT_E, M_RETRY };
  to_home_kind_t: enum { M_WB, M_SNP_RSP };

  req_msg_t: record
    rtype: rtype_t;
    a: addr_t;
    wb_count: wb_count_t;
    retries: retry_t;
    victim_valid: boolean;
    victim: addr_t;
  end;

  to_home_t: record
    kind: to_home_kind_t;
    a: addr_t;
    trk: trk_t;
    has_data: boolean;
    v: val_t;
    shared: boolean;
  end;

  snp_msg_t: record
    kind: snp_t;
    a: addr_t;
    trk: trk_t;
  end;

  to_node_t: record
    kind: to_node_kind_t;
    a: addr_t;
    grant: grant_t;
    v: val_t;
    reserved: boolean;
  end;

  filter_entry_t: record
    valid: boolean;
    a: addr_t;
    present: array [node_t] of boolean;
    owned: boolean;
    owner: node_t;
  end;

  row_t: array [way_t] of filter_entry_t;

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    a: addr_t;
    n: node_t;
    rtype: rtype_t;
    wb_count: wb_count_t;
    retries: retry_t;
    slot: slot_t;
    trk: trk_t;
    busy: boolean;
    write: boolean;
    row: row_t;
  end;

  tracker_t: record
    valid: boolean;
    kind: trk_kind_t;
    a: addr_t;
    n: node_t;
    snp: snp_t;
    todo: array [node_t] of boolean;
    pending: array [node_t] of boolean;
    wb_wait: boolean;
    wb_count: wb_count_t;
    has_data: boolean;
    v: val_t;
    dirty: boolean;
    mem_read: mem_read_t;
    grant: grant_t;
    owned: boolean;
    owner: node_t;
    owner_shared: boolean;
    done: done_t;
  end;

  slot_entry_t: record
    valid: boolean;
    a: addr_t;
    n: node_t;
    v: val_t;
    op_sent: boolean;
  end;

  reservation_t: record
    valid: boolean;
    a: addr_t;
    older: array [node_t] of boolean;
  end;

  line_t: record
    st: cstate_t;
    v: val_t;
    busy: boolean;
    sent: boolean;
    rtype: rtype_t;
    retries: retry_t;
    held: boolean;
    held_kind: snp_t;
    held_trk: trk_t;
    victim: boolean;
  end;

var
  -- nodes
  line: array [node_t] of array [addr_t] of line_t;
  wb_sent: array [node_t] of wb_count_t;
  latest: array [addr_t] of val_t;

  -- channels, one per node and class
  req_q: array [node_t] of record n: 0..CHAN; m: array [0..CHAN-1] of req_msg_t; end;
  to_home_q: array [node_t] of record n: 0..RSP_CHAN; m: array [0..RSP_CHAN-1] of to_home_t; end;
  snp_q: array [node_t] of record n: 0..CHAN; m: array [0..CHAN-1] of snp_msg_t; end;
  to_node_q: array [node_t] of record n: 0..CHAN; m: array [0..CHAN-1] of to_node_t; end;

  -- home
  mem: array [addr_t] of val_t;
  filter: row_t;
  victim_way: way_t;
  trk: array [trk_t] of tracker_t;
  slot: array [slot_t] of slot_entry_t;
  wb_received: array [node_t] of wb_count_t;
  resv: array [node_t] of reservation_t;
  retry_q: record n: 0..RETRY_SLOTS; m: array [0..RETRY_SLOTS-1] of record n: node_t; a: addr_t; reserved: boolean; end; end;

  -- pipeline: ingress register, then read, decode, decide and write
  ingress: record
    valid: boolean;
    n: node_t;
    m: req_msg_t;
    victim_done: boolean;
  end;
  s1: op_t;
  s2: op_t;
  s3: op_t;
  s4: op_t;

-- Helpers

function wb_inc(c: wb_count_t): wb_count_t;
begin
  if c = WB_COUNT_MOD - 1 then return 0; else return c + 1; endif;
end;

function tracker_on(a: addr_t): boolean;
begin
  for t: trk_t do
    if trk[t].valid & trk[t].a = a then return true; endif;
  endfor;
  return false;
end;

function slot_on(a: addr_t): boolean;
begin
  for s: slot_t do
    if slot[s].valid & slot[s].a = a then return true; endif;
  endfor;
  return false;
end;

function busy_line(a: addr_t): boolean;
begin
  return tracker_on(a) | slot_on(a);
end;

-- Every line of the model sits in one filter set, so every op is same-set
function op_in_flight(): boolean;
begin
  if !SET_STALL then return false; endif;
  return s1.valid | s2.valid | s3.valid;
end;

function line_in_flight(a: addr_t): boolean;
begin
  if !WB_STALL then return false; endif;
  return (s1.valid & s1.a = a) | (s2.valid & s2.a = a) | (s3.valid & s3.a = a);
end;

function outstanding(n: node_t): 0..ADDRS;
var count: 0..ADDRS;
begin
  count := 0;
  for a: addr_t do
    if line[n][a].busy then count := count + 1; endif;
  endfor;
  return count;
end;

function free_trackers(): 0..TRACKERS;
var count: 0..TRACKERS;
begin
  count := 0;
  for t: trk_t do
    if !trk[t].valid then count := count + 1; endif;
  endfor;
  return count;
end;

function reservations(): 0..NODES;
var count: 0..NODES;
begin
  count := 0;
  for n: node_t do
    if resv[n].valid then count := count + 1; endif;
  endfor;
  return count;
end;

function request_ops(): 0..5;
var count: 0..5;
begin
  count := 0;
  if ingress.valid then count := count + 1; endif;
  if s1.valid & s1.kind = OP_REQ then count := count + 1; endif;
  if s2.valid & s2.kind = OP_REQ then count := count + 1; endif;
  if s3.valid & s3.kind = OP_REQ then count := count + 1; endif;
  return count;
end;

procedure clear_op(var o: op_t);
begin
  o.valid := false;
  undefine o.kind; undefine o.a; undefine o.n; undefine o.rtype;
  undefine o.wb_count; undefine o.retries; undefine o.slot; undefine o.trk;
  undefine o.busy; undefine o.write; undefine o.row;
end;

procedure clear_tracker(t: trk_t);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

procedure push_to_home(n: node_t; k: to_home_kind_t; a: addr_t; t: trk_t; d: boolean; v: val_t; sh: boolean);
begin
  assert to_home_q[n].n < RSP_CHAN "to-home channel overflow";
  alias e: to_home_q[n].m[to_home_q[n].n] do
    e.kind := k; e.a := a; e.has_data := d;
    if k = M_SNP_RSP then e.shared := sh; else undefine e.shared; endif;
    if k = M_SNP_RSP then e.trk := t; else undefine e.trk; endif;
    if d then e.v := v; else undefine e.v; endif;
  endalias;
  to_home_q[n].n := to_home_q[n].n + 1;
end;

-- Node answers a snoop from its state at this moment
procedure answer_snoop(n: node_t; k: snp_t; a: addr_t; t: trk_t);
begin
  alias l: line[n][a] do
    if k = SNP_SHARED then
      if l.st = C_M then
        push_to_home(n, M_SNP_RSP, a, t, true, l.v, true);
        l.st := C_S;
      else
        push_to_home(n, M_SNP_RSP, a, t, false, 0, l.st != C_I);
        if l.st = C_E then l.st := C_S; endif;
      endif;
    else
      if l.st = C_M then
        push_to_home(n, M_SNP_RSP, a, t, true, l.v, false);
      else
        push_to_home(n, M_SNP_RSP, a, t, false, 0, false);
      endif;
      l.st := C_I;
      undefine l.v;
    endif;
  endalias;
end;

procedure answer_held(n: node_t; a: addr_t);
begin
  if line[n][a].held then
    answer_snoop(n, line[n][a].held_kind, a, line[n][a].held_trk);
    line[n][a].held := false;
    undefine line[n][a].held_kind;
    undefine line[n][a].held_trk;
  endif;
end;

procedure pop_to_home(n: node_t);
begin
  for i: 0..RSP_CHAN-2 do
    to_home_q[n].m[i] := to_home_q[n].m[i+1];
  endfor;
  undefine to_home_q[n].m[RSP_CHAN-1];
  to_home_q[n].n := to_home_q[n].n - 1;
end;

procedure pop_req(n: node_t);
begin
  for i: 0..CHAN-2 do
    req_q[n].m[i] := req_q[n].m[i+1];
  endfor;
  undefine req_q[n].m[CHAN-1];
  req_q[n].n := req_q[n].n - 1;
end;

procedure push_to_node(n: node_t; k: to_node_kind_t; a: addr_t; g: grant_t; d: boolean; v: val_t; r: boolean);
begin
  alias e: to_node_q[n].m[to_node_q[n].n] do
    e.kind := k; e.a := a; e.grant := g; e.reserved := r;
    if d then e.v := v; else undefine e.v; endif;
  endalias;
  to_node_q[n].n := to_node_q[n].n + 1;
end;

-- Decision for a request in stage three

procedure decide_request();
var
  hit: boolean;
  way: way_t;
  free_way: boolean;
  fway: way_t;
  mine: boolean;
  blocked: boolean;
  evict: boolean;
  vline: addr_t;
  need: 0..TRACKERS+NODES+2;
  e: filter_entry_t;
  t: trk_t;
  v_t: trk_t;
  found: boolean;
  reserved: boolean;
  others: boolean;
begin
  alias o: s3 do
    hit := false;
    free_way := false;
    for w: way_t do
      if o.row[w].valid & o.row[w].a = o.a then hit := true; way := w; endif;
    endfor;
    for w: way_t do
      if !o.row[w].valid & !free_way then free_way := true; fway := w; endif;
    endfor;
    evict := !hit & !free_way;
    if evict then
      vline := o.row[victim_way].a;
    endif;

    -- reservation order for the line
    mine := resv[o.n].valid & resv[o.n].a = o.a;
    blocked := false;
    for m: node_t do
      if m != o.n & resv[m].valid & resv[m].a = o.a then
        if !mine | resv[o.n].older[m] then blocked := true; endif;
      endif;
    endfor;

    -- trackers set aside for reservations, and one kept for evictions
    if mine then
      need := 1;
      if evict then need := 2; endif;
    else
      need := reservations() + 2;
    endif;

    if o.busy | blocked | free_trackers() < need
       | (evict & (busy_line(vline) | exists m: node_t do resv[m].valid & resv[m].a = vline endexists)) then
      -- retry, and take a reservation at the limit
      reserved := mine;
      if RESERVE & !resv[o.n].valid & o.retries = RETRY_LIMIT then
        resv[o.n].valid := true;
        resv[o.n].a := o.a;
        for m: node_t do resv[o.n].older[m] := resv[m].valid & m != o.n; endfor;
        reserved := true;
      endif;
      assert retry_q.n < RETRY_SLOTS "retry slot overflow";
      retry_q.m[retry_q.n].n := o.n;
      retry_q.m[retry_q.n].a := o.a;
      retry_q.m[retry_q.n].reserved := reserved;
      retry_q.n := retry_q.n + 1;
      o.write := false;
    else
      -- reservations for one line are granted in the order taken
      for m: node_t do
        assert !(m != o.n & resv[m].valid & resv[m].a = o.a & (!mine | resv[o.n].older[m]))
          "grant passed an older reservation";
      endfor;
      if mine then
        resv[o.n].valid := false;
        undefine resv[o.n].a;
        undefine resv[o.n].older;
        for m: node_t do
          if resv[m].valid then resv[m].older[o.n] := false; endif;
        endfor;
      endif;

      if hit then
        e := o.row[way];
      else
        e.valid := false;
        for m: node_t do e.present[m] := false; endfor;
        e.owned := false;
        e.owner := 0;
      endif;

      found := false;
      for i: trk_t do
        if !trk[i].valid & !found then found := true; t := i; endif;
      endfor;

      alias k: trk[t] do
        undefine k;
        k.valid := true;
        k.a := o.a;
        k.n := o.n;
        for m: node_t do k.todo[m] := false; k.pending[m] := false; endfor;
        k.wb_wait := false;
        k.has_data := false;
        k.dirty := false;
        k.mem_read := MR_NONE;
        k.owned := e.owned;
        if e.owned then k.owner := e.owner; else undefine k.owner; endif;
        k.owner_shared := false;
        k.done := D_NONE;
        others := false;
        for m: node_t do
          if m != o.n & e.present[m] then others := true; endif;
        endfor;

        -- a requester shown as present waits on its writeback count
        if e.present[o.n] & wb_received[o.n] != o.wb_count then
          k.wb_wait := true;
          k.wb_count := o.wb_count;
        endif;

        if o.rtype = RD_SHARED then
          k.kind := T_RD_SHARED;
          k.snp := SNP_SHARED;
          if e.owned & e.owner != o.n then
            -- the entry is written once the owner has answered
            k.todo[e.owner] := true;
            k.mem_read := MR_AFTER;
            k.grant := G_S;
            k.done := D_NEED;
          elsif others & !e.owned then
            if k.wb_wait then k.mem_read := MR_AFTER; else k.mem_read := MR_NOW; endif;
            k.grant := G_S;
            e.owned := false;
            e.present[o.n] := true;
          else
            if k.wb_wait then k.mem_read := MR_AFTER; else k.mem_read := MR_NOW; endif;
            k.grant := G_E;
            for m: node_t do e.present[m] := (m = o.n); endfor;
            e.owned := true;
            e.owner := o.n;
          endif;
        else
          k.snp := SNP_INV;
          for m: node_t do
            if m != o.n & e.present[m] then k.todo[m] := true; endif;
          endfor;
          if o.rtype = UPGRADE & e.present[o.n] & !e.owned then
            k.kind := T_UPGRADE;
            k.grant := G_GRANT_E;
          else
            k.kind := T_RD_UNIQUE;
            k.grant := G_E;
            if (e.owned & e.owner != o.n) | k.wb_wait then
              k.mem_read := MR_AFTER;
            else
              k.mem_read := MR_NOW;
            endif;
          endif;
          for m: node_t do e.present[m] := (m = o.n); endfor;
          e.owned := true;
          e.owner := o.n;
        endif;
      endalias;

      -- fallback eviction of a full set with SnpInv
      e.valid := true;
      e.a := o.a;
      if hit then
        o.row[way] := e;
      elsif free_way then
        o.row[fway] := e;
      else
        found := false;
        for i: trk_t do
          if !trk[i].valid & !found then found := true; v_t := i; endif;
        endfor;
        alias k: trk[v_t] do
          undefine k;
          k.valid := true;
          k.kind := T_EVICT;
          k.a := vline;
          k.snp := SNP_INV;
          for m: node_t do
            k.todo[m] := o.row[victim_way].present[m];
            k.pending[m] := false;
          endfor;
          k.wb_wait := false;
          k.has_data := false;
          k.dirty := false;
          k.mem_read := MR_NONE;
          k.grant := G_NONE;
          k.owned := o.row[victim_way].owned;
          if k.owned then k.owner := o.row[victim_way].owner; else undefine k.owner; endif;
          k.owner_shared := false;
          k.done := D_NONE;
        endalias;
        o.row[victim_way] := e;
        if victim_way = WAYS - 1 then victim_way := 0; else victim_way := victim_way + 1; endif;
      endif;
      o.write := true;
    endif;
  endalias;
end;

-- Clean victim or writeback update in stage three
procedure decide_clear(m: node_t);
begin
  alias o: s3 do
    o.write := false;
    if !o.busy | o.kind = OP_WB then
      for w: way_t do
        if o.row[w].valid & o.row[w].a = o.a then
          -- a writeback is written to memory only from the owner
          if o.kind = OP_WB & o.row[w].owned & o.row[w].owner = m then
            mem[o.a] := slot[o.slot].v;
          endif;
          o.row[w].present[m] := false;
          if o.row[w].owned & o.row[w].owner = m then o.row[w].owned := false; endif;
          if forall x: node_t do !o.row[w].present[x] endforall then
            undefine o.row[w];
            o.row[w].valid := false;
          endif;
          o.write := true;
        endif;
      endfor;
    endif;
  endalias;
end;

-- Completion write of a transaction that snooped an owner with SnpShared
procedure decide_done(t: trk_t);
var hit: boolean; way: way_t; others: boolean;
begin
  alias o: s3; k: trk[t] do
    hit := false;
    for w: way_t do
      if o.row[w].valid & o.row[w].a = o.a then hit := true; way := w; endif;
    endfor;
    assert hit "completion write without an entry";
    alias e: o.row[way] do
      e.present[k.n] := true;
      e.owned := false;
      if !k.owner_shared then
        e.present[k.owner] := false;
      endif;
      others := false;
      for m: node_t do
        if m != k.n & e.present[m] then others := true; endif;
      endfor;
      if !k.owner_shared & !others then
        e.owned := true;
        e.owner := k.n;
        k.grant := G_E;
      else
        undefine e.owner;
        k.grant := G_S;
      endif;
    endalias;
    o.write := true;
  endalias;
end;

-- One clock of the home agent. The router offers at most one request and
-- one response message a cycle; rn and rm pick them (NODES is none).

procedure home_clock(rn: node_or_none_t; rm: node_or_none_t);
var
  old_s1, old_s2, old_s3: op_t;
  wb_stall: boolean;
  rsp_taken: boolean;
  snp_sent: boolean;
  read_done: boolean;
  issue: boolean;
  issued_slot: boolean;
  ingress_moves: boolean;
  sidx: slot_t;
  found: boolean;
  t_data: boolean;
begin
  old_s1 := s1; old_s2 := s2; old_s3 := s3;

  -- response input: writebacks and snoop responses
  wb_stall := false;
  if rm != NODES then
    if to_home_q[rm].n > 0 then
      alias h: to_home_q[rm].m[0] do
        if h.kind = M_SNP_RSP then
          alias k: trk[h.trk] do
            assert k.valid & k.pending[rm] "unexpected snoop response";
            k.pending[rm] := false;
            if k.owned & k.owner = rm then
              k.owner_shared := h.shared;
              if h.has_data then
                k.has_data := true;
                k.v := h.v;
                k.dirty := true;
              endif;
            endif;
          endalias;
          pop_to_home(rm);
        else
          -- a writeback waits while an op for its line is in flight
          if line_in_flight(h.a) then
            wb_stall := true;
          else
            found := false;
            for t: trk_t do
              if trk[t].valid & trk[t].a = h.a then
                found := true;
                assert trk[t].todo[rm] | trk[t].pending[rm] | (trk[t].wb_wait & trk[t].n = rm)
                  "writeback for a busy line that no transaction expects";
                if trk[t].owned & trk[t].owner = rm then
                  trk[t].has_data := true;
                  trk[t].v := h.v;
                  trk[t].dirty := true;
                endif;
              endif;
            endfor;
            if found then
              wb_received[rm] := wb_inc(wb_received[rm]);
              pop_to_home(rm);
            else
              assert !slot_on(h.a) "second writeback slot for one line";
              for s: slot_t do
                if !slot[s].valid & !found then found := true; sidx := s; endif;
              endfor;
              if found then
                slot[sidx].valid := true;
                slot[sidx].a := h.a;
                slot[sidx].n := rm;
                slot[sidx].op_sent := false;
                slot[sidx].v := h.v;
                wb_received[rm] := wb_inc(wb_received[rm]);
                pop_to_home(rm);
              else
                wb_stall := true;
              endif;
            endif;
          endif;
        endif;
      endalias;
    endif;
  endif;

  -- trackers: writeback wait, memory read, snoop out and response out
  for t: trk_t do
    if trk[t].valid & trk[t].wb_wait & wb_received[trk[t].n] = trk[t].wb_count then
      trk[t].wb_wait := false;
    endif;
  endfor;

  read_done := false;
  for t: trk_t do
    alias k: trk[t] do
      if k.valid & !read_done then
        if k.mem_read = MR_NOW
           | (k.mem_read = MR_AFTER & !k.wb_wait
              & forall m: node_t do !k.todo[m] & !k.pending[m] endforall) then
          if !k.has_data then
            k.v := mem[k.a];
            k.has_data := true;
          endif;
          k.mem_read := MR_NONE;
          read_done := true;
        endif;
      endif;
    endalias;
  endfor;

  snp_sent := false;
  for t: trk_t do
    for m: node_t do
      if trk[t].valid & trk[t].todo[m] & !snp_sent & snp_q[m].n < CHAN then
        snp_q[m].m[snp_q[m].n].kind := trk[t].snp;
        snp_q[m].m[snp_q[m].n].a := trk[t].a;
        snp_q[m].m[snp_q[m].n].trk := t;
        snp_q[m].n := snp_q[m].n + 1;
        trk[t].todo[m] := false;
        trk[t].pending[m] := true;
        snp_sent := true;
      endif;
    endfor;
  endfor;

  rsp_taken := false;
  for t: trk_t do
    alias k: trk[t] do
      if k.valid & !rsp_taken & !k.wb_wait & k.mem_read = MR_NONE
         & (k.done = D_NONE | k.done = D_DONE)
         & forall m: node_t do !k.todo[m] & !k.pending[m] endforall then
        if k.kind = T_EVICT then
          if k.dirty then mem[k.a] := k.v; endif;
          clear_tracker(t);
        elsif to_node_q[k.n].n < CHAN then
          if k.grant = G_GRANT_E then
            push_to_node(k.n, M_GRANT_E, k.a, G_GRANT_E, false, 0, false);
          else
            assert k.has_data "response without data";
            if k.kind = T_RD_UNIQUE & k.dirty then
              -- ownership handed on with the dirty line
              push_to_node(k.n, M_DATA, k.a, G_M, true, k.v, false);
            else
              if k.dirty then mem[k.a] := k.v; endif;
              push_to_node(k.n, M_DATA, k.a, k.grant, true, k.v, false);
            endif;
          endif;
          rsp_taken := true;
          clear_tracker(t);
        endif;
      endif;
    endalias;
  endfor;

  if !rsp_taken & retry_q.n > 0 then
    if to_node_q[retry_q.m[0].n].n < CHAN then
      push_to_node(retry_q.m[0].n, M_RETRY, retry_q.m[0].a, G_NONE, false, 0, retry_q.m[0].reserved);
      for i: 0..RETRY_SLOTS-2 do retry_q.m[i] := retry_q.m[i+1]; endfor;
      undefine retry_q.m[RETRY_SLOTS-1];
      retry_q.n := retry_q.n - 1;
    endif;
  endif;

  -- stage four: filter write
  if s4.valid & s4.write then
    filter := s4.row;
  endif;
  if s4.valid & s4.kind = OP_WB then
    undefine slot[s4.slot];
    slot[s4.slot].valid := false;
  endif;
  if s4.valid & s4.kind = OP_DONE then
    trk[s4.trk].done := D_DONE;
  endif;

  -- stage three: decision
  if old_s3.valid then
    if s3.kind = OP_REQ then
      decide_request();
    elsif s3.kind = OP_VICTIM then
      decide_clear(s3.n);
    elsif s3.kind = OP_DONE then
      decide_done(s3.trk);
    else
      decide_clear(slot[s3.slot].n);
    endif;
  endif;
  s4 := s3;

  -- stage two: address match against trackers and slots
  s3 := old_s2;
  if old_s2.valid then
    s3.busy := busy_line(old_s2.a);
  endif;

  -- stage one: filter read
  s2 := old_s1;
  if old_s1.valid then
    s2.row := filter;
  endif;

  -- ingress: writeback updates first, then victims, then the request
  clear_op(s1);
  issued_slot := false;
  ingress_moves := false;
  if !op_in_flight() then
    for s: slot_t do
      if slot[s].valid & !slot[s].op_sent & !issued_slot then
        issued_slot := true;
        slot[s].op_sent := true;
        s1.valid := true;
        s1.kind := OP_WB;
        s1.a := slot[s].a;
        s1.n := slot[s].n;
        s1.slot := s;
      endif;
    endfor;
    for t: trk_t do
      alias k: trk[t] do
        if !issued_slot & k.valid & k.done = D_NEED & !k.wb_wait
           & forall m: node_t do !k.todo[m] & !k.pending[m] endforall then
          issued_slot := true;
          k.done := D_SENT;
          s1.valid := true;
          s1.kind := OP_DONE;
          s1.a := k.a;
          s1.n := k.n;
          s1.trk := t;
        endif;
      endalias;
    endfor;
    if !issued_slot & ingress.valid & !(rm != NODES & wb_stall) then
      s1.valid := true;
      s1.n := ingress.n;
      if ingress.m.victim_valid & !ingress.victim_done then
        s1.kind := OP_VICTIM;
        s1.a := ingress.m.victim;
        ingress.victim_done := true;
      else
        s1.kind := OP_REQ;
        s1.a := ingress.m.a;
        s1.rtype := ingress.m.rtype;
        s1.wb_count := ingress.m.wb_count;
        s1.retries := ingress.m.retries;
        ingress_moves := true;
      endif;
    endif;
  endif;
  if ingress_moves then
    undefine ingress;
    ingress.valid := false;
  endif;

  -- request input, when a retry slot is free for it
  if rn != NODES & !ingress.valid then
    if req_q[rn].n > 0 & request_ops() + retry_q.n < RETRY_SLOTS then
      ingress.valid := true;
      ingress.n := rn;
      ingress.m := req_q[rn].m[0];
      ingress.victim_done := false;
      pop_req(rn);
    endif;
  endif;
end;

ruleset rn: node_or_none_t; rm: node_or_none_t do
  rule "home clock"
    true
  ==>
  begin
    home_clock(rn, rm);
  end;
endruleset;

-- Node behaviour

ruleset n: node_t; a: addr_t do

  rule "request"
    !line[n][a].busy & line[n][a].st != C_E & line[n][a].st != C_M & req_q[n].n < CHAN
    & outstanding(n) < NODE_OUTSTANDING
  ==>
  var b: addr_t; carry: boolean;
  begin
    alias l: line[n][a]; q: req_q[n].m[req_q[n].n] do
      l.busy := true;
      l.sent := true;
      l.retries := 0;
      if l.st = C_S then l.rtype := UPGRADE; else l.rtype := RD_SHARED; endif;
      l.victim := false;
      q.rtype := l.rtype;
      q.a := a;
      q.wb_count := wb_sent[n];
      q.retries := 0;
      carry := false;
      for x: addr_t do
        if line[n][x].victim & !carry then carry := true; b := x; endif;
      endfor;
      q.victim_valid := carry;
      if carry then
        q.victim := b;
        line[n][b].victim := false;
      else
        undefine q.victim;
      endif;
      req_q[n].n := req_q[n].n + 1;
    endalias;
  end;

  rule "request unique"
    UNIQUE & !line[n][a].busy & line[n][a].st = C_I & req_q[n].n < CHAN
    & outstanding(n) < NODE_OUTSTANDING
  ==>
  begin
    alias l: line[n][a]; q: req_q[n].m[req_q[n].n] do
      l.busy := true;
      l.sent := true;
      l.retries := 0;
      l.rtype := RD_UNIQUE;
      l.victim := false;
      q.rtype := RD_UNIQUE;
      q.a := a;
      q.wb_count := wb_sent[n];
      q.retries := 0;
      q.victim_valid := false;
      undefine q.victim;
      req_q[n].n := req_q[n].n + 1;
    endalias;
  end;

  rule "resend"
    line[n][a].busy & !line[n][a].sent & req_q[n].n < CHAN
  ==>
  begin
    alias l: line[n][a]; q: req_q[n].m[req_q[n].n] do
      l.sent := true;
      q.rtype := l.rtype;
      q.a := a;
      q.wb_count := wb_sent[n];
      q.retries := l.retries;
      q.victim_valid := false;
      undefine q.victim;
      req_q[n].n := req_q[n].n + 1;
    endalias;
  end;

  rule "store"
    !line[n][a].busy & (line[n][a].st = C_E | line[n][a].st = C_M) & a < STORE_ADDRS
  ==>
  begin
    line[n][a].st := C_M;
    latest[a] := 1 - latest[a];
    line[n][a].v := latest[a];
  end;

  rule "evict clean"
    !line[n][a].busy & (line[n][a].st = C_S | line[n][a].st = C_E)
  ==>
  begin
    line[n][a].st := C_I;
    undefine line[n][a].v;
    line[n][a].victim := true;
  end;

  rule "evict dirty"
    !line[n][a].busy & line[n][a].st = C_M & to_home_q[n].n < RSP_CHAN
  ==>
  begin
    push_to_home(n, M_WB, a, 0, true, line[n][a].v, false);
    wb_sent[n] := wb_inc(wb_sent[n]);
    line[n][a].st := C_I;
    undefine line[n][a].v;
  end;

endruleset;

ruleset n: node_t do

  rule "take snoop"
    snp_q[n].n > 0 & to_home_q[n].n < RSP_CHAN
  ==>
  var s: snp_msg_t;
  begin
    s := snp_q[n].m[0];
    for i: 0..CHAN-2 do snp_q[n].m[i] := snp_q[n].m[i+1]; endfor;
    undefine snp_q[n].m[CHAN-1];
    snp_q[n].n := snp_q[n].n - 1;
    alias l: line[n][s.a] do
      if l.busy & l.sent then
        assert !l.held "second held snoop";
        l.held := true;
        l.held_kind := s.kind;
        l.held_trk := s.trk;
      else
        answer_snoop(n, s.kind, s.a, s.trk);
      endif;
    endalias;
  end;

  rule "take response"
    to_node_q[n].n > 0 & to_home_q[n].n < RSP_CHAN
  ==>
  var r: to_node_t;
  begin
    r := to_node_q[n].m[0];
    for i: 0..CHAN-2 do to_node_q[n].m[i] := to_node_q[n].m[i+1]; endfor;
    undefine to_node_q[n].m[CHAN-1];
    to_node_q[n].n := to_node_q[n].n - 1;
    alias l: line[n][r.a] do
      assert l.busy & l.sent "response with no request";
      if r.kind = M_RETRY then
        l.sent := false;
        if l.retries < RETRY_LIMIT then l.retries := l.retries + 1; endif;
      elsif r.kind = M_GRANT_E then
        assert l.st = C_S "GrantE to a node without the line";
        l.st := C_E;
        l.busy := false;
        undefine l.rtype;
        undefine l.retries;
      else
        assert r.v = latest[r.a] "stale data";
        l.st := (r.grant = G_S ? C_S : (r.grant = G_E ? C_E : C_M));
        l.v := r.v;
        l.busy := false;
        undefine l.rtype;
        undefine l.retries;
      endif;
      answer_held(n, r.a);
    endalias;
  end;

endruleset;

startstate
begin
  for n: node_t do
    for a: addr_t do
      undefine line[n][a];
      line[n][a].st := C_I;
      line[n][a].busy := false;
      line[n][a].sent := false;
      line[n][a].held := false;
      line[n][a].victim := false;
    endfor;
    wb_sent[n] := 0;
    wb_received[n] := 0;
    undefine req_q[n]; req_q[n].n := 0;
    undefine to_home_q[n]; to_home_q[n].n := 0;
    undefine snp_q[n]; snp_q[n].n := 0;
    undefine to_node_q[n]; to_node_q[n].n := 0;
    undefine resv[n]; resv[n].valid := false;
  endfor;
  for a: addr_t do
    mem[a] := 0;
    latest[a] := 0;
  endfor;
  for w: way_t do
    undefine filter[w];
    filter[w].valid := false;
  endfor;
  victim_way := 0;
  for t: trk_t do clear_tracker(t); endfor;
  for s: slot_t do undefine slot[s]; slot[s].valid := false; endfor;
  undefine retry_q; retry_q.n := 0;
  undefine ingress; ingress.valid := false;
  clear_op(s1); clear_op(s2); clear_op(s3); clear_op(s4);
end;

-- Properties

invariant "one writer or many readers"
  forall a: addr_t do
    forall n: node_t do
      (line[n][a].st = C_E | line[n][a].st = C_M) ->
        forall m: node_t do m = n | line[m][a].st = C_I endforall
    endforall
  endforall;

invariant "readers hold the latest data"
  forall a: addr_t do
    forall n: node_t do
      (line[n][a].st = C_S | line[n][a].st = C_E) -> line[n][a].v = latest[a]
    endforall
  endforall;

invariant "filter is a superset of holders"
  forall a: addr_t do
    forall n: node_t do
      line[n][a].st != C_I ->
        (busy_line(a) |
         exists w: way_t do filter[w].valid & filter[w].a = a & filter[w].present[n] endexists)
    endforall
  endforall;

invariant "owner in the filter for a writer"
  forall a: addr_t do
    forall n: node_t do
      (line[n][a].st = C_E | line[n][a].st = C_M) ->
        (busy_line(a) |
         exists w: way_t do filter[w].valid & filter[w].a = a & filter[w].owned & filter[w].owner = n endexists)
    endforall
  endforall;

invariant "one filter entry per line"
  forall w: way_t do
    forall x: way_t do
      (w != x & filter[w].valid & filter[x].valid) -> filter[w].a != filter[x].a
    endforall
  endforall;

invariant "no writeback slot beside a tracker"
  forall a: addr_t do !(tracker_on(a) & slot_on(a)) endforall;

invariant "one transaction per line"
  forall a: addr_t do
    forall t: trk_t do
      forall u: trk_t do
        (t != u & trk[t].valid & trk[u].valid) -> (trk[t].a != a | trk[u].a != a)
      endforall
    endforall
  endforall;

liveness "every request is answered"
  forall n: node_t do forall a: addr_t do !line[n][a].busy endforall endforall;
