-- ============================================================================
-- cvh_pipe.m
-- Cycle model of one slice's trackers and lookup pipeline
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and options
-- ----------------------------------------------------------------------------
const
  CORES             : 2;
  TRACKERS          : 2;
  BUFFERS           : 1;
  ACKS              : 1;
  LINES             : 3;
  SETS              : 2;
  WAYS              : 1;
  BANKS             : 1;
  SLOTS             : 3;
  BANK_BUDGET       : 4;

  -- Stimulus. The scrubber may pass sets 0 to SCRUB_SETS - 1.
  REQUESTS          : true;
  RELEASES          : true;
  SCRUB_SETS        : 0;
  ERRORS            : true;

  -- The CAM ignores an entry that releases in the same cycle.
  CAM_SKIPS_RELEASE : true;

  -- A wait result replays at once when its reason has already cleared.
  WAIT_RECHECK      : true;

  -- P0 counts a bank's queued rows and passes in P1 to P4 against the budget.
  QUEUE_CREDITS     : true;

  -- A line buffer keeps its way busy until the CompAck.
  BUFFER_KEEPS_WAY  : true;

  -- Set recovery drains the CompAck table entries and line buffers of the set.
  RECOVERY_WAITS_ACKS    : true;
  RECOVERY_WAITS_BUFFERS : true;

type
  core_t   : scalarset(CORES);
  trk_t    : 0 .. TRACKERS - 1;
  buf_t    : 0 .. BUFFERS - 1;
  ack_t    : 0 .. ACKS - 1;
  line_t   : 0 .. LINES - 1;
  tag_t    : 0 .. LINES;
  set_t    : 0 .. SETS - 1;
  bank_t   : 0 .. BANKS - 1;
  way_t    : 0 .. WAYS - 1;
  slot_t   : 0 .. SLOTS - 1;
  stage_t  : 1 .. 4;

  op_t     : enum { OP_READ, OP_RELEASE };
  hazard_t : enum { HZ_TRK, HZ_ACK, HZ_BUF };
  kind_t   : enum { PS_LOOKUP, PS_SCRUB, PS_RECOVER };

  -- T_WAIT waits for an older transaction of the line. T_WAIT_VIC waits for
  -- the victim entry to finish its recall, T_WAIT_FREE for it to be free.
  trk_state_t : enum { T_FREE, T_WAIT, T_NEW, T_PEND, T_PIPE, T_SERVICE,
                       T_WAIT_WAY, T_WAIT_VIC, T_WAIT_FREE, T_PARK };

  result_t : enum { RES_HOLD, RES_DONE, RES_WAIT_WAY, RES_WAIT_VIC,
                    RES_WAIT_FREE, RES_PARK, RES_NONE };

  release_t : enum { REL_DONE, REL_ACK, REL_BUF };

  rcv_state_t : enum { R_IDLE, R_DRAIN, R_SNOOP, R_WRITE };

  -- The tag LINES marks an invalid way. The owner stands for the presence
  -- vector, reduced to the one core that may hold the line.
  entry_t : record
    tag   : tag_t;
    owner : core_t;
  end;

  row_t : array [way_t] of entry_t;

  tracker_t : record
    state    : trk_state_t;
    line     : line_t;
    op       : op_t;
    src      : core_t;
    hazard   : hazard_t;
    prev_trk : trk_t;
    prev_ack : ack_t;
    prev_buf : buf_t;
    way      : way_t;
    snoop    : boolean;
    target   : core_t;
    grant    : boolean;
    read     : boolean;
    issued   : boolean;
    buffer   : buf_t;
    fwded    : boolean;
    acked    : boolean;
  end;

  ack_entry_t : record
    valid : boolean;
    trk   : trk_t;
    line  : line_t;
    way   : way_t;
    src   : core_t;
    acked : boolean;
  end;

  buffer_t : record
    valid   : boolean;
    trk     : trk_t;
    line    : line_t;
    way     : way_t;
    src     : core_t;
    granted : boolean;
    sent    : boolean;
    current : boolean;
    acked   : boolean;
  end;

  pass_t : record
    valid  : boolean;
    kind   : kind_t;
    trk    : trk_t;
    set    : set_t;
    line   : line_t;
    op     : op_t;
    slot   : slot_t;
    row    : row_t;
    busy   : array [way_t] of boolean;
    result : result_t;
    way    : way_t;
    recall : boolean;
    hit    : boolean;
    target : core_t;
  end;

  res_t : record
    valid  : boolean;
    trk    : trk_t;
    result : result_t;
    way    : way_t;
    recall : boolean;
    victim : line_t;
    hit    : boolean;
    target : core_t;
  end;

  qslot_t : record
    valid : boolean;
    set   : set_t;
    row   : row_t;
    rank  : slot_t;
  end;

  -- CompAck owed by a core for a line: the tracker or line buffer it quotes
  owed_t : record
    valid  : boolean;
    hazard : hazard_t;
    trk    : trk_t;
    buffer : buf_t;
  end;

  -- CompData forwarded by a snooped core, in flight to the requester
  forward_t : record
    valid : boolean;
    line  : line_t;
    trk   : trk_t;
  end;

  request_t : record
    valid  : boolean;
    queued : boolean;
    line   : line_t;
    op     : op_t;
  end;

