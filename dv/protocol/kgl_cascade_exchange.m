-- Cascade exchange between two chips of one block each

const
  SINGLES: 2;          -- per chip
  TIME_MOD: 32;        -- time wraps at this value
  START: 30;           -- count of the first sample instant, two before the wrap
  STEPS: 6;            -- time base steps in a run
  WINDOW: 1;
  SLACK: 3;            -- above the link latency plus the progress period
  HOLD_DEPTH: 1;
  SEND_DEPTH: 1;
  LINK_DEPTH: 2;
  SEQ_MOD: 4;
  SEQ_START: 3;        -- the first single's number wraps to 0 for the second
  ALL_PAIRS: 0;
  KILL_ALL: 1;
  HIGHEST: 2;

type
  Chip: 0..1;
  Index: 0..SINGLES-1;
  Count: 0..SINGLES;
  Single: 0..2*SINGLES-1;
  Time: 0..TIME_MOD-1;
  Key: 0..2*TIME_MOD-1;
  Delta: -2*TIME_MOD..2*TIME_MOD;
  Seq: 0..SEQ_MOD-1;
  Step: 0..STEPS;
  Energy: 1..2;
  Policy: 0..2;
  Offset: 0..2;
  View: 0..2;          -- chip 0, chip 1, or the whole ring
  Fault: 0..4;         -- none, link from chip 0, link from chip 1, output of chip 0, output of chip 1
  Kind: enum {SINGLE_PACKET, PROGRESS_PACKET};

  Packet: record
    kind: Kind;
    index: Index;      -- single packets
    seq: Seq;          -- progress packets
    progress: Time;    -- progress packets
    old: boolean;      -- sent before the last time base step
  end;

  ChipState: record
    offset: array [Index] of Offset;
    energy: array [Index] of Energy;

    -- merge, hold FIFO and send FIFO
    released: Count;
    held: Count;
    send_count: 0..SEND_DEPTH;
    send: Index;
    progress_due: boolean;

    -- link to the other chip
    link_count: 0..LINK_DEPTH;
    link: array [0..LINK_DEPTH-1] of Packet;
    link_stall: boolean;

    -- receive side and ring merge
    recv_full: boolean;
    recv: Index;
    remote_progress: Time;
    expect: Seq;
    stream_bound: Time;
    close: Key;
    output_stall: boolean;
    rx_lost: Count;

    tx_drop: array [Index] of boolean;
    destroyed: array [Index] of boolean;
    seen: array [Index] of boolean;
    late: array [Index] of boolean;
  end;

var
  step: Step;
  losses: 0..1;
  stalls: 0..1;
  policy: Policy;
  chip: array [Chip] of ChipState;
  candidate: array [Single] of array [Single] of boolean;
  ring_reports: array [Single] of array [Single] of boolean;
  done: array [Single] of array [Single] of boolean;
  taint: array [Single] of array [Single] of boolean;

-- modular times and ring keys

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

-- ring order is (time, global block), and the block of chip c is c
function KeyAt(t: Time; c: Chip): Key;
begin
  return (2 * t + c) % (2 * TIME_MOD);
end;

function Now(): Time;
begin
  return (START + step) % TIME_MOD;
end;

function Floor(): Time;
begin
  return TimeAdd(Now(), -SLACK);
end;

function TimeOf(c: Chip; i: Index): Time;
begin
  return (START + chip[c].offset[i]) % TIME_MOD;
end;

function KeyOf(c: Chip; i: Index): Key;
begin
  return KeyAt(TimeOf(c, i), c);
end;

function SeqOf(n: Count): Seq;
begin
  return (SEQ_START + n) % SEQ_MOD;
end;

function ChipOf(g: Single): Chip;
begin
  return g / SINGLES;
end;

function IndexOf(g: Single): Index;
begin
  return g % SINGLES;
end;

function GlobalTime(g: Single): Time;
begin
  return TimeOf(ChipOf(g), IndexOf(g));
end;

