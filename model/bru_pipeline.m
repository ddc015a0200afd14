-- Frame-state read-modify-write pipeline of the window tracker, cycle by cycle.

-- One destination. Stage R reads the frame-state word and its due group word,
-- stage M modifies them, stage W writes them back and drives the outputs. The
-- RAM returns old data when a word is read and written in one cycle, so M
-- takes forwarded values from the op in W and from the op written in the
-- cycle before. A sequential copy of the tables, updated op by op in W, is the
-- reference the pipeline must match.

const
  ENTRIES : 2;                         -- frame-state entries per RAM word
  WORDS_PER_GROUP : 2;                 -- frame-state words per due group word
  GROUPS : 2;
  WORDS : WORDS_PER_GROUP * GROUPS;
  POSITIONS : WORDS * ENTRIES;
  GROUP_BITS : WORDS_PER_GROUP * ENTRIES;
  MASKS : 3;                           -- non-empty lane masks, 2^ENTRIES - 1
  WINDOW : 2;
  SLOTS : 2;
  FRAMES : 4;                          -- frames recorded in a run
  START : 5;                           -- first position: word, group and wrap crossings
  RETRY_LIMIT : 1;

  -- DESIGN SWITCHES, set as the design is fixed
  -- Forward the due group word on a group match, not only on a word match.
  GROUP_FORWARD : true;
  -- Forward the write of the previous cycle as well as the op in W.
  HISTORY_FORWARD : true;
  -- A cancel also removes the slot's expiry held at the wheel output.
  CANCEL_HELD_EXPIRY : true;

type
  Position : 0..POSITIONS - 1;
  WordIndex : 0..WORDS - 1;
  GroupIndex : 0..GROUPS - 1;
  Lane : 0..ENTRIES - 1;
  GroupBit : 0..GROUP_BITS - 1;
  Mask : 1..MASKS;
  LaneCount : 1..ENTRIES;
  Count : 0..WINDOW;
  Retry : 0..RETRY_LIMIT;
  Slot : scalarset(SLOTS);

  EntryState : enum { FREE, INFLIGHT, ACKED };
  OpKind : enum { RECORD_FRAME, ACK_RANGE, ACK_SELECT, EXPIRE, POP, REPLAY, RELEASE };

  Entry : record
    state : EntryState;
    slot : Slot;
    retries : Retry;
  end;

  Word : array [Lane] of Entry;
  GroupWord : array [GroupBit] of boolean;

  Operation : record
    kind : OpKind;
    word : WordIndex;
    mask : array [Lane] of boolean;
    slot : Slot;                       -- record, expire
    data : Word;                       -- read data in R, result from M
    due : GroupWord;                   -- read data in R, result from M
    release : array [Lane] of boolean; -- outputs from M
    release_slot : array [Lane] of Slot;
    pop : boolean;
    dead : boolean;
  end;

var
  -- TABLES
  ram : array [WordIndex] of Word;
  due_ram : array [GroupIndex] of GroupWord;
  summary : array [GroupIndex] of boolean;

  -- PIPELINE
  stage_read : Operation;              -- entered last cycle, holds read data
  stage_write : Operation;             -- modified last cycle, written next
  history_valid : boolean;             -- written last cycle
  history_word : WordIndex;
  history_data : Word;
  history_due : GroupWord;

  -- WINDOW
  base : Position;
  count : Count;
  recorded : 0..FRAMES;

  -- SLOT ALLOCATOR
  held : array [Slot] of boolean;
  released : array [Slot] of boolean;
  slot_position : array [Slot] of Position;

  -- TIMER WHEEL
  timer : array [Slot] of boolean;
  expiry_valid : boolean;              -- expiry held at the wheel output
  expiry_slot : Slot;
  expiry_position : Position;

  -- READ REQUEST (memory interface and builder)
  read_valid : boolean;
  read_slot : Slot;

  -- REFERENCE (ghost)
  model_ram : array [WordIndex] of Word;
  model_due : array [GroupIndex] of GroupWord;
  reported : array [Position] of boolean;  -- dead report out, replay pending

-- ADDRESSING

function group_of(w : WordIndex) : GroupIndex;
begin
  return w / WORDS_PER_GROUP;
end;

function bit_of(w : WordIndex; l : Lane) : GroupBit;
begin
  return (w % WORDS_PER_GROUP) * ENTRIES + l;
end;

function word_of(p : Position) : WordIndex;
begin
  return p / ENTRIES;
end;

