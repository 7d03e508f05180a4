-- ============================================================================
-- cvh_msg.m
-- Message-level model of the home protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  CORES             : 3;
  LINES             : 1;
  WAYS              : 1;
  VALUES            : 2;
  CORE_REQUESTS     : 1;
  MEMORY_ERRORS     : true;

  -- A clean copy may be dropped without Evict.
  SILENT_DROP       : true;

  -- Keep a Grant ahead of the CompData of the same transaction at the core.
  -- Clearing it lets m_dat overtake m_rsp, which the ports do not forbid.
  GRANT_BEFORE_DATA : true;

type
  core_t     : 0 .. CORES - 1;
  line_t     : scalarset(LINES);
  value_t    : 0 .. VALUES;
  count_t    : 0 .. LINES;

  sf_state_t : enum { SF_I, SF_S, SF_O, SF_U };
  cache_t    : enum { CACHE_I, CACHE_S, CACHE_E, CACHE_M, CACHE_O };
  gstate_t   : enum { GSTATE_S, GSTATE_E, GSTATE_M };
  req_op_t   : enum { READ_SHARED, READ_UNIQUE, MAKE_UNIQUE, WRITE_BACK, EVICT };
  snp_op_t   : enum { SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_INVALIDATE, SNP_RECALL };
  mrsp_op_t  : enum { COMP_UPGRADE, COMP, WRITE_DATA_GO };
  srsp_op_t  : enum { SNP_RESP, SNP_RESP_FWDED };
  sdat_op_t  : enum { WRITE_DATA, SNP_RESP_DATA };

  -- A poisoned line holds the value VALUES, which no store writes.
  line_data_t : record
    value  : value_t;
    poison : boolean;
  end;

  -- --------------------------------------------------------------------------
  -- Messages, one slot per core and line on each channel
  -- --------------------------------------------------------------------------
  snp_msg_t : record
    op  : snp_op_t;
    fwd : core_t;
  end;

  mrsp_msg_t : record
    op    : mrsp_op_t;
    dirty : boolean;
  end;

  cdat_msg_t : record
    gstate : gstate_t;
    data   : line_data_t;
  end;

  sdat_msg_t : record
    op   : sdat_op_t;
    data : line_data_t;
  end;

  -- --------------------------------------------------------------------------
  -- Core, per line
  -- --------------------------------------------------------------------------
  core_line_t : record
    state   : cache_t;
    data    : line_data_t;
    req     : req_op_t;
    granted : boolean;
    store   : boolean;
    wb      : boolean;
    wb_data : line_data_t;
  end;

  -- --------------------------------------------------------------------------
  -- Home
  -- --------------------------------------------------------------------------
  sf_entry_t : record
    state : sf_state_t;
    pres  : array [core_t] of boolean;
    fwd   : core_t;
  end;

  tracker_t : record
    active   : boolean;
    src      : core_t;
    op       : req_op_t;
    pend     : array [core_t] of boolean;
    fwd_next : core_t;
    fwded    : boolean;
    rd_nofwd : boolean;
    rd       : boolean;
    gstate   : gstate_t;
    upgrade  : boolean;
    dirty    : boolean;
    ack      : boolean;
    wdata    : boolean;
  end;

  victim_t : record
    active : boolean;
    line   : line_t;
    pend   : array [core_t] of boolean;
  end;

var
  cache     : array [core_t] of array [line_t] of core_line_t;
  sf        : array [line_t] of sf_entry_t;
  trk       : array [line_t] of tracker_t;
  vic       : victim_t;
  mem       : array [line_t] of line_data_t;
  last      : array [line_t] of value_t;
  drain     : boolean;

  req_net   : array [core_t] of array [line_t] of req_op_t;
  snp_net   : array [core_t] of array [line_t] of snp_msg_t;
  grant_net : array [core_t] of array [line_t] of boolean;
  mrsp_net  : array [core_t] of array [line_t] of mrsp_msg_t;
  cdat_net  : array [core_t] of array [line_t] of cdat_msg_t;
  srsp_net  : array [core_t] of array [line_t] of srsp_op_t;
  ack_net   : array [core_t] of array [line_t] of boolean;
  sdat_net  : array [core_t] of array [line_t] of sdat_msg_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function holds(state : cache_t) : boolean;
begin
  return state != CACHE_I;
end;

function dirty_state(state : cache_t) : boolean;
begin
  return state = CACHE_M | state = CACHE_O;
