-- Context store job-level ordering rules

-- One set of two ways, three tags and three job slots. A matrix is two groups,
-- so a write-back can be seen half done. The job table takes every event in the
-- cycle it is sent, and an event that it does not expect in its state is an
-- error. Tags are a scalarset, so runs that differ only by tag names are one.
-- Aborts are limited to NABORTS, so that the liveness property below has to
-- hold once no abort is left to clear a waiting lookup.

const
  NWAYS: 2;
  NTAGS: 3;
  NJOBS: 3;
  NGROUPS: 2;
  NABORTS: 2;

type
  way_t: 0..NWAYS-1;
  tag_t: scalarset(NTAGS);
  job_t: 0..NJOBS-1;
  group_t: 0..NGROUPS-1;
  wcount_t: 0..NGROUPS;
  abort_count_t: 0..NABORTS;

  -- ghost data: whose matrix a copy holds, and whether it is that tag's latest
  data_t: record
    tag: tag_t;
    fresh: boolean;
  end;
  matrix_t: array [group_t] of data_t;

  ctx_stage_t: enum { C_IDLE, C_INPUT, C_LOOKED, C_READ, C_MERGED, C_WRITING };
  table_stage_t: enum { S_FREE, S_OPEN, S_LOOKED, S_ABORTED, S_ABORTED_LOOKED };
  event_kind_t: enum { E_LOOKUP, E_WRITTEN };

  job_rec_t: record
    stage: ctx_stage_t;
    tag: tag_t;
    way: way_t;
    merge: boolean;
    read: matrix_t;
    written: wcount_t;
  end;

var
  -- store
  tag_word: array [way_t] of tag_t;
  valid: array [way_t] of boolean;
  used: array [way_t] of boolean;
  lru_way: way_t;
  mem: array [way_t] of matrix_t;

  -- merge buffer
  wbuf: matrix_t;
  wbuf_valid: boolean;
  wbuf_way: way_t;

  -- jobs in ctx, and order pointers
  job: array [job_t] of job_rec_t;
  alloc_next: job_t;
  lookup_next: job_t;
  merge_next: job_t;

  -- job table
  table: array [job_t] of table_stage_t;

  aborts_left: abort_count_t;

function holds_pin(j: job_t): boolean;
begin
  return job[j].stage = C_LOOKED | job[j].stage = C_READ |
         job[j].stage = C_MERGED | job[j].stage = C_WRITING;
end;

function pinned(w: way_t): boolean;
begin
  for j: job_t do
    if job[j].stage = C_LOOKED | job[j].stage = C_READ |
       job[j].stage = C_MERGED | job[j].stage = C_WRITING then
      if job[j].way = w then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- victim rule over both ways, pins left out: a matching way, else the first
-- invalid way, else the first old way, else the least recently used one
function is_hit(j: job_t): boolean;
begin
  for w: way_t do
    if valid[w] & tag_word[w] = job[j].tag then
      return true;
    endif;
  endfor;
  return false;
end;

function choice(j: job_t; old0: boolean; old1: boolean): way_t;
begin
  for w: way_t do
    if valid[w] & tag_word[w] = job[j].tag then
      return w;
    endif;
  endfor;
  for w: way_t do
    if !valid[w] then
      return w;
    endif;
  endfor;
  if old0 then
    return 0;
  endif;
  if old1 then
    return 1;
  endif;
  return lru_way;
end;

-- the next lookup may go ahead once the job two ahead has finished
function lookup_ready(): boolean;
begin
  return job[lookup_next].stage = C_INPUT &
    (job[(lookup_next + 1) % NJOBS].stage = C_IDLE |
     job[(lookup_next + 1) % NJOBS].stage = C_INPUT);
end;

