-- Page sharing protocol

const
  TENANTS: 2;
  SEQS: 3;
  PAGES: 3;
  ROWS: 2;
  BLOCKS: 2;
  MAX_LEN: 3;
  COUNT_MAX: 2;

  -- A failed APPEND keeps its committed copy-on-write page. With false it
  -- puts the shared page back instead, which is the rule the review rejected.
  KEEP_COMMITTED_COW: true;

  -- A job aborted on a DRAINING sequence frees only its context. With false
  -- it also releases its scratch page, which is the rule the review rejected.
  DRAINING_ABORT_KEEPS_PAGES: true;

type
  tenant_t: scalarset(TENANTS);
  seq_t: scalarset(SEQS);
  page_t: scalarset(PAGES);
  block_t: 0..BLOCKS-1;
  nblock_t: 0..BLOCKS;
  row_t: 0..ROWS-1;
  len_t: 0..MAX_LEN;
  count_t: 0..COUNT_MAX;
  tally_t: 0..16;
  tallies_t: array[page_t] of tally_t;

  lock_t: enum { SQ_FREE, SQ_IDLE, SQ_BUSY, SQ_READING, SQ_DRAINING };
  page_state_t: enum { PG_FREE, PG_USED, PG_DEFERRED };

  kind_t: enum {
    RESERVE, COPY, ROW_WRITE, INC, DEC, SPLICE,
    GRANT, NO_PAGE, COPY_ACK, COPY_ERR, ROW_ACK, ROW_ERR,
    INC_OK, INC_OVF, DEC_DONE, SPLICED
  };

  msg_t: record
    kind: kind_t;
    page: page_t;
    source: page_t;
    fresh: boolean;
    cow: boolean;
    rows: len_t;
    row: row_t;
  end;

  seq_entry_t: record
    lock: lock_t;
    tenant: tenant_t;
    len: len_t;
    draft: 0..1;
    table: array[block_t] of page_t;
  end;

  page_entry_t: record
    state: page_state_t;
    count: count_t;
    owner: tenant_t;
    written: array[row_t] of boolean;
  end;

  op_t: enum { OP_NONE, OP_APPEND, OP_FORK, OP_ACCEPT, OP_FREE };
  phase_t: enum {
    PH_RESERVE, PH_COPY, PH_DEC_OLD, PH_ROW, PH_UNDO_COW, PH_RELEASE,
    PH_WALK, PH_UNDO, PH_WAIT_JOB
  };
  walk_t: enum { W_SENT, W_INC, W_OVF, W_DONE };

  cmd_t: record
    op: op_t;
    phase: phase_t;
    parent: seq_t;
    fresh: page_t;
    prior: page_t;
    walk: array[block_t] of walk_t;
    lane: array[block_t] of msg_t;
  end;

  job_phase_t: enum {
    J_NONE, J_RESERVE, J_COPY, J_DEC_OLD, J_RUN, J_RELEASE, J_SPLICE
  };

  job_t: record
    phase: job_phase_t;
    seq: seq_t;
    fresh: page_t;
    read: nblock_t;
    written: boolean;
    failed: boolean;
    lane: msg_t;
  end;

var
  seqs: array[seq_t] of seq_entry_t;
  pages: array[page_t] of page_entry_t;
  live: array[tenant_t] of boolean;
  cmd: array[seq_t] of cmd_t;
  job: array[tenant_t] of job_t;

-- Query sequences and pages

function blocks_of(len: len_t): nblock_t;
begin
  return (len + ROWS - 1) / ROWS;
end;

function idle_lane(var m: msg_t): boolean;
begin
  return isundefined(m.kind);
end;

function job_on(q: seq_t): boolean;
begin
  return job[seqs[q].tenant].phase != J_NONE & job[seqs[q].tenant].seq = q;
end;

-- A FREE walk owns the counts of its sequence from dispatch, and a FORK
-- child references nothing until it commits.
function refers(q: seq_t): boolean;
begin
  switch seqs[q].lock
  case SQ_IDLE, SQ_READING:
    return true;
  case SQ_BUSY:
    return cmd[q].op != OP_FREE & cmd[q].op != OP_FORK;
  else
    return false;
  end;
end;

function readable(q: seq_t): boolean;
begin
  if refers(q) then
    return true;
  end;
  return seqs[q].lock = SQ_DRAINING & job_on(q)
         & job[seqs[q].tenant].phase = J_RUN;
