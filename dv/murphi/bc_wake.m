const
  NUM_CORES : 2;

type
  core_t : 0..NUM_CORES-1;
  q_state_t : enum { Q_RUN, Q_HOLD, Q_DECIDE, Q_STOPPED, Q_DENIED };
  change_t : enum { NO_CHANGE, RISE, FALL };
  power_state_t : enum { PC_IDLE, PC_WAKING, PC_ACKED, PC_RELEASING };

var
  line : array [core_t] of boolean;
  change : array [core_t] of change_t;
  awake : array [core_t] of boolean;
  wake_req : array [core_t] of boolean;
  wake_ack : array [core_t] of boolean;
  power : array [core_t] of power_state_t;

  -- inputs that wait at the ports
  doorbell_valid : boolean;
  swap_request : boolean;
  edge_held : boolean;

  -- level source: pin, two synchronizer stages, outstanding message
  level_pin : boolean;
  level_stage1 : boolean;
  level_stage2 : boolean;
  level_outstanding : boolean;

  -- work inside the block, a message on its way to the line of a core
  in_flight : array [core_t] of boolean;
  swap_busy : boolean;

  -- synchronizer stages and views of the power inputs
  qreqn_stage : boolean;
  qreqn_view : boolean;
  ack_stage : array [core_t] of boolean;
  ack_view : array [core_t] of boolean;
  awake_stage : array [core_t] of boolean;
  awake_view : array [core_t] of boolean;

  -- q-channel of the block
  q_state : q_state_t;
  quiet_r : boolean;

  -- clock controller
  qreqn : boolean;
  clock_on : boolean;
  exiting : boolean;

  -- steering of one set that holds every core
  pointer : core_t;
  sleep_pick : array [core_t] of boolean;

function hold() : boolean;
begin
  return q_state = Q_HOLD | q_state = Q_DECIDE | q_state = Q_STOPPED;
end;

-- the flop-based quiet terms of the block
function idle() : boolean;
begin
  return !swap_busy & !(level_stage2 & !level_outstanding)
       & (forall c : core_t do !in_flight[c] & change[c] = NO_CHANGE endforall);
end;

-- the quiet check sees the awake view only
function sleeping_line() : boolean;
begin
  return exists c : core_t do line[c] & !awake_view[c] endexists;
end;

-- the wired pin compare and the awake pins reach only this output
function qactive() : boolean;
begin
  return doorbell_valid | swap_request | edge_held | level_pin != level_stage2
       | (exists c : core_t do line[c] & !(awake[c] & awake_view[c]) | wake_req[c] endexists)
       | !idle();
end;

-- work that needs the clock, by an independent count; a level pulse that has
-- already ended at the pin may or may not raise a message, so it is not work
function work_pending() : boolean;
begin
  return doorbell_valid | swap_request | edge_held | swap_busy
       | level_pin != level_stage2 | (level_stage2 & !level_outstanding)
       | (exists c : core_t do in_flight[c] | change[c] != NO_CHANGE | (line[c] & !awake[c])
          | wake_req[c] endexists);
end;

function handshake_open() : boolean;
begin
  return exists c : core_t do wake_req[c] | ack_view[c] endexists;
end;

function will_wake(c : core_t) : boolean;
begin
  return wake_req[c] | line[c] | change[c] = RISE;
end;

-- pick after the pointer, the pointer's own core last
procedure steer();
var target : core_t; found : boolean; c : core_t;
begin
  found := false;
  target := pointer;
  for k : 1..NUM_CORES do
    c := (pointer + k) % NUM_CORES;
    if !found & awake_view[c] then
      target := c;
      found := true;
    end;
  end;
  if !found then
    for k : 1..NUM_CORES do
      c := (pointer + k) % NUM_CORES;
      if !found & will_wake(c) then
        target := c;
        found := true;
      end;
    end;
  end;
  -- with neither, the core picked last, which is a member
  if !awake[target] & !(exists o : core_t do awake[o] endexists) then
    sleep_pick[target] := true;
  end;
  pointer := target;
  in_flight[target] := true;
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
    in_flight[c] := false;
    ack_stage[c] := true;
    ack_view[c] := true;
    awake_stage[c] := false;
    awake_view[c] := false;
  end;
  qreqn_stage := true;
  qreqn_view := true;
  doorbell_valid := false;
  swap_request := false;
  edge_held := false;
  level_pin := false;
  level_stage1 := false;
  level_stage2 := false;
  level_outstanding := false;
  swap_busy := false;
  q_state := Q_RUN;
  quiet_r := false;
  qreqn := true;
  clock_on := true;
  exiting := false;
  pointer := NUM_CORES - 1;
end;

-- inputs, which may change while the clock is stopped
rule "doorbell arrives"
  !doorbell_valid
==>
begin
  doorbell_valid := true;
end;