-- the job table takes an event in the cycle it is sent
procedure send(j: job_t; kind: event_kind_t);
begin
  switch kind
  case E_LOOKUP:
    switch table[j]
    case S_OPEN:
      table[j] := S_LOOKED;
    case S_ABORTED:
      table[j] := S_ABORTED_LOOKED;
    else
      error "lookup event not expected";
    endswitch;
  case E_WRITTEN:
    switch table[j]
    case S_LOOKED, S_ABORTED_LOOKED:
      table[j] := S_FREE;
    else
      error "written event not expected";
    endswitch;
  endswitch;
end;

procedure clear_job(j: job_t);
begin
  job[j].stage := C_IDLE;
  undefine job[j].tag;
  undefine job[j].way;
  undefine job[j].merge;
  undefine job[j].read;
  undefine job[j].written;
end;

-- a new merge of tag t makes every other copy of t stale
procedure stale_copies(t: tag_t);
begin
  for w: way_t do
    for g: group_t do
      if !isundefined(mem[w][g].tag) then
        if mem[w][g].tag = t then
          mem[w][g].fresh := false;
        endif;
      endif;
    endfor;
  endfor;
  for j: job_t do
    if job[j].stage = C_READ then
      for g: group_t do
        if !isundefined(job[j].read[g].tag) then
          if job[j].read[g].tag = t then
            job[j].read[g].fresh := false;
          endif;
        endif;
      endfor;
    endif;
  endfor;
end;

-- a packet reaches ctx
ruleset t: tag_t do
  rule "arrive"
    table[alloc_next] = S_FREE & job[alloc_next].stage = C_IDLE
  ==>
  begin
    table[alloc_next] := S_OPEN;
    job[alloc_next].stage := C_INPUT;
    job[alloc_next].tag := t;
    alloc_next := (alloc_next + 1) % NJOBS;
  end;
endruleset;

-- Look up in job order, and only when the job two ahead has finished, because
-- one merge buffer can forward for one job only. old marks ways whose epoch
-- differs or whose age is past the limit. A victim that is still pinned holds
-- the lookup until its write-back completes.
ruleset old0: boolean; old1: boolean do
  rule "lookup"
    lookup_ready() &
    (is_hit(lookup_next) | !pinned(choice(lookup_next, old0, old1)))
  ==>
  var
    j: job_t;
    hit: boolean;
    chosen: way_t;
    old: array [way_t] of boolean;
  begin
    j := lookup_next;
    old[0] := old0;
    old[1] := old1;
    hit := is_hit(j);
    chosen := choice(j, old0, old1);
    job[j].way := chosen;
    job[j].merge := hit & !old[chosen];
    tag_word[chosen] := job[j].tag;
    valid[chosen] := true;
    used[chosen] := true;
    lru_way := (chosen + 1) % NWAYS;
    job[j].stage := C_LOOKED;
    send(j, E_LOOKUP);
    lookup_next := (lookup_next + 1) % NJOBS;
  end;
endruleset;

-- matrix read, at any time before the merge
ruleset j: job_t do
  rule "read"
    job[j].stage = C_LOOKED
  ==>
  begin
    job[j].read := mem[job[j].way];
    job[j].stage := C_READ;
  end;
endruleset;

-- merge in job order into the one merge buffer
rule "merge"
  job[merge_next].stage = C_READ &
  forall j: job_t do job[j].stage != C_MERGED & job[j].stage != C_WRITING endforall
==>
var
  j: job_t;
  source: matrix_t;
begin
  j := merge_next;
  if job[j].merge then
    if wbuf_valid & wbuf_way = job[j].way then
      source := wbuf;
    else
      source := job[j].read;
    endif;
    for g: group_t do
      assert !isundefined(source[g].tag) "merge read an unwritten matrix";
      assert source[g].tag = job[j].tag "merge read another tag's matrix";
      assert source[g].fresh "merge missed the latest write of its tag";
    endfor;
  endif;
  stale_copies(job[j].tag);
  for g: group_t do
    wbuf[g].tag := job[j].tag;
    wbuf[g].fresh := true;
  endfor;
  wbuf_valid := true;
  wbuf_way := job[j].way;
  job[j].written := 0;
  undefine job[j].read;
  job[j].stage := C_MERGED;
  merge_next := (merge_next + 1) % NJOBS;
