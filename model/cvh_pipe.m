-- ============================================================================
-- cvh_pipe.m
-- Cycle model of one slice's lookup pipeline
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and options
-- ----------------------------------------------------------------------------
const
  TRACKERS          : 3;
  LINES             : 3;
  SETS              : 2;
  WAYS              : 1;
  QUEUE_DEPTH       : 2;

  -- The CAM ignores an entry that releases in the same cycle.
  CAM_SKIPS_RELEASE : true;

  -- A wait result replays at once when its reason has already cleared.
  WAIT_RECHECK      : true;

  -- P0 counts the passes in P1 to P4 against free write-queue slots.
  QUEUE_CREDITS     : true;

type
  trk_t    : 0 .. TRACKERS - 1;
  line_t   : 0 .. LINES - 1;
  tag_t    : 0 .. LINES;
  set_t    : 0 .. SETS - 1;
  way_t    : 0 .. WAYS - 1;
  stage_t  : 1 .. 4;
  qcount_t : 0 .. QUEUE_DEPTH;

  op_t     : enum { OP_READ, OP_RELEASE };

  -- T_WAIT_VIC waits for the victim entry to finish its recall. T_WAIT_FREE
  -- waits for the victim entry to be free at all.
  trk_state_t : enum { T_FREE, T_CHAIN, T_NEW, T_PEND, T_PIPE, T_SERVICE,
                       T_WAIT_WAY, T_WAIT_VIC, T_WAIT_FREE };

  result_t : enum { RES_DONE, RES_HOLD, RES_WAIT_WAY, RES_WAIT_VIC, RES_WAIT_FREE };

  -- The value LINES marks an invalid way.
  row_t : array [way_t] of tag_t;

  tracker_t : record
    state : trk_state_t;
    line  : line_t;
    op    : op_t;
    prev  : trk_t;
    way   : way_t;
  end;

  pass_t : record
    valid  : boolean;
    trk    : trk_t;
    line   : line_t;
    op     : op_t;
    queued : boolean;
    row    : row_t;
    busy   : array [way_t] of boolean;
    result : result_t;
    way    : way_t;
    recall : boolean;
    grant  : boolean;
  end;

  res_t : record
    valid  : boolean;
    trk    : trk_t;
    result : result_t;
    way    : way_t;
    recall : boolean;
    victim : line_t;
  end;

  qentry_t : record
    set : set_t;
    row : row_t;
  end;

var
  trk    : array [trk_t] of tracker_t;
  pipe   : array [stage_t] of pass_t;
  res    : res_t;
  ram    : array [set_t] of row_t;
  queue  : array [0 .. QUEUE_DEPTH - 1] of qentry_t;
  qcount : qcount_t;
  newest : array [set_t] of row_t;
  vic_active : boolean;
  vic_line   : line_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function set_of(l : line_t) : set_t;
begin
  if l < 2 then
    return 0;
  else
    return 1;
  end;
end;

function live(t : trk_t) : boolean;
begin
  return trk[t].state != T_FREE;
end;

function in_row(r : row_t; l : line_t) : boolean;
begin
  return exists w : way_t do r[w] = l end;
end;

function holds_way(t : trk_t; s : set_t) : boolean;
begin
  return trk[t].state = T_SERVICE & !isundefined(trk[t].way) & set_of(trk[t].line) = s;
end;

function set_in_flight(s : set_t) : boolean;
begin
  return exists k : stage_t do pipe[k].valid & set_of(pipe[k].line) = s end;
end;

function issuable(t : trk_t) : boolean;
begin
  return trk[t].state = T_PEND & !set_in_flight(set_of(trk[t].line));
end;

function passes_in_flight() : 0 .. 4;
var n : 0 .. 4;
begin
  n := 0;
  for k : stage_t do
    if pipe[k].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Youngest live entry of the line, the one that no other entry waits on.
-- TRACKERS stands for none.
function chain_tail(l : line_t; skip : 0 .. TRACKERS) : 0 .. TRACKERS;
var tail : 0 .. TRACKERS;
begin
  tail := TRACKERS;
  for t : trk_t do
    if live(t) & t != skip & trk[t].line = l
       & !(exists u : trk_t do
             live(u) & u != skip & trk[u].state = T_CHAIN & trk[u].prev = t
           end) then
      tail := t;
    end;
  end;
  return tail;
end;

procedure clear_pass(k : stage_t);
begin
  undefine pipe[k];
  pipe[k].valid := false;
end;

-- ============================================================================
-- Startstate
-- ============================================================================

