const
  NUM_WORDS : 2;
  WORD_BITS : 2;
  NUM_IDS : 4;
  WINDOW_ROWS : 1;

type
  word_t : 0..NUM_WORDS-1;
  bit_t : 0..WORD_BITS-1;
  id_t : 0..NUM_IDS-1;
  slot_t : 0..WINDOW_ROWS-1;
  bits_t : array [bit_t] of boolean;
  row_t : record pend : bits_t; enable : bits_t; end;

  op_t : enum { SET, SET_EN, CLEAR_EN, TAKE_PEND, CLAIM, RESCAN };

  stage_t : record
    valid : boolean;
    op : op_t;
    word : word_t;
    bit : bit_t;
    has_row : boolean;
    data : row_t;
    loaded : boolean;
    changed : boolean;
    expect : row_t;
    expect_resp : bits_t;
  end;

  window_t : record
    valid : boolean;
    word : word_t;
    data : row_t;
  end;

var
  sram : array [word_t] of row_t;
  reference : array [word_t] of row_t;

  head : record valid : boolean; op : op_t; word : word_t; bit : bit_t; end;
  s1 : stage_t;
  s2 : stage_t;
  s3 : stage_t;
  window : array [slot_t] of window_t;

  summary : array [word_t] of boolean;
  cache_valid : boolean;
  cache_word : word_t;
  cache_bit : bit_t;
  cache_multi : boolean;
  rescan_outstanding : boolean;

function word_of(i : id_t) : word_t; begin return i / WORD_BITS; end;
function bit_of(i : id_t) : bit_t; begin return i % WORD_BITS; end;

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

function reference_best() : id_t;
begin
  for i : id_t do
    if reference[word_of(i)].pend[bit_of(i)] & reference[word_of(i)].enable[bit_of(i)] then
      return i;
    end;
  end;
  return 0;
end;

function apply(op : op_t; b : bit_t; w : word_t; d : row_t) : row_t;
var r : row_t;
begin
  r := d;
  switch op
  case SET: r.pend[b] := true;
  case SET_EN: r.enable[b] := true;
  case CLEAR_EN: r.enable[b] := false;
  case TAKE_PEND: for k : bit_t do r.pend[k] := false; end;
  case CLAIM: r.pend[b] := false;
  else
  end;
  if w = 0 then
    r.pend[0] := false;
    r.enable[0] := false;
  end;
  return r;
end;

function in_window(w : word_t) : boolean;
begin
  for k : slot_t do
    if window[k].valid & window[k].word = w then return true; end;
  end;
  return false;
end;

function window_data(w : word_t) : row_t;
var r : row_t;
begin
  undefine r;
  for k : slot_t do
    if window[k].valid & window[k].word = w then r := window[k].data; end;
  end;
  return r;
end;

function window_agrees(w : word_t) : boolean;
begin
  for k : slot_t do
    if window[k].valid & window[k].word = w then return window[k].data = reference[w]; end;
  end;
  return true;
end;

procedure window_insert(w : word_t; d : row_t);
var hit : slot_t;
begin
  hit := WINDOW_ROWS - 1;
  for k : slot_t do
    if window[k].valid & window[k].word = w & hit = WINDOW_ROWS - 1 then hit := k; end;
  end;

  -- slot 0 holds the most recently used row
  for k : slot_t do
    if k > 0 & k <= hit then
      window[hit - k + 1] := window[hit - k];
    end;
  end;
  window[0].valid := true;
  window[0].word := w;
  window[0].data := d;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure apply_row_update(w : word_t; d : row_t; from_rescan : boolean);
var count : 0..WORD_BITS; best : bit_t;
begin
  count := 0;
  best := 0;
  for b : bit_t do
    if d.pend[b] & d.enable[b] then
      if count = 0 then best := b; end;
      count := count + 1;
    end;
  end;
  summary[w] := count > 0;
  if count > 0 & w <= lowest_summary() then
    cache_valid := true;
    cache_word := w;
    cache_bit := best;
    cache_multi := count > 1;
  elsif cache_valid & count = 0 then
    if cache_word = w then
      cache_valid := false;
      undefine cache_word; undefine cache_bit; undefine cache_multi;
    end;
  end;
  if from_rescan then rescan_outstanding := false; end;
end;

function row_busy(w : word_t) : boolean;
begin
  return (s1.valid & s1.has_row & s1.word = w)
       | (s2.valid & s2.has_row & s2.word = w)
       | (s3.valid & s3.has_row & s3.word = w);
end;

function pipeline_empty() : boolean;
begin
  return !s1.valid & !s2.valid & !s3.valid;
end;

startstate
begin
  for w : word_t do
    for b : bit_t do
      sram[w].pend[b] := false;
      sram[w].enable[b] := w != 0 | b != 0;
    end;
    reference[w] := sram[w];
    summary[w] := false;
  end;
  undefine head;
  head.valid := false;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  for k : slot_t do
    undefine window[k];
    window[k].valid := false;
  end;
  cache_valid := false;
  undefine cache_word; undefine cache_bit; undefine cache_multi;
  rescan_outstanding := false;
end;