end;

procedure count_refs(var n: tallies_t);
begin
  for p: page_t do
    n[p] := 0;
  end;
  for q: seq_t do
    if refers(q) then
      for b: block_t do
        if b < blocks_of(seqs[q].len + seqs[q].draft) then
          n[seqs[q].table[b]] := n[seqs[q].table[b]] + 1;
        end;
      end;
    end;
  end;
end;

-- Count what in-flight work holds: reserved pages not yet entered, FORK
-- increments not yet committed, and decrements not yet served.
procedure count_holds(var n: tallies_t);
begin
  for p: page_t do
    n[p] := 0;
  end;
  for q: seq_t do
    for b: block_t do
      if !isundefined(cmd[q].lane[b].kind) & cmd[q].lane[b].kind = DEC then
        n[cmd[q].lane[b].page] := n[cmd[q].lane[b].page] + 1;
      end;
      if cmd[q].op = OP_FORK & !isundefined(cmd[q].walk[b]) then
        if cmd[q].walk[b] = W_INC then
          n[seqs[cmd[q].parent].table[b]] := n[seqs[cmd[q].parent].table[b]] + 1;
        end;
      end;
    end;
    if !isundefined(cmd[q].fresh) then
      n[cmd[q].fresh] := n[cmd[q].fresh] + 1;
    end;
  end;
  for t: tenant_t do
    if !isundefined(job[t].lane.kind) & job[t].lane.kind = DEC then
      n[job[t].lane.page] := n[job[t].lane.page] + 1;
    end;
    if !isundefined(job[t].fresh) then
      n[job[t].fresh] := n[job[t].fresh] + 1;
    end;
  end;
end;

function counts_match(): boolean;
var refs: tallies_t;
var holds: tallies_t;
begin
  count_refs(refs);
  count_holds(holds);
  return forall p: page_t do pages[p].count = refs[p] + holds[p] end;
end;

function pool_partitioned(): boolean;
var refs: tallies_t;
var holds: tallies_t;
begin
  count_refs(refs);
  count_holds(holds);
  return forall p: page_t do
    (pages[p].state = PG_FREE -> refs[p] + holds[p] = 0 & isundefined(pages[p].owner))
    & (pages[p].state = PG_DEFERRED -> pages[p].count = 0 & live[pages[p].owner])
    & (pages[p].state = PG_USED -> pages[p].count > 0)
  end;
end;

function unreferenced(p: page_t): boolean;
var refs: tallies_t;
begin
  count_refs(refs);
  return refs[p] = 0;
end;

function to_allocator(k: kind_t): boolean;
begin
  return k = RESERVE | k = INC | k = DEC | k = SPLICE;
end;

function wants_page(var m: msg_t): boolean;
begin
  return m.fresh | (!isundefined(m.source) & pages[m.source].count > 1);
end;

function free_page_exists(): boolean;
begin
  return exists p: page_t do pages[p].state = PG_FREE end;
end;

-- Send messages

procedure send(var m: msg_t; k: kind_t);
begin
  undefine m;
  m.kind := k;
end;

procedure send_page(var m: msg_t; k: kind_t; p: page_t);
begin
  undefine m;
  m.kind := k;
  m.page := p;
end;

-- Ask for a fresh page at a page boundary, otherwise test the partial last
-- page and reserve a copy if it is shared.
procedure send_reserve(var m: msg_t; s: seq_entry_t);
begin
  undefine m;
  m.kind := RESERVE;
  m.fresh := s.len % ROWS = 0;
  if !m.fresh then
    m.source := s.table[s.len / ROWS];
  end;
end;

procedure send_copy(var m: msg_t; s: seq_entry_t; copy: page_t);
begin
  undefine m;
  m.kind := COPY;
  m.source := s.table[s.len / ROWS];
  m.page := copy;
  m.rows := s.len % ROWS;
end;

procedure send_row(var m: msg_t; s: seq_entry_t; p: page_t);
begin
  undefine m;
  m.kind := ROW_WRITE;
  m.page := p;
  m.row := s.len % ROWS;
end;

-- Serve the allocator

procedure free_page(p: page_t);
begin
  undefine pages[p];
  pages[p].state := PG_FREE;
  pages[p].count := 0;
