-- Selective repeat of one destination with an active and a standby server.

-- Frames are named by their number in the run (0 to FRAMES - 1), across
-- sessions. The number also names the frame's hold on its slot and serves as
-- its payload, so a receiver can check what it delivers. The DRAM slot itself
-- (slot_id) is any slot free at the record, so a later frame can get the slot
-- of an earlier one. Every decision of the sender and the servers uses only
-- the sequence number of a number within its session (seq_in) and the slot,
-- which is what the wire and the frame-state RAM hold. Ghost checks compare
-- them with the number.

-- Epochs are numbered in the order the run enters them. The wire carries only
-- epoch_value[] of an epoch, and every decision compares values, except that
-- a server knows by that order which session is the newest. Epoch e belongs
-- to session e / (FAILOVERS + 1) and to server e % (FAILOVERS + 1).

const
  SEQ_SPACE : 8;
  HALF_SPACE : 4;
  REGION : 2;                          -- frame-state entries, a power of two
  WINDOW : 2;                          -- window limit, at most REGION
  BITMAP : 2;                          -- selective bits, trigger and trigger - 1
  FRAMES : 3;
  START_SEQ : 6;                       -- first sequence number of a session
  RETRY_LIMIT : 1;
  NETWORK : 2;                         -- messages in flight
  FAILOVERS : 1;                       -- standby servers of a session, 0 or 1
  SESSION_STARTS : 0;                  -- sessions started after the first
  EPOCH_VALUES : 2;
  SESSION_COUNT : 2;                   -- modulus of the old count of session starts
  REPORTS : 2;                         -- dead reports on their way to the loss monitor
  READS : 2;                           -- read references per slot and epoch
  SLOTS : FRAMES;                      -- so a record never waits for a slot
  GIVE_UPS : 0;                        -- resend reads given up in a run
  NOCOPY_REPORTS : 2;                  -- no-copy reports waiting, at least GIVE_UPS
  LIFETIME : SEQ_SPACE - HALF_SPACE;   -- frames a message may lag the newest one
  SERVERS : FAILOVERS + 1;
  SESSIONS : SESSION_STARTS + 1;
  EPOCHS : SESSIONS * (FAILOVERS + 1);

  -- DESIGN SWITCHES, set as the design is fixed
  -- The queued first copy holds a slot reference until its arm is taken.
  NEW_FRAME_REFERENCE : true;
  -- The server address changes in the same cycle as the epoch.
  SWITCH_WITH_EPOCH : true;
  -- A selective ack releases the slot at once. The fix keeps the slot until
  -- the cumulative point passes it, so a replay can resend the frame.
  SELECTIVE_RELEASE : false;
  -- The loss monitor accepts one report per epoch, which drops a second report
  -- that arrives before the tracker has taken the replay.
  REPORT_ONCE : true;
  -- A disabled destination stays DRAINING until it holds no slot. Without the
  -- fix it is DISABLED as soon as its window is empty.
  DRAIN_FOR_SLOTS : true;
  -- The builder discards a frame whose destination is DRAINING or DISABLED.
  -- Without the fix it discards a frame whose count of session starts
  -- (modulo SESSION_COUNT) differs from the destination's.
  DISCARD_WHEN_DRAINING : true;
  -- A session starts under an epoch value that the session before it never
  -- used. Without the fix the value only differs from the current epoch, and
  -- after a failover a leftover of the first epoch passes for the new session.
  EPOCH_OUTSIDE_SESSION : true;
  -- A read given up keeps its slot reference until the tracker has taken its
  -- no-copy report. Without the fix the reference drops at the give-up, and
  -- the slot can go to a later frame at the same position before the report
  -- marks it.
  REF_UNTIL_REPORT_TAKEN : true;