-- an input of RESCAN stands for a cycle with nothing new at the queue head
ruleset op : op_t; i : id_t do
  rule "cycle"
    (op = RESCAN & i = 0)
    | (op != RESCAN
       & (op != CLAIM | i = 0)
       & ((op != SET_EN & op != CLEAR_EN) | i = 1 | i = 2)
       & (op != TAKE_PEND | bit_of(i) = 0))
  ==>
  var
    n1 : stage_t; n2 : stage_t; n3 : stage_t;
    writing : boolean;
    claim_response : boolean; read_response : boolean;
    issue_rescan : boolean; issue_head : boolean;
    identity : id_t; w : word_t; o : op_t;
    input : boolean;
  begin
    input := op != RESCAN;
    writing := false;
    claim_response := false;
    read_response := false;

    -- write stage
    if s3.valid & s3.has_row then
      assert s3.data = s3.expect "row leaving the write stage differs from the reference";
      writing := s3.changed;
    end;

    -- modify stage
    n3 := s2;
    if s2.valid & s2.has_row then
      if s3.valid & s3.has_row & s3.word = s2.word then
        n3.data := s3.data;
        n3.loaded := true;
      end;
      assert n3.loaded "modify stage has no copy of its row";

      -- bulk reads answer from here, because the copy of an operation one ahead arrives only now
      if s2.op = TAKE_PEND then
        assert n3.data.pend = s2.expect_resp "bulk read answered with a stale word";
      end;
      n3.data := apply(s2.op, s2.bit, s2.word, n3.data);
      if s3.valid & s3.has_row & s3.word = s2.word then
        n3.changed := n3.data != s3.data;
      else
        n3.changed := n3.data != s2.data;
      end;
    end;
    if s3.valid & (s3.op = TAKE_PEND) then
      read_response := true;
    end;

    -- read stage
    n2 := s1;
    if s1.valid & s1.has_row then
      if s3.valid & s3.has_row & s3.word = s1.word then
        n2.data := s3.data;
        n2.loaded := true;
      end;
    end;
    if s1.valid & s1.op = CLAIM then
      claim_response := true;
    end;

    -- issue
    clear_stage(n1);
    issue_rescan := false;
    issue_head := false;
    if !best_known() & !rescan_outstanding then
      w := lowest_summary();
      if row_busy(w) | in_window(w) | !writing then
        issue_rescan := true;
        n1.valid := true;
        n1.op := RESCAN;
        n1.word := w;
        n1.bit := 0;
        n1.has_row := true;
      end;
    elsif head.valid then
      o := head.op;
      if o = CLAIM then
        if pipeline_empty() & best_known() then
          identity := 0;
          if any_summary() then identity := cache_word * WORD_BITS + cache_bit; end;
          assert identity = reference_best() "claim missed the best deliverable identity";
          issue_head := true;
          n1.valid := true;
          n1.op := o;
          n1.has_row := identity != 0;
          if n1.has_row then
            n1.word := word_of(identity);
            n1.bit := bit_of(identity);
            assert !writing "claim issued against a busy port";
          end;
        end;
      else
        w := head.word;
        if row_busy(w) | in_window(w) | !writing then
          issue_head := true;
          n1.valid := true;
          n1.op := o;
          n1.word := w;
          n1.bit := head.bit;
          n1.has_row := true;
        end;
      end;
    end;

    if n1.valid & n1.has_row then
      w := n1.word;
      n1.loaded := false;
      if s3.valid & s3.has_row & s3.word = w then
        n1.data := s3.data;
        n1.loaded := true;
      elsif in_window(w) then
        n1.data := window_data(w);
        n1.loaded := true;
      elsif !row_busy(w) then
        assert !writing "read and write on the single port";
        n1.data := sram[w];
        n1.loaded := true;
      end;
      if n1.op = TAKE_PEND then
        n1.expect_resp := reference[w].pend;
      end;
      reference[w] := apply(n1.op, n1.bit, w, reference[w]);
      n1.expect := reference[w];
    end;

    if issue_head & head.op = CLAIM & any_summary() then
      cache_valid := false;
      if !cache_multi then summary[cache_word] := false; end;
      undefine cache_word; undefine cache_bit; undefine cache_multi;
    end;
    if issue_rescan then rescan_outstanding := true; end;

    -- end of cycle
    if s3.valid & s3.has_row then
      if writing then sram[s3.word] := s3.data; end;
      window_insert(s3.word, s3.data);
      apply_row_update(s3.word, s3.data, s3.op = RESCAN);
    end;

    assert !(claim_response & read_response) "two read responses in one cycle";

    s3 := n3;
    s2 := n2;
    s1 := n1;
    if !s1.valid | !s1.has_row then
      undefine s1.data; undefine s1.word; undefine s1.bit; undefine s1.loaded;
      undefine s1.changed; undefine s1.expect; undefine s1.expect_resp;
    end;
    if s1.valid & s1.op != TAKE_PEND then undefine s1.expect_resp; end;
    if issue_head then
      undefine head;
      head.valid := false;
    end;
    if input & !head.valid then
      head.valid := true;
      head.op := op;
      head.word := word_of(i);
      head.bit := bit_of(i);
    end;
  end;
end;

invariant "settled summary matches the reference"
  (pipeline_empty() & !rescan_outstanding) ->
    forall w : word_t do
      summary[w] = exists b : bit_t do reference[w].pend[b] & reference[w].enable[b] endexists
    endforall;

invariant "settled storage matches the reference"
  pipeline_empty() ->
    forall w : word_t do
      window_agrees(w) & sram[w] = reference[w]
    endforall;

invariant "cache tracks the lowest summary word"
  cache_valid -> (summary[cache_word] & cache_word = lowest_summary());

liveness "claim leaves the head"
  !(head.valid & head.op = CLAIM);