end;

procedure check_own_page(p: page_t; t: tenant_t);
begin
  if pages[p].state != PG_USED then
    error "allocator update of a page not in use";
  end;
  if pages[p].owner != t then
    error "allocator update of another tenant's page";
  end;
end;

procedure check_source(var m: msg_t);
begin
  if !isundefined(m.source) & pages[m.source].state != PG_USED then
    error "sharing test of a page not in use";
  end;
end;

-- A job's reservation sets its tenant's live bit and its splice clears it,
-- both in the allocator, so that no decrement falls between the two.
procedure allocator_grant(var m: msg_t; t: tenant_t; for_job: boolean; c: page_t);
var cow: boolean;
begin
  check_source(m);
  cow := !m.fresh;
  pages[c].state := PG_USED;
  pages[c].count := 1;
  pages[c].owner := t;
  for r: row_t do
    pages[c].written[r] := false;
  end;
  if for_job then
    live[t] := true;
  end;
  send_page(m, GRANT, c);
  m.cow := cow;
end;

procedure allocator_take(var m: msg_t; t: tenant_t; for_job: boolean);
var p: page_t;
begin
  switch m.kind
  case RESERVE:
    check_source(m);
    if wants_page(m) then
      cover "a reservation finds the pool empty" true;
      send(m, NO_PAGE);
    else
      if for_job then
        live[t] := true;
      end;
      send(m, GRANT);
      m.cow := false;
    end;

  case INC:
    p := m.page;
    check_own_page(p, t);
    if pages[p].count = COUNT_MAX then
      send_page(m, INC_OVF, p);
    else
      pages[p].count := pages[p].count + 1;
      send_page(m, INC_OK, p);
    end;

  case DEC:
    p := m.page;
    check_own_page(p, t);
    pages[p].count := pages[p].count - 1;
    if pages[p].count = 0 then
      if live[t] then
        pages[p].state := PG_DEFERRED;
      else
        cover "a page is freed at once while another tenant's job is live"
          exists x: tenant_t do live[x] end;
        free_page(p);
      end;
    end;
    send(m, DEC_DONE);

  case SPLICE:
    for x: page_t do
      if pages[x].state = PG_DEFERRED & pages[x].owner = t then
        cover "a splice returns a deferred page" true;
        free_page(x);
      end;
    end;
    live[t] := false;
    send(m, SPLICED);

  else
    error "allocator got a message it does not take";
  end;
end;

-- Serve memory writes

procedure check_row_write(p: page_t; r: row_t);
begin
  for q: seq_t do
    if readable(q) then
      for b: block_t do
        if b < blocks_of(seqs[q].len) & seqs[q].table[b] = p
           & b * ROWS + r < seqs[q].len then
          error "write lands on a valid row of a sequence";
        end;
      end;
    end;
  end;
end;

-- A failed write is modelled as not landing. The rows it would have
-- written lie beyond every length, so either outcome is the same.
procedure memory_write(var m: msg_t; t: tenant_t; ok: boolean);
var p: page_t;
begin
  p := m.page;
  if pages[p].state != PG_USED | pages[p].owner != t then
    error "write to a page the tenant does not own";
  end;

  switch m.kind
  case COPY:
    if pages[m.source].state = PG_FREE | pages[m.source].owner != t then
      error "copy from a page the tenant does not own";
    end;
    if ok then
      for r: row_t do
        if r < m.rows then
          if !pages[m.source].written[r] then
            error "copy of an unwritten row";
          end;
          check_row_write(p, r);
          pages[p].written[r] := true;
        end;
      end;
      send_page(m, COPY_ACK, p);
    else
      send_page(m, COPY_ERR, p);
    end;

  case ROW_WRITE:
    if ok then
      check_row_write(p, m.row);
      pages[p].written[m.row] := true;
      send(m, ROW_ACK);
    else
      send(m, ROW_ERR);
    end;

  else
    error "memory got a message it does not take";
  end;
end;

-- Update the sequence table

procedure release_sequence(q: seq_t);
begin
  undefine seqs[q];
  seqs[q].lock := SQ_FREE;
  undefine cmd[q];
  cmd[q].op := OP_NONE;
end;

procedure finish_command(q: seq_t);
begin
  seqs[q].lock := SQ_IDLE;
  undefine cmd[q];
  cmd[q].op := OP_NONE;
