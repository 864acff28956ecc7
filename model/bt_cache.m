-- Block-table cache pipeline

const
  SEQS: 2;
  LINES: 2;
  WAYS: 2;
  TENANTS: 2;
  CLIENTS: 2;

  -- Keep every write-back entry of a walked sequence until the walk has
  -- merged its last beat. With false an entry leaves at its B.
  HOLD_WALKED_WRITEBACKS: true;

  -- Release a freed sequence only when none of its write-backs is buffered
  -- or awaiting B. With false FREE completes right after its probes.
  FREE_WAITS_FOR_WRITEBACKS: true;

  -- Let an update whose victim cannot leave write its own line around the
  -- cache through its tenant's entry. With false it is refused when the
  -- victim's entry holds a failed line.
  WRITE_AROUND: true;

  -- Keep the newest copy of a line whose write-back failed until FREE
  -- invalidates the line. With false the entry leaves at its error B.
  KEEP_FAILED_WRITEBACKS: true;

type
  seq_t: scalarset(SEQS);
  way_t: scalarset(WAYS);
  tenant_t: scalarset(TENANTS);
  client_t: 0..CLIENTS-1;
  line_t: 0..LINES-1;
  nline_t: 0..LINES;

  seq_state_t: enum { S_FREE, S_LIVE, S_FORKING, S_CHILD, S_FREEING, S_DRAIN };
  wb_state_t: enum { WB_QUEUED, WB_LANDED, WB_HELD, WB_FAILED };
  req_kind_t: enum { R_LOOKUP, R_UPDATE };
  fill_state_t: enum { F_MEMORY, F_READY };
  walk_kind_t: enum { W_FORK, W_FREE };
  turn_t: enum { T_MERGE, T_PROBE, T_STREAM, T_UPDATE };

  -- A copy is fresh when it holds every entry written to its line since the
  -- sequence was created. Leftovers of an earlier sequence count as fresh,
  -- because no entry beyond the length is ever read.
  way_rec: record
    valid: boolean;
    dirty: boolean;
    seq: seq_t;
    line: line_t;
    fresh: boolean;
  end;

  slot_rec: record
    state: wb_state_t;
    seq: seq_t;
    line: line_t;
    fresh: boolean;
    newest: boolean;
    dropped: boolean;
  end;

  req_rec: record
    kind: req_kind_t;
    seq: seq_t;
    line: line_t;
  end;

  miss_rec: record
    client: client_t;
    way: way_t;
    fill: fill_state_t;
    fresh: boolean;
  end;

  walk_rec: record
    kind: walk_kind_t;
    seq: seq_t;
    child: seq_t;
    sampled: nline_t;
    merged: nline_t;
    beat: array[line_t] of boolean;
    probed: nline_t;
    child_write: array[line_t] of boolean;
  end;

var
  cache: array[way_t] of way_rec;
  wb: array[tenant_t] of slot_rec;
  mem: array[seq_t] of array[line_t] of boolean;
  seqs: array[seq_t] of seq_state_t;
  owner: array[seq_t] of tenant_t;
  client: array[client_t] of req_rec;
  miss: miss_rec;
  walk: walk_rec;

-- Query the cache and the buffer

function holds_line(w: way_t; q: seq_t; i: line_t): boolean;
begin
  return cache[w].valid & cache[w].seq = q & cache[w].line = i;
end;

function buffers_line(k: tenant_t; q: seq_t; i: line_t): boolean;
begin
  return !isundefined(wb[k].state) & wb[k].seq = q & wb[k].line = i;
end;

function newest_entry(k: tenant_t; q: seq_t; i: line_t): boolean;
begin
  return buffers_line(k, q, i) & wb[k].newest & !wb[k].dropped;
end;

function failed(k: tenant_t): boolean;
begin
  return !isundefined(wb[k].state) & wb[k].state = WB_FAILED;
end;

-- Each tenant has one write-back entry. A dirty line is stuck while its
-- tenant's entry is in use.
function entry_free(t: tenant_t): boolean;
begin
  return isundefined(wb[t].state);
end;

function stuck(v: way_t): boolean;
begin
  return cache[v].valid & cache[v].dirty & !entry_free(owner[cache[v].seq]);
end;