type
  FrameCount : 0..FRAMES;
  Frame : 0..FRAMES - 1;
  Seq : 0..SEQ_SPACE - 1;
  Position : 0..REGION - 1;
  Retry : 0..RETRY_LIMIT;
  Epoch : 0..EPOCHS - 1;
  EpochValue : 0..EPOCH_VALUES - 1;
  Session : 0..SESSIONS - 1;
  Server : 0..SERVERS - 1;
  BitIndex : 0..BITMAP - 1;
  BufferIndex : 0..HALF_SPACE - 1;
  ReadCount : 0..READS;
  ReadTotal : 0..READS * EPOCHS;
  ReportIndex : 0..REPORTS - 1;
  SlotId : scalarset(SLOTS);
  NocopyIndex : 0..NOCOPY_REPORTS - 1;
  GiveUpCount : 0..GIVE_UPS;
  NetworkIndex : scalarset(NETWORK);

  Kind : enum { DATA, ACK };
  EntryState : enum { FREE, INFLIGHT, ACKED, NOCOPY };
  SlotState : enum { HELD, RELEASED, FREED };

  Entry : record
    state : EntryState;
    slot : Frame;                      -- ghost number of the frame holding the slot
    retries : Retry;
    due : boolean;
  end;

  Report : record
    frame : Frame;                     -- ghost
    slot : SlotId;
  end;

  Message : record
    kind : Kind;
    server : Server;                   -- data: receiver, ack: source
    epoch : Epoch;
    frame : Frame;                     -- data
    base : FrameCount;                 -- data, header base
    cum : FrameCount;                  -- ack
    trigger : Frame;                   -- ack
    bitmap : array [BitIndex] of boolean;  -- ack, bit i is trigger - i
    echo : Epoch;                      -- ack, epoch stamp of the trigger
  end;

var
  -- SENDER
  epoch : Epoch;
  epoch_value : array [Epoch] of EpochValue;  -- undefined until entered
  session_index : Session;
  first : array [Session] of FrameCount;      -- first frame of each session
  draining : boolean;
  disabled : boolean;
  server : Server;
  base : FrameCount;
  next : FrameCount;
  queue_head : FrameCount;             -- new-frame queue holds [queue_head, next)
  entry : array [Position] of Entry;
  slot : array [Frame] of SlotState;   -- undefined until allocated
  slot_id : array [Frame] of SlotId;   -- undefined unless allocated
  timer : array [Frame] of Epoch;      -- undefined when no timer is linked
  reading : array [Frame] of array [Epoch] of ReadCount;
  failing : boolean;                   -- report accepted, replay not yet taken
  report : array [ReportIndex] of Epoch;  -- undefined when empty
  accepted : Epoch;                    -- epoch of the last accepted report
  standby_valid : boolean;
  replaying : boolean;
  replay_pointer : FrameCount;
  replay_end : FrameCount;
  halted : boolean;
  nocopy : array [NocopyIndex] of Report;  -- in order, undefined when empty
  give_ups : GiveUpCount;
  copy_lost : array [Frame] of boolean;   -- ghost, until the slot is freed

  -- NETWORK
  network : array [NetworkIndex] of Message;

  -- SERVERS
  session : array [Server] of Epoch;   -- undefined before the first frame
  cum : array [Server] of FrameCount;
  held : array [Server] of array [BufferIndex] of Frame;
  delivered : array [Server] of array [Frame] of boolean;

-- SEQUENCE ARITHMETIC

function session_of_epoch(e : Epoch) : Session;
begin
  return e / (FAILOVERS + 1);
end;

function server_of_epoch(e : Epoch) : Server;
begin
  return e % (FAILOVERS + 1);
end;

function session_of_frame(number : Frame) : Session;
var
  found : Session;
begin
  found := 0;
  for s : Session do
    if s <= session_index & first[s] <= number then
      found := s;
    end;
  end;
  return found;
end;

function seq_in(s : Session; number : FrameCount) : Seq;
begin
  return (START_SEQ + SEQ_SPACE + number - first[s]) % SEQ_SPACE;
end;

-- sender side, current session
function seq_of(number : FrameCount) : Seq;
begin
  return seq_in(session_index, number);
end;

function position_of(number : FrameCount) : Position;
begin
  return seq_of(number) % REGION;
end;