end;

procedure switch_entry(q: seq_t; copy: page_t; var old: page_t);
var b: block_t;
begin
  b := seqs[q].len / ROWS;
  old := seqs[q].table[b];
  for r: row_t do
    if r < seqs[q].len % ROWS & !pages[copy].written[r] then
      error "entry switched before its copy landed";
    end;
  end;
  seqs[q].table[b] := copy;
end;

-- Step an APPEND

procedure append_response(q: seq_t);
var b: block_t;
var old: page_t;
var copy: page_t;
begin
  alias c: cmd[q]; s: seqs[q]; m: cmd[q].lane[0] do
  b := s.len / ROWS;
  switch c.phase
  case PH_RESERVE:
    if m.kind = NO_PAGE then
      finish_command(q);
    elsif m.kind = GRANT then
      if isundefined(m.page) then
        send_row(m, s, s.table[b]);
        c.phase := PH_ROW;
      elsif m.cow then
        c.fresh := m.page;
        send_copy(m, s, c.fresh);
        c.phase := PH_COPY;
      else
        c.fresh := m.page;
        send_row(m, s, c.fresh);
        c.phase := PH_ROW;
      end;
    else
      error "APPEND waiting for pages got another message";
    end;

  case PH_COPY:
    if m.kind = COPY_ACK then
      switch_entry(q, c.fresh, old);
      c.prior := old;
      undefine c.fresh;
      send_page(m, DEC, old);
      c.phase := PH_DEC_OLD;
    elsif m.kind = COPY_ERR then
      send_page(m, DEC, c.fresh);
      undefine c.fresh;
      c.phase := PH_RELEASE;
    else
      error "APPEND waiting for its copy got another message";
    end;

  case PH_DEC_OLD:
    if m.kind != DEC_DONE then
      error "APPEND waiting for the old page's decrement got another message";
    end;
    send_row(m, s, s.table[b]);
    c.phase := PH_ROW;

  case PH_ROW:
    if m.kind = ROW_ACK then
      if !isundefined(c.fresh) then
        s.table[b] := c.fresh;
      end;
      s.len := s.len + 1;
      finish_command(q);
    elsif m.kind = ROW_ERR then
      if !isundefined(c.prior) then
        cover "APPEND row write fails after its copy-on-write committed and the old page was freed"
          pages[c.prior].state = PG_FREE | pages[c.prior].owner != s.tenant;
      end;
      if !isundefined(c.fresh) then
        send_page(m, DEC, c.fresh);
        undefine c.fresh;
        c.phase := PH_RELEASE;
      elsif !KEEP_COMMITTED_COW & !isundefined(c.prior) then
        send_page(m, INC, c.prior);
        c.phase := PH_UNDO_COW;
      else
        finish_command(q);
      end;
    else
      error "APPEND waiting for its row write got another message";
    end;

  case PH_UNDO_COW:
    if m.kind = INC_OK then
      copy := s.table[b];
      s.table[b] := c.prior;
      undefine c.prior;
      send_page(m, DEC, copy);
      c.phase := PH_RELEASE;
    elsif m.kind = INC_OVF then
      finish_command(q);
    else
      error "APPEND putting back its shared page got another message";
    end;

  case PH_RELEASE:
    if m.kind != DEC_DONE then
      error "APPEND releasing a page got another message";
    end;
    finish_command(q);

  else
    error "APPEND in a phase that takes no message";
  end;
  end;
end;

-- Step a FORK

procedure fork_walk_end(n: seq_t);
var p: seq_t;
begin
  alias c: cmd[n] do
  p := c.parent;
  if exists b: block_t do !isundefined(c.walk[b]) & c.walk[b] = W_OVF end then
    for b: block_t do
      if !isundefined(c.walk[b]) & c.walk[b] = W_INC then
        send_page(c.lane[b], DEC, seqs[p].table[b]);
        c.walk[b] := W_DONE;
      end;
    end;
    c.phase := PH_UNDO;
    cover "FORK undoes an increment after an overflow"
      exists b: block_t do !idle_lane(c.lane[b]) end;
    if forall b: block_t do idle_lane(c.lane[b]) end then
      release_sequence(n);
      seqs[p].lock := SQ_IDLE;
    end;
  else
    seqs[n].lock := SQ_IDLE;
    seqs[n].len := seqs[p].len;
    seqs[n].draft := 0;
    for b: block_t do
      if b < blocks_of(seqs[p].len) then
        seqs[n].table[b] := seqs[p].table[b];
      end;
    end;
    undefine cmd[n];
    cmd[n].op := OP_NONE;
    seqs[p].lock := SQ_IDLE;
  end;
  end;