startstate
begin
  undefine trk;
  for t : trk_t do
    trk[t].state := T_FREE;
  end;
  for k : stage_t do
    clear_pass(k);
  end;
  undefine res;
  res.valid := false;
  for s : set_t do
    for w : way_t do
      ram[s][w] := LINES;
    end;
    newest[s] := ram[s];
  end;
  undefine queue;
  qcount := 0;
  vic_active := false;
  undefine vic_line;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Inputs per cycle: at most one request from the ingress, at most one
-- release, and the end of a recall.
ruleset arrive : 0 .. 2 * LINES; release : 0 .. TRACKERS; recall_done : boolean;
        pick : trk_t do

rule "cycle"
  (arrive = 2 * LINES | exists t : trk_t do trk[t].state = T_FREE end)
  & (release = TRACKERS | trk[release].state = T_SERVICE)
  & (!recall_done | vic_active)
  & ((exists t : trk_t do issuable(t) end) -> issuable(pick))
  & (!(exists t : trk_t do issuable(t) end) -> pick = 0)
==>
var rel_valid      : boolean;
    rel_trk        : trk_t;
    cam_tail       : 0 .. TRACKERS;
    new_trk        : trk_t;
    new_line       : line_t;
    new_op         : op_t;
    issue          : boolean;
    issue_trk      : trk_t;
    bank_read      : boolean;
    p1             : pass_t;
    p4             : pass_t;
    res_next       : res_t;
    wrote          : boolean;
    write_set      : set_t;
    write_row      : row_t;
    victim_way     : way_t;
    found          : boolean;
    credit_ok      : boolean;
    vic_start      : boolean;
    vic_start_line : line_t;
