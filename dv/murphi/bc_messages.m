const
  NUM_CORES : 2;
  NUM_WORDS : 2;
  WORD_BITS : 2;
  NUM_IDS : 4;
  QUEUE_DEPTH : 2;
  PIPE_DEPTH : 1;
  MESH_SLOTS : 1;
  REMOTE_SLOTS : 2;
  REMOTE_IDENTITY : 3;
  HYPERVISOR : 1;

type
  core_t : 0..NUM_CORES-1;
  word_t : 0..NUM_WORDS-1;
  bit_t : 0..WORD_BITS-1;
  id_t : 0..NUM_IDS-1;
  slot_t : 0..MESH_SLOTS-1;
  qindex_t : 0..QUEUE_DEPTH-1;
  qcount_t : 0..QUEUE_DEPTH;
  pindex_t : 0..PIPE_DEPTH-1;
  pcount_t : 0..PIPE_DEPTH;
  rindex_t : 0..REMOTE_SLOTS-1;
  rcount_t : 0..REMOTE_SLOTS;
  mask_t : array [bit_t] of boolean;

  op_t : enum { SET, CLAIM, TAKE_PEND };

  entry_t : record
    op : op_t;
    word : word_t;
    mask : mask_t;
    core : core_t;
    before : array [core_t] of boolean;
    remote : boolean;
  end;

  update_t : record
    word : word_t;
    nonzero : boolean;
    multi : boolean;
    best : bit_t;
    rescan : boolean;
    touched : boolean;
  end;

  mesh_state_t : enum { DB_IDLE, DB_ACCEPTED };
  read_state_t : enum { R_IDLE, R_ACCEPTED, R_QUEUED, R_RESPONSE };
  write_state_t : enum { W_IDLE, W_ACCEPTED };

  remote_state_t : enum { RW_ADDRESSED, RW_ADMITTED, RW_REFUSED };

  -- software view of the file's remote enable and its save sequence
  save_phase_t : enum { HV_OPEN, HV_CLOSED, HV_DRAINED, HV_SAVING, HV_SAVED };

  response_t : record
    op : op_t;
    word : word_t;
    identity : id_t;
    data : mask_t;
  end;

  core_port_t : record
    rd : read_state_t;
    rd_op : op_t;
    rd_word : word_t;
    resp : response_t;
    wr : write_state_t;
    wr_word : word_t;
    wr_mask : mask_t;
    image_valid : boolean;
    image_word : word_t;
    image : mask_t;
  end;

var
  pend : array [word_t] of mask_t;
  enable : array [word_t] of mask_t;

  mesh : array [slot_t] of record st : mesh_state_t; identity : id_t; end;
  remote : array [rindex_t] of remote_state_t;
  remote_count : rcount_t;
  save_phase : save_phase_t;
  cores : array [core_t] of core_port_t;

  queue : array [qindex_t] of entry_t;
  queue_count : qcount_t;

  pipe : array [pindex_t] of update_t;
  pipe_count : pcount_t;

  summary : array [word_t] of boolean;
  cache_valid : boolean;
  cache_word : word_t;
  cache_bit : bit_t;
  cache_multi : boolean;
  rescan_outstanding : boolean;
  rescan_request : boolean;
  rescan_word : word_t;

  live : array [id_t] of boolean;
  saved : array [id_t] of boolean;

function word_of(i : id_t) : word_t; begin return i / WORD_BITS; end;
function bit_of(i : id_t) : bit_t; begin return i % WORD_BITS; end;

function remote_enabled() : boolean;
begin
  return save_phase = HV_OPEN;
end;

function remote_busy() : boolean;
begin
  return exists k : rindex_t do k < remote_count & remote[k] = RW_ADMITTED endexists;
end;

function sealed() : boolean;
begin
  return save_phase = HV_DRAINED | save_phase = HV_SAVING | save_phase = HV_SAVED;
end;

function reference_best() : id_t;
begin
  for i : id_t do
    if pend[word_of(i)][bit_of(i)] & enable[word_of(i)][bit_of(i)] then return i; end;
  end;
  return 0;