var
  trk     : array [trk_t] of tracker_t;
  acks    : array [ack_t] of ack_entry_t;
  bufs    : array [buf_t] of buffer_t;
  pipe    : array [stage_t] of pass_t;
  res     : res_t;
  ram     : array [set_t] of row_t;
  queue   : array [slot_t] of qslot_t;
  newest  : array [set_t] of row_t;
  vic_active : boolean;
  vic_line   : line_t;
  rcv_state  : rcv_state_t;
  rcv_set    : set_t;

  -- Cores and memory
  copy    : array [core_t] of array [line_t] of boolean;
  granted : array [core_t] of array [line_t] of boolean;
  owed    : array [core_t] of array [line_t] of owed_t;
  req     : array [core_t] of request_t;
  fwd     : array [core_t] of forward_t;
  mem_current : array [line_t] of boolean;
  drain   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function set_of(l : line_t) : set_t;
begin
  return (l * SETS) / LINES;
end;

function bank_of(s : set_t) : bank_t;
begin
  return s % BANKS;
end;


function live(t : trk_t) : boolean;
begin
  return trk[t].state != T_FREE;
end;

function in_row(r : row_t; l : line_t) : boolean;
begin
  return exists w : way_t do r[w].tag = l end;
end;

function acking(t : trk_t) : boolean;
begin
  return exists i : ack_t do acks[i].valid & acks[i].trk = t end;
end;

function trk_holds(t : trk_t; s : set_t) : boolean;
begin
  return trk[t].state = T_SERVICE & !isundefined(trk[t].way) & set_of(trk[t].line) = s;
end;

function ack_holds(i : ack_t; s : set_t) : boolean;
begin
  return acks[i].valid & set_of(acks[i].line) = s;
end;

function buf_holds(b : buf_t; s : set_t) : boolean;
begin
  return BUFFER_KEEPS_WAY & bufs[b].valid & set_of(bufs[b].line) = s;
end;

function way_busy(s : set_t; w : way_t) : boolean;
begin
  return (exists t : trk_t do trk_holds(t, s) & trk[t].way = w end)
       | (exists i : ack_t do ack_holds(i, s) & acks[i].way = w end)
       | (exists b : buf_t do buf_holds(b, s) & bufs[b].way = w end);
end;

function set_in_flight(s : set_t) : boolean;
begin
  return exists k : stage_t do pipe[k].valid & pipe[k].set = s end;
end;

function bank_load(b : bank_t) : 0 .. SLOTS + 4;
var n : 0 .. SLOTS + 4;
begin
  n := 0;
  for k : stage_t do
    if pipe[k].valid & bank_of(pipe[k].set) = b then
      n := n + 1;
    end;
  end;
  for i : slot_t do
    if queue[i].valid & bank_of(queue[i].set) = b then
      n := n + 1;
    end;
  end;
  return n;
end;

function bank_rows(b : bank_t) : 0 .. SLOTS;
var n : 0 .. SLOTS;
begin
  n := 0;
  for i : slot_t do
    if queue[i].valid & bank_of(queue[i].set) = b then
      n := n + 1;
    end;
  end;
  return n;
end;