end;

function others(l : line_t; c : core_t) : boolean;
begin
  return exists o : core_t do o != c & sf[l].pres[o] end;
end;

function other_count(l : line_t; c : core_t) : 0 .. CORES;
var n : 0 .. CORES;
begin
  n := 0;
  for o : core_t do
    if o != c & sf[l].pres[o] then
      n := n + 1;
    end;
  end;
  return n;
end;

function lowest_other(l : line_t; c : core_t) : core_t;
var pick : core_t;
begin
  undefine pick;
  for o : core_t do
    if o != c & sf[l].pres[o] & isundefined(pick) then
      pick := o;
    end;
  end;
  return pick;
end;

function ways_used() : count_t;
var n : count_t;
begin
  n := 0;
  for l : line_t do
    if sf[l].state != SF_I then
      n := n + 1;
    end;
  end;
  return n;
end;

function no_pend(l : line_t) : boolean;
begin
  return forall o : core_t do !trk[l].pend[o] end;
end;

function recalling(l : line_t) : boolean;
begin
  return vic.active & vic.line = l;
end;

function holding_permission(c : core_t; l : line_t) : boolean;
begin
  return cache[c][l].store | cache[c][l].granted;
end;

function may_request(c : core_t) : boolean;
var n : 0 .. LINES;
begin
  if drain then
    return false;
  end;
  n := 0;
  for l : line_t do
    if !isundefined(cache[c][l].req) then
      n := n + 1;
    end;
  end;
  return n < CORE_REQUESTS;
end;

function holding_any(c : core_t) : boolean;
begin
  return exists l : line_t do holding_permission(c, l) end;
end;

function data_ok(l : line_t; d : line_data_t) : boolean;
begin
  return d.poison | d.value = last[l];
end;

-- ----------------------------------------------------------------------------
-- Message sends
-- ----------------------------------------------------------------------------
procedure send_snoop(c : core_t; l : line_t; op : snp_op_t; fwd : core_t);
begin
  assert isundefined(snp_net[c][l].op) "snoop slot in use";
  snp_net[c][l].op := op;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
    snp_net[c][l].fwd := fwd;
  end;
end;

procedure send_mrsp(c : core_t; l : line_t; op : mrsp_op_t; dirty : boolean);
begin
  assert isundefined(mrsp_net[c][l].op) "m_rsp slot in use";
  mrsp_net[c][l].op := op;
  if op = COMP_UPGRADE then
    mrsp_net[c][l].dirty := dirty;
  end;
end;

procedure send_cdat(c : core_t; l : line_t; gstate : gstate_t; data : line_data_t);
begin
  assert isundefined(cdat_net[c][l].gstate) "CompData slot in use";
  cdat_net[c][l].gstate := gstate;
  cdat_net[c][l].data := data;
end;

procedure send_srsp(c : core_t; l : line_t; op : srsp_op_t);
begin
  assert isundefined(srsp_net[c][l]) "s_rsp slot in use";
  srsp_net[c][l] := op;
end;

procedure send_sdat(c : core_t; l : line_t; op : sdat_op_t; data : line_data_t);
begin
  assert isundefined(sdat_net[c][l].op) "s_dat slot in use";
  sdat_net[c][l].op := op;
  sdat_net[c][l].data := data;
end;

-- ----------------------------------------------------------------------------
-- Snoop-filter updates
-- ----------------------------------------------------------------------------
procedure sf_clear(l : line_t);
begin
  sf[l].state := SF_I;
  for o : core_t do
    sf[l].pres[o] := false;
  end;
  undefine sf[l].fwd;
end;

procedure sf_unique(l : line_t; c : core_t);
begin
  sf_clear(l);
  sf[l].state := SF_U;
  sf[l].pres[c] := true;
end;

procedure sf_remove(l : line_t; c : core_t);
begin
  sf[l].pres[c] := false;
  if forall o : core_t do !sf[l].pres[o] end then
    sf_clear(l);
  elsif sf[l].state = SF_U then
    sf[l].state := SF_S;
  end;
end;

procedure trk_clear(l : line_t);
begin
  undefine trk[l];
  trk[l].active := false;
  for o : core_t do
    trk[l].pend[o] := false;
  end;
end;