end;

function carried(i : id_t) : boolean;
begin
  for c : core_t do
    if cores[c].image_valid then
      if cores[c].image_word = word_of(i) & cores[c].image[bit_of(i)] then return true; end;
    end;
    if cores[c].rd = R_RESPONSE & cores[c].rd_op = TAKE_PEND then
      if cores[c].resp.word = word_of(i) & cores[c].resp.data[bit_of(i)] then return true; end;
    end;
    if cores[c].wr = W_ACCEPTED then
      if cores[c].wr_word = word_of(i) & cores[c].wr_mask[bit_of(i)] then return true; end;
    end;
  end;
  for k : qindex_t do
    if k < queue_count then
      if queue[k].op = SET & queue[k].word = word_of(i) & queue[k].mask[bit_of(i)] then return true; end;
    end;
  end;
  return false;
end;

function lowest_summary() : word_t;
begin
  for w : word_t do
    if summary[w] then return w; end;
  end;
  return NUM_WORDS - 1;
end;

function any_summary() : boolean;
begin
  for w : word_t do
    if summary[w] then return true; end;
  end;
  return false;
end;

function best_known() : boolean;
begin
  return !any_summary() | (cache_valid & cache_word = lowest_summary());
end;

function selected() : id_t;
begin
  if !any_summary() then return 0; end;
  return cache_word * WORD_BITS + cache_bit;
end;

function row_update(w : word_t; from_rescan : boolean) : update_t;
var u : update_t; count : 0..WORD_BITS;
begin
  u.word := w;
  u.rescan := from_rescan;
  u.touched := true;
  u.nonzero := false;
  u.multi := false;
  u.best := 0;
  count := 0;
  for b : bit_t do
    if pend[w][b] & enable[w][b] then
      if count = 0 then u.best := b; end;
      count := count + 1;
    end;
  end;
  u.nonzero := count > 0;
  u.multi := count > 1;
  return u;
end;

procedure clear_entry(var e : entry_t);
begin
  undefine e;
end;

procedure new_entry(var e : entry_t; op : op_t; w : word_t);
begin
  undefine e;
  e.op := op;
  e.word := w;
  for c : core_t do e.before[c] := false; end;
  if op = SET then e.remote := false; end;
end;

procedure pop_remote();
begin
  for k : rindex_t do
    if k + 1 < remote_count then
      remote[k] := remote[k + 1];
    else
      undefine remote[k];
    end;
  end;
  remote_count := remote_count - 1;
end;

procedure pop_queue();
begin
  for i : qindex_t do
    if i < QUEUE_DEPTH - 1 then queue[i] := queue[i + 1]; end;
  end;
  clear_entry(queue[QUEUE_DEPTH - 1]);
  queue_count := queue_count - 1;
end;

procedure push_pipe(u : update_t);
begin
  assert pipe_count < PIPE_DEPTH "pipeline overflow";
  pipe[pipe_count] := u;
  pipe_count := pipe_count + 1;
end;

procedure force_identity_zero();
begin
  pend[0][0] := false;
  enable[0][0] := false;
end;

-- set push with the merge rule; returns the entry index it landed in
function push_set(w : word_t; m : mask_t; from_remote : boolean) : qindex_t;
var target : qcount_t; found : boolean;
begin
  found := false;
  target := 0;
  for i : qindex_t do
    if i < queue_count then
      if queue[i].word = w then
        found := queue[i].op = SET;
        target := i;
      elsif queue[i].op != SET then
        found := false;
      end;
    end;
  end;
  if found then
    for b : bit_t do queue[target].mask[b] := queue[target].mask[b] | m[b]; end;
    queue[target].remote := queue[target].remote | from_remote;
    return target;
  end;
  assert queue_count < QUEUE_DEPTH "queue overflow";
  new_entry(queue[queue_count], SET, w);
  queue[queue_count].mask := m;
  queue[queue_count].remote := from_remote;
  queue_count := queue_count + 1;
  return queue_count - 1;
end;