-- sequence number a recorded frame carries on the wire
function frame_seq(number : Frame) : Seq;
begin
  return seq_in(session_of_frame(number), number);
end;

function distance(from_seq : Seq; to_seq : Seq) : Seq;
begin
  return (to_seq + SEQ_SPACE - from_seq) % SEQ_SPACE;
end;

function back(from_seq : Seq; count : BitIndex) : Seq;
begin
  return (from_seq + SEQ_SPACE - count) % SEQ_SPACE;
end;

-- NETWORK

procedure post(message : Message);
var
  placed : boolean;
begin
  placed := false;
  for i : NetworkIndex do
    if !placed & isundefined(network[i].kind) then
      network[i] := message;
      placed := true;
    end;
  end;
  -- a full network loses the message
end;

procedure send_data(number : Frame);
var
  message : Message;
begin
  undefine message;
  message.kind := DATA;
  message.server := server;
  message.epoch := epoch;
  message.frame := number;
  -- A server reads the header base only to start a session. A server that
  -- has never heard of the destination can first hear of it from a frame sent
  -- before any ack, whose base is the first frame, so the field is kept only
  -- where it can differ from that.
  if server != 0 | epoch != 0 then
    message.base := base;
  end;
  post(message);
end;

-- DEAD REPORTS

procedure post_report(stamp : Epoch);
var
  placed : boolean;
begin
  placed := false;
  for r : ReportIndex do
    if !isundefined(report[r]) then
      if report[r] = stamp then
        placed := true;
      end;
    end;
  end;
  for r : ReportIndex do
    if !placed & isundefined(report[r]) then
      report[r] := stamp;
      placed := true;
    end;
  end;
  assert placed "model limit on waiting reports";
end;

-- SLOTS AND TIMERS

function reads_of(number : Frame) : ReadTotal;
var
  total : ReadTotal;
begin
  total := 0;
  for e : Epoch do
    total := total + reading[number][e];
  end;
  return total;
end;

function reported(number : Frame) : boolean;
begin
  return exists n : NocopyIndex do
    !isundefined(nocopy[n].frame) & nocopy[n].frame = number
  end;
end;

procedure try_free(number : Frame);
begin
  if slot[number] = RELEASED & reads_of(number) = 0 &
     (!NEW_FRAME_REFERENCE | number < queue_head) &
     (!REF_UNTIL_REPORT_TAKEN | !reported(number)) then
    slot[number] := FREED;
    undefine slot_id[number];
    copy_lost[number] := false;
    undefine timer[number];            -- cancel from the allocator
  end;
end;

procedure release(number : Frame);
begin
  assert slot[number] = HELD "release of a slot not held";
  slot[number] := RELEASED;
  try_free(number);
end;

function slot_free(s : SlotId) : boolean;
begin
  return forall f : Frame do
    !isundefined(slot_id[f]) -> slot_id[f] != s
  end;
end;

procedure arm(number : Frame);
begin
  assert slot[number] != FREED "timer armed on a freed slot";
  timer[number] := epoch;
end;

-- The entry at base leaves the window. A selectively acknowledged entry has
-- released its slot already unless SELECTIVE_RELEASE is off.
procedure retire_base();
var
  p : Position;
begin
  p := position_of(base);
  if entry[p].state = INFLIGHT | entry[p].state = NOCOPY |
     (entry[p].state = ACKED & !SELECTIVE_RELEASE) then
    release(entry[p].slot);
  end;
  undefine entry[p];
  entry[p].state := FREE;
  base := base + 1;
end;

-- SERVER VIEW (ghost)

function holds(s : Server; number : Frame) : boolean;
var
  found : boolean;
begin
  if isundefined(session[s]) then
    return false;
  end;
  if number < cum[s] then
    return delivered[s][number];
  end;
  found := false;
  for k : BufferIndex do
    if !isundefined(held[s][k]) then
      if held[s][k] = number then
        found := true;
      end;
    end;
  end;
  return found;
end;

function delivered_anywhere(number : Frame) : boolean;
begin
  return exists s : Server do delivered[s][number] end;
end;