procedure trk_start(l : line_t; c : core_t; op : req_op_t);
begin
  trk[l].active := true;
  trk[l].src := c;
  trk[l].op := op;
  trk[l].fwded := false;
  trk[l].rd_nofwd := false;
  trk[l].rd := false;
  trk[l].upgrade := false;
  trk[l].ack := false;
  trk[l].wdata := false;
end;

-- Home steps that follow from the tracker flags alone are taken at once,
-- because the networks already give every order of delivery.
procedure trk_step(l : line_t);
begin
  if trk[l].active & no_pend(l) then
    if !isundefined(trk[l].fwd_next) then
      send_snoop(trk[l].fwd_next, l, SNP_UNIQUE_FWD, trk[l].src);
      trk[l].pend[trk[l].fwd_next] := true;
      undefine trk[l].fwd_next;
    else
      if trk[l].rd_nofwd then
        trk[l].rd_nofwd := false;
        trk[l].rd := !trk[l].fwded;
      end;
      if trk[l].upgrade then
        send_mrsp(trk[l].src, l, COMP_UPGRADE, trk[l].dirty);
        trk[l].upgrade := false;
      end;
      if !trk[l].rd & !trk[l].ack & !trk[l].wdata then
        trk_clear(l);
      end;
    end;
  end;
end;

procedure vic_step();
begin
  if vic.active & forall o : core_t do !vic.pend[o] end then
    undefine vic;
    vic.active := false;
    for o : core_t do
      vic.pend[o] := false;
    end;
  end;
end;

-- ============================================================================
-- Home lookup
-- ============================================================================

-- Unique request on a line that R does not hold: Grant, one SnpUniqueFwd, or
-- SnpInvalidate to all but X followed by SnpUniqueFwd to X.
procedure lookup_unique(l : line_t; c : core_t);
var x : core_t;
begin
  trk[l].gstate := GSTATE_E;
  trk[l].ack := true;
  if sf[l].state = SF_I | !others(l, c) then
    assert isundefined(grant_net[c][l]) "Grant slot in use";
    grant_net[c][l] := true;
    trk[l].rd := true;
  else
    -- X is F in O. With F = R, F has dropped its clean copy, so the lowest
    -- other holder is used as in S.
    if sf[l].state = SF_O & sf[l].fwd != c then
      x := sf[l].fwd;
    else
      x := lowest_other(l, c);
    end;
    if other_count(l, c) = 1 then
      send_snoop(x, l, SNP_UNIQUE_FWD, c);
      trk[l].pend[x] := true;
    else
      for o : core_t do
        if o != c & o != x & sf[l].pres[o] then
          send_snoop(o, l, SNP_INVALIDATE, 0);
          trk[l].pend[o] := true;
        end;
      end;
      trk[l].fwd_next := x;
    end;
    trk[l].rd_nofwd := true;
  end;
  sf_unique(l, c);
end;

procedure lookup(l : line_t; c : core_t);
var op : req_op_t;
    x  : core_t;
begin
  op := req_net[c][l];
  undefine req_net[c][l];
  trk_start(l, c, op);

  switch op
  case READ_SHARED:
    trk[l].ack := true;
    if sf[l].state = SF_I | !others(l, c) then
      trk[l].gstate := GSTATE_E;
      trk[l].rd := true;
      sf_unique(l, c);
    elsif sf[l].state = SF_O & sf[l].fwd = c then
      trk[l].gstate := GSTATE_S;
      trk[l].rd := true;
      sf[l].pres[c] := true;
    else
      if sf[l].state = SF_S then
        x := lowest_other(l, c);
      elsif sf[l].state = SF_U then
        x := lowest_other(l, c);
        sf[l].state := SF_O;
        sf[l].fwd := x;
      else
        x := sf[l].fwd;
      end;
      send_snoop(x, l, SNP_SHARED_FWD, c);
      trk[l].pend[x] := true;
      trk[l].gstate := GSTATE_S;
      trk[l].rd_nofwd := true;
      sf[l].pres[c] := true;
    end;

  case READ_UNIQUE:
    lookup_unique(l, c);

  case MAKE_UNIQUE:
    if sf[l].state != SF_I & sf[l].pres[c] then
      for o : core_t do
        if o != c & sf[l].pres[o] then
          send_snoop(o, l, SNP_INVALIDATE, 0);
          trk[l].pend[o] := true;
        end;
      end;
      trk[l].upgrade := true;
      trk[l].dirty := sf[l].state = SF_O;
      trk[l].ack := true;
      sf_unique(l, c);
    else
      lookup_unique(l, c);
    end;

  case WRITE_BACK:
    if (sf[l].state = SF_U | sf[l].state = SF_O) & sf[l].pres[c] then
      send_mrsp(c, l, WRITE_DATA_GO, false);
      trk[l].wdata := true;
      if sf[l].state = SF_U then
        sf_clear(l);
      else
        sf[l].state := SF_S;
        undefine sf[l].fwd;
        sf_remove(l, c);
      end;
    else
      send_mrsp(c, l, COMP, false);
      trk_clear(l);
    end;

  case EVICT:
    if sf[l].state != SF_I & sf[l].pres[c] then
      if sf[l].state = SF_O & sf[l].fwd = c then
        sf[l].state := SF_S;
        undefine sf[l].fwd;
      end;
      sf_remove(l, c);
    end;
    send_mrsp(c, l, COMP, false);
    trk_clear(l);
  end;

  trk_step(l);