begin
  rel_valid := release != TRACKERS;
  if rel_valid then
    rel_trk := release;
  end;
  vic_start := vic_active;
  if vic_active then
    vic_start_line := vic_line;
  end;

  -- --------------------------------------------------------------------------
  -- P0: candidate, interlock, queue match
  -- --------------------------------------------------------------------------
  -- Replays go first and are chosen by pick. The new candidate goes if no
  -- replay can.
  issue := false;
  if QUEUE_CREDITS then
    credit_ok := qcount + passes_in_flight() < QUEUE_DEPTH;
  else
    credit_ok := qcount < QUEUE_DEPTH;
  end;
  if credit_ok then
    if issuable(pick) then
      issue := true;
      issue_trk := pick;
    else
      for t : trk_t do
        if !issue & trk[t].state = T_NEW & !set_in_flight(set_of(trk[t].line))
           & !(exists u : trk_t do issuable(u) end) then
          issue := true;
          issue_trk := t;
        end;
      end;
    end;
  end;

  undefine p1;
  p1.valid := issue;
  if issue then
    p1.trk := issue_trk;
    p1.line := trk[issue_trk].line;
    p1.op := trk[issue_trk].op;
    p1.queued := false;
    for i : 0 .. QUEUE_DEPTH - 1 do
      if i < qcount then
        if queue[i].set = set_of(p1.line) then
          p1.queued := true;
          p1.row := queue[i].row;
        end;
      end;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- P4: transition, write queued, result registered
  -- --------------------------------------------------------------------------
  undefine res_next;
  res_next.valid := false;
  wrote := false;
  p4 := pipe[4];
  if p4.valid then
    res_next.valid := true;
    res_next.trk := p4.trk;
    res_next.result := p4.result;
    res_next.recall := false;
    if p4.result = RES_HOLD | p4.result = RES_DONE then
      assert p4.row = newest[set_of(p4.line)] "pass wrote from a stale row";
      write_set := set_of(p4.line);
      write_row := p4.row;
      if p4.op = OP_READ then
        if p4.grant then
          assert !in_row(newest[write_set], p4.line) "Grant for a line held in the filter";
          assert !(vic_active & vic_line = p4.line) "Grant for a line under recall";
        end;
        if p4.recall then
          assert !vic_active "victim entry in use";
          assert !(exists t : trk_t do
                     trk[t].state = T_SERVICE & trk[t].line = write_row[p4.way]
                   end) "recall of a line with a live tracker";
          res_next.recall := true;
          res_next.victim := write_row[p4.way];
        end;
        write_row[p4.way] := p4.line;
        res_next.way := p4.way;
      else
        for w : way_t do
          if write_row[w] = p4.line then
            write_row[w] := LINES;
          end;
        end;
      end;
      wrote := true;
      newest[write_set] := write_row;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- P3: tag compare, victim choice, recall check
  -- --------------------------------------------------------------------------
  pipe[4] := pipe[3];
  if pipe[4].valid then
    alias p : pipe[4] do
      p.grant := false;
      p.recall := false;
      if vic_active & vic_line = p.line then
        p.result := RES_WAIT_VIC;
      elsif p.op = OP_RELEASE then
        p.result := RES_DONE;
      elsif in_row(p.row, p.line) then
        p.result := RES_HOLD;
        for w : way_t do
          if p.row[w] = p.line then
            p.way := w;
          end;
        end;
      else
        found := false;
        for w : way_t do
          if !found & p.row[w] = LINES then
            found := true;
            p.way := w;
          end;
        end;
        if found then
          p.result := RES_HOLD;
          p.grant := true;
        else
          undefine victim_way;
          for w : way_t do
            if isundefined(victim_way) & !p.busy[w] then
              victim_way := w;
            end;
          end;
          if isundefined(victim_way) then
            p.result := RES_WAIT_WAY;
          elsif vic_active then
            p.result := RES_WAIT_FREE;
          else
            p.result := RES_HOLD;
            p.grant := true;
            p.recall := true;
            p.way := victim_way;
          end;
        end;
      end;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- P2: decode
  -- --------------------------------------------------------------------------
  pipe[3] := pipe[2];

  -- --------------------------------------------------------------------------
  -- P1: bank read, busy-way query
  -- --------------------------------------------------------------------------
  bank_read := false;
  pipe[2] := pipe[1];
  if pipe[2].valid then
    alias p : pipe[2] do
      if !p.queued then
        p.row := ram[set_of(p.line)];
        bank_read := true;
      end;
      for w : way_t do
        p.busy[w] := exists t : trk_t do
                       holds_way(t, set_of(p.line)) & trk[t].way = w
                     end;
      end;
    end;
  end;
  pipe[1] := p1;

  -- --------------------------------------------------------------------------
  -- Write queue
  -- --------------------------------------------------------------------------
  if !bank_read & qcount > 0 then
    ram[queue[0].set] := queue[0].row;
    for i : 0 .. QUEUE_DEPTH - 1 do
      if i + 1 < qcount then
        queue[i] := queue[i + 1];
      end;
    end;
    undefine queue[qcount - 1];
    qcount := qcount - 1;
  end;
  if wrote then
    assert qcount < QUEUE_DEPTH "write queue overflow";
    queue[qcount].set := write_set;
    queue[qcount].row := write_row;
    qcount := qcount + 1;
  end;

  -- --------------------------------------------------------------------------
  -- Trackers: issue, result, release, recall end, allocation
  -- --------------------------------------------------------------------------
  for t : trk_t do
    if trk[t].state = T_NEW then
      trk[t].state := T_PEND;
    end;
  end;
  if issue then
    trk[issue_trk].state := T_PIPE;
  end;

  -- Result of the pass that left P4 last cycle
  if res.valid then
    alias t : res.trk do
      switch res.result
      case RES_HOLD:
        trk[t].state := T_SERVICE;
        trk[t].way := res.way;
      case RES_DONE:
        trk[t].state := T_SERVICE;
        undefine trk[t].way;
      case RES_WAIT_WAY:
        trk[t].state := T_WAIT_WAY;
        if WAIT_RECHECK
           & !(exists u : trk_t do
                 holds_way(u, set_of(trk[t].line)) & !(rel_valid & u = rel_trk)
               end) then
          trk[t].state := T_PEND;
        end;
      case RES_WAIT_VIC:
        trk[t].state := T_WAIT_VIC;
        if WAIT_RECHECK & (!vic_active | vic_line != trk[t].line | recall_done) then
          trk[t].state := T_PEND;
        end;
      case RES_WAIT_FREE:
        trk[t].state := T_WAIT_FREE;
        if WAIT_RECHECK & (!vic_active | recall_done) then
          trk[t].state := T_PEND;
        end;
      end;
    end;
    if res.recall then
      vic_active := true;
      vic_line := res.victim;
    end;
  end;
  res := res_next;

  -- Release wakes the next entry of the line and the waiters of its set.
  if rel_valid then
    for u : trk_t do
      if trk[u].state = T_CHAIN & trk[u].prev = rel_trk then
        trk[u].state := T_PEND;
        undefine trk[u].prev;
      end;
      if trk[u].state = T_WAIT_WAY & !isundefined(trk[rel_trk].way)
         & set_of(trk[u].line) = set_of(trk[rel_trk].line) then
        trk[u].state := T_PEND;
      end;
    end;
  end;

  -- The recall that was active at the start of the cycle ends.
  if recall_done & vic_start then
    for u : trk_t do
      if trk[u].state = T_WAIT_VIC & trk[u].line = vic_start_line then
        trk[u].state := T_PEND;
      end;
      if trk[u].state = T_WAIT_FREE then
        trk[u].state := T_PEND;
      end;
    end;
    if vic_active & vic_line = vic_start_line then
      vic_active := false;
      undefine vic_line;
    end;
  end;

  -- Allocation and hazard CAM, against the entries at the start of the cycle
  if arrive != 2 * LINES then
    new_line := arrive % LINES;
    if arrive < LINES then
      new_op := OP_READ;
    else
      new_op := OP_RELEASE;
    end;
    undefine new_trk;
    for t : trk_t do
      if isundefined(new_trk) & trk[t].state = T_FREE & !(rel_valid & t = rel_trk) then
        new_trk := t;
      end;
    end;
    if CAM_SKIPS_RELEASE & rel_valid then
      cam_tail := chain_tail(new_line, rel_trk);
    else
      cam_tail := chain_tail(new_line, TRACKERS);
    end;
  end;

  if rel_valid then
    undefine trk[rel_trk];
    trk[rel_trk].state := T_FREE;
  end;

  if arrive != 2 * LINES then
    trk[new_trk].line := new_line;
    trk[new_trk].op := new_op;
    if cam_tail != TRACKERS then
      trk[new_trk].state := T_CHAIN;
      trk[new_trk].prev := cam_tail;
    elsif vic_start & vic_start_line = new_line then
      trk[new_trk].state := T_WAIT_VIC;
      if recall_done then
        trk[new_trk].state := T_PEND;
      end;
    else
      trk[new_trk].state := T_NEW;
    end;
  end;