end;

-- write-back start, then one group at a time
ruleset j: job_t do
  rule "write-back start"
    job[j].stage = C_MERGED
  ==>
  begin
    job[j].stage := C_WRITING;
  end;

  rule "write-back group"
    job[j].stage = C_WRITING
  ==>
  begin
    mem[job[j].way][job[j].written] := wbuf[job[j].written];
    if job[j].written = NGROUPS - 1 then
      send(j, E_WRITTEN);
      clear_job(j);
    else
      job[j].written := job[j].written + 1;
    endif;
  end;
endruleset;

rule "abort"
  aborts_left > 0
==>
begin
  aborts_left := aborts_left - 1;
  for j: job_t do
    switch job[j].stage
    case C_LOOKED, C_READ, C_MERGED:
      valid[job[j].way] := false;
      clear_job(j);
    case C_INPUT:
      clear_job(j);
    else
    endswitch;
    switch table[j]
    case S_OPEN:
      table[j] := S_ABORTED;
    case S_LOOKED:
      table[j] := S_ABORTED_LOOKED;
    else
    endswitch;
  endfor;
  lookup_next := alloc_next;
  merge_next := alloc_next;
end;

rule "epoch wrap"
  true
==>
begin
  for w: way_t do
    valid[w] := false;
  endfor;
end;

rule "wrap sweep"
  true
==>
begin
  for w: way_t do
    if valid[w] & !used[w] & !pinned(w) then
      valid[w] := false;
    endif;
    used[w] := false;
  endfor;
end;

-- an aborted entry retires once no write-back of it can still report
ruleset j: job_t do
  rule "aborted entry retires"
    (table[j] = S_ABORTED | table[j] = S_ABORTED_LOOKED) &
    job[j].stage = C_IDLE
  ==>
  begin
    table[j] := S_FREE;
  end;
endruleset;

startstate
begin
  for w: way_t do
    undefine tag_word[w];
    valid[w] := false;
    used[w] := false;
    undefine mem[w];
  endfor;
  lru_way := 0;
  undefine wbuf;
  wbuf_valid := false;
  undefine wbuf_way;
  for j: job_t do
    clear_job(j);
    table[j] := S_FREE;
  endfor;
  alloc_next := 0;
  lookup_next := 0;
  merge_next := 0;
  aborts_left := NABORTS;
end;

invariant "two jobs own one way only for one tag"
  forall i: job_t do forall j: job_t do
    (i = j | job[i].stage = C_IDLE | job[i].stage = C_INPUT |
     job[j].stage = C_IDLE | job[j].stage = C_INPUT |
     job[i].way != job[j].way | job[i].tag = job[j].tag)
  endforall endforall;

invariant "a valid way at rest holds its tag's latest matrix"
  forall w: way_t do
    (!valid[w] | pinned(w) |
     forall g: group_t do
       !isundefined(mem[w][g].tag) & mem[w][g].tag = tag_word[w] & mem[w][g].fresh
     endforall)
  endforall;

-- the only pin a ready lookup can wait on is the job just ahead, which is
-- between lookup and the end of write-back and needs nothing from later jobs
invariant "a lookup waits only on the job just ahead"
  !lookup_ready() | is_hit(lookup_next) |
  forall old0: boolean do forall old1: boolean do
    !pinned(choice(lookup_next, old0, old1)) |
    (holds_pin((lookup_next + NJOBS - 1) % NJOBS) &
     job[(lookup_next + NJOBS - 1) % NJOBS].way = choice(lookup_next, old0, old1))
  endforall endforall;

liveness "every lookup is made"
  job[lookup_next].stage != C_INPUT;

cover "a lookup waits on a pinned victim"
  lookup_ready() & !is_hit(lookup_next) & pinned(choice(lookup_next, false, false));
