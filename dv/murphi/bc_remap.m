const
  NUM_FILES : 2;
  NUM_IDS : 3;
  QUEUE_DEPTH : 1;
  LEVEL_FILE : 0;
  LEVEL_ID : 1;

type
  file_t : 0..NUM_FILES-1;
  slot_t : 0..NUM_FILES-1;
  core_t : 0..NUM_FILES-1;
  id_t : 0..NUM_IDS-1;
  qindex_t : 0..QUEUE_DEPTH-1;
  qcount_t : 0..QUEUE_DEPTH;

  op_t : enum { SET, CLAIM };
  entry_t : record op : op_t; identity : id_t; core : core_t; end;

  claim_state_t : enum { CL_IDLE, CL_DECODED, CL_QUEUED, CL_RESPONSE, CL_COMPLETION };
  remap_state_t : enum { RM_IDLE, RM_DRAIN, RM_WRITE };

  event_t : record valid : boolean; slot : slot_t; level : boolean; end;

var
  pend : array [file_t] of array [id_t] of boolean;
  queue : array [file_t] of array [qindex_t] of entry_t;
  queue_count : array [file_t] of qcount_t;

  doorbell : array [file_t] of record valid : boolean; identity : id_t; end;

  slot_file : array [slot_t] of file_t;
  file_slot : array [file_t] of slot_t;
  sent_level : array [file_t] of boolean;
  resend : array [file_t] of boolean;
  event : array [file_t] of event_t;
  irq : array [slot_t] of boolean;

  remap : remap_state_t;
  swapped : array [0..1] of file_t;

  claim : array [core_t] of record
    st : claim_state_t;
    file : file_t;
    identity : id_t;
  end;

  outstanding : boolean;

  live : array [file_t] of array [id_t] of boolean;

function level_of(f : file_t) : boolean;
begin
  return exists i : id_t do i != 0 & pend[f][i] endexists;
end;

function best_of(f : file_t) : id_t;
begin
  for i : id_t do
    if i != 0 & pend[f][i] then return i; end;
  end;
  return 0;
end;

procedure push(f : file_t; e : entry_t);
begin
  assert queue_count[f] < QUEUE_DEPTH "bank queue overflow";
  queue[f][queue_count[f]] := e;
  queue_count[f] := queue_count[f] + 1;
end;

function frozen(f : file_t) : boolean;
begin
  return remap != RM_IDLE & (swapped[0] = f | swapped[1] = f);
end;

function register_port_open() : boolean;
begin
  return remap = RM_IDLE;
end;

startstate
begin
  for f : file_t do
    for i : id_t do pend[f][i] := false; live[f][i] := false; end;
    undefine queue[f];
    queue_count[f] := 0;
    undefine doorbell[f];
    doorbell[f].valid := false;
    slot_file[f] := f;
    file_slot[f] := f;
    sent_level[f] := false;
    resend[f] := false;
    undefine event[f];
    event[f].valid := false;
    irq[f] := false;
  end;
  for c : core_t do
    undefine claim[c];
    claim[c].st := CL_IDLE;
  end;
  remap := RM_IDLE;
  undefine swapped;
  outstanding := false;
end;

-- doorbells name the file and are never stopped
ruleset f : file_t; i : id_t do
  rule "doorbell accepted"
    !doorbell[f].valid & i = NUM_IDS - 1 - f
  ==>
  begin
    doorbell[f].valid := true;
    doorbell[f].identity := i;
  end;
end;

ruleset f : file_t do
  rule "doorbell queued"
    doorbell[f].valid & queue_count[f] < QUEUE_DEPTH
  ==>
  var e : entry_t;
  begin
    undefine e;
    e.op := SET;
    e.identity := doorbell[f].identity;
    push(f, e);
    undefine doorbell[f];
    doorbell[f].valid := false;
  end;
end;

-- level source held high by its device
rule "gateway request"
  !outstanding & queue_count[LEVEL_FILE] < QUEUE_DEPTH
==>
var e : entry_t;
begin
  undefine e;
  e.op := SET;
  e.identity := LEVEL_ID;
  push(LEVEL_FILE, e);
  outstanding := true;
end;

-- claims through the register port, decoded by slot
ruleset c : core_t do
  rule "claim decoded"
    claim[c].st = CL_IDLE & register_port_open()
  ==>
  begin
    claim[c].st := CL_DECODED;
    claim[c].file := slot_file[c];
  end;

  rule "claim queued"
    claim[c].st = CL_DECODED & queue_count[claim[c].file] < QUEUE_DEPTH
  ==>
  var e : entry_t;
  begin
    undefine e;
    e.op := CLAIM;
    e.core := c;
    push(claim[c].file, e);
    claim[c].st := CL_QUEUED;
  end;

  rule "claim response"
    claim[c].st = CL_RESPONSE
  ==>
  begin
    if claim[c].identity = LEVEL_ID & claim[c].file = LEVEL_FILE then
      claim[c].st := CL_COMPLETION;
    else
      undefine claim[c];
      claim[c].st := CL_IDLE;
    end;
  end;

  rule "completion write"
    claim[c].st = CL_COMPLETION & register_port_open()
  ==>
  begin
    if !outstanding | claim[c].file != LEVEL_FILE | claim[c].identity != LEVEL_ID then
      error "completion matches no outstanding level message";
    end;
    outstanding := false;
    undefine claim[c];
    claim[c].st := CL_IDLE;
  end;
