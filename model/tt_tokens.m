-- Token, response and return ordering of Tattler-TCU, one rule per crossing.
-- The steps follow the interface specification, section "Order of events within a crossing".
-- The environment sends any response and up to two returns per crossing, for any token and
-- crossing ID, which covers duplicates, unknown tokens, reclaims and late returns.

const
  NTOK: 3;       -- token 0 is the null token
  DEPTH: 3;      -- response FIFO entries
  NXID: 2;       -- aligned crossing IDs
  NSEQ: 8;       -- response sequence numbers
  MAXAGE: 31;
  MAXRET: 2;     -- returns accepted per crossing

type
  token_t: 0..NTOK-1;
  xid_t: 0..NXID-1;
  fifo_idx_t: 0..DEPTH-1;
  fifo_cnt_t: 0..DEPTH;
  free_idx_t: 0..NTOK-2;
  free_cnt_t: 0..NTOK-1;
  seq_t: 0..NSEQ-1;
  age_t: 0..MAXAGE;
  kind_t: enum { RESP, MARK };
  entry_t: record
    kind: kind_t;
    token: token_t;
    seq: seq_t;
    age: age_t;
    bound: age_t;
  end;
  tstate_t: record
    known: boolean;
    outstanding: boolean;
    returned: boolean;
    xid: xid_t;
  end;

var
  tok: array [token_t] of tstate_t;
  free: array [free_idx_t] of token_t;
  free_cnt: free_cnt_t;
  fifo: array [fifo_idx_t] of entry_t;
  fifo_cnt: fifo_cnt_t;
  decided: boolean;                   -- slot q+1 carries an Initiate
  recent: array [1..3] of boolean;    -- Initiates in slots q, q-1, q-2
  xid_now: xid_t;                     -- aligned ID of slot q+1
  next_seq: seq_t;
  issue_seq: seq_t;

-- FREE LIST
procedure push_free(t: token_t);
begin
  assert free_cnt < NTOK-1 "free list overflow";
  free[free_cnt] := t;
  free_cnt := free_cnt + 1;
  tok[t].outstanding := false;
  tok[t].returned := false;
end;

function pop_free(): token_t;
var t: token_t;
begin
  assert free_cnt > 0 "free list underflow";
  t := free[0];
  for i: free_idx_t do
    if i < NTOK-2 then free[i] := free[i+1]; endif;
  endfor;
  free_cnt := free_cnt - 1;
  free[free_cnt] := 0;
  return t;
end;

-- RESPONSE FIFO
procedure append(k: kind_t; t: token_t);
begin
  assert fifo_cnt < DEPTH "response FIFO overflow";
  fifo[fifo_cnt].kind := k;
  fifo[fifo_cnt].token := t;
  fifo[fifo_cnt].age := 2;
  fifo[fifo_cnt].bound := 4 * (fifo_cnt + 1);
  if k = RESP then
    fifo[fifo_cnt].seq := next_seq;
    next_seq := (next_seq + 1) % NSEQ;
  else
    fifo[fifo_cnt].seq := 0;
  endif;
  fifo_cnt := fifo_cnt + 1;
end;

procedure drop_head();
begin
  for i: fifo_idx_t do
    if i < DEPTH-1 then fifo[i] := fifo[i+1]; endif;
  endfor;
  undefine fifo[DEPTH-1];
  fifo_cnt := fifo_cnt - 1;
end;

function responses_waiting(): boolean;
begin
  for i: fifo_idx_t do
    if i < fifo_cnt & fifo[i].kind = RESP then return true; endif;
  endfor;
  return false;
end;

-- RETURN CHECK
procedure take_return(t: token_t; x: xid_t);
begin
  if t != 0 & tok[t].known & tok[t].outstanding & !tok[t].returned & tok[t].xid = x then
    tok[t].returned := true;
    if fifo_cnt = 0 then
      push_free(t);
    else
      append(MARK, t);
    endif;
  endif;
end;

-- ONE CROSSING
ruleset resp_valid: boolean; resp_token: token_t; resp_xid: xid_t;
        returns: 0..MAXRET; ret0_token: token_t; ret0_xid: xid_t; ret1_token: 0..(MAXRET-1)*(NTOK-1); ret1_xid: 0..(MAXRET-1)*(NXID-1);
        candidate: boolean do