end;

procedure fork_response(n: seq_t; l: block_t);
begin
  alias c: cmd[n]; m: cmd[n].lane[l] do
  switch c.phase
  case PH_WALK:
    cover "FORK increments a page that a copy-on-write is leaving"
      exists x: seq_t do
        cmd[x].op = OP_APPEND
        & ((cmd[x].phase = PH_COPY & cmd[x].lane[0].source = m.page)
           | (cmd[x].phase = PH_DEC_OLD & cmd[x].lane[0].page = m.page))
      end;
    if m.kind = INC_OK then
      c.walk[l] := W_INC;
    elsif m.kind = INC_OVF then
      c.walk[l] := W_OVF;
    else
      error "FORK walk got a message other than an increment result";
    end;
    undefine m;
    if forall b: block_t do isundefined(c.walk[b]) | c.walk[b] != W_SENT end then
      fork_walk_end(n);
    end;

  case PH_UNDO:
    if m.kind != DEC_DONE then
      error "FORK undo got a message other than a decrement result";
    end;
    undefine m;
    if forall b: block_t do idle_lane(c.lane[b]) end then
      seqs[c.parent].lock := SQ_IDLE;
      release_sequence(n);
    end;

  else
    error "FORK in a phase that takes no message";
  end;
  end;
end;

-- Step a FREE or an ACCEPT

procedure free_walk_end(q: seq_t);
begin
  if seqs[q].lock = SQ_DRAINING & job_on(q) then
    cover "FREE of a READING sequence waits for its job" true;
    undefine cmd[q].walk;
    cmd[q].phase := PH_WAIT_JOB;
  else
    release_sequence(q);
  end;
end;

procedure free_response(q: seq_t; l: block_t);
begin
  alias c: cmd[q]; m: cmd[q].lane[l] do
  if c.phase != PH_WALK | m.kind != DEC_DONE then
    error "FREE got a message other than a decrement result";
  end;
  undefine m;
  c.walk[l] := W_DONE;
  if forall b: block_t do isundefined(c.walk[b]) | c.walk[b] = W_DONE end then
    free_walk_end(q);
  end;
  end;
end;

procedure command_response(q: seq_t; l: block_t);
begin
  switch cmd[q].op
  case OP_APPEND:
    if l != 0 then
      error "APPEND response on a walk lane";
    end;
    append_response(q);
  case OP_FORK:
    fork_response(q, l);
  case OP_FREE:
    free_response(q, l);
  case OP_ACCEPT:
    if cmd[q].phase != PH_RELEASE | cmd[q].lane[l].kind != DEC_DONE then
      error "ACCEPT got a message other than a decrement result";
    end;
    cover "ACCEPT releases its trailing page" true;
    finish_command(q);
  else
    error "response to a sequence with no command";
  end;
end;

-- Step the TREE job

procedure job_runnable(t: tenant_t);
var q: seq_t;
begin
  q := job[t].seq;
  seqs[q].draft := 1;
  send_row(job[t].lane, seqs[q], seqs[q].table[seqs[q].len / ROWS]);
  job[t].phase := J_RUN;
  job[t].read := 0;
  job[t].written := false;
  job[t].failed := false;
end;

procedure job_end(t: tenant_t);
var q: seq_t;
begin
  q := job[t].seq;
  undefine job[t];
  job[t].phase := J_NONE;
  if seqs[q].lock = SQ_DRAINING then
    if cmd[q].op = OP_FREE & cmd[q].phase = PH_WAIT_JOB then
      release_sequence(q);
    end;
  else
    seqs[q].lock := SQ_IDLE;
  end;
end;

