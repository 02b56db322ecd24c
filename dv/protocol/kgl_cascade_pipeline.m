-- Ring merge pipeline of one chip, cycle by cycle

const
  SINGLES: 2;          -- local and remote each
  TIME_MOD: 32;
  START: 30;
  STEPS: 5;
  SLACK: 2;
  HOLD_DEPTH: 2;
  RECV_DEPTH: 2;

type
  Side: 0..1;          -- 0 local, 1 remote
  Index: 0..SINGLES-1;
  Count: 0..SINGLES;
  Time: 0..TIME_MOD-1;
  Key: 0..2*TIME_MOD-1;
  Delta: -2*TIME_MOD..2*TIME_MOD;
  Step: 0..STEPS;
  Offset: 0..2;
  Action: enum {IDLE, TAKE_LOCAL, TAKE_REMOTE, DROP_LATE};

var
  position: 0..1;
  offset: array [Side] of array [Index] of Offset;
  step: Step;

  -- local merge and hold FIFO, remote link and receive FIFO
  released: Count;
  taken: Count;
  sent: Count;
  arrived: Count;
  popped: Count;
  remote_progress: Time;
  link_busy: boolean;

  -- stage 0
  floor_q: Time;
  used_q: Time;

  -- stage 1 result
  action_q: Action;
  progress_q: Key;

  -- coincidence unit side
  close: Key;
  last_out: Key;
  late: array [Index] of boolean;
  delivered: array [Index] of boolean;

function TimeDiff(a: Time; b: Time): Delta;
var d: Delta;
begin
  d := (a - b + TIME_MOD + TIME_MOD / 2) % TIME_MOD - TIME_MOD / 2;
  assert (d > -TIME_MOD / 2 + 1 & d < TIME_MOD / 2 - 1) "time difference ambiguous";
  return d;
end;

function KeyDiff(a: Key; b: Key): Delta;
var d: Delta;
begin
  d := (a - b + 3 * TIME_MOD) % (2 * TIME_MOD) - TIME_MOD;
  assert (d > -TIME_MOD + 2 & d < TIME_MOD - 2) "key difference ambiguous";
  return d;
end;

function TimeAdd(a: Time; d: Delta): Time;
begin
  return (a + d + 2 * TIME_MOD) % TIME_MOD;
end;

function KeyAdd(a: Key; d: Delta): Key;
begin
  return (a + d + 4 * TIME_MOD) % (2 * TIME_MOD);
end;

function TimeMax(a: Time; b: Time): Time;
begin
  if TimeDiff(a, b) >= 0 then return a; else return b; endif;
end;

function TimeMin(a: Time; b: Time): Time;
begin
  if TimeDiff(a, b) <= 0 then return a; else return b; endif;
end;

function KeyMin(a: Key; b: Key): Key;
begin
  if KeyDiff(a, b) <= 0 then return a; else return b; endif;
end;

function Now(): Time;
begin
  return (START + step) % TIME_MOD;
end;

function Floor(): Time;
begin
  return TimeAdd(Now(), -SLACK);
end;

function TimeOf(s: Side; i: Index): Time;
begin
  return (START + offset[s][i]) % TIME_MOD;
end;

-- ring order is (time, ring position); the local block sits at position
function BlockOf(s: Side): 0..1;
begin
  return s = 0 ? position : 1 - position;
end;

function KeyAt(t: Time; s: Side): Key;
begin
  return (2 * t + BlockOf(s)) % (2 * TIME_MOD);
end;

function KeyOf(s: Side; i: Index): Key;
begin
  return KeyAt(TimeOf(s, i), s);
end;

-- every later single of side s is above p, so every key up to this is done
function BoundAt(p: Time; s: Side): Key;
begin
  return KeyAdd(KeyAt(p, s), 1);
end;

function LocalProgress(): Time;
var p: Time;
begin
  p := TimeAdd(Now(), -1);
  if released < SINGLES then
    p := TimeMin(p, TimeAdd(TimeOf(0, released), -1));
  endif;
  return p;
end;

function RemoteProgressNow(): Time;
var p: Time;
begin
  p := TimeAdd(Now(), -1);
  if sent < SINGLES then
    p := TimeMin(p, TimeAdd(TimeOf(1, sent), -1));
  endif;
  return p;
end;

-- stage 1: compare the heads with the stage 0 values

function HoldValid(): boolean;
begin
  return taken < released;
end;

function RecvValid(): boolean;
begin
  return popped < arrived;
end;

function Choose(): Action;
var local: Key; remote: Key;
begin
  if RecvValid() & TimeDiff(TimeOf(1, popped), floor_q) <= 0 then
    return DROP_LATE;
  endif;
  if HoldValid() then
    local := KeyOf(0, taken);
    if RecvValid() then
      remote := KeyOf(1, popped);
      if KeyDiff(local, remote) < 0 then return TAKE_LOCAL; endif;
      return TAKE_REMOTE;
    endif;
    if KeyDiff(local, BoundAt(used_q, 1)) <= 0 then return TAKE_LOCAL; endif;
    return IDLE;
  endif;
  if RecvValid() & KeyDiff(KeyOf(1, popped), BoundAt(LocalProgress(), 0)) <= 0 then
    return TAKE_REMOTE;
  endif;
  return IDLE;
