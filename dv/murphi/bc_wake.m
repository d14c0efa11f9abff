const
  NUM_CORES : 2;

type
  core_t : 0..NUM_CORES-1;
  q_state_t : enum { Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE };
  change_t : enum { NO_CHANGE, RISE, FALL };
  power_state_t : enum { PC_IDLE, PC_WAKING, PC_ACKED, PC_RELEASING };

var
  line : array [core_t] of boolean;
  change : array [core_t] of change_t;
  awake : array [core_t] of boolean;
  wake_req : array [core_t] of boolean;
  wake_ack : array [core_t] of boolean;
  power : array [core_t] of power_state_t;

  doorbell_valid : boolean;
  edge_captured : boolean;
  swap_busy : boolean;

  q_state : q_state_t;

  round_robin : core_t;
  remembered_valid : boolean;
  remembered : core_t;
  sleep_pick : array [core_t] of boolean;

function any_awake() : boolean;
begin
  return exists c : core_t do awake[c] endexists;
end;

function qactive() : boolean;
begin
  return doorbell_valid | edge_captured | swap_busy
       | (exists c : core_t do (line[c] & !awake[c]) | change[c] != NO_CHANGE endexists);
end;

function quiet() : boolean;
begin
  return !doorbell_valid & !edge_captured & !swap_busy
       & (forall c : core_t do change[c] = NO_CHANGE & !wake_req[c] & !wake_ack[c] endforall);
end;

function clock_running() : boolean;
begin
  return q_state != Q_STOPPED;
end;

function will_wake(c : core_t) : boolean;
begin
  return wake_req[c] | line[c] | change[c] = RISE;
end;

-- steering for one core set
procedure steer();
var target : core_t; found : boolean;
begin
  found := false;
  target := round_robin;
  for k : core_t do
    if !found & awake[(round_robin + k) % NUM_CORES] then
      target := (round_robin + k) % NUM_CORES;
      found := true;
    end;
  end;
  if found then
    round_robin := (target + 1) % NUM_CORES;
    remembered_valid := false;
    undefine remembered;
  else
    -- a sleeping core with a line up will be woken anyway, even if its request has not risen yet
    for k : core_t do
      if !found & will_wake((round_robin + k) % NUM_CORES) then
        target := (round_robin + k) % NUM_CORES;
        found := true;
      end;
    end;
    if !found & remembered_valid then
      target := remembered;
      found := true;
    end;
    if !found then
      target := round_robin;
      round_robin := (target + 1) % NUM_CORES;
    end;
    remembered_valid := true;
    remembered := target;
    sleep_pick[target] := true;
  end;
  if !line[target] | change[target] = FALL then change[target] := RISE; end;
end;

startstate
begin
  for c : core_t do
    line[c] := false;
    change[c] := NO_CHANGE;
    awake[c] := false;
    wake_req[c] := false;
    wake_ack[c] := false;
    power[c] := PC_IDLE;
    sleep_pick[c] := false;
  end;
  doorbell_valid := false;
  edge_captured := false;
  swap_busy := false;
  q_state := Q_RUN;
  round_robin := 0;
  remembered_valid := false;
  undefine remembered;
end;

-- inputs that may change with the clock stopped
rule "doorbell arrives"
  !doorbell_valid
==>
begin
  doorbell_valid := true;
end;

rule "edge captured"
  !edge_captured
==>
begin
  edge_captured := true;
end;

ruleset c : core_t do
  rule "core falls asleep"
    awake[c]
  ==>
  begin
    awake[c] := false;
    sleep_pick[c] := false;
  end;

  -- power controller
  rule "power controller sees request"
    power[c] = PC_IDLE & wake_req[c]
  ==>
  begin
    power[c] := PC_WAKING;
  end;

  rule "power controller wakes core"
    power[c] = PC_WAKING & !awake[c]
  ==>
  begin
    awake[c] := true;
    sleep_pick[c] := false;
  end;

  rule "power controller acknowledges"
    power[c] = PC_WAKING & awake[c]
  ==>
  begin
    wake_ack[c] := true;
    power[c] := PC_ACKED;
  end;

  rule "power controller sees request fall"
    power[c] = PC_ACKED & !wake_req[c]
  ==>
  begin
    power[c] := PC_RELEASING;
  end;

  rule "power controller releases acknowledge"
    power[c] = PC_RELEASING
  ==>
  begin
    wake_ack[c] := false;
    power[c] := PC_IDLE;
  end;
end;

-- register and bank activity that needs the clock
ruleset c : core_t do
  rule "claim empties the file"
    clock_running() & line[c] & awake[c] & change[c] = NO_CHANGE
  ==>
  begin
    change[c] := FALL;
  end;
end;

rule "swap requested"
  clock_running() & !swap_busy & q_state = Q_RUN
==>
begin
  swap_busy := true;
end;

-- q-channel controller
rule "quiesce request"
  q_state = Q_RUN
==>
begin
  q_state := Q_REQUEST;
end;

rule "continue after deny"
  q_state = Q_DENIED
==>
begin
  q_state := Q_CONTINUE;
end;

rule "exit request"
  q_state = Q_STOPPED & qactive()
==>
begin
  q_state := Q_EXIT;
end;

-- one clock of the block
rule "clock"
  clock_running()
==>
var accept : boolean;
begin
  -- a sleeping core with an asserted line raises its request in this same clock, so it denies too
  accept := quiet() & !qactive();

  for c : core_t do
    if wake_req[c] & wake_ack[c] then
      wake_req[c] := false;
    elsif !wake_req[c] & !wake_ack[c] & line[c] & !awake[c] then
      wake_req[c] := true;
    end;
  end;

  for c : core_t do
    if change[c] = RISE then line[c] := true; end;
    if change[c] = FALL then line[c] := false; sleep_pick[c] := false; end;
    change[c] := NO_CHANGE;
  end;

  if swap_busy then swap_busy := false; end;

  if doorbell_valid then
    doorbell_valid := false;
    steer();
  elsif edge_captured then
    edge_captured := false;
    steer();
  end;

  switch q_state
  case Q_REQUEST:
    if accept then q_state := Q_STOPPED; else q_state := Q_DENIED; end;
  case Q_CONTINUE, Q_EXIT:
    q_state := Q_RUN;
  else
  end;
end;

invariant "no wake handshake open while stopped"
  q_state = Q_STOPPED -> forall c : core_t do !wake_req[c] & !wake_ack[c] endforall;

invariant "request never falls before its acknowledge"
  forall c : core_t do power[c] = PC_WAKING -> wake_req[c] endforall;

invariant "no new request until the acknowledge falls"
  forall c : core_t do power[c] = PC_RELEASING -> !wake_req[c] endforall;

invariant "a burst wakes one core"
  !(forall c : core_t do sleep_pick[c] endforall);

liveness "core with an asserted line is woken"
  forall c : core_t do line[c] -> awake[c] endforall;

liveness "q-channel returns to run"
  q_state = Q_RUN;