function GlobalKey(g: Single): Key;
begin
  return KeyOf(ChipOf(g), IndexOf(g));
end;

function GlobalEnergy(g: Single): Energy;
begin
  return chip[ChipOf(g)].energy[IndexOf(g)];
end;

-- send side

function Progress(c: Chip): Time;
var p: Time;
begin
  p := TimeAdd(Now(), -1);
  if chip[c].released < SINGLES then
    p := TimeMin(p, TimeAdd(TimeOf(c, chip[c].released), -1));
  endif;
  return p;
end;

function SentProgress(c: Chip): Time;
begin
  if chip[c].send_count > 0 then
    return TimeMin(Progress(c), TimeAdd(TimeOf(c, chip[c].send), -1));
  endif;
  return Progress(c);
end;

-- receive side

function Used(c: Chip): Time;
begin
  return TimeMax(chip[c].remote_progress, Floor());
end;

function IsLate(c: Chip): boolean;
begin
  return chip[c].recv_full & TimeDiff(TimeOf(1 - c, chip[c].recv), Floor()) <= 0;
end;

function LocalBound(c: Chip): Key;
begin
  if chip[c].held < chip[c].released then
    return KeyAdd(KeyOf(c, chip[c].held), -1);
  endif;
  return KeyAdd(KeyAt(Progress(c), 1), c);
end;

function RemoteBound(c: Chip): Key;
begin
  if chip[c].recv_full & !IsLate(c) then
    return KeyAdd(KeyOf(1 - c, chip[c].recv), -1);
  endif;
  return KeyAdd(KeyAt(Used(c), 1), 1 - c);
end;

function RingProgress(c: Chip): Key;
begin
  return KeyMin(LocalBound(c), RemoteBound(c));
end;

-- coincidences, every single its own block

function InView(v: View; g: Single): boolean;
begin
  if v = 2 then return true; endif;
  if ChipOf(g) = v then return IndexOf(g) < chip[v].held; endif;
  return chip[v].seen[IndexOf(g)];
end;

function Near(x: Single; y: Single): boolean;
begin
  return x != y & TimeDiff(GlobalTime(x), GlobalTime(y)) <= WINDOW
         & TimeDiff(GlobalTime(y), GlobalTime(x)) <= WINDOW;
end;

function Partners(v: View; x: Single): 0..2*SINGLES;
var n: 0..2*SINGLES;
begin
  n := 0;
  for y: Single do
    if Near(x, y) & InView(v, y) then n := n + 1; endif;
  endfor;
  return n;
end;

function Best(v: View; x: Single): Single;
var best: Single; found: boolean;
begin
  found := false;
  best := x;
  for y: Single do
    if Near(x, y) & InView(v, y) then
      if !found | GlobalEnergy(y) > GlobalEnergy(best)
         | (GlobalEnergy(y) = GlobalEnergy(best)
            & KeyDiff(GlobalKey(y), GlobalKey(best)) < 0) then
        best := y;
        found := true;
      endif;
    endif;
  endfor;
  return best;
end;

function Reports(v: View; a: Single; b: Single): boolean;
begin
  if policy = ALL_PAIRS then return true; endif;
  if policy = KILL_ALL then return Partners(v, a) = 1 & Partners(v, b) = 1; endif;
  return Best(v, a) = b & Best(v, b) = a;
end;

function Threshold(b: Single): Key;
begin
  return KeyAt(TimeAdd(GlobalTime(b), WINDOW), 1);
end;

function Undecided(c: Chip; a: Single; b: Single): boolean;
begin
  return ChipOf(a) = c & candidate[a][b]
         & KeyDiff(Threshold(b), chip[c].close) > 0;
end;

function Spans(a: Single; b: Single; lo: Time; hi: Time): boolean;
begin
  return TimeDiff(hi, TimeAdd(GlobalTime(a), -WINDOW)) >= 0
         & TimeDiff(lo, TimeAdd(GlobalTime(b), WINDOW)) <= 0;
end;