end;

-- bank execution
ruleset f : file_t do
  rule "bank issue"
    queue_count[f] > 0
  ==>
  var e : entry_t; best : id_t;
  begin
    e := queue[f][0];
    for k : qindex_t do
      if k < QUEUE_DEPTH - 1 then queue[f][k] := queue[f][k + 1]; end;
    end;
    undefine queue[f][QUEUE_DEPTH - 1];
    queue_count[f] := queue_count[f] - 1;

    if e.op = SET then
      pend[f][e.identity] := true;
      live[f][e.identity] := true;
    else
      if claim[e.core].st != CL_QUEUED | claim[e.core].file != f then
        error "claim executed for a core that does not expect it";
      end;
      best := best_of(f);
      if best != 0 then
        assert live[f][best] "identity claimed twice";
        live[f][best] := false;
        pend[f][best] := false;
      end;
      claim[e.core].st := CL_RESPONSE;
      claim[e.core].identity := best;
    end;
  end;

  -- delivery slice line events
  rule "line event sent"
    !frozen(f) & !event[f].valid & (resend[f] | sent_level[f] != level_of(f))
  ==>
  begin
    event[f].valid := true;
    event[f].slot := file_slot[f];
    event[f].level := level_of(f);
    sent_level[f] := level_of(f);
    resend[f] := false;
  end;

  rule "line event applied"
    event[f].valid
  ==>
  begin
    if slot_file[event[f].slot] != f then
      error "line event written to a slot its file no longer holds";
    end;
    irq[event[f].slot] := event[f].level;
    undefine event[f];
    event[f].valid := false;
  end;
end;

-- guest slot swap
-- The map is swapped in one step with the first file's slot field, and the
-- second field follows a step later, as the slices take one write a cycle.
-- The freeze and the hold end with the second write.
rule "swap requested"
  remap = RM_IDLE
==>
begin
  remap := RM_DRAIN;
  swapped[0] := slot_file[0];
  swapped[1] := slot_file[1];
end;

rule "map and first slot field written"
  remap = RM_DRAIN
  & (forall c : core_t do claim[c].st != CL_DECODED & claim[c].st != CL_QUEUED endforall)
  & (forall f : file_t do !(frozen(f) & event[f].valid) endforall)
==>
begin
  slot_file[0] := swapped[1];
  slot_file[1] := swapped[0];
  file_slot[swapped[0]] := 1;
  resend[swapped[0]] := true;
  remap := RM_WRITE;
end;

rule "second slot field written, freeze and hold lifted"
  remap = RM_WRITE
==>
begin
  file_slot[swapped[1]] := 0;
  resend[swapped[1]] := true;
  undefine swapped;
  remap := RM_IDLE;
end;

invariant "settled lines reflect the file in each slot"
  (remap = RM_IDLE
   & forall f : file_t do !event[f].valid & !resend[f] & sent_level[f] = level_of(f) endforall)
  -> forall s : slot_t do irq[s] = level_of(slot_file[s]) endforall;

invariant "slot map is a permutation"
  forall s : slot_t do forall t : slot_t do s != t -> slot_file[s] != slot_file[t] endforall endforall;

invariant "slot fields follow the map outside the write step"
  remap != RM_WRITE -> forall f : file_t do slot_file[file_slot[f]] = f endforall;

invariant "no event of a frozen file once the map is swapped"
  remap = RM_WRITE -> forall f : file_t do frozen(f) -> !event[f].valid endforall;

invariant "nothing lost"
  forall f : file_t do forall i : id_t do live[f][i] -> pend[f][i] endforall endforall;

invariant "outstanding level message is pending or being completed"
  outstanding ->
    (pend[LEVEL_FILE][LEVEL_ID]
     | (exists k : qindex_t do k < queue_count[LEVEL_FILE]
          & queue[LEVEL_FILE][k].op = SET & queue[LEVEL_FILE][k].identity = LEVEL_ID endexists)
     | (exists c : core_t do
          (claim[c].st = CL_RESPONSE | claim[c].st = CL_COMPLETION)
          & claim[c].file = LEVEL_FILE & claim[c].identity = LEVEL_ID endexists));

liveness "everything drains"
  remap = RM_IDLE
  & (forall f : file_t do queue_count[f] = 0 & !event[f].valid & !doorbell[f].valid endforall)
  & (forall c : core_t do claim[c].st = CL_IDLE endforall);