procedure respond(c : core_t; op : op_t; w : word_t; identity : id_t; data : mask_t);
begin
  if cores[c].rd != R_QUEUED | cores[c].rd_op != op then
    error "read response that the core does not expect";
  end;
  cores[c].rd := R_RESPONSE;
  cores[c].resp.op := op;
  cores[c].resp.word := w;
  if op = CLAIM then
    cores[c].resp.identity := identity;
  else
    cores[c].resp.data := data;
  end;
end;

startstate
begin
  for w : word_t do
    for b : bit_t do
      pend[w][b] := false;
      enable[w][b] := w != 0 | b != 0;
    end;
    summary[w] := false;
  end;
  for s : slot_t do
    mesh[s].st := DB_IDLE;
    undefine mesh[s].identity;
  end;
  for c : core_t do
    undefine cores[c];
    cores[c].rd := R_IDLE;
    cores[c].wr := W_IDLE;
    cores[c].image_valid := false;
  end;
  undefine queue;
  queue_count := 0;
  undefine pipe;
  pipe_count := 0;
  cache_valid := false;
  undefine cache_word;
  undefine cache_bit;
  undefine cache_multi;
  rescan_outstanding := false;
  rescan_request := false;
  undefine rescan_word;
  for i : id_t do live[i] := false; saved[i] := false; end;
  undefine remote;
  remote_count := 0;
  save_phase := HV_OPEN;
end;

-- mesh doorbells
ruleset s : slot_t; i : id_t do
  rule "doorbell address handshake"
    mesh[s].st = DB_IDLE & i != 0
  ==>
  begin
    mesh[s].st := DB_ACCEPTED;
    mesh[s].identity := i;
  end;
end;

ruleset s : slot_t do
  -- the response handshake is taken with the push, the earliest the port may answer
  rule "doorbell push and response"
    mesh[s].st = DB_ACCEPTED & queue_count < QUEUE_DEPTH
  ==>
  var m : mask_t; k : qindex_t;
  begin
    for b : bit_t do m[b] := b = bit_of(mesh[s].identity); end;
    k := push_set(word_of(mesh[s].identity), m, false);
    mesh[s].st := DB_IDLE;
    undefine mesh[s].identity;
  end;
end;

-- remote doorbells
rule "remote address handshake"
  remote_count < REMOTE_SLOTS & remote_enabled()
==>
begin
  remote[remote_count] := RW_ADDRESSED;
  remote_count := remote_count + 1;
end;

-- the port pairs at the data handshake and checks one cycle later, so the
-- check sees every enable write whose transfer completed by the data
ruleset k : rindex_t do
  rule "remote data handshake and check"
    k < remote_count & remote[k] = RW_ADDRESSED
    & forall j : rindex_t do j < k -> remote[j] != RW_ADDRESSED endforall
  ==>
  begin
    if remote_enabled() then
      remote[k] := RW_ADMITTED;
    elsif k = 0 then
      pop_remote();
    else
      remote[k] := RW_REFUSED;
    end;
  end;
end;

-- responses leave in address order and are taken at the earliest, so a
-- refusal waits only behind an older set that has not entered the queue
rule "remote push and response"
  remote_count > 0 & remote[0] = RW_ADMITTED & queue_count < QUEUE_DEPTH
==>
var m : mask_t; landed : qindex_t;
begin
  if sealed() then error "remote set entered the queue after REMOTE_BUSY read 0"; end;
  for b : bit_t do m[b] := b = bit_of(REMOTE_IDENTITY); end;
  landed := push_set(word_of(REMOTE_IDENTITY), m, true);
  pop_remote();
  while remote_count > 0 & remote[0] = RW_REFUSED do pop_remote(); end;
end;

-- save sequence on the configuration port
rule "remote enable clear"
  save_phase = HV_OPEN
==>
begin
  save_phase := HV_CLOSED;
end;

rule "status read"
  save_phase = HV_CLOSED
==>
begin
  if !remote_busy() then save_phase := HV_DRAINED; end;
end;

rule "remote enable set"
  save_phase = HV_SAVED & !cores[HYPERVISOR].image_valid & cores[HYPERVISOR].wr = W_IDLE