procedure job_response(t: tenant_t);
var q: seq_t;
var old: page_t;
begin
  alias j: job[t]; m: job[t].lane do
  q := j.seq;
  switch j.phase
  case J_RESERVE:
    if m.kind = NO_PAGE then
      job_end(t);
    elsif m.kind = GRANT then
      if isundefined(m.page) then
        job_runnable(t);
      elsif m.cow then
        j.fresh := m.page;
        send_copy(m, seqs[q], j.fresh);
        j.phase := J_COPY;
      else
        seqs[q].table[seqs[q].len / ROWS] := m.page;
        job_runnable(t);
      end;
    else
      error "job waiting for scratch pages got another message";
    end;

  case J_COPY:
    if m.kind = COPY_ACK then
      cover "a TREE copies a shared partial page" true;
      switch_entry(q, j.fresh, old);
      undefine j.fresh;
      send_page(m, DEC, old);
      j.phase := J_DEC_OLD;
    elsif m.kind = COPY_ERR then
      send_page(m, DEC, j.fresh);
      undefine j.fresh;
      j.phase := J_RELEASE;
    else
      error "job waiting for its copy got another message";
    end;

  case J_DEC_OLD:
    if m.kind != DEC_DONE then
      error "job waiting for the old page's decrement got another message";
    end;
    job_runnable(t);

  case J_RUN:
    if m.kind = ROW_ACK then
      j.written := true;
      if !j.failed & seqs[q].lock = SQ_BUSY then
        seqs[q].lock := SQ_READING;
      end;
    elsif m.kind = ROW_ERR then
      j.failed := true;
    else
      error "running job got a message other than a scratch write result";
    end;
    undefine m;

  case J_RELEASE:
    if m.kind != DEC_DONE then
      error "job releasing a page got another message";
    end;
    send(m, SPLICE);
    j.phase := J_SPLICE;

  case J_SPLICE:
    if m.kind != SPLICED then
      error "job waiting for its splice got another message";
    end;
    job_end(t);

  else
    error "job in a phase that takes no message";
  end;
  end;
end;

-- Dispatch commands

ruleset t: tenant_t; q: seq_t do
  rule "SEQ_NEW"
    seqs[q].lock = SQ_FREE
  ==>
  begin
    seqs[q].lock := SQ_IDLE;
    seqs[q].tenant := t;
    seqs[q].len := 0;
    seqs[q].draft := 0;
  end;
end;

ruleset q: seq_t do
  rule "APPEND"
    seqs[q].lock = SQ_IDLE & seqs[q].draft = 0 & seqs[q].len < MAX_LEN
  ==>
  begin
    seqs[q].lock := SQ_BUSY;
    cmd[q].op := OP_APPEND;
    cmd[q].phase := PH_RESERVE;
    send_reserve(cmd[q].lane[0], seqs[q]);
  end;

  rule "TREE"
    seqs[q].lock = SQ_IDLE & seqs[q].draft = 0 & seqs[q].len < MAX_LEN
    & job[seqs[q].tenant].phase = J_NONE
  ==>
  begin
    alias j: job[seqs[q].tenant] do
    seqs[q].lock := SQ_BUSY;
    j.phase := J_RESERVE;
    j.seq := q;
    send_reserve(j.lane, seqs[q]);
    end;
  end;

  rule "ACCEPT of node 0"
    seqs[q].lock = SQ_IDLE & seqs[q].draft = 1
  ==>
  begin
    seqs[q].len := seqs[q].len + 1;
    seqs[q].draft := 0;
  end;

  rule "ACCEPT of an empty path"
    seqs[q].lock = SQ_IDLE & seqs[q].draft = 1
  ==>
  var b: block_t;
  begin
    seqs[q].draft := 0;
    if seqs[q].len % ROWS = 0 then
      b := seqs[q].len / ROWS;
      seqs[q].lock := SQ_BUSY;
      cmd[q].op := OP_ACCEPT;
      cmd[q].phase := PH_RELEASE;
      send_page(cmd[q].lane[0], DEC, seqs[q].table[b]);
      undefine seqs[q].table[b];
    end;
  end;

  rule "FREE"
    seqs[q].lock = SQ_IDLE | seqs[q].lock = SQ_READING
  ==>
  begin
    if seqs[q].lock = SQ_READING then
      seqs[q].lock := SQ_DRAINING;
    else
      seqs[q].lock := SQ_BUSY;
    end;
    cmd[q].op := OP_FREE;
    cmd[q].phase := PH_WALK;
    for b: block_t do
      if b < blocks_of(seqs[q].len + seqs[q].draft) then
        send_page(cmd[q].lane[b], DEC, seqs[q].table[b]);
        cmd[q].walk[b] := W_SENT;
      end;
    end;
    if seqs[q].len + seqs[q].draft = 0 then
      free_walk_end(q);
    end;
  end;