end;

-- A request may be looked up when its line has no live transaction and no
-- recall in progress, and a miss that allocates can get a way.
function allocates(l : line_t; c : core_t) : boolean;
var op : req_op_t;
begin
  op := req_net[c][l];
  return sf[l].state = SF_I & (op = READ_SHARED | op = READ_UNIQUE | op = MAKE_UNIQUE);
end;

function lookup_ready(l : line_t; c : core_t) : boolean;
begin
  return !isundefined(req_net[c][l]) & !trk[l].active & !recalling(l);
end;

-- ============================================================================
-- Startstate
-- ============================================================================

startstate
begin
  undefine cache;
  for c : core_t do
    for l : line_t do
      cache[c][l].state := CACHE_I;
      cache[c][l].granted := false;
      cache[c][l].store := false;
      cache[c][l].wb := false;
    end;
  end;

  for l : line_t do
    sf_clear(l);
    trk_clear(l);
    mem[l].value := 0;
    mem[l].poison := false;
    last[l] := 0;
  end;

  undefine vic;
  vic.active := false;
  for c : core_t do
    vic.pend[c] := false;
  end;

  undefine req_net;
  undefine snp_net;
  undefine grant_net;
  undefine mrsp_net;
  undefine cdat_net;
  undefine srsp_net;
  undefine ack_net;
  undefine sdat_net;
  drain := false;
end;

-- ============================================================================
-- Core rules
-- ============================================================================