function buffers_seq(q: seq_t): boolean;
begin
  return exists k: tenant_t do !isundefined(wb[k].state) & wb[k].seq = q end;
end;

function cached(q: seq_t; i: line_t): boolean;
begin
  return exists w: way_t do holds_line(w, q, i) end;
end;

function buffered(q: seq_t; i: line_t): boolean;
begin
  return exists k: tenant_t do buffers_line(k, q, i) end;
end;

function walking(): boolean;
begin
  return !isundefined(walk.kind) & walk.merged < LINES;
end;

function busy(c: client_t): boolean;
begin
  return !isundefined(client[c].kind);
end;

function client_on(c: client_t; q: seq_t): boolean;
begin
  return busy(c) & client[c].seq = q;
end;

function missing(c: client_t): boolean;
begin
  return !isundefined(miss.client) & miss.client = c;
end;

-- Arbitrate the port. A fill ready to install goes first, then the walk's
-- merges, its FREE probes and the two clients take turns in any order. The
-- probes of a FREE wait for the last lookup of its sequence, because the
-- entry is freed only after its job.
function install_now(): boolean;
begin
  return !isundefined(miss.client) & miss.fill = F_READY;
end;

function client_of(turn: turn_t): client_t;
begin
  if turn = T_UPDATE then
    return 1;
  end;
  return 0;
end;

function ready(turn: turn_t): boolean;
begin
  switch turn
  case T_MERGE:
    return !isundefined(walk.kind) & walk.merged < walk.sampled;
  case T_PROBE:
    return !isundefined(walk.kind) & walk.kind = W_FREE
           & walk.merged = LINES & walk.probed < LINES & !client_on(0, walk.seq);
  else
    return busy(client_of(turn)) & !missing(client_of(turn));
  end;
end;

function is_client(turn: turn_t): boolean;
begin
  return turn = T_STREAM | turn = T_UPDATE;
end;

function hits(c: client_t): boolean;
begin
  return cached(client[c].seq, client[c].line);
end;

-- A victim is any way outside the walked sequence. A dirty victim needs its
-- tenant's entry to be free.
function victim_ok(v: way_t): boolean;
begin
  if walking() & cache[v].valid & cache[v].seq = walk.seq then
    return false;
  end;
  return !stuck(v);
end;

function miss_possible(): boolean;
begin
  return isundefined(miss.client) & exists v: way_t do victim_ok(v) end;
end;

-- Take the newest buffer entry of a line, else any entry left, else memory.
function outside_copy(q: seq_t; i: line_t): boolean;
var fresh: boolean;
begin
  fresh := mem[q][i];
  for k: tenant_t do
    if buffers_line(k, q, i) then
      fresh := wb[k].fresh;
    end;
  end;
  for k: tenant_t do
    if newest_entry(k, q, i) then
      fresh := wb[k].fresh;
    end;
  end;
  return fresh;
end;

-- Track fresh copies

procedure make_others_stale(q: seq_t; i: line_t);
begin
  mem[q][i] := false;
  for k: tenant_t do
    if buffers_line(k, q, i) then
      wb[k].fresh := false;
    end;
  end;
end;

procedure start_generation(q: seq_t);
begin
  for i: line_t do
    mem[q][i] := true;
  end;
  for k: tenant_t do
    if !isundefined(wb[k].state) & wb[k].seq = q then
      wb[k].fresh := true;
    end;
  end;
  for w: way_t do
    if cache[w].valid & cache[w].seq = q then
      cache[w].fresh := true;
    end;
  end;
end;

procedure clear_way(w: way_t);
begin
  undefine cache[w];
  cache[w].valid := false;
end;

procedure release_held(q: seq_t);
begin
  for k: tenant_t do
    if !isundefined(wb[k].state) & wb[k].seq = q & wb[k].state = WB_HELD then
      undefine wb[k];
    end;
  end;
end;

-- Run port operations

procedure answer(c: client_t; fresh: boolean);
begin
  if !fresh then
    if client[c].kind = R_LOOKUP then
      error "a lookup returns an old table line";
    else
      error "an update merges into an old table line";
    end;
  end;
  undefine client[c];
end;

procedure complete_at(c: client_t; w: way_t);
var fresh: boolean;
begin
  fresh := cache[w].fresh;
  if client[c].kind = R_UPDATE then
    make_others_stale(client[c].seq, client[c].line);
    cache[w].dirty := true;
  end;
  answer(c, fresh);