function queued_rows() : 0 .. SLOTS;
var n : 0 .. SLOTS;
begin
  n := 0;
  for i : slot_t do
    if queue[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- P0 may issue a pass of set s.
function may_issue(s : set_t) : boolean;
begin
  if set_in_flight(s) then
    return false;
  elsif QUEUE_CREDITS then
    return bank_load(bank_of(s)) < BANK_BUDGET;
  else
    return queued_rows() < SLOTS;
  end;
end;

function issuable(t : trk_t) : boolean;
begin
  return trk[t].state = T_PEND & may_issue(set_of(trk[t].line));
end;

function recovery_ready() : boolean;
begin
  return rcv_state = R_WRITE & may_issue(rcv_set);
end;

-- A read whose only wait left is its CompAck, or whose data is handed to a
-- line buffer, can release.
function releasable(t : trk_t) : boolean;
begin
  if trk[t].state != T_SERVICE then
    return false;
  elsif trk[t].op = OP_RELEASE then
    return true;
  else
    return !trk[t].snoop & !trk[t].grant & !trk[t].read
           & (trk[t].issued
              | (trk[t].fwded & (trk[t].acked
                                 | exists i : ack_t do !acks[i].valid end)));
  end;
end;

-- Youngest live tracker of the line, the one that no other entry waits on.
-- TRACKERS stands for none.
function chain_tail(l : line_t; skip : 0 .. TRACKERS) : 0 .. TRACKERS;
var tail : 0 .. TRACKERS;
begin
  tail := TRACKERS;
  for t : trk_t do
    if live(t) & t != skip & trk[t].line = l
       & !(exists u : trk_t do
             live(u) & u != skip & trk[u].state = T_WAIT & trk[u].hazard = HZ_TRK
             & trk[u].prev_trk = t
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

procedure clear_tracker(t : trk_t);
begin
  undefine trk[t];
  trk[t].state := T_FREE;
end;

procedure clear_ack(i : ack_t);
begin
  undefine acks[i];
  acks[i].valid := false;
end;

procedure clear_buffer(b : buf_t);
begin
  undefine bufs[b];
  bufs[b].valid := false;
end;

procedure wake_set(s : set_t);
begin
  for u : trk_t do
    if trk[u].state = T_WAIT_WAY & set_of(trk[u].line) = s then
      trk[u].state := T_PEND;
    end;
  end;
end;

-- Data values are reduced to whether memory holds the last store. A copy
-- always holds it, which "stale CompData" and "single writer" enforce.
procedure core_drop(c : core_t; l : line_t);
begin
  if copy[c][l] then
    mem_current[l] := true;
  end;
  copy[c][l] := false;
end;

procedure core_fill(c : core_t; l : line_t; current : boolean);
begin
  assert req[c].valid & !req[c].queued & req[c].line = l & req[c].op = OP_READ
    "CompData without a request";
  assert current "stale CompData";
  assert !owed[c][l].valid "CompAck slot in use";
  copy[c][l] := true;
  granted[c][l] := false;
  undefine req[c];
  req[c].valid := false;
end;

-- ============================================================================
-- Startstate
-- ============================================================================

startstate
begin
  for t : trk_t do
    clear_tracker(t);
  end;
  for i : ack_t do
    clear_ack(i);
  end;
  for b : buf_t do
    clear_buffer(b);
  end;
  for k : stage_t do
    clear_pass(k);
  end;
  undefine res;
  res.valid := false;
  for s : set_t do
    for w : way_t do
      undefine ram[s][w];
      ram[s][w].tag := LINES;
    end;
    newest[s] := ram[s];
  end;
  for i : slot_t do
    undefine queue[i];
    queue[i].valid := false;
  end;
  vic_active := false;
  undefine vic_line;
  rcv_state := R_IDLE;
  undefine rcv_set;

  undefine owed;
  for c : core_t do
    for l : line_t do
      copy[c][l] := false;
      granted[c][l] := false;
      owed[c][l].valid := false;
    end;
    undefine req[c];
    req[c].valid := false;
    undefine fwd[c];
    fwd[c].valid := false;
  end;
  for l : line_t do
    mem_current[l] := true;
  end;
  drain := false;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Inputs per cycle: at most one allocation and the free tracker it takes,
-- the trackers picked for replay and release, the end of a recall, a
-- scrubber pass and an uncorrectable entry at P3.
ruleset alloc : boolean; arrive : core_t; alloc_trk : trk_t; pick : trk_t;
        rel_pick : trk_t; recall_done : boolean; scrub : 0 .. SCRUB_SETS;
        upset : boolean do

rule "cycle"
  (!alloc | (REQUESTS & req[arrive].valid & req[arrive].queued
             & trk[alloc_trk].state = T_FREE))
  & (alloc | alloc_trk = 0)
  & ((exists t : trk_t do releasable(t) end) -> releasable(rel_pick))
  & (!(exists t : trk_t do releasable(t) end) -> rel_pick = 0)
  & (!recall_done | vic_active)
  & ((exists t : trk_t do issuable(t) end) -> issuable(pick))
  & (!(exists t : trk_t do issuable(t) end) -> pick = 0)
  & (!upset | (ERRORS & rcv_state = R_IDLE & pipe[3].valid & pipe[3].kind = PS_LOOKUP))
==>
var rel_valid      : boolean;
    rel_trk        : trk_t;
    rel_kind       : release_t;
    rel_ack        : ack_t;
    ack_free       : array [ack_t] of boolean;
    buf_free       : array [buf_t] of boolean;
    cam_tail       : 0 .. TRACKERS;
    new_trk        : trk_t;
    new_src        : core_t;
    issue          : boolean;
    p1             : pass_t;
    p4             : pass_t;
    res_next       : res_t;
    wrote          : boolean;
    write_set      : set_t;
    write_row      : row_t;
    victim_way     : way_t;
    found          : boolean;
    bank_read      : array [bank_t] of boolean;
    drained        : array [slot_t] of boolean;
    oldest         : slot_t;
    free_slot      : slot_t;
    vic_start      : boolean;
    vic_start_line : line_t;
    mark           : boolean;
    recover_taken  : boolean;
    held           : boolean;
begin
  vic_start := vic_active;
  if vic_active then
    vic_start_line := vic_line;
  end;

  -- --------------------------------------------------------------------------
  -- Release choice, CompAck table and line buffer frees
  -- --------------------------------------------------------------------------
  -- One tracker releases per cycle, picked among the ready ones.
  rel_valid := releasable(rel_pick);
  if rel_valid then
    rel_trk := rel_pick;
  end;
  if rel_valid then
    if trk[rel_trk].op = OP_RELEASE | trk[rel_trk].acked then
      rel_kind := REL_DONE;
    elsif trk[rel_trk].issued then
      rel_kind := REL_BUF;
    else
      rel_kind := REL_ACK;
      for i : ack_t do
        if isundefined(rel_ack) & !acks[i].valid then
          rel_ack := i;
        end;
      end;
    end;
  end;
  for i : ack_t do
    ack_free[i] := acks[i].valid & acks[i].acked;
  end;
  for b : buf_t do
    buf_free[b] := bufs[b].valid & bufs[b].acked;
  end;

  -- --------------------------------------------------------------------------
  -- P0: recovery pass, replays, new candidate, scrubber
  -- --------------------------------------------------------------------------
  issue := false;
  recover_taken := false;
  undefine p1;
  if recovery_ready() then
    issue := true;
    recover_taken := true;
    p1.kind := PS_RECOVER;
    p1.set := rcv_set;
  elsif issuable(pick) then
    issue := true;
    p1.kind := PS_LOOKUP;
    p1.trk := pick;
  else
    for t : trk_t do
      if !issue & trk[t].state = T_NEW & may_issue(set_of(trk[t].line)) then
        issue := true;
        p1.kind := PS_LOOKUP;
        p1.trk := t;
      end;
    end;
    if !issue & scrub != SCRUB_SETS then
      if may_issue(scrub) then
        issue := true;
        p1.kind := PS_SCRUB;
        p1.set := scrub;
      end;
    end;
  end;
  p1.valid := issue;
  if issue & p1.kind = PS_LOOKUP then
    p1.line := trk[p1.trk].line;
    p1.op := trk[p1.trk].op;
    p1.set := set_of(p1.line);
  end;

  -- --------------------------------------------------------------------------
  -- P4: transition, row pushed, result registered
  -- --------------------------------------------------------------------------
  undefine res_next;
  res_next.valid := false;
  wrote := false;
  p4 := pipe[4];
  if p4.valid then
    write_set := p4.set;
    write_row := p4.row;
    assert p4.row = newest[p4.set] "pass wrote from a stale row";
    switch p4.kind
    case PS_SCRUB:
      wrote := true;
    case PS_RECOVER:
      for w : way_t do
        undefine write_row[w];
        write_row[w].tag := LINES;
      end;
      wrote := true;
    case PS_LOOKUP:
      res_next.valid := true;
      res_next.trk := p4.trk;
      res_next.result := p4.result;
      res_next.recall := false;
      res_next.hit := p4.hit;
      if p4.hit then
        res_next.target := p4.target;
      end;
      if p4.result = RES_HOLD | p4.result = RES_DONE then
        -- Later requests to a line are looked up only after the CompAck.
        assert forall c : core_t do !owed[c][p4.line].valid end
          "lookup before the previous CompAck";
        assert !(exists i : ack_t do acks[i].valid & acks[i].line = p4.line end)
          & !(exists b : buf_t do bufs[b].valid & bufs[b].line = p4.line end)
          & !(exists t : trk_t do trk[t].state = T_SERVICE & trk[t].line = p4.line end)
          "lookup while another transaction of the line is live";
        if p4.op = OP_READ then
          if !p4.hit then
            assert !(exists w : way_t do
                       newest[write_set][w].tag = p4.line
                       & newest[write_set][w].owner != trk[p4.trk].src
                     end) "Grant for a line held by another core";
            assert !(vic_active & vic_line = p4.line) "Grant for a line under recall";
          end;
          if p4.recall then
            assert !vic_active "victim entry in use";
            res_next.recall := true;
            res_next.victim := write_row[p4.way].tag;
          end;
          write_row[p4.way].tag := p4.line;
          write_row[p4.way].owner := trk[p4.trk].src;
          res_next.way := p4.way;
        else
          -- A WriteBack from a core that is no longer the owner is stale.
          for w : way_t do
            if write_row[w].tag = p4.line & write_row[w].owner = trk[p4.trk].src then
              undefine write_row[w];
              write_row[w].tag := LINES;
            end;
          end;
        end;
        wrote := true;
      end;
    end;
    if wrote then
      newest[write_set] := write_row;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- P3: tag compare, victim choice, recall and mark checks
  -- --------------------------------------------------------------------------
  mark := false;
  pipe[4] := pipe[3];
  if pipe[4].valid & pipe[4].kind = PS_LOOKUP then
    alias p : pipe[4] do
      p.recall := false;
      p.hit := false;
      if upset | (rcv_state != R_IDLE & rcv_set = p.set) then
        p.result := RES_PARK;
        mark := upset;
      elsif vic_active & vic_line = p.line then
        p.result := RES_WAIT_VIC;
      elsif p.op = OP_RELEASE then
        p.result := RES_DONE;
      elsif in_row(p.row, p.line) then
        p.result := RES_HOLD;
        for w : way_t do
          if p.row[w].tag = p.line then
            p.way := w;
            p.hit := p.row[w].owner != trk[p.trk].src;
            p.target := p.row[w].owner;
          end;
        end;
      else
        found := false;
        for w : way_t do
          if !found & p.row[w].tag = LINES then
            found := true;
            p.way := w;
          end;
        end;
        if found then
          p.result := RES_HOLD;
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
            p.recall := true;
            p.way := victim_way;
          end;
        end;
      end;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- P2: queued row read in place of the bank output
  -- --------------------------------------------------------------------------
  pipe[3] := pipe[2];
  if pipe[3].valid & !isundefined(pipe[3].slot) then
    assert queue[pipe[3].slot].valid & queue[pipe[3].slot].set = pipe[3].set
      "matched slot lost before P2";
    pipe[3].row := queue[pipe[3].slot].row;
  end;

  -- --------------------------------------------------------------------------
  -- P1: bank read, queue match, busy-way query
  -- --------------------------------------------------------------------------
  for b : bank_t do
    bank_read[b] := false;
  end;
  pipe[2] := pipe[1];
  if pipe[2].valid then
    alias p : pipe[2] do
      p.row := ram[p.set];
      bank_read[bank_of(p.set)] := true;
      for i : slot_t do
        if queue[i].valid & queue[i].set = p.set then
          if isundefined(p.slot) then
            p.slot := i;
          elsif queue[i].rank > queue[p.slot].rank then
            p.slot := i;
          end;
        end;
      end;
      if p.kind = PS_LOOKUP then
        for w : way_t do
          p.busy[w] := way_busy(p.set, w);
        end;
      end;
    end;
  end;
  pipe[1] := p1;

  -- --------------------------------------------------------------------------
  -- Write queue: every bank not read writes its oldest row
  -- --------------------------------------------------------------------------
  for i : slot_t do
    drained[i] := false;
  end;
  for b : bank_t do
    if !bank_read[b] then
      undefine oldest;
      for i : slot_t do
        if queue[i].valid & bank_of(queue[i].set) = b then
          if isundefined(oldest) then
            oldest := i;
          elsif queue[i].rank < queue[oldest].rank then
            oldest := i;
          end;
        end;
      end;
      if !isundefined(oldest) then
        ram[queue[oldest].set] := queue[oldest].row;
        drained[oldest] := true;
      end;
    end;
  end;
  for i : slot_t do
    if drained[i] then
      for j : slot_t do
        if queue[j].valid & !drained[j] & queue[j].rank > queue[i].rank then
          queue[j].rank := queue[j].rank - 1;
        end;
      end;
    end;
  end;
  for i : slot_t do
    if drained[i] then
      undefine queue[i];
      queue[i].valid := false;
    end;
  end;
  if wrote then
    undefine free_slot;
    for i : slot_t do
      if isundefined(free_slot) & !queue[i].valid then
        free_slot := i;
      end;
    end;
    assert !isundefined(free_slot) "write queue overflow";
    queue[free_slot].valid := true;
    queue[free_slot].set := write_set;
    queue[free_slot].row := write_row;
    queue[free_slot].rank := queued_rows() - 1;
  end;

  -- --------------------------------------------------------------------------
  -- Trackers: issue and result
  -- --------------------------------------------------------------------------
  for t : trk_t do
    if trk[t].state = T_NEW then
      trk[t].state := T_PEND;
    end;
  end;
  if issue & p1.kind = PS_LOOKUP then
    trk[p1.trk].state := T_PIPE;
  end;

  -- Result of the pass that left P4 last cycle
  if res.valid then
    alias t : res.trk do
      switch res.result
      case RES_HOLD:
        trk[t].state := T_SERVICE;
        trk[t].way := res.way;
        trk[t].fwded := false;
        trk[t].acked := false;
        trk[t].issued := false;
        trk[t].snoop := res.hit;
        if res.hit then
          trk[t].target := res.target;
        end;
        trk[t].grant := !res.hit;
        trk[t].read := !res.hit;
      case RES_DONE:
        trk[t].state := T_SERVICE;
        undefine trk[t].way;
        trk[t].fwded := false;
        trk[t].acked := false;
        trk[t].issued := false;
        trk[t].snoop := false;
        trk[t].grant := false;
        trk[t].read := false;
      case RES_WAIT_WAY:
        trk[t].state := T_WAIT_WAY;
        -- The entry that frees in this cycle counts as gone.
        held := exists u : trk_t do
                  trk_holds(u, set_of(trk[t].line))
                  & !(rel_valid & u = rel_trk
                      & (rel_kind = REL_DONE | (rel_kind = REL_BUF & !BUFFER_KEEPS_WAY)))
                end
              | exists i : ack_t do ack_holds(i, set_of(trk[t].line)) & !ack_free[i] end
              | exists b : buf_t do buf_holds(b, set_of(trk[t].line)) & !buf_free[b] end
              | (rel_valid & rel_kind = REL_ACK
                 & trk_holds(rel_trk, set_of(trk[t].line)));
        if WAIT_RECHECK & !held then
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
      case RES_PARK:
        trk[t].state := T_PARK;
      end;
    end;
    if res.recall then
      vic_active := true;
      vic_line := res.victim;
    end;
  end;
  res := res_next;

  -- --------------------------------------------------------------------------
  -- Set recovery
  -- --------------------------------------------------------------------------
  -- A pass that read the mark before it cleared is woken as well, so the
  -- wake is applied after this cycle's results.
  if recover_taken then
    for u : trk_t do
      if trk[u].state = T_PARK then
        trk[u].state := T_PEND;
      end;
    end;
    rcv_state := R_IDLE;
    undefine rcv_set;
  elsif rcv_state = R_DRAIN then
    if !(exists t : trk_t do trk[t].state = T_SERVICE & set_of(trk[t].line) = rcv_set end)
       & !(RECOVERY_WAITS_ACKS
           & exists i : ack_t do acks[i].valid & set_of(acks[i].line) = rcv_set end)
       & !(RECOVERY_WAITS_BUFFERS
           & exists b : buf_t do bufs[b].valid & set_of(bufs[b].line) = rcv_set end)
       & !(vic_active & set_of(vic_line) = rcv_set) then
      rcv_state := R_SNOOP;
    end;
  end;
  if mark then
    rcv_state := R_DRAIN;
    rcv_set := pipe[4].set;
  end;

  -- --------------------------------------------------------------------------
  -- Release, CompAck table and line buffer frees
  -- --------------------------------------------------------------------------
  if rel_valid then
    alias t : trk[rel_trk] do
      switch rel_kind
      case REL_DONE:
        if t.op = OP_RELEASE then
          undefine req[t.src];
          req[t.src].valid := false;
        end;
        for u : trk_t do
          if trk[u].state = T_WAIT & trk[u].hazard = HZ_TRK & trk[u].prev_trk = rel_trk then
            trk[u].state := T_PEND;
            undefine trk[u].hazard;
            undefine trk[u].prev_trk;
          end;
        end;
        if !isundefined(t.way) then
          wake_set(set_of(t.line));
        end;
      case REL_ACK:
        acks[rel_ack].valid := true;
        acks[rel_ack].trk := rel_trk;
        acks[rel_ack].line := t.line;
        acks[rel_ack].way := t.way;
        acks[rel_ack].src := t.src;
        acks[rel_ack].acked := false;
        for u : trk_t do
          if trk[u].state = T_WAIT & trk[u].hazard = HZ_TRK & trk[u].prev_trk = rel_trk then
            trk[u].hazard := HZ_ACK;
            undefine trk[u].prev_trk;
            trk[u].prev_ack := rel_ack;
          end;
        end;
      case REL_BUF:
        undefine bufs[t.buffer].trk;
        if !BUFFER_KEEPS_WAY then
          wake_set(set_of(t.line));
        end;
        for u : trk_t do
          if trk[u].state = T_WAIT & trk[u].hazard = HZ_TRK & trk[u].prev_trk = rel_trk then
            trk[u].hazard := HZ_BUF;
            undefine trk[u].prev_trk;
            trk[u].prev_buf := t.buffer;
          end;
        end;
      end;
    end;
  end;

  for i : ack_t do
    if ack_free[i] then
      for u : trk_t do
        if trk[u].state = T_WAIT & trk[u].hazard = HZ_ACK & trk[u].prev_ack = i then
          trk[u].state := T_PEND;
          undefine trk[u].hazard;
          undefine trk[u].prev_ack;
        end;
      end;
      wake_set(set_of(acks[i].line));
      clear_ack(i);
    end;
  end;
  for b : buf_t do
    if buf_free[b] then
      for u : trk_t do
        if trk[u].state = T_WAIT & trk[u].hazard = HZ_BUF & trk[u].prev_buf = b then
          trk[u].state := T_PEND;
          undefine trk[u].hazard;
          undefine trk[u].prev_buf;
        end;
      end;
      if BUFFER_KEEPS_WAY then
        wake_set(set_of(bufs[b].line));
      end;
      clear_buffer(b);
    end;
  end;

  -- --------------------------------------------------------------------------
  -- Recall end
  -- --------------------------------------------------------------------------
  if recall_done & vic_start then
    for c : core_t do
      assert !granted[c][vic_start_line] "recall of a granted line";
      core_drop(c, vic_start_line);
    end;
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

  -- --------------------------------------------------------------------------
  -- Allocation and hazard compare
  -- --------------------------------------------------------------------------
  -- The compare sees the trackers at the start of the cycle, less the one
  -- that releases, and the CompAck table and line buffers as written in
  -- this cycle.
  if alloc then
    new_src := arrive;
    new_trk := alloc_trk;
    if CAM_SKIPS_RELEASE & rel_valid then
      cam_tail := chain_tail(req[new_src].line, rel_trk);
    else
      cam_tail := chain_tail(req[new_src].line, TRACKERS);
    end;
  end;

  if rel_valid then
    clear_tracker(rel_trk);
  end;

  if alloc then
    alias n : trk[new_trk] do
      n.line := req[new_src].line;
      n.op := req[new_src].op;
      n.src := new_src;
      req[new_src].queued := false;
      if cam_tail != TRACKERS then
        n.state := T_WAIT;
        n.hazard := HZ_TRK;
        n.prev_trk := cam_tail;
      elsif exists i : ack_t do acks[i].valid & acks[i].line = n.line end then
        n.state := T_WAIT;
        n.hazard := HZ_ACK;
        for i : ack_t do
          if acks[i].valid & acks[i].line = n.line then
            n.prev_ack := i;
          end;
        end;
      elsif exists b : buf_t do bufs[b].valid & bufs[b].line = n.line end then
        n.state := T_WAIT;
        n.hazard := HZ_BUF;
        for b : buf_t do
          if bufs[b].valid & bufs[b].line = n.line then
            n.prev_buf := b;
          end;
        end;
      elsif vic_start & vic_start_line = n.line then
        n.state := T_WAIT_VIC;
        if recall_done then
          n.state := T_PEND;
        end;
      else
        n.state := T_NEW;
      end;
    end;
  end;
end;

end;

-- ============================================================================
-- Tracker service, between clock edges
-- ============================================================================

ruleset t : trk_t do
  alias e : trk[t] do

  -- The snoop names the tracker, so it waits for the previous CompAck.
  rule "snoop answered"
    e.state = T_SERVICE & e.op = OP_READ & e.snoop & !acking(t)
  ==>
  begin
    e.snoop := false;
    if copy[e.target][e.line] then
      assert !granted[e.src][e.line] "forward to a granted core";
      assert !fwd[e.src].valid "forward slot in use";
      copy[e.target][e.line] := false;
      fwd[e.src].valid := true;
      fwd[e.src].line := e.line;
      fwd[e.src].trk := t;
      e.fwded := true;
    else
      e.read := true;
    end;
  end;

  rule "Grant accepted"
    e.state = T_SERVICE & e.op = OP_READ & e.grant & !acking(t)
  ==>
  begin
    assert req[e.src].valid & req[e.src].line = e.line "Grant without a request";
    granted[e.src][e.line] := true;
    e.grant := false;
    if e.issued then
      bufs[e.buffer].granted := true;
    end;
  end;

  -- The read names the line buffer, so it may go while the tracker is acking.
  ruleset b : buf_t do
    rule "read issued"
      e.state = T_SERVICE & e.op = OP_READ & e.read & !bufs[b].valid
      & forall a : buf_t do a >= b | bufs[a].valid end
    ==>
    begin
      e.read := false;
      e.issued := true;
      e.buffer := b;
      bufs[b].valid := true;
      bufs[b].trk := t;
      bufs[b].line := e.line;
      bufs[b].way := e.way;
      bufs[b].src := e.src;
      bufs[b].granted := !e.grant;
      bufs[b].sent := false;
      bufs[b].current := mem_current[e.line];
      bufs[b].acked := false;
    end;
  end;

  endalias;
end;

ruleset b : buf_t do
  alias f : bufs[b] do

  -- Both beats are in whenever CompData may go, so the data arrival and the
  -- send are one step.
  rule "CompData from the line buffer"
    f.valid & f.granted & !f.sent
  ==>
  begin
    core_fill(f.src, f.line, f.current);
    owed[f.src][f.line].valid := true;
    owed[f.src][f.line].hazard := HZ_BUF;
    owed[f.src][f.line].buffer := b;
    f.sent := true;
  end;

  endalias;
end;

-- ============================================================================
-- Cores
-- ============================================================================

ruleset c : core_t do
  rule "forwarded CompData"
    fwd[c].valid
  ==>
  begin
    core_fill(c, fwd[c].line, true);
    owed[c][fwd[c].line].valid := true;
    owed[c][fwd[c].line].hazard := HZ_TRK;
    owed[c][fwd[c].line].trk := fwd[c].trk;
    undefine fwd[c];
    fwd[c].valid := false;
  end;
end;

ruleset c : core_t; l : line_t do

  rule "core read"
    REQUESTS & !drain & !req[c].valid & !copy[c][l] & !granted[c][l]
  ==>
  begin
    req[c].valid := true;
    req[c].queued := true;
    req[c].line := l;
    req[c].op := OP_READ;
  end;

  -- WriteBack, with the data written to memory as it leaves the core
  rule "core release"
    RELEASES & !drain & !req[c].valid & copy[c][l]
  ==>
  begin
    core_drop(c, l);
    req[c].valid := true;
    req[c].queued := true;
    req[c].line := l;
    req[c].op := OP_RELEASE;
  end;

  rule "core store"
    !drain & copy[c][l] & mem_current[l]
  ==>
  begin
    mem_current[l] := false;
  end;

  -- A CompAck belongs to the table entry of the tracker it names, if any.
  rule "CompAck"
    owed[c][l].valid
  ==>
  var found : boolean;
  begin
    found := false;
    if owed[c][l].hazard = HZ_BUF then
      alias f : bufs[owed[c][l].buffer] do
        assert f.valid & f.sent & !f.acked & f.line = l & f.src = c "unexpected CompAck";
        f.acked := true;
      end;
    else
      for i : ack_t do
        if acks[i].valid & acks[i].trk = owed[c][l].trk then
          assert !acks[i].acked & acks[i].line = l & acks[i].src = c
            "CompAck for another transaction";
          acks[i].acked := true;
          found := true;
        end;
      end;
      if !found then
        alias e : trk[owed[c][l].trk] do
          assert e.state = T_SERVICE & e.op = OP_READ & e.fwded & !e.acked
                 & e.line = l & e.src = c "unexpected CompAck";
          e.acked := true;
        end;
      end;
    end;
    undefine owed[c][l];
    owed[c][l].valid := false;
  end;
end;

-- The scrubber finds an uncorrectable entry. Its own pass is left out, and
-- the interlock it would hold is kept by the guard.
ruleset s : set_t do
  rule "scrubber finds an error"
    ERRORS & rcv_state = R_IDLE & !set_in_flight(s)
  ==>
  begin
    rcv_state := R_DRAIN;
    rcv_set := s;
  end;
end;

-- Every core invalidates the lines of the set and writes back dirty copies.
rule "SnpInvalidateSet answered"
  rcv_state = R_SNOOP
==>
begin
  for c : core_t do
    for l : line_t do
      if set_of(l) = rcv_set then
        assert !granted[c][l] "SnpInvalidateSet to a granted core";
        core_drop(c, l);
      end;
    end;
  end;
  rcv_state := R_WRITE;
end;

-- ============================================================================
-- Drain
-- ============================================================================

-- Once drain is set the cores start nothing new. The check runs with
-- stuttering detection, so a state in which no rule changes anything is a
-- deadlock unless it is quiescent, where drain clears.
function quiescent() : boolean;
begin
  return !vic_active & rcv_state = R_IDLE & !res.valid
    & (forall t : trk_t do trk[t].state = T_FREE end)
    & (forall i : ack_t do !acks[i].valid end)
    & (forall b : buf_t do !bufs[b].valid end)
    & (forall k : stage_t do !pipe[k].valid end)
    & (forall i : slot_t do !queue[i].valid end)
    & (forall c : core_t do
         !req[c].valid & !fwd[c].valid & forall l : line_t do !owed[c][l].valid end
       end);
end;

rule "drain start"
  REQUESTS & !drain
==>
begin
  drain := true;
end;

rule "drain done"
  drain & quiescent()
==>
begin
  drain := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "single writer"
  forall l : line_t do
    forall c : core_t do
      (copy[c][l] | granted[c][l])
      -> forall o : core_t do o = c | (!copy[o][l] & !granted[o][l]) end
    end
  end;

invariant "one tag per set"
  forall s : set_t do
    forall v : way_t do
      forall w : way_t do
        v = w | newest[s][v].tag = LINES | newest[s][v].tag != newest[s][w].tag
      end
    end
  end;

-- Every holder of a way is a tracker in service, a table entry or a line
-- buffer, and all holders of one way hold one line.
function holder_line(s : set_t; w : way_t; l : line_t) : boolean;
begin
  return (exists t : trk_t do trk_holds(t, s) & trk[t].way = w & trk[t].line = l end)
       | (exists i : ack_t do ack_holds(i, s) & acks[i].way = w & acks[i].line = l end)
       | (exists b : buf_t do buf_holds(b, s) & bufs[b].way = w & bufs[b].line = l end);
end;

invariant "one line per way"
  forall s : set_t do
    forall w : way_t do
      forall l : line_t do
        forall m : line_t do
          l = m | !holder_line(s, w, l) | !holder_line(s, w, m)
        end
      end
    end
  end;

invariant "newest row"
  forall k : stage_t do
    (k >= 3 & pipe[k].valid) -> pipe[k].row = newest[pipe[k].set]
  end;

invariant "interlock"
  forall j : stage_t do
    forall k : stage_t do
      j = k | !pipe[j].valid | !pipe[k].valid | pipe[j].set != pipe[k].set
    end
  end;

-- A bank that is not read always drains, so the budget keeps at most two
-- rows of one bank waiting.
invariant "rows per bank"
  forall b : bank_t do bank_rows(b) <= 2 end;

invariant "recalled line has no live transaction"
  vic_active -> (forall t : trk_t do !(trk[t].state = T_SERVICE & trk[t].line = vic_line) end
                 & forall i : ack_t do !(acks[i].valid & acks[i].line = vic_line) end
                 & forall b : buf_t do !(bufs[b].valid & bufs[b].line = vic_line) end);

-- Waits that nothing would end are lost wakeups.
invariant "chain wakes"
  forall t : trk_t do
    trk[t].state = T_WAIT
    -> ((trk[t].hazard = HZ_TRK & live(trk[t].prev_trk)
         & trk[trk[t].prev_trk].line = trk[t].line)
        | (trk[t].hazard = HZ_ACK & acks[trk[t].prev_ack].valid
           & acks[trk[t].prev_ack].line = trk[t].line)
        | (trk[t].hazard = HZ_BUF & bufs[trk[t].prev_buf].valid
           & bufs[trk[t].prev_buf].line = trk[t].line))
  end;

invariant "way wait wakes"
  forall t : trk_t do
    trk[t].state = T_WAIT_WAY
    -> (exists u : trk_t do trk_holds(u, set_of(trk[t].line)) end
        | exists i : ack_t do ack_holds(i, set_of(trk[t].line)) end
        | exists b : buf_t do buf_holds(b, set_of(trk[t].line)) end)
  end;

invariant "recall wait wakes"
  forall t : trk_t do
    (trk[t].state = T_WAIT_VIC -> (vic_active & vic_line = trk[t].line))
    & (trk[t].state = T_WAIT_FREE -> vic_active)
  end;

invariant "park wakes"
  forall t : trk_t do
    trk[t].state = T_PARK -> rcv_state != R_IDLE
  end;

-- ============================================================================
-- Coverage
-- ============================================================================

cover "queue bypass"
  SETS = 1 | exists k : stage_t do pipe[k].valid & !isundefined(pipe[k].slot) end;

cover "recall"
  !REQUESTS | LINES = SETS | vic_active;

cover "wait for a way"
  !REQUESTS | LINES = SETS | exists t : trk_t do trk[t].state = T_WAIT_WAY end;

cover "wait for a recall"
  !REQUESTS | LINES = SETS | exists t : trk_t do trk[t].state = T_WAIT_VIC end;

cover "chained request"
  !REQUESTS | exists t : trk_t do trk[t].state = T_WAIT & trk[t].hazard = HZ_TRK end;

cover "wait for a CompAck table entry"
  !REQUESTS | exists t : trk_t do trk[t].state = T_WAIT & trk[t].hazard = HZ_ACK end;

cover "wait for a line buffer"
  !REQUESTS | exists t : trk_t do trk[t].state = T_WAIT & trk[t].hazard = HZ_BUF end;

cover "tracker reused while acking"
  !REQUESTS | exists t : trk_t do live(t) & acking(t) end;

cover "Grant held by a table entry"
  !REQUESTS | SETS = 1 | exists t : trk_t do trk[t].state = T_SERVICE & trk[t].grant & acking(t) end;

cover "parked lookup"
  !ERRORS | exists t : trk_t do trk[t].state = T_PARK end;

cover "recovery waits for a line buffer"
  !ERRORS | !REQUESTS | (rcv_state = R_DRAIN
             & exists b : buf_t do bufs[b].valid & set_of(bufs[b].line) = rcv_set end);

cover "recovery waits for a table entry"
  !ERRORS | !REQUESTS
  | (rcv_state = R_DRAIN
     & exists i : ack_t do acks[i].valid & set_of(acks[i].line) = rcv_set end);

cover "recovery pass"
  !ERRORS | exists k : stage_t do pipe[k].valid & pipe[k].kind = PS_RECOVER end;

cover "two banks queued"
  BANKS = 1 | exists i : slot_t do exists j : slot_t do
                queue[i].valid & queue[j].valid
                & bank_of(queue[i].set) != bank_of(queue[j].set) end end;

cover "queue full"
  SCRUB_SETS = 0 | queued_rows() = SLOTS;