-- a gap marks every undecided own candidate whose decision span it meets
procedure Gap(c: Chip; lo: Time; hi: Time);
begin
  if TimeDiff(hi, lo) >= 0 then
    for a: Single do
      for b: Single do
        if Undecided(c, a, b) & Spans(a, b, lo, hi) then
          taint[a][b] := true;
        endif;
      endfor;
    endfor;
  endif;
end;

-- gaps first, then every own candidate the ring progress passed
procedure Decide(c: Chip);
var progress: Key;
begin
  if TimeDiff(Floor(), chip[c].remote_progress) > 0 then
    Gap(c, chip[c].stream_bound, Floor());
  endif;
  if IsLate(c) then
    Gap(c, TimeOf(1 - c, chip[c].recv), TimeOf(1 - c, chip[c].recv));
  endif;

  progress := RingProgress(c);
  assert KeyDiff(progress, chip[c].close) >= 0 "ring progress went back";
  if progress != chip[c].close then
    for a: Single do
      for b: Single do
        if Undecided(c, a, b) & KeyDiff(Threshold(b), progress) <= 0 then
          if InView(c, a) & InView(c, b) then
            if policy != ALL_PAIRS & taint[a][b] then
              cover "a pair withheld that the whole ring reports" ring_reports[a][b];
              done[a][b] := true;
            elsif Reports(c, a, b) then
              assert ring_reports[a][b] "pair reported that the whole ring would not report";
              done[a][b] := true;
            endif;
          endif;
          taint[a][b] := false;
        endif;
      endfor;
    endfor;
    chip[c].close := progress;
  endif;
end;

procedure DecideBoth();
begin
  Decide(0);
  Decide(1);
end;

-- merge and ring merge

function CanRelease(c: Chip): boolean;
begin
  return chip[c].released < SINGLES
         & chip[c].released - chip[c].held < HOLD_DEPTH
         & TimeDiff(TimeOf(c, chip[c].released), Now()) < 0;
end;

procedure Release(c: Chip);
var i: Index;
begin
  i := chip[c].released;
  chip[c].released := i + 1;
  if chip[c].send_count < SEND_DEPTH then
    chip[c].send := i;
    chip[c].send_count := 1;
  else
    chip[c].tx_drop[i] := true;
  endif;
  chip[c].progress_due := true;
end;

function LocalGoes(c: Chip): boolean;
var local: Key;
begin
  local := KeyOf(c, chip[c].held);
  if chip[c].recv_full then
    return KeyDiff(local, KeyOf(1 - c, chip[c].recv)) < 0;
  endif;
  return KeyDiff(local, KeyAdd(KeyAt(Used(c), 1), 1 - c)) <= 0;
end;

function RemoteGoes(c: Chip): boolean;
var remote: Key;
begin
  remote := KeyOf(1 - c, chip[c].recv);
  if chip[c].held < chip[c].released then
    return KeyDiff(remote, KeyOf(c, chip[c].held)) < 0;
  endif;
  return KeyDiff(remote, KeyAdd(KeyAt(Progress(c), 1), c)) <= 0;
end;

function CanRing(c: Chip): boolean;
begin
  if chip[c].output_stall then return false; endif;
  if IsLate(c) then return true; endif;
  return (chip[c].held < chip[c].released & LocalGoes(c))
         | (chip[c].recv_full & RemoteGoes(c));
end;

function StreamTop(c: Chip): Key;
var top: Key;
begin
  top := KeyAdd(KeyAt(START, 0), -1);
  for g: Single do
    if InView(c, g) & KeyDiff(GlobalKey(g), top) > 0 then top := GlobalKey(g); endif;
  endfor;
  return top;
end;

procedure Deliver(c: Chip; g: Single);
begin
  assert KeyDiff(GlobalKey(g), StreamTop(c)) > 0 "ring stream went back";
  assert KeyDiff(GlobalKey(g), chip[c].close) > 0 "single after its window closed";
  if ChipOf(g) = c then
    chip[c].held := chip[c].held + 1;
  else
    assert !chip[c].seen[IndexOf(g)] & !chip[c].late[IndexOf(g)] "single delivered twice";
    chip[c].seen[IndexOf(g)] := true;
  endif;