==>
begin
  save_phase := HV_OPEN;
end;

-- register port reads
ruleset c : core_t; op : op_t; w : word_t do
  rule "read address handshake"
    cores[c].rd = R_IDLE & cores[c].wr = W_IDLE
    & (c = HYPERVISOR -> (op = TAKE_PEND & w = NUM_WORDS - 1))
    & (c != HYPERVISOR -> (op = CLAIM & w = 0))
    & (op != TAKE_PEND | (!cores[c].image_valid & save_phase = HV_DRAINED))
  ==>
  begin
    if op = TAKE_PEND then save_phase := HV_SAVING; end;
    cores[c].rd := R_ACCEPTED;
    cores[c].rd_op := op;
    if op = TAKE_PEND then cores[c].rd_word := w; end;
    for k : qindex_t do
      if k < queue_count then
        if queue[k].op = SET then queue[k].before[c] := true; end;
      end;
    end;
  end;
end;

ruleset c : core_t do
  rule "read push"
    cores[c].rd = R_ACCEPTED & queue_count < QUEUE_DEPTH
  ==>
  begin
    new_entry(queue[queue_count], cores[c].rd_op, 0);
    if cores[c].rd_op = TAKE_PEND then
      queue[queue_count].word := cores[c].rd_word;
    end;
    queue[queue_count].core := c;
    queue_count := queue_count + 1;
    cores[c].rd := R_QUEUED;
  end;

  rule "read data handshake"
    cores[c].rd = R_RESPONSE
  ==>
  begin
    if cores[c].resp.op != cores[c].rd_op then error "response of another read"; end;
    if cores[c].rd_op = TAKE_PEND then
      save_phase := HV_SAVED;
      cores[c].image_valid := true;
      cores[c].image_word := cores[c].resp.word;
      cores[c].image := cores[c].resp.data;
    end;
    cores[c].rd := R_IDLE;
    undefine cores[c].rd_op;
    undefine cores[c].rd_word;
    undefine cores[c].resp;
  end;
end;

ruleset c : core_t do
  rule "restore address handshake"
    cores[c].wr = W_IDLE & cores[c].rd = R_IDLE & cores[c].image_valid
  ==>
  begin
    cores[c].wr := W_ACCEPTED;
    cores[c].wr_word := cores[c].image_word;
    cores[c].wr_mask := cores[c].image;
    cores[c].image_valid := false;
    undefine cores[c].image_word;
    undefine cores[c].image;
  end;

  rule "write push and response"
    cores[c].wr = W_ACCEPTED & queue_count < QUEUE_DEPTH
  ==>
  var k : qindex_t;
  begin
    k := push_set(cores[c].wr_word, cores[c].wr_mask, false);
    cores[c].wr := W_IDLE;
    undefine cores[c].wr_word;
    undefine cores[c].wr_mask;
  end;
end;

-- bank issue
rule "rescan issue"
  rescan_request & pipe_count < PIPE_DEPTH
==>
begin
  push_pipe(row_update(rescan_word, true));
  rescan_request := false;
  undefine rescan_word;
end;

rule "queue issue"
  queue_count > 0 & !rescan_request & pipe_count < PIPE_DEPTH
  & (queue[0].op != CLAIM | (pipe_count = 0 & best_known()))