-- ACK PROCESSING

procedure take_ack(message : Message);
var
  cum_offset : Seq;
  next_offset : Seq;
  bit_offset : Seq;
  number : FrameCount;
  p : Position;
begin
  if message.server != server then
    -- source filter
  elsif draining | disabled then
    -- no session
  elsif message.epoch > epoch then
    error "ack from a later epoch";
  elsif epoch_value[message.epoch] != epoch_value[epoch] then
    -- old epoch
  else
    cum_offset := distance(seq_of(base),
                           seq_in(session_of_epoch(message.epoch), message.cum));
    next_offset := distance(seq_of(base), seq_of(next));
    if cum_offset <= next_offset then
      if message.epoch != epoch then
        error "ack of an ended session accepted";
      end;
      assert message.cum = base + cum_offset "ack cumulative point aliased";
      assert message.echo = epoch "RTT sample from another epoch";

      -- selective bits, before the cumulative range frees the entries
      for i : BitIndex do
        if message.bitmap[i] then
          bit_offset := distance(seq_of(base), back(frame_seq(message.trigger), i));
          if bit_offset >= cum_offset & bit_offset < next_offset then
            number := base + bit_offset;
            p := position_of(number);
            assert number + i = message.trigger "selective bit aliased";
            assert holds(message.server, number) "selective ack of a frame the server lacks";
            if entry[p].state = INFLIGHT | entry[p].state = NOCOPY then
              assert entry[p].slot = number "entry holds another frame";
              entry[p].state := ACKED;
              entry[p].due := false;
              if SELECTIVE_RELEASE then
                release(number);
              end;
            elsif entry[p].state = FREE then
              error "selective ack of a free entry";
            end;
          end;
        end;
      end;

      -- cumulative range
      for k := 1 to WINDOW do
        if k <= cum_offset then
          number := base;
          p := position_of(number);
          assert delivered_anywhere(number) "frame acknowledged before delivery";
          if entry[p].state = FREE then
            error "cumulative ack of a free entry";
          end;
          retire_base();
        end;
      end;
    end;
  end;
end;

-- DATA AT A SERVER

procedure take_data(message : Message);
var
  s : Server;
  offset : Seq;
  ack : Message;
  bit_offset : Seq;
  fresh : boolean;
  start : FrameCount;
  own : Session;
begin
  s := message.server;
  if isundefined(session[s]) then
    fresh := true;
  else
    fresh := message.epoch > session[s];
  end;
  if fresh then
    -- new session at the header's base
    if isundefined(message.base) then
      start := 0;
    else
      start := message.base;
    end;
    for f : Frame do
      if f >= start & delivered[s][f] then
        error "server delivers a frame twice";
      end;
    end;
    -- frames of an ended session may be released undelivered
    if session_of_epoch(message.epoch) = session_index & !draining & !disabled then
      for f : Frame do
        if f < start & f >= first[session_index] & !delivered_anywhere(f) then
          error "session starts past an undelivered frame";
        end;
      end;
    end;
    session[s] := message.epoch;
    cum[s] := start;
    undefine held[s];
  end;

  if epoch_value[message.epoch] = epoch_value[session[s]] then
    own := session_of_epoch(session[s]);
    if session_of_frame(message.frame) != own then
      error "server takes a frame of an ended session";
    end;
    assert message.epoch = session[s] "epoch value aliased at a server";
    offset := distance(seq_in(own, cum[s]), frame_seq(message.frame));
    if offset < HALF_SPACE then
      assert message.frame = cum[s] + offset "new frame aliased";
      held[s][offset] := message.frame;
      -- DELIVERY
      while !isundefined(held[s][0]) do
        assert held[s][0] = cum[s] "delivery out of order";
        assert !delivered[s][cum[s]] "frame delivered twice";
        delivered[s][cum[s]] := true;
        cum[s] := cum[s] + 1;
        for k := 0 to HALF_SPACE - 2 do
          if isundefined(held[s][k + 1]) then
            undefine held[s][k];
          else
            held[s][k] := held[s][k + 1];
          end;
        end;
        undefine held[s][HALF_SPACE - 1];
      end;
    else
      assert message.frame < cum[s] "new frame taken for a duplicate";
    end;

    undefine ack;
    ack.kind := ACK;
    ack.server := s;
    ack.epoch := session[s];
    ack.cum := cum[s];
    ack.trigger := message.frame;
    ack.echo := message.epoch;
    for i : BitIndex do
      bit_offset := distance(seq_in(own, cum[s]), back(frame_seq(message.frame), i));
      if bit_offset < HALF_SPACE then
        ack.bitmap[i] := !isundefined(held[s][bit_offset]);
      else
        ack.bitmap[i] := true;         -- behind the cumulative point
      end;
    end;
    post(ack);
  end;
  -- a frame of an older session is dropped without an ack