end;

procedure merge_beat();
var i: line_t;
var q: seq_t;
var fresh: boolean;
begin
  i := walk.merged;
  q := walk.seq;
  if cached(q, i) then
    for w: way_t do
      if holds_line(w, q, i) then
        fresh := cache[w].fresh;
      end;
    end;
  elsif buffered(q, i) then
    cover "a FORK merges a parent line from the write-back buffer before its B"
      walk.kind = W_FORK
      & exists k: tenant_t do newest_entry(k, q, i) & wb[k].state != WB_HELD end;
    cover "a FREE merges a line whose write-back failed"
      walk.kind = W_FREE & exists k: tenant_t do newest_entry(k, q, i) & failed(k) end;
    fresh := outside_copy(q, i);
  else
    fresh := walk.beat[i];
  end;
  if !fresh then
    error "a walk merges an old table line";
  end;

  if walk.kind = W_FORK then
    make_others_stale(walk.child, i);
    for w: way_t do
      if holds_line(w, walk.child, i) then
        cache[w].fresh := false;
      end;
    end;
    walk.child_write[i] := true;
  end;

  undefine walk.beat[i];
  walk.merged := walk.merged + 1;
  if walk.merged = LINES then
    release_held(q);
  end;
end;

procedure install_fill();
var w: way_t;
var c: client_t;
begin
  w := miss.way;
  c := miss.client;
  cache[w].valid := true;
  cache[w].dirty := false;
  cache[w].seq := client[c].seq;
  cache[w].line := client[c].line;
  cache[w].fresh := miss.fresh;
  undefine miss;
  complete_at(c, w);
end;

procedure probe();
begin
  for w: way_t do
    if holds_line(w, walk.seq, walk.probed) then
      clear_way(w);
    end;
  end;
  for k: tenant_t do
    if buffers_line(k, walk.seq, walk.probed) then
      if failed(k) then
        undefine wb[k];
      else
        wb[k].dropped := true;
      end;
    end;
  end;
  walk.probed := walk.probed + 1;
end;

procedure tag_check(c: client_t);
begin
  for w: way_t do
    if holds_line(w, client[c].seq, client[c].line) then
      complete_at(c, w);
      return;
    end;
  end;
end;

procedure take_miss(c: client_t; v: way_t);
var q: seq_t;
var i: line_t;
var s: tenant_t;
begin
  q := client[c].seq;
  i := client[c].line;
  if cache[v].valid & cache[v].dirty then
    cover "a dirty line is evicted while a walk is running" walking();
    s := owner[cache[v].seq];
    wb[s].state := WB_QUEUED;
    wb[s].seq := cache[v].seq;
    wb[s].line := cache[v].line;
    wb[s].fresh := cache[v].fresh;
    wb[s].newest := true;
    wb[s].dropped := false;
  end;
  clear_way(v);
  miss.client := c;
  miss.way := v;
  if buffered(q, i) then
    cover "a fill is served from the write-back buffer" true;
    miss.fill := F_READY;
    miss.fresh := outside_copy(q, i);
  else
    miss.fill := F_MEMORY;
  end;
end;

-- Complete walks and FREEs at the end of every cycle
procedure finish_cycle();
begin
  if !isundefined(walk.kind) then
    if walk.kind = W_FORK & walk.merged = LINES
       & forall i: line_t do !walk.child_write[i] end then
      seqs[walk.seq] := S_LIVE;
      seqs[walk.child] := S_LIVE;
      undefine walk;
    elsif walk.kind = W_FREE & walk.probed = LINES then
      if FREE_WAITS_FOR_WRITEBACKS then
        cover "FREE waits for a write-back of its sequence" buffers_seq(walk.seq);
        seqs[walk.seq] := S_DRAIN;
      else
        seqs[walk.seq] := S_FREE;
        undefine owner[walk.seq];
      end;
      undefine walk;
    end;
  end;

  for q: seq_t do
    if seqs[q] = S_DRAIN & !buffers_seq(q) then
      seqs[q] := S_FREE;
      undefine owner[q];
    end;
  end;
end;

-- Step the clock