ruleset c : core_t; l : line_t do

  alias line : cache[c][l] do

  -- --------------------------------------------------------------------------
  -- Requests and local actions
  -- --------------------------------------------------------------------------
  rule "core load miss"
    line.state = CACHE_I & isundefined(line.req) & !holding_permission(c, l)
    & may_request(c)
  ==>
  begin
    line.req := READ_SHARED;
    req_net[c][l] := READ_SHARED;
  end;

  rule "core store miss"
    line.state = CACHE_I & isundefined(line.req) & !holding_permission(c, l)
    & may_request(c)
  ==>
  begin
    line.req := READ_UNIQUE;
    req_net[c][l] := READ_UNIQUE;
  end;

  rule "core store upgrade"
    (line.state = CACHE_S | line.state = CACHE_O) & isundefined(line.req)
    & !holding_permission(c, l)
    & may_request(c)
  ==>
  begin
    line.req := MAKE_UNIQUE;
    req_net[c][l] := MAKE_UNIQUE;
  end;

  rule "core store hit"
    (line.state = CACHE_E | line.state = CACHE_M) & isundefined(line.req)
    & !holding_permission(c, l)
    & !drain
  ==>
  begin
    last[l] := (last[l] + 1) % VALUES;
    if !line.data.poison then
      line.data.value := last[l];
    end;
    line.state := CACHE_M;
  end;

  -- A store that holds permission is written once the data is present.
  rule "core store write"
    line.store & !line.granted
  ==>
  begin
    assert line.state = CACHE_E | line.state = CACHE_M "store without permission";
    last[l] := (last[l] + 1) % VALUES;
    if !line.data.poison then
      line.data.value := last[l];
    end;
    line.state := CACHE_M;
    line.store := false;
  end;

  -- Permission taken without a store, as by a failed store-conditional
  rule "core store abandon"
    line.store & !line.granted
  ==>
  begin
    line.store := false;
  end;

  rule "core silent drop"
    SILENT_DROP & (line.state = CACHE_S | line.state = CACHE_E) & isundefined(line.req)
    & !holding_permission(c, l)
    & !drain
  ==>
  begin
    line.state := CACHE_I;
    undefine line.data;
  end;

  rule "core evict"
    (line.state = CACHE_S | line.state = CACHE_E) & isundefined(line.req)
    & !holding_permission(c, l)
    & may_request(c)
  ==>
  begin
    line.state := CACHE_I;
    undefine line.data;
    line.req := EVICT;
    req_net[c][l] := EVICT;
  end;

  rule "core writeback"
    dirty_state(line.state) & isundefined(line.req) & !holding_permission(c, l)
    & may_request(c)
  ==>
  begin
    line.wb := true;
    line.wb_data := line.data;
    line.state := CACHE_I;
    undefine line.data;
    line.req := WRITE_BACK;
    req_net[c][l] := WRITE_BACK;
  end;

  -- --------------------------------------------------------------------------
  -- Snoops
  -- --------------------------------------------------------------------------

  -- The response is held while any store of the core holds permission and
  -- is not yet written, which is the longest hold the requester rules allow.
  rule "core snoop"
    !isundefined(snp_net[c][l].op) & !holding_any(c)
  ==>
  var op    : snp_op_t;
      fwd   : core_t;
      valid : boolean;
      dirty : boolean;
      data  : line_data_t;
  begin
    op := snp_net[c][l].op;
    if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
      fwd := snp_net[c][l].fwd;
    end;
    undefine snp_net[c][l];

    -- Copy seen by the snoop
    if holds(line.state) then
      valid := true;
      dirty := dirty_state(line.state);
      data := line.data;
    elsif line.wb then
      valid := true;
      dirty := true;
      data := line.wb_data;
    else
      valid := false;
      dirty := false;
    end;

    switch op
    case SNP_SHARED_FWD:
      if valid then
        send_cdat(fwd, l, GSTATE_S, data);
        send_srsp(c, l, SNP_RESP_FWDED);
        if line.state = CACHE_M then
          line.state := CACHE_O;
        elsif line.state = CACHE_E then
          line.state := CACHE_S;
        end;
      else
        send_srsp(c, l, SNP_RESP);
      end;

    case SNP_UNIQUE_FWD:
      if valid then
        if dirty then
          send_cdat(fwd, l, GSTATE_M, data);
        else
          send_cdat(fwd, l, GSTATE_E, data);
        end;
        send_srsp(c, l, SNP_RESP_FWDED);
      else
        send_srsp(c, l, SNP_RESP);
      end;
      line.state := CACHE_I;
      undefine line.data;
      line.wb := false;
      undefine line.wb_data;

    case SNP_INVALIDATE:
      send_srsp(c, l, SNP_RESP);
      line.state := CACHE_I;
      undefine line.data;
      line.wb := false;
      undefine line.wb_data;

    case SNP_RECALL:
      if valid & dirty then
        send_sdat(c, l, SNP_RESP_DATA, data);
      else
        send_srsp(c, l, SNP_RESP);
      end;
      line.state := CACHE_I;
      undefine line.data;
      line.wb := false;
      undefine line.wb_data;
    end;
  end;

  -- --------------------------------------------------------------------------
  -- Completions
  -- --------------------------------------------------------------------------
  rule "core Grant"
    !isundefined(grant_net[c][l])
  ==>
  begin
    undefine grant_net[c][l];
    assert !isundefined(line.req) & (line.req = READ_UNIQUE | line.req = MAKE_UNIQUE)
      "Grant without an exclusive request";
    assert !line.granted "second Grant";
    line.granted := true;
  end;

  rule "core CompData"
    !isundefined(cdat_net[c][l].gstate)
    & (!GRANT_BEFORE_DATA | isundefined(grant_net[c][l]))
  ==>
  var gstate : gstate_t;
  begin
    gstate := cdat_net[c][l].gstate;
    assert !isundefined(line.req) "CompData without a request";
    assert line.req = READ_SHARED | line.req = READ_UNIQUE | line.req = MAKE_UNIQUE
      "CompData for a release";
    assert data_ok(l, cdat_net[c][l].data) "stale CompData";
    line.data := cdat_net[c][l].data;
    undefine cdat_net[c][l];

    if line.req = READ_SHARED then
      if gstate = GSTATE_S then
        line.state := CACHE_S;
      elsif gstate = GSTATE_E then
        line.state := CACHE_E;
      else
        line.state := CACHE_M;
      end;
    else
      assert gstate != GSTATE_S "shared CompData for a unique request";
      if gstate = GSTATE_M then
        line.state := CACHE_M;
      else
        line.state := CACHE_E;
      end;
      line.store := true;
      line.granted := false;
    end;

    undefine line.req;
    assert isundefined(ack_net[c][l]) "CompAck slot in use";
    ack_net[c][l] := true;
  end;

  rule "core m_rsp"
    !isundefined(mrsp_net[c][l].op)
  ==>
  var op    : mrsp_op_t;
      dirty : boolean;
  begin
    op := mrsp_net[c][l].op;
    if op = COMP_UPGRADE then
      dirty := mrsp_net[c][l].dirty;
    end;
    undefine mrsp_net[c][l];

    switch op
    case COMP_UPGRADE:
      assert !isundefined(line.req) & line.req = MAKE_UNIQUE "CompUpgrade without MakeUnique";
      assert holds(line.state) "CompUpgrade after the copy was lost";
      if dirty | dirty_state(line.state) then
        line.state := CACHE_M;
      else
        line.state := CACHE_E;
      end;
      line.store := true;
      undefine line.req;
      assert isundefined(ack_net[c][l]) "CompAck slot in use";
      ack_net[c][l] := true;

    case WRITE_DATA_GO:
      assert !isundefined(line.req) & line.req = WRITE_BACK "WriteDataGo without WriteBack";
      assert line.wb "WriteDataGo for an invalidated writeback";
      send_sdat(c, l, WRITE_DATA, line.wb_data);

    case COMP:
      assert !isundefined(line.req) & (line.req = WRITE_BACK | line.req = EVICT)
        "Comp without a release";
      undefine line.req;
      line.wb := false;
      undefine line.wb_data;
    end;
  end;

  endalias;