end;

-- START

startstate "reset"
begin
  epoch := 0;
  undefine epoch_value;
  epoch_value[0] := 0;
  session_index := 0;
  undefine first;
  first[0] := 0;
  draining := false;
  disabled := false;
  server := 0;
  base := 0;
  next := 0;
  queue_head := 0;
  for p : Position do
    undefine entry[p];
    entry[p].state := FREE;
  end;
  undefine slot;
  undefine slot_id;
  undefine timer;
  for f : Frame do
    for e : Epoch do
      reading[f][e] := 0;
    end;
  end;
  failing := false;
  undefine report;
  undefine accepted;
  standby_valid := FAILOVERS > 0;
  replaying := false;
  undefine replay_pointer;
  undefine replay_end;
  halted := false;
  undefine nocopy;
  give_ups := 0;
  for f : Frame do
    copy_lost[f] := false;
  end;
  undefine network;
  undefine session;
  undefine cum;
  undefine held;
  for s : Server do
    for f : Frame do
      delivered[s][f] := false;
    end;
  end;
end;

-- SENDER RULES

ruleset s : SlotId do
  rule "record new frame"
    !halted & !draining & !disabled & next < FRAMES &
    distance(seq_of(base), seq_of(next)) < WINDOW & slot_free(s)
  ==>
  var
    p : Position;
  begin
    p := position_of(next);
    assert entry[p].state = FREE "record finds its entry in use";
    entry[p].state := INFLIGHT;
    entry[p].slot := next;
    entry[p].retries := 0;
    entry[p].due := false;
    slot_id[next] := s;
    slot[next] := HELD;
    next := next + 1;
    cover "a frame is recorded under an epoch value of an ended session"
      SESSION_STARTS = 0 |
      exists e : Epoch do
        e < epoch & !isundefined(epoch_value[e]) & epoch_value[e] = epoch_value[epoch]
      end;
  end;
end;

rule "builder sends new frame"
  queue_head < next
==>
var
  number : Frame;
  live : boolean;
begin
  number := queue_head;
  if DISCARD_WHEN_DRAINING then
    live := !draining & !disabled;
  else
    live := session_of_frame(number) % SESSION_COUNT = session_index % SESSION_COUNT;
  end;
  cover "a first copy of an ended session is discarded" SESSION_STARTS = 0 | !live;
  if live then
    send_data(number);
    arm(number);
  end;
  queue_head := queue_head + 1;
  try_free(number);
end;

ruleset f : Frame do
  rule "timer expires"
    !isundefined(timer[f])
  ==>
  var
    stamp : Epoch;
    p : Position;
  begin
    stamp := timer[f];
    undefine timer[f];
    p := frame_seq(f) % REGION;
    if epoch_value[stamp] != epoch_value[epoch] then
      -- expiry of an old epoch
    elsif entry[p].state != INFLIGHT & entry[p].state != NOCOPY then
      -- acknowledged, not yet freed
    elsif slot_id[entry[p].slot] != slot_id[f] then
      -- entry reused
    elsif entry[p].slot != f then
      error "expiry matches a later frame in the same slot";
    elsif stamp != epoch then
      error "expiry of an ended session matches";
    elsif entry[p].state = NOCOPY then
      halted := true;                  -- needed without a copy
    elsif entry[p].retries = RETRY_LIMIT then
      if replaying then
        error "dead report of the new epoch during replay";
      elsif !halted then
        post_report(stamp);
      end;
    else
      entry[p].retries := entry[p].retries + 1;
      entry[p].due := true;
    end;
  end;