function lane_of(p : Position) : Lane;
begin
  return p % ENTRIES;
end;

function in_window(p : Position) : boolean;
begin
  return (p + POSITIONS - base) % POSITIONS < count;
end;

function in_mask(m : Mask; l : Lane) : boolean;
var
  v : 0..MASKS;
begin
  v := m;
  for i : Lane do
    if i < l then
      v := v / 2;
    end;
  end;
  return v % 2 = 1;
end;

function due_of(p : Position) : boolean;
begin
  return due_ram[group_of(word_of(p))][bit_of(word_of(p), lane_of(p))];
end;

-- SLOT ALLOCATOR AND TIMERS

procedure try_free(s : Slot);
begin
  if held[s] & released[s] & !(read_valid & read_slot = s) then
    held[s] := false;
    released[s] := false;
    undefine slot_position[s];
    timer[s] := false;                 -- cancel
    if CANCEL_HELD_EXPIRY & expiry_valid then
      if expiry_slot = s then
        expiry_valid := false;
        undefine expiry_slot;
        undefine expiry_position;
      end;
    end;
  end;
end;

procedure release_slot(s : Slot);
begin
  assert held[s] "release of a free slot";
  assert !released[s] "slot released twice";
  released[s] := true;
  try_free(s);
end;

procedure arm(s : Slot);
begin
  assert held[s] "timer armed on a free slot";
  timer[s] := true;
end;

-- MODIFY

procedure modify(var op : Operation);
var
  b : GroupBit;
begin
  for l : Lane do
    op.release[l] := false;
    undefine op.release_slot[l];
  end;
  op.pop := false;
  op.dead := false;
  for l : Lane do
    if op.mask[l] then
      b := bit_of(op.word, l);
      switch op.kind
      case RECORD_FRAME:
        assert op.data[l].state = FREE "record finds its entry in use";
        op.data[l].state := INFLIGHT;
        op.data[l].slot := op.slot;
        op.data[l].retries := 0;
        op.due[b] := false;
      case ACK_RANGE, RELEASE:
        assert op.data[l].state != FREE "range covers a free entry";
        op.release[l] := true;
        op.release_slot[l] := op.data[l].slot;
        undefine op.data[l];
        op.data[l].state := FREE;
        op.due[b] := false;
      case ACK_SELECT:
        assert op.data[l].state != FREE "selective ack of a free entry";
        if op.data[l].state = INFLIGHT then
          op.data[l].state := ACKED;
          op.due[b] := false;
        end;
      case EXPIRE:
        -- an expiry that finds another slot or state is dropped
        if op.data[l].state = INFLIGHT then
          if op.data[l].slot = op.slot then
            if op.data[l].retries = RETRY_LIMIT then
              op.dead := true;
            else
              op.data[l].retries := op.data[l].retries + 1;
              op.due[b] := true;
            end;
          end;
        end;
      case POP:
        -- a pop that finds the bit cleared since it was chosen does nothing
        if op.data[l].state = INFLIGHT & op.due[b] then
          op.due[b] := false;
          op.pop := true;
        end;
      case REPLAY:
        if op.data[l].state != FREE then
          op.data[l].state := INFLIGHT;
          op.data[l].retries := 0;
          op.due[b] := true;
        end;
      end;
    end;
  end;
end;

procedure forward(var op : Operation; w : WordIndex; data : Word; due : GroupWord);
begin
  if w = op.word then
    op.data := data;
    op.due := due;
  elsif GROUP_FORWARD & group_of(w) = group_of(op.word) then
    op.due := due;
  end;
end;

-- WRITE

procedure commit(op : Operation);
var
  g : GroupIndex;
  reference : Operation;
  p : Position;
begin
  g := group_of(op.word);
  ram[op.word] := op.data;
  due_ram[g] := op.due;
  summary[g] := exists b : GroupBit do op.due[b] end;

  for l : Lane do
    if op.release[l] then
      release_slot(op.release_slot[l]);
    end;
  end;

  for l : Lane do
    if op.mask[l] then
      p := op.word * ENTRIES + l;
      if op.pop then
        assert !read_valid "read request without space";
        assert held[op.data[l].slot] & !released[op.data[l].slot] "pop of a released slot";
        read_valid := true;
        read_slot := op.data[l].slot;
      end;
      if op.dead then
        reported[p] := true;
      end;
    end;
  end;

  -- sequential reference, one op at a time
  reference := op;
  reference.data := model_ram[op.word];
  reference.due := model_due[g];
  modify(reference);
  model_ram[op.word] := reference.data;
  model_due[g] := reference.due;

  for l : Lane do
    p := op.word * ENTRIES + l;
    if ram[op.word][l].state != INFLIGHT | op.due[bit_of(op.word, l)] then
      reported[p] := false;
    end;
  end;