-- Turns that change nothing are pinned to T_MERGE, to avoid duplicate
-- successors.
function turn_ok(turn: turn_t): boolean;
begin
  if install_now() then
    return turn = T_MERGE;
  end;
  if ready(turn) then
    return true;
  end;
  return turn = T_MERGE & forall t: turn_t do !ready(t) end;
end;

function takes_miss(turn: turn_t): boolean;
begin
  return !install_now() & is_client(turn) & ready(turn)
         & !hits(client_of(turn)) & isundefined(miss.client);
end;

ruleset turn: turn_t do
  rule "cycle"
    turn_ok(turn) & !(takes_miss(turn) & miss_possible())
  ==>
  begin
    if install_now() then
      install_fill();
    elsif ready(turn) then
      switch turn
      case T_MERGE:
        merge_beat();
      case T_PROBE:
        probe();
      else
        cover "a second miss waits for the miss register"
          !hits(client_of(turn)) & !isundefined(miss.client);
        tag_check(client_of(turn));
      end;
    end;
    finish_cycle();
  end;
end;

ruleset turn: turn_t; v: way_t do
  rule "cycle with a miss"
    takes_miss(turn) & victim_ok(v)
  ==>
  begin
    take_miss(client_of(turn), v);
    finish_cycle();
  end;
end;

-- The victim is whichever way the cache picks, so any stuck way may meet a
-- miss. The fill is read at once here. No write-back of the line can be
-- open then, because it would sit in the same tenant's entry.
ruleset v: way_t do
  rule "cycle with a lookup past a stuck victim"
    takes_miss(T_STREAM) & stuck(v)
  ==>
  begin
    cover "a lookup is answered past a stuck victim" true;
    answer(0, outside_copy(client[0].seq, client[0].line));
    finish_cycle();
  end;

  rule "cycle with an update around the cache"
    WRITE_AROUND & takes_miss(T_UPDATE) & stuck(v) & entry_free(owner[client[1].seq])
  ==>
  var q: seq_t;
  var i: line_t;
  var t: tenant_t;
  begin
    q := client[1].seq;
    i := client[1].line;
    t := owner[q];
    cover "an update goes around the cache past a failed line" failed(owner[cache[v].seq]);
    if !outside_copy(q, i) then
      error "an update merges into an old table line";
    end;
    make_others_stale(q, i);
    wb[t].state := WB_QUEUED;
    wb[t].seq := q;
    wb[t].line := i;
    wb[t].fresh := true;
    wb[t].newest := true;
    wb[t].dropped := false;
    undefine client[1];
    finish_cycle();
  end;

  rule "cycle with a refused update"
    takes_miss(T_UPDATE) & stuck(v)
    & (failed(owner[client[1].seq]) | (!WRITE_AROUND & failed(owner[cache[v].seq])))
  ==>
  begin
    if !failed(owner[client[1].seq]) then
      error "an update fails for another tenant's failed line";
    end;
    cover "an update is refused for its own tenant's failed line" true;
    undefine client[1];
    finish_cycle();
  end;
end;

-- Serve memory

ruleset k: tenant_t do
  rule "write-back lands"
    !isundefined(wb[k].state) & wb[k].state = WB_QUEUED
  ==>
  begin
    mem[wb[k].seq][wb[k].line] := wb[k].fresh;
    wb[k].state := WB_LANDED;
  end;

  rule "write-back fails"
    !isundefined(wb[k].state) & wb[k].state = WB_QUEUED
  ==>
  begin
    if KEEP_FAILED_WRITEBACKS & wb[k].newest & !wb[k].dropped then
      cover "a failed write-back is kept" true;
      wb[k].state := WB_FAILED;
    elsif HOLD_WALKED_WRITEBACKS & walking() & walk.seq = wb[k].seq then
      wb[k].state := WB_HELD;
    else
      undefine wb[k];
    end;
  end;

  rule "write-back B"
    !isundefined(wb[k].state) & wb[k].state = WB_LANDED
  ==>
  begin
    if HOLD_WALKED_WRITEBACKS & walking() & walk.seq = wb[k].seq then
      cover "a write-back B arrives while its sequence is under walk" true;
      wb[k].state := WB_HELD;
    else
      undefine wb[k];
    end;
  end;
end;

rule "fill data returns"
  !isundefined(miss.client) & miss.fill = F_MEMORY