==>
var e : entry_t; w : word_t; identity : id_t; u : update_t; data : mask_t; none : mask_t;
begin
  e := queue[0];
  w := e.word;
  for b : bit_t do none[b] := false; end;

  if e.op != SET then
    for k : qindex_t do
      if k > 0 & k < queue_count then
        if queue[k].before[e.core] then error "read ordered ahead of a completed write"; end;
      end;
    end;
  end;

  switch e.op
  case SET:
    for b : bit_t do
      if e.mask[b] then pend[w][b] := true; end;
    end;
    force_identity_zero();
    for b : bit_t do
      if e.mask[b] & pend[w][b] then
        live[w * WORD_BITS + b] := true;
        saved[w * WORD_BITS + b] := false;
      end;
    end;
    push_pipe(row_update(w, false));
  case TAKE_PEND:
    for k : qindex_t do
      if k > 0 & k < queue_count then
        if queue[k].op = SET & queue[k].remote & queue[k].word = w then
          error "save missed a remote set queued behind it";
        end;
      end;
    end;
    if remote_busy() then error "save missed a remote set not yet queued"; end;
    data := pend[w];
    for b : bit_t do
      if pend[w][b] then saved[w * WORD_BITS + b] := true; end;
      pend[w][b] := false;
      live[w * WORD_BITS + b] := false;
    end;
    respond(e.core, e.op, w, 0, data);
    push_pipe(row_update(w, false));
  case CLAIM:
    identity := selected();
    assert identity = reference_best() "claim missed the best deliverable identity";
    if identity != 0 then
      assert pend[word_of(identity)][bit_of(identity)] "returned identity not pending";
    end;
    respond(e.core, e.op, 0, identity, none);
    u.touched := false;
    undefine u.word; undefine u.nonzero; undefine u.multi; undefine u.best;
    u.rescan := false;
    if identity != 0 then
      assert live[identity] "identity claimed twice";
      assert !rescan_outstanding "claim issued while a rescan is outstanding";
      live[identity] := false;
      pend[word_of(identity)][bit_of(identity)] := false;
      cache_valid := false;
      if !cache_multi then
        summary[cache_word] := false;
        if any_summary() then
          rescan_outstanding := true;
          rescan_request := true;
          rescan_word := lowest_summary();
        end;
      end;
      undefine cache_word; undefine cache_bit; undefine cache_multi;
      u := row_update(word_of(identity), false);
    end;
    push_pipe(u);
  end;

  pop_queue();
end;

-- selection slice applies the oldest row update
rule "row update"
  pipe_count > 0
==>
var u : update_t;
begin
  u := pipe[0];
  for k : pindex_t do
    if k < PIPE_DEPTH - 1 then pipe[k] := pipe[k + 1]; end;
  end;
  undefine pipe[PIPE_DEPTH - 1];
  pipe_count := pipe_count - 1;

  if u.touched then
    summary[u.word] := u.nonzero;
    if u.nonzero & u.word <= lowest_summary() then
      cache_valid := true;
      cache_word := u.word;
      cache_bit := u.best;
      cache_multi := u.multi;
    elsif cache_valid & !u.nonzero then
      if cache_word = u.word then
        cache_valid := false;
        undefine cache_word; undefine cache_bit; undefine cache_multi;
      end;
    end;
    if u.rescan then rescan_outstanding := false; end;
  end;
end;

rule "rescan request"
  !best_known() & !rescan_outstanding
==>
begin
  rescan_outstanding := true;
  rescan_request := true;
  rescan_word := lowest_summary();
end;

invariant "cache tracks the lowest summary word"
  cache_valid -> (summary[cache_word] & cache_word = lowest_summary());

invariant "summary matches the bitmap when settled"
  (pipe_count = 0 & !rescan_outstanding) ->
    forall w : word_t do
      summary[w] = exists b : bit_t do pend[w][b] & enable[w][b] endexists
    endforall;

invariant "nothing lost"
  forall i : id_t do
    live[i] -> pend[word_of(i)][bit_of(i)]
  endforall;

invariant "taken bits are carried back"
  forall i : id_t do
    saved[i] -> carried(i)
  endforall;

invariant "identity zero never pending"
  !pend[0][0] & !enable[0][0];

liveness "bank drains"
  queue_count = 0 & pipe_count = 0 & !rescan_outstanding;

liveness "best becomes known"
  best_known();

liveness "remote port drains"
  remote_count = 0;

liveness "save completes"
  save_phase = HV_SAVED;

cover "data held back across the clear"
  remote_count > 0 & remote[0] = RW_ADDRESSED & save_phase = HV_SAVING;

cover "status read while busy"
  save_phase = HV_CLOSED & remote_busy();

cover "refusal waits behind an admitted set"
  remote_count = REMOTE_SLOTS & remote[0] = RW_ADMITTED & remote[1] = RW_REFUSED;