end;

-- CYCLE

procedure cycle(incoming : Operation);
var
  entering : Operation;
  writing : Operation;
  modifying : Operation;
begin
  -- R: read before this cycle's write
  writing := stage_write;
  entering := incoming;
  if !isundefined(entering.kind) then
    entering.data := ram[entering.word];
    entering.due := due_ram[group_of(entering.word)];
    -- Read data that the op written this cycle will overwrite by forwarding
    -- in M is dead. Dropping it keeps stale copies out of the state.
    if HISTORY_FORWARD & !isundefined(writing.kind) then
      if writing.word = entering.word then
        undefine entering.data;
        undefine entering.due;
      elsif GROUP_FORWARD & group_of(writing.word) = group_of(entering.word) then
        undefine entering.due;
      end;
    end;
  end;

  -- W
  if !isundefined(writing.kind) then
    commit(writing);
  end;

  -- M: older write first, then the op in W
  modifying := stage_read;
  if !isundefined(modifying.kind) then
    if HISTORY_FORWARD & history_valid then
      forward(modifying, history_word, history_data, history_due);
    end;
    if !isundefined(writing.kind) then
      forward(modifying, writing.word, writing.data, writing.due);
    end;
    modify(modifying);
  end;

  -- ADVANCE
  if isundefined(writing.kind) then
    history_valid := false;
    undefine history_word;
    undefine history_data;
    undefine history_due;
  else
    history_valid := true;
    history_word := writing.word;
    history_data := writing.data;
    history_due := writing.due;
  end;
  stage_write := modifying;
  stage_read := entering;
end;

function op_on(kind : OpKind; w : WordIndex) : Operation;
var
  op : Operation;
begin
  undefine op;
  op.kind := kind;
  op.word := w;
  for l : Lane do
    op.mask[l] := false;
  end;
  return op;
end;

function pop_pending() : boolean;
begin
  return (!isundefined(stage_read.kind) & stage_read.kind = POP) |
         (!isundefined(stage_write.kind) & stage_write.kind = POP);
end;

-- START

startstate "reset"
begin
  for w : WordIndex do
    for l : Lane do
      undefine ram[w][l];
      ram[w][l].state := FREE;
    end;
  end;
  for g : GroupIndex do
    for b : GroupBit do
      due_ram[g][b] := false;
    end;
    summary[g] := false;
  end;
  undefine stage_read;
  undefine stage_write;
  history_valid := false;
  undefine history_word;
  undefine history_data;
  undefine history_due;
  base := START;
  count := 0;
  recorded := 0;
  for s : Slot do
    held[s] := false;
    released[s] := false;
    timer[s] := false;
  end;
  undefine slot_position;
  expiry_valid := false;
  undefine expiry_slot;
  undefine expiry_position;
  read_valid := false;
  undefine read_slot;
  model_ram := ram;
  model_due := due_ram;
  for p : Position do
    reported[p] := false;
  end;
end;

-- ONE CYCLE, WITH THE OP THAT ENTERS

rule "cycle, no op enters"
  true
==>
var
  op : Operation;
begin
  undefine op;
  cycle(op);
end;

ruleset s : Slot do
  rule "cycle, record enters"
    count < WINDOW & recorded < FRAMES & !held[s]
  ==>
  var
    op : Operation;
    p : Position;
  begin
    p := (base + count) % POSITIONS;
    op := op_on(RECORD_FRAME, word_of(p));
    op.mask[lane_of(p)] := true;
    op.slot := s;
    -- The descriptor reaches the builder only once the record has entered.
    -- The first transmission is taken to leave at once, which arms the timer.
    held[s] := true;
    released[s] := false;
    slot_position[s] := p;
    timer[s] := true;
    count := count + 1;
    recorded := recorded + 1;
    cycle(op);
  end;
end;

ruleset n : LaneCount do
  rule "cycle, acknowledge range enters"
    n <= count & lane_of(base) + n <= ENTRIES
  ==>
  var
    op : Operation;
  begin
    op := op_on(ACK_RANGE, word_of(base));
    for l : Lane do
      op.mask[l] := l >= lane_of(base) & l < lane_of(base) + n;
    end;
    base := (base + n) % POSITIONS;
    count := count - n;
    cycle(op);
  end;