end;

procedure Ring(c: Chip);
var i: Index;
begin
  if IsLate(c) then
    i := chip[c].recv;
    assert TimeDiff(TimeOf(1 - c, i), Floor()) <= 0 "late single not behind the time-out";
    for a: Single do
      for b: Single do
        if Undecided(c, a, b) & Spans(a, b, TimeOf(1 - c, i), TimeOf(1 - c, i)) then
          assert taint[a][b] "late single outside every gap";
        endif;
      endfor;
    endfor;
    chip[c].late[i] := true;
    chip[c].recv_full := false;
    undefine chip[c].recv;
  elsif chip[c].held < chip[c].released & LocalGoes(c) then
    Deliver(c, c * SINGLES + chip[c].held);
  else
    Deliver(c, (1 - c) * SINGLES + chip[c].recv);
    chip[c].recv_full := false;
    undefine chip[c].recv;
  endif;
end;

-- link

function ProgressSentThisStep(c: Chip): boolean;
begin
  for k: 0..LINK_DEPTH - 1 do
    if k < chip[c].link_count & chip[c].link[k].kind = PROGRESS_PACKET
       & !chip[c].link[k].old then
      return true;
    endif;
  endfor;
  return false;
end;

function CanSendSingle(c: Chip): boolean;
begin
  return chip[c].send_count > 0 & chip[c].link_count < LINK_DEPTH;
end;

function CanSendProgress(c: Chip): boolean;
begin
  return chip[c].progress_due & chip[c].link_count < LINK_DEPTH
         & !ProgressSentThisStep(c);
end;

-- a packet arrives at the next time base step unless the link stalls
function CanDeliver(c: Chip): boolean;
begin
  return chip[c].link_count > 0 & !chip[c].link_stall
         & (chip[c].link[0].old | step = STEPS)
         & (chip[c].link[0].kind = PROGRESS_PACKET | !chip[1 - c].recv_full);
end;

function Busy(c: Chip): boolean;
begin
  return CanRelease(c) | CanRing(c) | CanSendSingle(c) | CanSendProgress(c);
end;

function Urgent(): boolean;
begin
  return Busy(0) | Busy(1) | CanDeliver(0) | CanDeliver(1);
end;

procedure Push(c: Chip; p: Packet; lose: boolean);
begin
  if lose then
    losses := 1;
    if p.kind = SINGLE_PACKET then chip[c].destroyed[p.index] := true; endif;
  else
    chip[c].link[chip[c].link_count] := p;
    chip[c].link_count := chip[c].link_count + 1;
  endif;
end;

procedure Pop(c: Chip);
begin
  for k: 0..LINK_DEPTH - 1 do
    if k < LINK_DEPTH - 1 then
      chip[c].link[k] := chip[c].link[k + 1];
    endif;
  endfor;
  undefine chip[c].link[LINK_DEPTH - 1];
  chip[c].link_count := chip[c].link_count - 1;
end;

procedure CheckSeq(c: Chip; s: Seq; hi: Time);
var lost: 0..SEQ_MOD; missing: 0..2*SINGLES;
begin
  lost := (s - chip[c].expect + SEQ_MOD) % SEQ_MOD;
  assert lost <= SINGLES "unexpected sequence number";
  if lost > 0 then
    Gap(c, chip[c].stream_bound, hi);
  endif;
  chip[c].rx_lost := chip[c].rx_lost + lost;
  missing := 0;
  for i: Index do
    if chip[1 - c].destroyed[i] | chip[1 - c].tx_drop[i] then missing := missing + 1; endif;
  endfor;
  assert chip[c].rx_lost <= missing "more singles counted lost than were lost";
end;