rule "edge caught"
  !edge_held
==>
begin
  edge_held := true;
end;

rule "swap written"
  !swap_request & !swap_busy
==>
begin
  swap_request := true;
end;

rule "level input changes"
  true
==>
begin
  level_pin := !level_pin;
end;

rule "level message completed"
  clock_on & !hold() & level_outstanding
==>
begin
  level_outstanding := false;
end;

ruleset c : core_t do
  rule "core falls asleep"
    awake[c]
  ==>
  begin
    awake[c] := false;
  end;

  rule "core claims"
    clock_on & !hold() & line[c] & awake[c] & change[c] = NO_CHANGE
  ==>
  begin
    change[c] := FALL;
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

-- a message reaches its line after any number of cycles
ruleset c : core_t do
  rule "message reaches its line"
    clock_on & in_flight[c]
  ==>
  begin
    if !line[c] | change[c] = FALL then change[c] := RISE; end;
    in_flight[c] := false;
  end;
end;

-- clock controller
rule "request quiescence"
  clock_on & qreqn & q_state = Q_RUN
==>
begin
  qreqn := false;
end;

rule "end denied request"
  !qreqn & q_state = Q_DENIED
==>
begin
  qreqn := true;
end;

rule "stop clock"
  clock_on & !qreqn & q_state = Q_STOPPED & !exiting
==>
begin
  clock_on := false;
end;

rule "restart on activity"
  !clock_on & qactive()
==>
begin
  clock_on := true;
  exiting := true;
end;

-- with the clock running the controller may also end the quiescence when it
-- happens to sample o_qactive high, or of its own accord
rule "end quiescence while running"
  clock_on & !qreqn & q_state = Q_STOPPED & !exiting
==>
begin
  exiting := true;
end;

rule "end quiescence"
  clock_on & exiting
==>
begin
  qreqn := true;
  exiting := false;
end;

-- one clock of the block
rule "clock"
  clock_on
==>
var holding : boolean; accept : boolean; quiet : boolean;
begin
  holding := hold();
  -- only flop-based and synchronous terms, no raw wired pin
  quiet := idle() & !doorbell_valid & !swap_request & !sleeping_line() & !handshake_open();
  accept := quiet_r & quiet;

  for c : core_t do
    wake_req[c] := !ack_view[c] & (wake_req[c] | (line[c] & !awake_view[c]));
  end;

  for c : core_t do
    if change[c] = RISE then line[c] := true; end;
    if change[c] = FALL then line[c] := false; sleep_pick[c] := false; end;
    change[c] := NO_CHANGE;
  end;

  if swap_busy then
    swap_busy := false;
  elsif swap_request & !holding then
    swap_request := false;
    swap_busy := true;
  end;

  -- wired messages are taken while the ports hold, doorbells are not
  if doorbell_valid & !holding then
    doorbell_valid := false;
    steer();
  elsif edge_held then
    edge_held := false;
    steer();
  elsif level_stage2 & !level_outstanding then
    level_outstanding := true;
    steer();
  end;
  level_stage2 := level_stage1;
  level_stage1 := level_pin;

  switch q_state
  case Q_RUN:
    if !qreqn_view then q_state := Q_HOLD; end;
  case Q_HOLD:
    q_state := Q_DECIDE;
  case Q_DECIDE:
    if accept then
      q_state := Q_STOPPED;
      -- a wired message caught during the hold may already be on its way,
      -- and o_qactive shows it
      assert !swap_busy & forall c : core_t do
        change[c] = NO_CHANGE & !wake_req[c]
      endforall "quiescence accepted with work pending";
    else
      q_state := Q_DENIED;
    end;
  case Q_STOPPED, Q_DENIED:
    if qreqn_view then q_state := Q_RUN; end;
  endswitch;

  quiet_r := quiet;

  qreqn_view := qreqn_stage;
  qreqn_stage := qreqn;
  for c : core_t do
    ack_view[c] := ack_stage[c];
    ack_stage[c] := wake_ack[c];
    awake_view[c] := awake_stage[c];
    awake_stage[c] := awake[c];
  end;
end;

invariant "request never falls before its acknowledge"
  forall c : core_t do power[c] = PC_WAKING -> wake_req[c] endforall;

invariant "no new request until the acknowledge falls"
  forall c : core_t do power[c] = PC_RELEASING -> !wake_req[c] endforall;

invariant "a burst wakes one core"
  !(forall c : core_t do sleep_pick[c] endforall);

invariant "no work hidden from o_qactive while the clock is stopped"
  !clock_on -> qactive() | !work_pending();

liveness "core with an asserted line is woken"
  forall c : core_t do line[c] -> awake[c] endforall;

liveness "message delivered"
  forall c : core_t do !in_flight[c] endforall;

liveness "q-channel returns to run"
  q_state = Q_RUN;