==>
begin
  miss.fresh := mem[client[miss.client].seq][client[miss.client].line];
  miss.fill := F_READY;
end;

rule "walk beat is read"
  !isundefined(walk.kind) & walk.sampled < LINES
==>
begin
  cover "a walk beat is read while a write-back of its line is outstanding"
    exists k: tenant_t do
      buffers_line(k, walk.seq, walk.sampled) & wb[k].state = WB_QUEUED
    end;
  walk.beat[walk.sampled] := mem[walk.seq][walk.sampled];
  walk.sampled := walk.sampled + 1;
end;

-- A child table write is modelled as landing and returning its B at once.
ruleset i: line_t do
  rule "child table write completes"
    !isundefined(walk.kind) & walk.kind = W_FORK
    & !isundefined(walk.child_write[i]) & walk.child_write[i]
  ==>
  begin
    mem[walk.child][i] := true;
    walk.child_write[i] := false;
  end;
end;

-- Accept commands and requests

ruleset q: seq_t; i: line_t do
  rule "stream lookup"
    !busy(0)
    & (seqs[q] = S_LIVE
       | (seqs[q] = S_FREEING & walk.seq = q & walk.merged < LINES))
  ==>
  begin
    client[0].kind := R_LOOKUP;
    client[0].seq := q;
    client[0].line := i;
  end;

  rule "entry update"
    !busy(1) & seqs[q] = S_LIVE
  ==>
  begin
    client[1].kind := R_UPDATE;
    client[1].seq := q;
    client[1].line := i;
  end;
end;

ruleset q: seq_t; t: tenant_t do
  rule "SEQ_NEW"
    seqs[q] = S_FREE
  ==>
  begin
    seqs[q] := S_LIVE;
    owner[q] := t;
    start_generation(q);
  end;
end;

ruleset q: seq_t do
  rule "FREE"
    seqs[q] = S_LIVE & isundefined(walk.kind) & !client_on(1, q)
  ==>
  begin
    seqs[q] := S_FREEING;
    walk.kind := W_FREE;
    walk.seq := q;
    walk.sampled := 0;
    walk.merged := 0;
    walk.probed := 0;
  end;
end;

ruleset q: seq_t; n: seq_t do
  rule "FORK"
    q != n & seqs[q] = S_LIVE & seqs[n] = S_FREE & isundefined(walk.kind)
    & !client_on(0, q) & !client_on(1, q)
  ==>
  begin
    cover "FORK starts while a write-back of the parent awaits its B"
      buffers_seq(q);
    seqs[q] := S_FORKING;
    seqs[n] := S_CHILD;
    owner[n] := owner[q];
    start_generation(n);
    walk.kind := W_FORK;
    walk.seq := q;
    walk.child := n;
    walk.sampled := 0;
    walk.merged := 0;
  end;
end;

startstate
begin
  for w: way_t do
    clear_way(w);
  end;
  undefine wb;
  for q: seq_t do
    seqs[q] := S_FREE;
    for i: line_t do
      mem[q][i] := true;
    end;
  end;
  undefine client;
  undefine miss;
  undefine walk;
  undefine owner;
end;

-- Check order

invariant "a line is held by at most one way"
  forall q: seq_t do
    forall i: line_t do
      forall w: way_t do
        forall x: way_t do
          (holds_line(w, q, i) & holds_line(x, q, i)) -> w = x
        end
      end
    end
  end;

invariant "a tenant's entry holds only a line of its own sequences"
  forall k: tenant_t do
    !isundefined(wb[k].state) -> (!isundefined(owner[wb[k].seq]) & owner[wb[k].seq] = k)
  end;

invariant "no update is lost"
  forall q: seq_t do
    (seqs[q] = S_LIVE | seqs[q] = S_FORKING) ->
      forall i: line_t do
        (cached(q, i) ->
          forall w: way_t do !holds_line(w, q, i) | cache[w].fresh end)
        & (!cached(q, i) -> outside_copy(q, i))
      end
  end;

-- Check progress

liveness "every request, walk and FREE completes"
  forall c: client_t do !busy(c) end
  & isundefined(walk.kind)
  & forall q: seq_t do seqs[q] = S_FREE | seqs[q] = S_LIVE end;