procedure Receive(c: Chip);
var p: Packet; t: Time;
begin
  p := chip[1 - c].link[0];
  if p.kind = SINGLE_PACKET then
    t := TimeOf(1 - c, p.index);
    assert TimeDiff(t, chip[c].stream_bound) >= 0 "single older than the stream";
    CheckSeq(c, SeqOf(p.index), t);
    chip[c].expect := SeqOf(p.index + 1);
    chip[c].stream_bound := t;
    chip[c].recv := p.index;
    chip[c].recv_full := true;
  else
    CheckSeq(c, p.seq, TimeAdd(Now(), -1));
    chip[c].expect := p.seq;
    assert TimeDiff(p.progress, chip[c].remote_progress) >= 0 "progress went back";
    chip[c].remote_progress := p.progress;
    chip[c].stream_bound := TimeMax(chip[c].stream_bound, TimeAdd(p.progress, 1));
  endif;
  Pop(1 - c);
end;

procedure StartStall(f: Fault);
begin
  if f = 1 | f = 2 then
    chip[f - 1].link_stall := true;
  elsif f = 3 | f = 4 then
    chip[f - 3].output_stall := true;
  endif;
end;

function Drained(): boolean;
begin
  if step != STEPS then return false; endif;
  for c: Chip do
    if chip[c].released != SINGLES | chip[c].held != SINGLES
       | chip[c].send_count != 0 | chip[c].link_count != 0 | chip[c].recv_full
       | chip[c].output_stall | chip[c].link_stall
       | chip[1 - c].expect != SeqOf(SINGLES) then
      return false;
    endif;
  endfor;
  return true;
end;

-- chip steps; chip 1 waits while chip 0 can move, because their steps
-- touch disjoint state and commute

ruleset c: Chip do

  rule "merge releases a single"
    CanRelease(c) & (c = 0 | !Busy(0))
  ==>
  begin
    Release(c);
    DecideBoth();
  end;

  rule "ring merge"
    CanRing(c) & (c = 0 | !Busy(0))
  ==>
  begin
    Ring(c);
    DecideBoth();
  end;

  ruleset lose: boolean do

    rule "send a single"
      CanSendSingle(c) & (c = 0 | !Busy(0)) & (!lose | (losses = 0 & step < STEPS))
    ==>
    var p: Packet;
    begin
      undefine p;
      p.kind := SINGLE_PACKET;
      p.index := chip[c].send;
      p.old := false;
      chip[c].send_count := 0;
      undefine chip[c].send;
      chip[c].progress_due := true;
      Push(c, p, lose);
    end;

    rule "send progress"
      CanSendProgress(c) & (c = 0 | !Busy(0)) & (!lose | (losses = 0 & step < STEPS))
    ==>
    var p: Packet;
    begin
      undefine p;
      p.kind := PROGRESS_PACKET;
      if chip[c].send_count > 0 then
        p.seq := SeqOf(chip[c].send);
      else
        p.seq := SeqOf(chip[c].released);
      endif;
      p.progress := SentProgress(c);
      p.old := false;
      chip[c].progress_due := false;
      Push(c, p, lose);
    end;

  end;

  rule "link delivers"
    CanDeliver(c) & !Busy(0) & !Busy(1) & (c = 0 | !CanDeliver(0))
  ==>
  begin
    Receive(1 - c);
    DecideBoth();
  end;

  rule "link resumes"
    chip[c].link_stall & !Urgent()
  ==>
  begin
    chip[c].link_stall := false;
  end;

  rule "output link resumes"
    chip[c].output_stall & !Urgent()
  ==>
  begin
    chip[c].output_stall := false;
    DecideBoth();
  end;

end;

-- environment; a stall starts at a time base step and ends at any time

ruleset fault: Fault do
  rule "time base steps"
    step < STEPS & !Urgent() & (fault = 0 | stalls = 0)
  ==>
  begin
    step := step + 1;
    if fault != 0 then
      StartStall(fault);
      stalls := 1;
    endif;
    for c: Chip do
      chip[c].progress_due := true;
      for k: 0..LINK_DEPTH - 1 do
        if k < chip[c].link_count then chip[c].link[k].old := true; endif;
      endfor;
    endfor;
    DecideBoth();
  end;