end;

-- A report waits between the tracker and the loss monitor, so reports of two
-- frames at the retry limit can both be on their way when the first one fails
-- the server over. Reports of one epoch that wait together are one report.
ruleset r : ReportIndex do
  rule "loss monitor takes dead report"
    !isundefined(report[r])
  ==>
  var
    stamp : Epoch;
    live : boolean;
  begin
    stamp := report[r];
    undefine report[r];
    live := !halted & !replaying & !draining & !disabled;
    cover "a report of the dead server meets the replay"
      FAILOVERS = 0 | (epoch_value[stamp] != epoch_value[epoch] & replaying);
    cover "a second report arrives before the tracker takes the replay"
      FAILOVERS = 0 |
      (epoch_value[stamp] = epoch_value[epoch] & live & REPORT_ONCE &
       !isundefined(accepted) & epoch_value[accepted] = epoch_value[stamp] & failing);
    if epoch_value[stamp] != epoch_value[epoch] then
      -- report of an old epoch
    elsif !live then
      -- DEAD, HALTED, DRAINING or DISABLED
    elsif stamp != epoch then
      error "dead report of an ended session accepted";
    elsif REPORT_ONCE & !isundefined(accepted) &
          epoch_value[accepted] = epoch_value[stamp] then
      -- second report of one epoch
    else
      if failing then
        error "one dead server fails over twice";
      end;
      accepted := stamp;
      if standby_valid then
        failing := true;
        standby_valid := false;
      else
        halted := true;                -- no standby left
        cover "a silent standby is declared dead and the destination halts"
          FAILOVERS = 0 | (epoch = 1 & isundefined(session[1]));
      end;
    end;
  end;
end;

rule "loss monitor switches server"
  failing & !replaying & !halted & !SWITCH_WITH_EPOCH & server = epoch
==>
begin
  server := server + 1;
end;

rule "tracker accepts replay"
  failing & !replaying & !halted & (SWITCH_WITH_EPOCH | server != epoch)
==>
begin
  if SWITCH_WITH_EPOCH then
    server := server + 1;
  end;
  epoch_value[epoch + 1] := (epoch_value[epoch] + 1) % EPOCH_VALUES;
  epoch := epoch + 1;
  failing := false;
  replaying := true;
  replay_pointer := base;
  replay_end := next;
end;

rule "replay mark"
  replaying
==>
var
  p : Position;
begin
  if replay_pointer = replay_end then
    replaying := false;
    undefine replay_pointer;
    undefine replay_end;
  else
    p := position_of(replay_pointer);
    if entry[p].state = INFLIGHT | (entry[p].state = ACKED & !SELECTIVE_RELEASE) then
      entry[p].state := INFLIGHT;
      entry[p].due := true;
      entry[p].retries := 0;
    elsif entry[p].state = NOCOPY then
      halted := true;                  -- needed without a copy
    end;
    replay_pointer := replay_pointer + 1;
  end;
end;

rule "pump pops first due frame"
  !replaying & !halted &
  exists p : Position do entry[p].state = INFLIGHT & entry[p].due end
==>
var
  number : FrameCount;
  p : Position;
  found : boolean;
begin
  found := false;
  for k := 0 to WINDOW - 1 do
    if !found & base + k < next then
      number := base + k;
      p := position_of(number);
      if entry[p].state = INFLIGHT & entry[p].due then
        assert entry[p].slot = number "due entry holds another frame";
        entry[p].due := false;
        assert reading[number][epoch] < READS "model limit on reads";
        reading[number][epoch] := reading[number][epoch] + 1;
        found := true;
      end;
    end;
  end;
  assert found "due bit outside the window";
end;