end;

ruleset q: seq_t; n: seq_t do
  rule "FORK"
    q != n & seqs[q].lock = SQ_IDLE & seqs[q].draft = 0 & seqs[n].lock = SQ_FREE
  ==>
  begin
    seqs[q].lock := SQ_BUSY;
    seqs[n].lock := SQ_BUSY;
    seqs[n].tenant := seqs[q].tenant;
    cmd[n].op := OP_FORK;
    cmd[n].phase := PH_WALK;
    cmd[n].parent := q;
    for b: block_t do
      if b < blocks_of(seqs[q].len) then
        send_page(cmd[n].lane[b], INC, seqs[q].table[b]);
        cmd[n].walk[b] := W_SENT;
      end;
    end;
    if seqs[q].len = 0 then
      fork_walk_end(n);
    end;
  end;
end;

-- Deliver command lanes

-- A response is taken by its requester in the step that serves the request.
-- The requester's next action depends only on the response and on its own
-- locked sequence, so the hop back would add states but no behaviour.
ruleset q: seq_t; l: block_t do
  rule "allocator serves a command"
    !idle_lane(cmd[q].lane[l])
    & to_allocator(cmd[q].lane[l].kind)
    & !(cmd[q].lane[l].kind = RESERVE
        & wants_page(cmd[q].lane[l]) & free_page_exists())
  ==>
  begin
    allocator_take(cmd[q].lane[l], seqs[q].tenant, false);
    command_response(q, l);
  end;

  rule "memory completes a command's write"
    !idle_lane(cmd[q].lane[l])
    & (cmd[q].lane[l].kind = COPY | cmd[q].lane[l].kind = ROW_WRITE)
  ==>
  begin
    memory_write(cmd[q].lane[l], seqs[q].tenant, true);
    command_response(q, l);
  end;

  rule "memory fails a command's write"
    !idle_lane(cmd[q].lane[l])
    & (cmd[q].lane[l].kind = COPY | cmd[q].lane[l].kind = ROW_WRITE)
  ==>
  begin
    memory_write(cmd[q].lane[l], seqs[q].tenant, false);
    command_response(q, l);
  end;
end;

ruleset q: seq_t; c: page_t do
  rule "allocator grants a page to a command"
    !idle_lane(cmd[q].lane[0]) & cmd[q].lane[0].kind = RESERVE
    & wants_page(cmd[q].lane[0]) & pages[c].state = PG_FREE
  ==>
  begin
    allocator_grant(cmd[q].lane[0], seqs[q].tenant, false, c);
    command_response(q, 0);
  end;
end;

-- Deliver job lanes and reads