end;

rule "run over"
  Drained()
==>
begin
end;

-- energy patterns for highest energy, bit g set for a high single g: all
-- equal, each single alone, each chip's pair, one single of each chip
function HighMask(e: 0..7): 0..15;
begin
  switch e
  case 0: return 0;
  case 1: return 1;
  case 2: return 2;
  case 3: return 4;
  case 4: return 8;
  case 5: return 3;
  case 6: return 12;
  else return 5;
  endswitch;
end;

-- scenarios: each chip's singles at offsets (0, 1), (0, 2) or (1, 2) from
-- the start; energies matter only under highest energy

ruleset times0: 0..2; times1: 0..2; energies: 0..7; pol: Policy do
  startstate
  begin
    undefine chip;
    step := 0;
    losses := 0;
    stalls := 0;
    policy := pol;
    for c: Chip do
      chip[c].offset[0] := (c = 0 & times0 = 2) | (c = 1 & times1 = 2) ? 1 : 0;
      chip[c].offset[1] := (c = 0 & times0 = 0) | (c = 1 & times1 = 0) ? 1 : 2;
      for i: Index do
        chip[c].energy[i] := pol = HIGHEST ? 1 + (HighMask(energies) >> (c * SINGLES + i)) % 2 : 1;
        chip[c].tx_drop[i] := false;
        chip[c].destroyed[i] := false;
        chip[c].seen[i] := false;
        chip[c].late[i] := false;
      endfor;
      chip[c].released := 0;
      chip[c].held := 0;
      chip[c].send_count := 0;
      chip[c].progress_due := false;
      chip[c].link_count := 0;
      chip[c].link_stall := false;
      chip[c].recv_full := false;
      chip[c].remote_progress := TimeAdd(START, -1);
      chip[c].expect := SEQ_START;
      chip[c].stream_bound := START;
      chip[c].close := KeyAdd(KeyAt(START, 0), -2);
      chip[c].output_stall := false;
      chip[c].rx_lost := 0;
    endfor;
    for a: Single do
      for b: Single do
        candidate[a][b] := Near(a, b) & KeyDiff(GlobalKey(a), GlobalKey(b)) < 0;
        done[a][b] := false;
        taint[a][b] := false;
      endfor;
    endfor;
    for a: Single do
      for b: Single do
        ring_reports[a][b] := candidate[a][b] & Reports(2, a, b);
      endfor;
    endfor;
    DecideBoth();
  end;
end;

-- properties at the end of a drained run

function Balance(c: Chip): boolean;
var n: 0..3*SINGLES;
begin
  n := chip[1 - c].rx_lost;
  for i: Index do
    if chip[1 - c].seen[i] | chip[1 - c].late[i] then n := n + 1; endif;
  endfor;
  return n = chip[c].released;
end;

invariant "every sent single is received, late or lost exactly once"
  Drained() -> forall c: Chip do Balance(c) end;

invariant "every pair of the ring is reported, withheld or missing a single"
  Drained() ->
  forall a: Single do forall b: Single do
    (ring_reports[a][b] & InView(ChipOf(a), b)) -> done[a][b]
  end end;

invariant "a local single waits no longer than the slack"
  !Urgent() ->
  forall c: Chip do
    chip[c].output_stall | chip[c].held = chip[c].released
    | TimeDiff(TimeOf(c, chip[c].held), Floor()) > 0
  end;

cover "a single dropped at the send FIFO"
  exists c: Chip do exists i: Index do chip[c].tx_drop[i] endexists endexists;
cover "a single lost on the link"
  exists c: Chip do exists i: Index do chip[c].destroyed[i] endexists endexists;
cover "a late single"
  exists c: Chip do exists i: Index do chip[c].late[i] endexists endexists;
cover "a drained run with a loss on each side"
  Drained() & chip[0].rx_lost > 0 & exists i: Index do chip[1].late[i] endexists;