ruleset f : Frame; e : Epoch do
  rule "builder sends retransmission"
    reading[f][e] > 0
  ==>
  var
    live : boolean;
  begin
    live := epoch_value[e] = epoch_value[epoch];
    if DISCARD_WHEN_DRAINING then
      live := live & !draining & !disabled;
    else
      live := live &
              session_of_epoch(e) % SESSION_COUNT = session_index % SESSION_COUNT;
    end;
    if live then
      send_data(f);
      arm(f);
    end;
    cover "a resend read returns while its destination drains"
      SESSION_STARTS = 0 | draining;
    -- a read popped under an old epoch or session is discarded
    reading[f][e] := reading[f][e] - 1;
    try_free(f);
  end;

  -- The fourth error of a read, or a read of a slot whose write was given up.
  -- The read context is returned at once, and the report takes over the slot
  -- reference unless REF_UNTIL_REPORT_TAKEN is off.
  rule "memory interface gives up read"
    reading[f][e] > 0 & !copy_lost[f] & give_ups < GIVE_UPS
  ==>
  var
    placed : boolean;
  begin
    give_ups := give_ups + 1;
    copy_lost[f] := true;
    placed := false;
    for n : NocopyIndex do
      if !placed & isundefined(nocopy[n].frame) then
        nocopy[n].frame := f;
        nocopy[n].slot := slot_id[f];
        placed := true;
      end;
    end;
    assert placed "model limit on no-copy reports";
    reading[f][e] := reading[f][e] - 1;
    try_free(f);
  end;
end;

-- The report carries destination, position and slot, and no epoch or
-- session. It is live while the destination is enabled and not clearing, and
-- it marks the entry at its position only if that entry is in flight with
-- the report's slot. The read was a need of the frame, so the mark halts.
rule "tracker takes no-copy report"
  !isundefined(nocopy[0].frame)
==>
var
  number : Frame;
  report_slot : SlotId;
  p : Position;
  live : boolean;
  marked : boolean;
begin
  number := nocopy[0].frame;
  report_slot := nocopy[0].slot;
  for n : NocopyIndex do
    if n < NOCOPY_REPORTS - 1 then
      nocopy[n] := nocopy[n + 1];
    end;
  end;
  undefine nocopy[NOCOPY_REPORTS - 1];

  p := frame_seq(number) % REGION;
  live := !draining & !disabled;
  marked := live & entry[p].state = INFLIGHT &
            slot_id[entry[p].slot] = report_slot;
  if marked then
    entry[p].state := NOCOPY;
    entry[p].due := false;
    halted := true;
  end;
  try_free(number);
end;

-- SESSIONS

-- A commit that clears ENABLE ends the session. The tracker's release of
-- [base, next) is taken as one step, because acks are ignored, pops are held
-- and no new frame is recorded while it runs. Sessions that end during a
-- failover are left out.
rule "software ends the session"
  session_index < SESSION_STARTS & !draining & !disabled & !failing & !replaying
==>
begin
  for k := 1 to WINDOW do
    if base < next then
      retire_base();
    end;
  end;
  draining := true;
  halted := false;
end;

-- A dead report reaches the loss monitor within cycles, so the drain never
-- outlasts one.
rule "drain ends"
  draining &
  (forall r : ReportIndex do isundefined(report[r]) end) &
  (!DRAIN_FOR_SLOTS | forall f : Frame do f < next -> slot[f] = FREED end)
==>
begin
  draining := false;
  disabled := true;
end;

-- A commit that sets ENABLE starts a session under an epoch value other than
-- the current one, at START_SEQ, with the SERVER and STANDBY addresses of the
-- row. It is refused while the destination drains.
ruleset v : EpochValue do
  rule "software starts a session"
    disabled & v != epoch_value[epoch] &
    (!EPOCH_OUTSIDE_SESSION |
     forall e : Epoch do
       (session_of_epoch(e) = session_index & !isundefined(epoch_value[e])) ->
         epoch_value[e] != v
     end)
  ==>
  begin
    disabled := false;
    session_index := session_index + 1;
    epoch := session_index * (FAILOVERS + 1);
    epoch_value[epoch] := v;
    first[session_index] := next;
    server := 0;
    standby_valid := FAILOVERS > 0;
    undefine accepted;
  end;