end;

rule "cycle, release enters"
  -- software flushes a halted destination
  count > 0 & exists p : Position do reported[p] end
==>
var
  op : Operation;
  n : 0..ENTRIES;
begin
  op := op_on(RELEASE, word_of(base));
  n := 0;
  for l : Lane do
    op.mask[l] := l >= lane_of(base) & in_window(word_of(base) * ENTRIES + l);
    if op.mask[l] then
      n := n + 1;
    end;
  end;
  base := (base + n) % POSITIONS;
  count := count - n;
  cycle(op);
end;

ruleset w : WordIndex; m : Mask do
  rule "cycle, selective acknowledge enters"
    forall l : Lane do in_mask(m, l) -> in_window(w * ENTRIES + l) end
  ==>
  var
    op : Operation;
  begin
    op := op_on(ACK_SELECT, w);
    for l : Lane do
      op.mask[l] := in_mask(m, l);
    end;
    cycle(op);
  end;
end;

rule "cycle, expire enters"
  expiry_valid
==>
var
  op : Operation;
begin
  op := op_on(EXPIRE, word_of(expiry_position));
  op.mask[lane_of(expiry_position)] := true;
  op.slot := expiry_slot;
  expiry_valid := false;
  undefine expiry_slot;
  undefine expiry_position;
  cycle(op);
end;

ruleset p : Position do
  rule "cycle, pop enters"
    -- the pump chose p from the summary bits and the group word in the RAM
    summary[group_of(word_of(p))] & due_of(p) & !read_valid & !pop_pending()
  ==>
  var
    op : Operation;
  begin
    op := op_on(POP, word_of(p));
    op.mask[lane_of(p)] := true;
    cycle(op);
  end;
end;

ruleset w : WordIndex do
  rule "cycle, replay mark enters"
    -- the loss monitor asks for the replay after a dead report
    (exists p : Position do reported[p] end) &
    (exists l : Lane do in_window(w * ENTRIES + l) end)
  ==>
  var
    op : Operation;
  begin
    op := op_on(REPLAY, w);
    for l : Lane do
      op.mask[l] := in_window(w * ENTRIES + l);
    end;
    cycle(op);
  end;
end;

-- BETWEEN CYCLES

ruleset s : Slot do
  rule "timer fires"
    timer[s] & !expiry_valid
  ==>
  begin
    timer[s] := false;
    expiry_valid := true;
    expiry_slot := s;
    expiry_position := slot_position[s];
  end;
end;

rule "builder sends retransmission"
  read_valid
==>
var
  s : Slot;
begin
  s := read_slot;
  arm(s);
  read_valid := false;
  undefine read_slot;
  try_free(s);
end;

-- PROPERTIES

invariant "no due bit is lost"
  forall g : GroupIndex do forall b : GroupBit do
    model_due[g][b] -> due_ram[g][b]
  end end;

invariant "no due bit appears"
  forall g : GroupIndex do forall b : GroupBit do
    due_ram[g][b] -> model_due[g][b]
  end end;

invariant "frame state matches the sequential model"
  ram = model_ram;

invariant "summary bit matches its group word"
  forall g : GroupIndex do
    summary[g] = exists b : GroupBit do due_ram[g][b] end
  end;

invariant "entry owns its slot"
  forall w : WordIndex do forall l : Lane do
    ram[w][l].state != FREE ->
      (held[ram[w][l].slot] & slot_position[ram[w][l].slot] = w * ENTRIES + l &
       !released[ram[w][l].slot])
  end end;

invariant "free slot has no timer, read or expiry"
  forall s : Slot do
    !held[s] ->
      (!timer[s] & !(read_valid & read_slot = s) &
       !(expiry_valid & expiry_slot = s))
  end;

invariant "in-flight frame has a timer, a due bit, a read or an expiry on its way"
  forall w : WordIndex do forall l : Lane do
    ram[w][l].state = INFLIGHT ->
      (timer[ram[w][l].slot] | due_of(w * ENTRIES + l) |
       (read_valid & read_slot = ram[w][l].slot) |
       (expiry_valid & expiry_slot = ram[w][l].slot) |
       (!isundefined(stage_read.kind) & stage_read.kind = EXPIRE & stage_read.slot = ram[w][l].slot) |
       (!isundefined(stage_write.kind) & stage_write.kind = EXPIRE & stage_write.slot = ram[w][l].slot) |
       reported[w * ENTRIES + l])
  end end;