ruleset t: tenant_t do
  rule "allocator serves a job"
    !idle_lane(job[t].lane)
    & to_allocator(job[t].lane.kind)
    & !(job[t].lane.kind = RESERVE
        & wants_page(job[t].lane) & free_page_exists())
  ==>
  begin
    allocator_take(job[t].lane, t, true);
    job_response(t);
  end;

  rule "memory completes a job's write"
    !idle_lane(job[t].lane)
    & (job[t].lane.kind = COPY | job[t].lane.kind = ROW_WRITE)
  ==>
  begin
    memory_write(job[t].lane, t, true);
    job_response(t);
  end;

  rule "memory fails a job's write"
    !idle_lane(job[t].lane)
    & (job[t].lane.kind = COPY | job[t].lane.kind = ROW_WRITE)
  ==>
  begin
    memory_write(job[t].lane, t, false);
    job_response(t);
  end;

  rule "job reads a prefix page"
    job[t].phase = J_RUN & !job[t].failed
    & job[t].read < blocks_of(seqs[job[t].seq].len)
  ==>
  var p: page_t;
  var q: seq_t;
  begin
    q := job[t].seq;
    p := seqs[q].table[job[t].read];
    if pages[p].state = PG_FREE then
      error "job reads a page on the free list";
    end;
    if pages[p].owner != t then
      error "job reads another tenant's page";
    end;
    cover "a job reads a page on its tenant's deferred list"
      pages[p].state = PG_DEFERRED;
    for r: row_t do
      if job[t].read * ROWS + r < seqs[q].len & !pages[p].written[r] then
        error "job reads a row that was never written";
      end;
    end;
    job[t].read := job[t].read + 1;
  end;

  rule "job read fails"
    job[t].phase = J_RUN & !job[t].failed
    & job[t].read < blocks_of(seqs[job[t].seq].len)
  ==>
  begin
    job[t].failed := true;
  end;

  rule "job retires"
    job[t].phase = J_RUN & !job[t].failed & job[t].written
    & job[t].read = blocks_of(seqs[job[t].seq].len) & idle_lane(job[t].lane)
  ==>
  begin
    send(job[t].lane, SPLICE);
    job[t].phase := J_SPLICE;
  end;

  -- Release scratch pages only after the scratch write has its response,
  -- so that a late write never lands on a page that was given away.
  rule "job aborts"
    job[t].phase = J_RUN & job[t].failed & idle_lane(job[t].lane)
  ==>
  var q: seq_t;
  var b: block_t;
  var p: page_t;
  begin
    q := job[t].seq;
    cover "a job aborts on a DRAINING sequence"
      seqs[q].lock = SQ_DRAINING;
    if seqs[q].lock = SQ_DRAINING & DRAINING_ABORT_KEEPS_PAGES then
      send(job[t].lane, SPLICE);
      job[t].phase := J_SPLICE;
    else
      seqs[q].draft := 0;
      if seqs[q].len % ROWS = 0 then
        b := seqs[q].len / ROWS;
        p := seqs[q].table[b];
        undefine seqs[q].table[b];
        send_page(job[t].lane, DEC, p);
        job[t].phase := J_RELEASE;
      else
        send(job[t].lane, SPLICE);
        job[t].phase := J_SPLICE;
      end;
    end;
  end;
end;

ruleset t: tenant_t; c: page_t do
  rule "allocator grants a page to a job"
    !idle_lane(job[t].lane) & job[t].lane.kind = RESERVE
    & wants_page(job[t].lane) & pages[c].state = PG_FREE
  ==>
  begin
    allocator_grant(job[t].lane, t, true, c);
    job_response(t);
  end;
end;

startstate
begin
  for q: seq_t do
    undefine seqs[q];
    seqs[q].lock := SQ_FREE;
    undefine cmd[q];
    cmd[q].op := OP_NONE;
  end;
  for p: page_t do
    free_page(p);
  end;
  for t: tenant_t do
    live[t] := false;
    undefine job[t];
    job[t].phase := J_NONE;
  end;
end;

-- Check ownership and counts

invariant "counts equal references"
  counts_match();

invariant "free, deferred and referenced pages partition the pool"
  pool_partitioned();

invariant "a sequence references only its own tenant's pages"
  forall q: seq_t do
    readable(q) ->
      forall b: block_t do
        b < blocks_of(seqs[q].len + seqs[q].draft) ->
          (!isundefined(seqs[q].table[b])
           & pages[seqs[q].table[b]].state != PG_FREE
           & pages[seqs[q].table[b]].owner = seqs[q].tenant)
      end
  end;

invariant "a running job's prefix pages are its tenant's and not free"
  forall t: tenant_t do
    job[t].phase = J_RUN ->
      forall b: block_t do
        b < blocks_of(seqs[job[t].seq].len) ->
          (pages[seqs[job[t].seq].table[b]].state != PG_FREE
           & pages[seqs[job[t].seq].table[b]].owner = t)
      end
  end;

-- Check data and order

invariant "every row below a sequence's length is written"
  forall q: seq_t do
    readable(q) ->
      forall b: block_t do
        forall r: row_t do
          b * ROWS + r < seqs[q].len -> pages[seqs[q].table[b]].written[r]
        end
      end
  end;

invariant "a copy-on-write page is referenced only after its copy is acknowledged"
  forall q: seq_t do
    (cmd[q].op = OP_APPEND & cmd[q].phase = PH_COPY) -> unreferenced(cmd[q].fresh)
  end
  & forall t: tenant_t do
    job[t].phase = J_COPY -> unreferenced(job[t].fresh)
  end;

-- Check progress

liveness "every command and job completes"
  forall q: seq_t do cmd[q].op = OP_NONE end
  & forall t: tenant_t do job[t].phase = J_NONE end;