end;

-- NETWORK AND SERVER RULES

ruleset i : NetworkIndex do
  rule "network loses"
    !isundefined(network[i].kind)
  ==>
  begin
    undefine network[i];
  end;

  rule "network duplicates"
    !isundefined(network[i].kind) &
    exists j : NetworkIndex do isundefined(network[j].kind) end
  ==>
  begin
    post(network[i]);
  end;

  rule "deliver"
    !isundefined(network[i].kind)
  ==>
  var
    message : Message;
  begin
    message := network[i];
    undefine network[i];
    if message.kind = DATA then
      if message.server < server_of_epoch(message.epoch) then
        error "dead server receives a frame of the new epoch";
      end;
      take_data(message);
    else
      take_ack(message);
    end;
  end;
end;

-- ENVIRONMENT

-- A frame or ack that lags the newest frame by more than half the sequence
-- space is gone from the network. With 32-bit sequence numbers that is 2^31
-- frames, several minutes at the block's rate.
-- A message also leaves the network before the session after next starts.
-- Without that bound a message two sessions old could carry the current epoch
-- value, which the epoch rule allows.
assume "network lifetime"
  forall i : NetworkIndex do
    !isundefined(network[i].kind) ->
      (((network[i].kind = DATA & network[i].frame + LIFETIME >= next) |
        (network[i].kind = ACK & network[i].cum + LIFETIME >= next &
         network[i].trigger + LIFETIME >= next)) &
       session_of_epoch(network[i].epoch) + 1 >= session_index)
  end;

-- PROPERTIES

invariant "window within half the sequence space"
  next - base <= WINDOW &
  distance(seq_of(base), seq_of(next)) <= WINDOW &
  WINDOW <= HALF_SPACE &
  WINDOW <= REGION;

invariant "acknowledged frames were delivered"
  forall f : Frame do
    (f < base & f >= first[session_index] & !draining & !disabled) ->
      delivered_anywhere(f)
  end;

invariant "a disabled destination holds no slot"
  DRAIN_FOR_SLOTS & disabled ->
    (queue_head = next &
     forall f : Frame do f < next -> slot[f] = FREED end);

invariant "freed slot has no timer or reference"
  forall f : Frame do
    f < next -> (slot[f] = FREED ->
      (isundefined(timer[f]) & reads_of(f) = 0 &
       (REF_UNTIL_REPORT_TAKEN -> !reported(f))))
  end;

invariant "a frame with a good copy is never marked as having no copy"
  forall p : Position do
    entry[p].state = NOCOPY -> copy_lost[entry[p].slot]
  end;

invariant "in-flight frame has a timer, a due bit, a read or a queued copy"
  forall p : Position do
    entry[p].state = INFLIGHT ->
      (entry[p].due | !isundefined(timer[entry[p].slot]) |
       reads_of(entry[p].slot) > 0 | entry[p].slot >= queue_head |
       reported(entry[p].slot) |
       failing | replaying | halted |
       exists r : ReportIndex do !isundefined(report[r]) end)
  end;

cover "an entry is marked as having no copy"
  GIVE_UPS = 0 | exists p : Position do entry[p].state = NOCOPY end;

cover "a no-copy report waits while its destination drains"
  GIVE_UPS = 0 | SESSION_STARTS = 0 |
  (draining & !isundefined(nocopy[0].frame));

cover "a later frame takes the position of a waiting no-copy report"
  GIVE_UPS = 0 | FRAMES <= REGION |
  exists n : NocopyIndex do
    !isundefined(nocopy[n].frame) &
    entry[frame_seq(nocopy[n].frame) % REGION].state = INFLIGHT &
    entry[frame_seq(nocopy[n].frame) % REGION].slot != nocopy[n].frame
  end;

liveness "every frame is delivered and freed, or the destination halts"
  halted |
  (!draining & !disabled & base = FRAMES & forall f : Frame do slot[f] = FREED end);