end;

-- ============================================================================
-- Home rules
-- ============================================================================

ruleset c : core_t; l : line_t do

  rule "home lookup"
    lookup_ready(l, c) & (!allocates(l, c) | ways_used() < WAYS)
  ==>
  begin
    lookup(l, c);
  end;

  -- Recall: the victim has no live transaction and the victim entry is free.
  ruleset v : line_t do
    rule "home lookup with recall"
      lookup_ready(l, c) & allocates(l, c) & ways_used() = WAYS
      & v != l & sf[v].state != SF_I & !trk[v].active & !vic.active
    ==>
    begin
      vic.active := true;
      vic.line := v;
      for o : core_t do
        if sf[v].pres[o] then
          send_snoop(o, v, SNP_RECALL, 0);
          vic.pend[o] := true;
        end;
      end;
      sf_clear(v);
      lookup(l, c);
    end;
  end;

  -- --------------------------------------------------------------------------
  -- Inbound responses
  -- --------------------------------------------------------------------------
  rule "home snoop response"
    !isundefined(srsp_net[c][l])
  ==>
  var op : srsp_op_t;
  begin
    op := srsp_net[c][l];
    undefine srsp_net[c][l];
    if recalling(l) then
      assert vic.pend[c] & op = SNP_RESP "unexpected recall response";
      vic.pend[c] := false;
      vic_step();
    else
      assert trk[l].active & trk[l].pend[c] "unexpected snoop response";
      trk[l].pend[c] := false;
      if op = SNP_RESP_FWDED then
        trk[l].fwded := true;
      end;
      trk_step(l);
    end;
  end;

  rule "home data"
    !isundefined(sdat_net[c][l].op)
  ==>
  var op   : sdat_op_t;
      data : line_data_t;
  begin
    op := sdat_net[c][l].op;
    data := sdat_net[c][l].data;
    undefine sdat_net[c][l];
    if op = SNP_RESP_DATA then
      assert recalling(l) & vic.pend[c] "unexpected SnpRespData";
      vic.pend[c] := false;
      mem[l] := data;
      vic_step();
    else
      assert trk[l].active & trk[l].op = WRITE_BACK & trk[l].src = c & trk[l].wdata
        "unexpected WriteData";
      trk[l].wdata := false;
      mem[l] := data;
      send_mrsp(c, l, COMP, false);
      trk_step(l);
    end;
  end;

  rule "home CompAck"
    !isundefined(ack_net[c][l])
  ==>
  begin
    undefine ack_net[c][l];
    assert trk[l].active & trk[l].src = c & trk[l].ack "unexpected CompAck";
    trk[l].ack := false;
    trk_step(l);
  end;