end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one tag per set"
  forall s : set_t do
    forall v : way_t do
      forall w : way_t do
        v = w | newest[s][v] = LINES | newest[s][v] != newest[s][w]
      end
    end
  end;

invariant "one tracker per way"
  forall t : trk_t do
    forall u : trk_t do
      t = u | !(trk[t].state = T_SERVICE & trk[u].state = T_SERVICE
                & !isundefined(trk[t].way) & !isundefined(trk[u].way)
                & set_of(trk[t].line) = set_of(trk[u].line)
                & trk[t].way = trk[u].way)
    end
  end;

invariant "newest row"
  forall k : stage_t do
    (k >= 2 & pipe[k].valid) -> pipe[k].row = newest[set_of(pipe[k].line)]
  end;

invariant "interlock"
  forall j : stage_t do
    forall k : stage_t do
      j = k | !pipe[j].valid | !pipe[k].valid
      | set_of(pipe[j].line) != set_of(pipe[k].line)
    end
  end;

invariant "recalled line has no live tracker"
  vic_active -> forall t : trk_t do
                  !(trk[t].state = T_SERVICE & trk[t].line = vic_line)
                end;

invariant "one entry per line in service"
  forall t : trk_t do
    forall u : trk_t do
      t = u | !(trk[t].state = T_SERVICE & trk[u].state = T_SERVICE
                & trk[t].line = trk[u].line)
    end
  end;

-- Waits that nothing would end are lost wakeups.
invariant "chain wakes"
  forall t : trk_t do
    trk[t].state = T_CHAIN -> (live(trk[t].prev) & trk[trk[t].prev].line = trk[t].line)
  end;

invariant "way wait wakes"
  forall t : trk_t do
    trk[t].state = T_WAIT_WAY
    -> exists u : trk_t do holds_way(u, set_of(trk[t].line)) end
  end;

invariant "recall wait wakes"
  forall t : trk_t do
    (trk[t].state = T_WAIT_VIC -> (vic_active & vic_line = trk[t].line))
    & (trk[t].state = T_WAIT_FREE -> vic_active)
  end;

-- ============================================================================
-- Coverage
-- ============================================================================

cover "queue bypass"
  exists k : stage_t do pipe[k].valid & pipe[k].queued end;

cover "recall"
  vic_active;

cover "wait for a way"
  exists t : trk_t do trk[t].state = T_WAIT_WAY end;

cover "wait for a recall"
  exists t : trk_t do trk[t].state = T_WAIT_VIC end;

cover "chained request"
  exists t : trk_t do trk[t].state = T_CHAIN end;

cover "Grant with recall"
  pipe[4].valid & pipe[4].recall;