rule "crossing"
  fifo_cnt + (resp_valid ? 1 : 0) + returns <= DEPTH
==>
var
  t: token_t;
  slot_initiate: boolean;
begin
  -- step 1: issue
  slot_initiate := decided;
  if decided then
    t := pop_free();
    tok[t].known := true;
    tok[t].outstanding := true;
    tok[t].returned := false;
    tok[t].xid := xid_now;
  endif;

  -- waiting entries grow one crossing older
  for i: fifo_idx_t do
    if i < fifo_cnt then
      fifo[i].age := fifo[i].age + 1;
    endif;
  endfor;

  -- step 2: response accepted in the previous crossing
  if resp_valid then
    if resp_token != 0 & tok[resp_token].known & tok[resp_token].outstanding &
       !tok[resp_token].returned & tok[resp_token].xid = resp_xid then
      append(RESP, resp_token);
      fifo[fifo_cnt-1].age := 2;
    endif;
  endif;

  -- step 3: returns in acceptance order
  if returns >= 1 then take_return(ret0_token, ret0_xid); endif;
  if returns >= 2 then take_return(ret1_token, ret1_xid); endif;

  -- step 4: slot q+1 and the FIFO head
  if fifo_cnt > 0 then
    if fifo[0].kind = MARK then
      assert tok[fifo[0].token].outstanding & tok[fifo[0].token].returned "marker for a token not held";
      assert fifo[0].age <= fifo[0].bound "marker retired late";
      push_free(fifo[0].token);
      drop_head();
    elsif !slot_initiate then
      assert tok[fifo[0].token].outstanding "Abort or Accept for a token that is not outstanding";
      assert fifo[0].seq = issue_seq "response issued out of order";
      assert fifo[0].age <= fifo[0].bound "response bound missed";
      issue_seq := (issue_seq + 1) % NSEQ;
      drop_head();
    endif;
  endif;

  -- step 6: decision of slot q+2
  recent[3] := recent[2];
  recent[2] := recent[1];
  recent[1] := slot_initiate;
  decided := candidate & free_cnt > 0 &
             !(recent[1] & recent[2] & recent[3]) &
             !(responses_waiting() & recent[1] & recent[2]);
  xid_now := (xid_now + 1) % NXID;
end;
endruleset;

startstate "reset"
begin
  for t: token_t do
    tok[t].known := false;
    tok[t].outstanding := (t = 0);
    tok[t].returned := false;
    tok[t].xid := 0;
  endfor;
  for i: free_idx_t do
    free[i] := i + 1;
  endfor;
  free_cnt := NTOK - 1;
  for i: fifo_idx_t do
    undefine fifo[i];
  endfor;
  fifo_cnt := 0;
  decided := false;
  for i: 1..3 do recent[i] := false; endfor;
  xid_now := 0;
  next_seq := 0;
  issue_seq := 0;
end;

-- OWNERSHIP
invariant "every token but 0 is free or outstanding, never both"
  forall t: token_t do
    t = 0 | (tok[t].outstanding = !(exists i: free_idx_t do i < free_cnt & free[i] = t endexists))
  endforall;

invariant "a free token is listed once"
  forall i: free_idx_t do forall j: free_idx_t do
    (i < free_cnt & j < free_cnt & i != j) -> free[i] != free[j]
  endforall endforall;

invariant "token 0 is never free"
  forall i: free_idx_t do i < free_cnt -> free[i] != 0 endforall;

invariant "every queued entry holds its token"
  forall i: fifo_idx_t do
    i < fifo_cnt -> tok[fifo[i].token].outstanding
  endforall;

invariant "a returned token waits behind the FIFO"
  forall t: token_t do
    (t != 0 & tok[t].returned) -> (exists i: fifo_idx_t do i < fifo_cnt & fifo[i].kind = MARK & fifo[i].token = t endexists)
  endforall;

invariant "no entry outlives its bound"
  forall i: fifo_idx_t do
    i < fifo_cnt -> fifo[i].age <= fifo[i].bound
  endforall;