end;

-- ----------------------------------------------------------------------------
-- Memory reads
-- ----------------------------------------------------------------------------
ruleset l : line_t do

  -- Writes reach memory on arrival, which stands for the read-after-write
  -- hold of the memory port.
  ruleset slverr : boolean do
    rule "home memory read"
      trk[l].active & trk[l].rd & (MEMORY_ERRORS | !slverr)
    ==>
    var data : line_data_t;
    begin
      if slverr then
        data.value := VALUES;
        data.poison := true;
      else
        data := mem[l];
      end;
      send_cdat(trk[l].src, l, trk[l].gstate, data);
      trk[l].rd := false;
      trk_step(l);
    end;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "single writer"
  forall l : line_t do
    forall c : core_t do
      (cache[c][l].state = CACHE_E | cache[c][l].state = CACHE_M | cache[c][l].granted)
      -> forall o : core_t do
           o = c | (!holds(cache[o][l].state) & !cache[o][l].granted)
         end
    end
  end;

invariant "one dirty copy"
  forall l : line_t do
    forall c : core_t do
      dirty_state(cache[c][l].state)
      -> forall o : core_t do o = c | !dirty_state(cache[o][l].state) end
    end
  end;

invariant "data value"
  forall l : line_t do
    forall c : core_t do
      holds(cache[c][l].state) -> data_ok(l, cache[c][l].data)
    end
  end;

-- Every copy is in the presence vector or still owes a snoop response.
invariant "inclusion"
  forall l : line_t do
    forall c : core_t do
      holds(cache[c][l].state)
      -> (sf[l].pres[c]
          | (trk[l].active & (trk[l].pend[c] | (!isundefined(trk[l].fwd_next) & trk[l].fwd_next = c)))
          | (recalling(l) & vic.pend[c])
          | !isundefined(snp_net[c][l].op))
    end
  end;

invariant "forwarder present"
  forall l : line_t do
    (sf[l].state = SF_O -> sf[l].pres[sf[l].fwd])
    & (sf[l].state = SF_I -> forall o : core_t do !sf[l].pres[o] end)
  end;

invariant "ways"
  ways_used() <= WAYS;

-- ============================================================================
-- Drain
-- ============================================================================

-- Once drain is set the cores start nothing new, so every path must end in
-- the quiescent state. A state that stops anywhere else is reported as a
-- deadlock, which covers lost messages, missing completions and waits that
-- never end.
function quiescent() : boolean;
begin
  return !vic.active
    & forall l : line_t do
        !trk[l].active
        & forall c : core_t do
            isundefined(cache[c][l].req)
            & !cache[c][l].store
            & isundefined(req_net[c][l])
            & isundefined(snp_net[c][l].op)
            & isundefined(grant_net[c][l])
            & isundefined(mrsp_net[c][l].op)
            & isundefined(cdat_net[c][l].gstate)
            & isundefined(srsp_net[c][l])
            & isundefined(ack_net[c][l])
            & isundefined(sdat_net[c][l].op)
          end
      end;
end;

rule "drain start"
  !drain
==>
begin
  drain := true;
end;

rule "drain done"
  drain & quiescent()
==>
begin
end;

-- ============================================================================
-- Coverage
-- ============================================================================

cover "early Grant"
  exists c : core_t do exists l : line_t do cache[c][l].granted end end;

cover "snoop held by a store"
  exists c : core_t do exists l : line_t do
    holding_permission(c, l) & !isundefined(snp_net[c][l].op)
  end end;

cover "writeback buffer snooped"
  exists c : core_t do exists l : line_t do
    cache[c][l].wb & !isundefined(snp_net[c][l].op)
  end end;

cover "MakeUnique on O"
  exists l : line_t do trk[l].active & trk[l].upgrade & trk[l].dirty end;

cover "two-phase ReadUnique"
  CORES < 3
  | exists l : line_t do trk[l].active & !isundefined(trk[l].fwd_next) end;

cover "recall of a dirty line"
  LINES = 1
  | exists c : core_t do exists l : line_t do
      !isundefined(sdat_net[c][l].op) & sdat_net[c][l].op = SNP_RESP_DATA
    end end;

cover "poisoned copy"
  !MEMORY_ERRORS
  | exists c : core_t do exists l : line_t do
      holds(cache[c][l].state) & cache[c][l].data.poison
    end end;