end;

function RingProgress(): Key;
var local: Key; remote: Key;
begin
  if HoldValid() then
    local := KeyAdd(KeyOf(0, taken), -1);
  else
    local := BoundAt(LocalProgress(), 0);
  endif;
  if RecvValid() & TimeDiff(TimeOf(1, popped), floor_q) > 0 then
    remote := KeyAdd(KeyOf(1, popped), -1);
  else
    remote := BoundAt(used_q, 1);
  endif;
  return KeyMin(local, remote);
end;

-- stage 2: pop and hand the single to the coincidence unit

procedure Out(s: Side; i: Index);
begin
  assert KeyDiff(KeyOf(s, i), last_out) > 0 "ring stream went back";
  assert KeyDiff(KeyOf(s, i), close) > 0 "single after its window closed";
  assert KeyDiff(KeyOf(s, i), progress_q) > 0 "single behind the progress sent with it";
  last_out := KeyOf(s, i);
end;

procedure Act();
begin
  switch action_q
  case TAKE_LOCAL:
    Out(0, taken);
    taken := taken + 1;
  case TAKE_REMOTE:
    assert !late[popped] & !delivered[popped] "remote single taken twice";
    Out(1, popped);
    delivered[popped] := true;
    popped := popped + 1;
  case DROP_LATE:
    assert !delivered[popped] "late single was delivered";
    late[popped] := true;
    popped := popped + 1;
  else
  endswitch;
  assert KeyDiff(progress_q, close) >= 0 "ring progress went back";
  close := progress_q;
end;

function Drained(): boolean;
begin
  return step = STEPS & released = SINGLES & taken = SINGLES & sent = SINGLES
         & popped = SINGLES & action_q = IDLE;
end;

-- one clock cycle: the environment's inputs are the rule parameters

ruleset tick: boolean; release: boolean; packet: 0..2 do
  rule "cycle"
    (!tick | step < STEPS)
    & (!release | (released < SINGLES & released - taken < HOLD_DEPTH
                   & TimeDiff(TimeOf(0, released), Now()) < 0))
    & (packet = 0 | !link_busy)
    & (packet != 1 | (sent < SINGLES & arrived - popped < RECV_DEPTH
                      & TimeDiff(TimeOf(1, sent), Now()) < 0))
  ==>
  var next_action: Action; next_progress: Key; next_floor: Time; next_used: Time;
  begin
    -- stage 1 samples this cycle's heads unless stage 2 pops one now
    if action_q = IDLE then
      next_action := Choose();
      next_progress := RingProgress();
      assert next_action != IDLE | !HoldValid()
             | TimeDiff(TimeOf(0, taken), floor_q) > 0 "local single held past the time-out";
      cover "a late remote single" next_action = DROP_LATE;
      cover "a local single taken on the time-out"
        next_action = TAKE_LOCAL & !RecvValid()
        & TimeDiff(remote_progress, floor_q) < 0;
      cover "equal times from both chips"
        HoldValid() & RecvValid() & TimeOf(0, taken) = TimeOf(1, popped);
    else
      next_action := IDLE;
      next_progress := progress_q;
    endif;

    -- stage 0
    next_floor := Floor();
    next_used := TimeMax(remote_progress, Floor());

    -- stage 2
    Act();

    -- register updates at the end of the cycle
    action_q := next_action;
    progress_q := next_progress;
    floor_q := next_floor;
    used_q := next_used;
    if release then released := released + 1; endif;
    link_busy := packet != 0;
    if packet = 1 then
      sent := sent + 1;
      arrived := arrived + 1;
    elsif packet = 2 then
      remote_progress := TimeMax(remote_progress, RemoteProgressNow());
    endif;
    if tick then step := step + 1; endif;
  end;
end;

-- each side's singles at offsets (0, 1), (0, 2) or (1, 2) from the start
ruleset pos: 0..1; local_times: 0..2; remote_times: 0..2 do
  startstate
  begin
    position := pos;
    offset[0][0] := local_times = 2 ? 1 : 0;
    offset[0][1] := local_times = 0 ? 1 : 2;
    offset[1][0] := remote_times = 2 ? 1 : 0;
    offset[1][1] := remote_times = 0 ? 1 : 2;
    step := 0;
    released := 0;
    taken := 0;
    sent := 0;
    arrived := 0;
    popped := 0;
    remote_progress := TimeAdd(START, -1);
    link_busy := false;
    floor_q := Floor();
    used_q := TimeMax(remote_progress, Floor());
    action_q := IDLE;
    progress_q := KeyAdd(2 * START, -2);
    close := progress_q;
    last_out := progress_q;
    for i: Index do
      late[i] := false;
      delivered[i] := false;
    endfor;
  end;
end;

liveness "the ring merge drains" Drained();
