-- Saltpan-LSU data-cache line pipe of one node, cycle by cycle

const
  WAY_COUNT : 2;
  LINE_COUNT : 2;
  BANK_COUNT : 1;
  FILL_COUNT : 2;

  -- cycles a hold lasts before its counter expires
  HOLD_CYCLES : 8;

  -- true offers a snoop to a line outside the model in every cycle that
  -- the environment chooses, up to every cycle
  SNOOP_STORM : false;

  -- design rules; each is true here and is switched off one at a time by
  -- the rule-removal runs
  RULE_REFUSE_QUEUED : true;
  RULE_PIN_UPGRADE : true;
  RULE_TAG_BUBBLE : true;
  RULE_INSTALL_SET_BUSY : true;
  RULE_QUEUE_ROOM : true;
  RULE_HELD_FIRST : true;
  RULE_HELD_NOT_VICTIM : true;
  RULE_SNOOP_READ_PORT : true;
  RULE_VICTIM_READ_PORT : true;
  RULE_DRAIN_TURN : true;
  RULE_HELD_OVER_INSTALLS : true;

  -- the progress properties; the largest run leaves them out to stay
  -- within its time
  CHECK_PROGRESS : true;

  -- A hold that runs out is an error. With false it ends as in the design,
  -- for sizes where installs of its set can keep the drain out for good.
  CHECK_HOLD : true;

type
  Way : scalarset(WAY_COUNT);
  Line : scalarset(LINE_COUNT);
  Bank : 0..BANK_COUNT-1;
  Fill : scalarset(FILL_COUNT);

  -- Two bytes per bank word, enough for a partial store beside a byte it
  -- must not disturb. A byte copy is true while it holds the last store to
  -- that byte, and a store turns every other copy of its bytes false, so no
  -- data values are needed.
  Byte : 0..1;
  Word : array [Byte] of boolean;
  Mask : array [Byte] of boolean;
  LineData : array [Bank] of Word;
  BankFlags : array [Bank] of boolean;

  Mesi : enum { Invalid, Shared, Exclusive, Modified };
  Holder : enum { HolderNone, HolderShared, HolderOwner };
  SnoopKind : enum { SnpShared, SnpUnique };
  Request : enum { GetS, GetM, Upgrade };
  Answer : enum { AnswerData, AnswerUpgradeAck };

  -- OpOther is a snoop to a line that the model does not track
  OpKind : enum { OpInstall, OpVictim, OpSnoop, OpDrain, OpOther };
  Op : record
    valid : boolean;
    kind : OpKind;
    line : Line;
    evicts : boolean;
    victim_line : Line;
    way : Way;
    hit : boolean;
    hit_state : Mesi;
    fill : Fill;
    snoop : SnoopKind;
    bank : Bank;
    mask : Mask;
    word : Word;
    has_word : boolean;
    parked : boolean;
    whole : LineData;
  end;

  -- merged drain word waiting for its bank
  QueueEntry : record
    valid : boolean;
    way : Way;
    line : Line;
    mask : Mask;
    word : Word;
  end;

  -- partial drain read that lost its bank to a load; armed once the drain
  -- has passed P4
  ParkEntry : record
    valid : boolean;
    armed : boolean;
    way : Way;
    line : Line;
    mask : Mask;
  end;

  CombineEntry : record
    valid : boolean;
    issued : boolean;
    line : Line;
    bank : Bank;
    mask : Mask;
  end;

  FillState : enum { FillIdle, FillWait, FillReady, FillInstalling };
  FillBuffer : record
    state : FillState;
    line : Line;
    request : Request;
    answer : Answer;
    grant : Mesi;
    data : LineData;
  end;

  WriteBack : record
    busy : boolean;
    line : Line;
    data : LineData;
    answered : boolean;
  end;

  SnoopInput : record
    valid : boolean;
    line : Line;
    kind : SnoopKind;
  end;

var
  state : array [Way] of Mesi;
  pipe_tag : array [Way] of Line;
  load_tag : array [Way] of Line;
  cache_data : array [Way] of LineData;

  -- stage[1] to stage[4] are P1 to P4
  stage : array [1..4] of Op;
  queue : array [Bank] of QueueEntry;
  park : array [Bank] of ParkEntry;

  combine : CombineEntry;
  fill : array [Fill] of FillBuffer;
  writeback : WriteBack;

  -- the L2 side: one snoop open at a time, directory view and memory
  snoop_in : SnoopInput;
  snoop_open : boolean;
  snoop_line : Line;
  listed : array [Line] of Holder;

  -- install-to-write hold of the drain whose fill installed its line
  hold_open : boolean;
  hold_line : Line;
  hold_count : 0..HOLD_CYCLES;
  memory : array [Line] of LineData;

  -- installs taken while a snoop waited or a drain was kept out or owed,
  -- and the group phase they start
  install_run : 0..FILL_COUNT;
  snoop_phase : boolean;
  phase_snooped : boolean;
  drain_owed : boolean;

  -- installs that have passed the offered drain
  drain_passed : 0..FILL_COUNT;


-- helpers

function Pending(l : Line; b : Bank; y : Byte) : boolean;
begin
  return (queue[b].valid & queue[b].line = l & queue[b].mask[y])
       | (park[b].valid & park[b].armed & park[b].line = l & park[b].mask[y]);
end;

function FullMask(m : Mask) : boolean;
begin
  return forall y : Byte do m[y] end;
end;

function Merge(old : Word; m : Mask) : Word;
var result : Word;
begin
  for y : Byte do
    result[y] := m[y] | old[y];
  end;
  return result;
end;

function FillFor(l : Line) : boolean;
begin
  return exists f : Fill do fill[f].state != FillIdle & fill[f].line = l end;
end;

function FillHasData(l : Line) : boolean;
begin
  return exists f : Fill do
           (fill[f].state = FillReady | fill[f].state = FillInstalling)
           & fill[f].line = l
         end;
end;

function Pinned(l : Line) : boolean;
begin
  return RULE_PIN_UPGRADE
       & exists f : Fill do
           fill[f].state != FillIdle & fill[f].line = l
           & fill[f].request = Upgrade
         end;
end;

function InWriteback(l : Line) : boolean;
begin
  return writeback.busy & writeback.line = l;
end;

function DrainOffered() : boolean;
begin
  return combine.valid & !combine.issued
       & !FillFor(combine.line) & !InWriteback(combine.line);
end;

function InFlight(l : Line) : boolean;
begin
  return exists s : 1..4 do
           stage[s].valid & stage[s].kind != OpOther
           & (stage[s].line = l | (stage[s].evicts & stage[s].victim_line = l))
         end;
end;

function Queued(l : Line) : boolean;
begin
  return exists b : Bank do
           (queue[b].valid & queue[b].line = l)
           | (park[b].valid & park[b].line = l)
         end;
end;

function VictimInFlight() : boolean;
begin
  return exists s : 1..4 do stage[s].valid & stage[s].kind = OpVictim end;
end;

-- The victim way is only known once chosen, and an invalid way has no line
-- to compare, so a second install into the set waits for the first.
function SetBusy() : boolean;
begin
  return RULE_INSTALL_SET_BUSY
       & exists s : 1..4 do
           stage[s].valid
           & ((stage[s].kind = OpInstall & fill[stage[s].fill].answer = AnswerData)
              | stage[s].kind = OpVictim)
         end;
end;

function Held(l : Line) : boolean;
begin
  return hold_open & hold_line = l;
end;

-- The miss unit offers an install only while its victim can have a
-- write-back entry, so a dirty way is open only while the entry is free.
-- Otherwise the install would keep the snoops out, and the PutM in the entry
-- waits for a snoop of its line.
function WayOpen(w : Way) : boolean;
begin
  return state[w] = Invalid
       | (!Pinned(pipe_tag[w])
          & !(RULE_HELD_NOT_VICTIM & Held(pipe_tag[w]))
          & !(state[w] = Modified & writeback.busy));
end;

function InstallOpen() : boolean;
begin
  return exists f : Fill do
           fill[f].state = FillReady
           & (fill[f].answer = AnswerUpgradeAck
              | exists w : Way do WayOpen(w) end)
         end;
end;

function LineWrite(s : 1..4) : boolean;
begin
  return stage[s].valid & stage[s].kind = OpInstall
       & fill[stage[s].fill].answer = AnswerData;
end;

function SnoopIn(s : 1..4) : boolean;
begin
  return stage[s].valid & (stage[s].kind = OpSnoop | stage[s].kind = OpOther);
end;

function LineBusy(l : Line) : boolean;
begin
  return InFlight(l) | (RULE_REFUSE_QUEUED & Queued(l));
end;

procedure StartFill(l : Line; r : Request);
var done : boolean;
begin
  done := false;
  for f : Fill do
    if !done & fill[f].state = FillIdle then
      fill[f].state := FillWait;
      fill[f].line := l;
      fill[f].request := r;
      done := true;
    end;
  end;
end;

procedure Invalidate(w : Way);
begin
  state[w] := Invalid;
  undefine pipe_tag[w];
  undefine load_tag[w];
  undefine cache_data[w];
end;

procedure Stale(var data : LineData);
begin
  for b : Bank do
    for y : Byte do
      data[b][y] := false;
    end;
  end;
end;

procedure CheckLine(data : LineData; l : Line);
begin
  for b : Bank do
    for y : Byte do
      if !data[b][y] then
        error "line leaves the cache without the last store";
      end;
    end;
  end;
end;


-- A store passing P4 makes every other copy of its bytes stale. Its own
-- word, queued or still to be read in the read slot, carries the new bytes.
procedure Perform(l : Line; b : Bank; m : Mask);
begin
  for y : Byte do
    if m[y] then
      memory[l][b][y] := false;
      for w : Way do
        if state[w] != Invalid & pipe_tag[w] = l then
          cache_data[w][b][y] := false;
        end;
      end;
      for f : Fill do
        if (fill[f].state = FillReady | fill[f].state = FillInstalling)
           & fill[f].line = l & fill[f].answer = AnswerData then
          fill[f].data[b][y] := false;
        end;
      end;
      if InWriteback(l) then
        writeback.data[b][y] := false;
      end;
      if queue[b].valid & queue[b].line = l then
        queue[b].word[y] := false;
      end;
      for s : 1..3 do
        if stage[s].valid & stage[s].kind != OpOther & stage[s].line = l then
          if stage[s].kind = OpDrain & stage[s].has_word then
            stage[s].word[y] := false;
          end;
          if (stage[s].kind = OpSnoop | stage[s].kind = OpVictim)
             & !isundefined(stage[s].whole[b][y]) then
            stage[s].whole[b][y] := false;
          end;
        end;
      end;
    end;
  end;
end;


-- P0 drain select. A refused drain pushes the queued write or parked read
-- of its line.
procedure SelectDrain(var issue : Op; var push_queue : BankFlags;
                      var push_park : BankFlags; kept_out : boolean);
var l : Line;
    b : Bank;
begin
  if !issue.valid & DrainOffered() then
    l := combine.line;
    b := combine.bank;
    if LineBusy(l) then
      for k : Bank do
        push_queue[k] := push_queue[k] | (queue[k].valid & queue[k].line = l);
        push_park[k] := push_park[k] | (park[k].valid & park[k].line = l);
      end;

    -- A drain keeps out of the set of an install with an open way, or a
    -- stream of drains could keep the install out, and every snoop with it.
    -- In its group the owed drain no longer does.
    elsif kept_out then

    -- One partial read per bank between P1 and its read slot, because a
    -- second one that lost the bank would have nowhere to park.
    elsif !FullMask(combine.mask)
          & (park[b].valid
             | (stage[1].valid & stage[1].kind = OpDrain
                & stage[1].bank = b & !FullMask(stage[1].mask))) then
      push_park[b] := push_park[b] | park[b].valid;
    else
      issue.valid := true;
      issue.kind := OpDrain;
      issue.line := l;
      issue.evicts := false;
      issue.bank := b;
      issue.mask := combine.mask;
      issue.has_word := false;
      issue.parked := false;
      combine.issued := true;
    end;
  end;
end;


-- one clock cycle

procedure Clock(load_valid : boolean; load_line : Line; load_bank : Bank;
                victim : Way; other_snoop : boolean);
var issue : Op;
    push_queue : BankFlags;
    push_park : BankFlags;
    p4_insert : array [Bank] of boolean;
    p1_read : array [Bank] of boolean;
    taken : array [Bank] of boolean;
    load_won : boolean;
    whole_line : boolean;
    snoop_read : boolean;
    victim_read : boolean;
    way : Way;
    free_way : boolean;
    install_write : boolean;
    read_room : boolean;
    snoop_room : boolean;
    snoop_port : boolean;
    victim_port : boolean;
    install_open : boolean;
    snoop_waits : boolean;
    snoop_may : boolean;
    drain_offered : boolean;
    drain_kept : boolean;
    drain_turn : boolean;
    snoop_turn : boolean;
    group_waits : boolean;
    install_taken : boolean;
    snoop_taken : boolean;
    drain_taken : boolean;
    owed_next : boolean;
    run_counts : boolean;
    snoops_done : boolean;
    data_write : boolean;
    p1_won : array [Bank] of boolean;
    queue_write : array [Bank] of boolean;
    park_read : array [Bank] of boolean;
    l : Line;
    b : Bank;
    done : boolean;
begin
  undefine issue;
  issue.valid := false;
  for k : Bank do
    push_queue[k] := false;
    push_park[k] := false;
    p4_insert[k] := false;
    p1_read[k] := false;
    taken[k] := false;
  end;

  -- P0 select: a ready held drain, then an install, then a snoop, then a
  -- drain. A refused op pushes the queued write or parked read of its line
  -- ahead of loads.

  -- A drain in P3 may find its bank write queue full in P4 and must then
  -- write the queue in that cycle, so no whole-line read may fall in that
  -- cycle. A victim read would (P1), and so may a snoop that entered while
  -- the drain was in P1 (P3), because P0 does not know yet whether it hits
  -- a dirty line.
  read_room := !(RULE_QUEUE_ROOM & stage[3].valid & stage[3].kind = OpDrain);
  snoop_room := !(RULE_QUEUE_ROOM & stage[1].valid & stage[1].kind = OpDrain);

  -- The arrays have one port. A snoop's P3 read falls in the P4 cycle of an
  -- install now in P1, and a victim read in P1 in the P3 cycle of a snoop
  -- now in P2.
  snoop_port := !(RULE_SNOOP_READ_PORT & LineWrite(1));
  victim_port := !(RULE_VICTIM_READ_PORT & SnoopIn(2));

  install_open := InstallOpen();
  snoop_waits := (snoop_in.valid & !Held(snoop_in.line)) | other_snoop;

  -- group turns
  drain_offered := DrainOffered();
  drain_kept := drain_offered & install_open
                & !(RULE_HELD_OVER_INSTALLS & Held(combine.line));
  drain_turn := snoop_phase & drain_owed;
  snoop_turn := snoop_phase & !phase_snooped;
  group_waits := (snoop_turn & snoop_waits) | (drain_turn & drain_offered);

  if !(RULE_TAG_BUBBLE & stage[3].valid & stage[3].kind = OpInstall) then

    -- A ready held drain goes first, ahead of installs of its own set too.
    -- Its line's snoop waits outside the pipe anyway, and snoops to other
    -- lines or installs of its set could otherwise take P0 until the hold
    -- expires.
    if RULE_HELD_FIRST & combine.valid & Held(combine.line) then
      SelectDrain(issue, push_queue, push_park,
                  install_open & !drain_turn & !RULE_HELD_OVER_INSTALLS);
    end;

    -- install, unless the group of a phase goes first
    for f : Fill do
      if !issue.valid & fill[f].state = FillReady & !group_waits then
        l := fill[f].line;
        if fill[f].answer = AnswerUpgradeAck then
          if LineBusy(l) then
            for k : Bank do
              push_queue[k] := push_queue[k] | (queue[k].valid & queue[k].line = l);
              push_park[k] := push_park[k] | (park[k].valid & park[k].line = l);
            end;
          else
            issue.valid := true;
            issue.kind := OpInstall;
            issue.line := l;
            issue.evicts := false;
            issue.fill := f;
            fill[f].state := FillInstalling;
          end;
        elsif SetBusy() then
          -- waits for the install or victim read ahead of it
        else
          -- an invalid way first, otherwise the pseudo-LRU choice
          free_way := exists w : Way do state[w] = Invalid end;
          way := victim;
          if free_way then
            for w : Way do
              if state[w] = Invalid then
                way := w;
              end;
            end;
          end;

          if !WayOpen(way) then
            -- every way is pinned or held, or the dirty one waits for the
            -- write-back entry
          elsif state[way] != Invalid & LineBusy(pipe_tag[way]) then
            for k : Bank do
              push_queue[k] := push_queue[k]
                               | (queue[k].valid & queue[k].line = pipe_tag[way]);
              push_park[k] := push_park[k]
                              | (park[k].valid & park[k].line = pipe_tag[way]);
            end;
          elsif LineBusy(l) then
            -- only a snoop for the missing line can be in flight
          elsif state[way] = Modified then
            if !VictimInFlight() & read_room & victim_port then
              issue.valid := true;
              issue.kind := OpVictim;
              issue.line := pipe_tag[way];
              issue.evicts := false;
              issue.way := way;
            end;
          else
            issue.valid := true;
            issue.kind := OpInstall;
            issue.line := l;
            issue.way := way;
            issue.fill := f;
            issue.evicts := state[way] != Invalid;
            if issue.evicts then
              issue.victim_line := pipe_tag[way];
            end;
            fill[f].state := FillInstalling;
          end;
        end;
      end;
    end;

    -- Outside its group a snoop waits for an install with an open way,
    -- even one that waits for its set. Snoops could otherwise slip in ahead
    -- of it every time its set frees.
    snoop_may := !issue.valid & snoop_room & snoop_port
                 & (snoop_turn | !install_open);

    -- snoop; one to a held line waits outside the pipe
    if snoop_may & snoop_in.valid & !Held(snoop_in.line) then
      l := snoop_in.line;
      if LineBusy(l) then
        for k : Bank do
          push_queue[k] := push_queue[k] | (queue[k].valid & queue[k].line = l);
          push_park[k] := push_park[k] | (park[k].valid & park[k].line = l);
        end;
      else
        issue.valid := true;
        issue.kind := OpSnoop;
        issue.line := l;
        issue.evicts := false;
        issue.snoop := snoop_in.kind;
        undefine snoop_in;
        snoop_in.valid := false;
      end;
    end;

    -- snoop to a line outside the model, answered with SnoopAck
    if snoop_may & !issue.valid & other_snoop then
      issue.valid := true;
      issue.kind := OpOther;
      issue.evicts := false;
    end;

    -- drain
    SelectDrain(issue, push_queue, push_park, install_open & !drain_turn);

  end;

  install_taken := issue.valid & issue.kind = OpInstall;
  snoop_taken := issue.valid & (issue.kind = OpSnoop | issue.kind = OpOther);
  drain_taken := issue.valid & issue.kind = OpDrain;

  -- Group phase. After FILL_COUNT installs have passed a waiting snoop or a
  -- drain kept out of their set, the waiting snoop and the owed drain go
  -- ahead of installs. The model offers one snoop at a time, so the group
  -- has one snoop at most. A drain first kept out during a phase is owed a
  -- place only in the next group.
  owed_next := RULE_DRAIN_TURN & drain_offered & !drain_taken
               & (drain_owed | (!snoop_phase & drain_kept));
  run_counts := snoop_waits | (RULE_DRAIN_TURN & (drain_kept | drain_owed));
  snoops_done := !snoop_waits | !snoop_turn | snoop_taken;
  if snoop_phase & snoops_done & !owed_next then
    snoop_phase := false;
    phase_snooped := false;
    install_run := 0;
  else
    if install_taken & run_counts & install_run != FILL_COUNT then
      install_run := install_run + 1;
    end;
    if snoop_turn & snoop_taken then
      phase_snooped := true;
    end;
    if !snoop_phase then
      snoop_phase := install_run = FILL_COUNT;
    end;
  end;
  drain_owed := owed_next;

  -- installs that pass a waiting drain
  if drain_offered & !drain_taken then
    if install_taken then
      if drain_passed = FILL_COUNT then
        error "drain kept out of P0 behind more than FILL_COUNT installs";
      end;
      drain_passed := drain_passed + 1;
    end;
  else
    drain_passed := 0;
  end;

  -- P1 lookup, on the state before this edge

  alias op : stage[1] do
    if op.valid then
      switch op.kind
        case OpVictim:
          if state[op.way] != Modified | pipe_tag[op.way] != op.line then
            error "victim read of a line that is not dirty in its way";
          end;
        case OpSnoop, OpDrain:
          op.hit := false;
          for w : Way do
            if state[w] != Invalid & pipe_tag[w] = op.line then
              op.hit := true;
              op.way := w;
              op.hit_state := state[w];
            end;
          end;
          if op.kind = OpDrain & op.hit
             & (op.hit_state = Exclusive | op.hit_state = Modified) then
            if FullMask(op.mask) then
              for y : Byte do
                op.word[y] := true;
              end;
              op.has_word := true;
            else
              p1_read[op.bank] := true;
            end;
          end;
        case OpInstall, OpOther:
      endswitch;
    end;
  end;

  -- one-port arrays

  install_write := stage[4].valid & stage[4].kind = OpInstall;
  data_write := LineWrite(4);
  if stage[1].valid & install_write then
    error "line-pipe tag copy read and written in one cycle";
  end;

  -- Whole-line accesses: a victim read in P1, the read of a snoop that hit
  -- a dirty line in P3, an install write in P4. The model has one set, so
  -- two of them always meet in the macros, as two lines of different sets
  -- in the same way do. The write wins, then the snoop read, and a read that
  -- loses gets bytes of another line, which hold none of its last stores.
  snoop_read := stage[3].valid & stage[3].kind = OpSnoop & stage[3].hit
                & stage[3].hit_state = Modified;
  victim_read := stage[1].valid & stage[1].kind = OpVictim;
  whole_line := snoop_read | victim_read;

  if snoop_read then
    alias op : stage[3] do
      if data_write then
        Stale(op.whole);
      else
        op.whole := cache_data[op.way];
      end;
    end;
  end;
  if victim_read then
    alias op : stage[1] do
      if data_write | snoop_read then
        Stale(op.whole);
      else
        op.whole := cache_data[op.way];
      end;
    end;
  end;

  alias op : stage[4] do
    if op.valid & op.kind = OpDrain & op.hit & op.has_word
       & (op.hit_state = Exclusive | op.hit_state = Modified) then
      p4_insert[op.bank] := true;
    end;
  end;

  -- bank arbitration: whole-line access, then a queue that must make room
  -- or was pushed, then loads, then the P1 read, then idle queue writes and
  -- parked reads. A P1 read that loses parks, whoever took its bank.

  load_won := false;
  for k : Bank do
    queue_write[k] := false;
    park_read[k] := false;
    p1_won[k] := false;

    if data_write & p1_read[k] then
      error "bank read and written in one cycle";
    end;
    if whole_line | data_write then
      taken[k] := true;
    end;

    -- a pushed read slot first needs its queue empty
    if !taken[k] & queue[k].valid
       & (push_queue[k] | push_park[k] | p4_insert[k]) then
      queue_write[k] := true;
      taken[k] := true;
    end;

    if !taken[k] & push_park[k] & park[k].valid & park[k].armed
       & !queue[k].valid & !p4_insert[k] then
      park_read[k] := true;
      taken[k] := true;
    end;

    if !taken[k] & load_valid & load_bank = k then
      load_won := true;
      taken[k] := true;
    end;

    if !taken[k] & p1_read[k] then
      p1_won[k] := true;
      taken[k] := true;
    end;

    if !taken[k] & queue[k].valid then
      queue_write[k] := true;
      taken[k] := true;
    end;

    if !taken[k] & park[k].valid & park[k].armed
       & !queue[k].valid & !p4_insert[k] then
      park_read[k] := true;
      taken[k] := true;
    end;
  end;

  -- bank accesses

  for k : Bank do
    if queue_write[k] then
      alias q : queue[k] do
        if state[q.way] != Modified | pipe_tag[q.way] != q.line then
          error "queued write to a line the cache does not own";
        end;
        cache_data[q.way][k] := q.word;
        undefine q;
        q.valid := false;
      end;
    end;

    if park_read[k] then
      alias p : park[k] do
        if state[p.way] != Modified | pipe_tag[p.way] != p.line then
          error "parked read of a line the cache does not own";
        end;
        queue[k].valid := true;
        queue[k].way := p.way;
        queue[k].line := p.line;
        queue[k].mask := p.mask;
        queue[k].word := Merge(cache_data[p.way][k], p.mask);
        undefine p;
        p.valid := false;
      end;
    end;

    if p1_read[k] then
      alias op : stage[1] do
        if p1_won[k] then
          op.word := Merge(cache_data[op.way][k], op.mask);
          op.has_word := true;
        else
          if park[k].valid then
            error "partial read lost its bank with the read slot busy";
          end;
          park[k].valid := true;
          park[k].armed := false;
          park[k].way := op.way;
          park[k].line := op.line;
          park[k].mask := op.mask;
          op.parked := true;
        end;
      end;
    end;
  end;

  -- P4 writes

  alias op : stage[4] do
    if op.valid then
      switch op.kind

        case OpInstall:
          if fill[op.fill].answer = AnswerUpgradeAck then
            done := false;
            for w : Way do
              if state[w] = Shared & pipe_tag[w] = op.line then
                state[w] := Modified;
                done := true;
              end;
            end;
            if !done then
              error "UpgradeAck without a shared copy to upgrade";
            end;
          else
            if state[op.way] = Modified then
              error "install over a dirty line";
            end;
            state[op.way] := fill[op.fill].grant;
            pipe_tag[op.way] := op.line;
            load_tag[op.way] := op.line;
            cache_data[op.way] := fill[op.fill].data;
          end;
          if fill[op.fill].request != GetS & combine.valid
             & combine.line = op.line then
            hold_open := true;
            hold_line := op.line;
            hold_count := HOLD_CYCLES;
          end;
          undefine fill[op.fill];
          fill[op.fill].state := FillIdle;

        case OpVictim:
          CheckLine(op.whole, op.line);
          writeback.busy := true;
          writeback.line := op.line;
          writeback.data := op.whole;
          writeback.answered := false;
          Invalidate(op.way);

        case OpSnoop:
          if op.hit then
            if op.hit_state = Modified then
              CheckLine(op.whole, op.line);
              memory[op.line] := op.whole;
            end;
            if op.snoop = SnpShared then
              state[op.way] := Shared;
            else
              Invalidate(op.way);
            end;
          elsif InWriteback(op.line) & !writeback.answered then
            CheckLine(writeback.data, op.line);
            memory[op.line] := writeback.data;
            writeback.answered := true;
          end;
          if op.snoop = SnpShared then
            listed[op.line] := HolderShared;
          else
            listed[op.line] := HolderNone;
          end;
          snoop_open := false;
          undefine snoop_line;

        case OpOther:

        case OpDrain:
          if op.hit & (op.hit_state = Exclusive | op.hit_state = Modified) then
            state[op.way] := Modified;
            Perform(op.line, op.bank, op.mask);
            if Held(op.line) then
              hold_open := false;
              undefine hold_line;
              undefine hold_count;
            end;
            if op.has_word then
              if queue[op.bank].valid then
                error "bank write queue overflow";
              end;
              queue[op.bank].valid := true;
              queue[op.bank].way := op.way;
              queue[op.bank].line := op.line;
              queue[op.bank].mask := op.mask;
              queue[op.bank].word := op.word;
            else
              if !park[op.bank].valid | park[op.bank].line != op.line then
                error "drain lost its parked read";
              end;
              park[op.bank].armed := true;
            end;
            undefine combine;
            combine.valid := false;
          else
            combine.issued := false;
            if !FillFor(op.line) & !InWriteback(op.line) then
              if op.hit & op.hit_state = Shared then
                StartFill(op.line, Upgrade);
              else
                StartFill(op.line, GetM);
              end;
            end;
          end;

      endswitch;
    end;
  end;

  -- load at stage 2, on the state after this edge

  if load_won then
    done := false;
    for w : Way do
      if state[w] != Invalid & load_tag[w] = load_line then
        done := true;
        for y : Byte do
          if !Pending(load_line, load_bank, y)
             & !cache_data[w][load_bank][y] then
            error "load at stage 2 reads a byte older than the last drained store";
          end;
        end;
      end;
    end;
    if !done & !FillFor(load_line) & !InWriteback(load_line) then
      StartFill(load_line, GetS);
    end;
  end;

  -- The drain needs nothing but P0 once its line is installed, so in this
  -- model a hold that runs out is a starved drain.
  if hold_open then
    if hold_count <= 1 then
      if CHECK_HOLD then
        error "hold expired before its write performed";
      end;
      hold_open := false;
      undefine hold_line;
      undefine hold_count;
    else
      hold_count := hold_count - 1;
    end;
  end;

  -- advance

  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := stage[1];
  stage[1] := issue;
end;


-- clock, with or without a load reaching its bank in stage 1. The victim
-- is any open way, or any way while none is open.

ruleset victim : Way; other_snoop : boolean do
  rule "clock"
    (SNOOP_STORM | !other_snoop)
    & (WayOpen(victim) | !exists w : Way do WayOpen(w) end)
  ==>
  var l : Line;
  begin
    for m : Line do
      l := m;
    end;
    Clock(false, l, 0, victim, other_snoop);
  end;

  ruleset l : Line; b : Bank do
    rule "clock with load"
      (SNOOP_STORM | !other_snoop)
      & (WayOpen(victim) | !exists w : Way do WayOpen(w) end)
    ==>
    begin
      Clock(true, l, b, victim, other_snoop);
    end;
  end;
end;


-- the rest of the node and the L2

ruleset l : Line; b : Bank; mask0 : boolean; mask1 : boolean do
  rule "store commits"
    !combine.valid & (mask0 | mask1)
  ==>
  begin
    combine.valid := true;
    combine.issued := false;
    combine.line := l;
    combine.bank := b;
    combine.mask[0] := mask0;
    combine.mask[1] := mask1;
  end;
end;

ruleset l : Line; kind : SnoopKind do
  rule "L2 snoops"
    !snoop_open & !FillHasData(l)
    & ((kind = SnpShared & listed[l] = HolderOwner)
       | (kind = SnpUnique & listed[l] != HolderNone))
  ==>
  begin
    snoop_in.valid := true;
    snoop_in.line := l;
    snoop_in.kind := kind;
    snoop_open := true;
    snoop_line := l;
  end;
end;

ruleset f : Fill; exclusive : boolean do
  rule "L2 answers a fill"
    fill[f].state = FillWait
    & !(snoop_open & snoop_line = fill[f].line)
    & (fill[f].request = GetS | !exclusive)
  ==>
  var l : Line;
  begin
    l := fill[f].line;
    if fill[f].request = Upgrade & listed[l] != HolderNone then
      fill[f].answer := AnswerUpgradeAck;
      fill[f].grant := Modified;
      listed[l] := HolderOwner;
    else
      fill[f].answer := AnswerData;
      fill[f].data := memory[l];
      CheckLine(memory[l], l);
      if fill[f].request != GetS then
        fill[f].grant := Modified;
        listed[l] := HolderOwner;
      elsif exclusive then
        fill[f].grant := Exclusive;
        listed[l] := HolderOwner;
      else
        fill[f].grant := Shared;
        listed[l] := HolderShared;
      end;
    end;
    fill[f].state := FillReady;
  end;
end;

rule "L2 takes PutM"
  writeback.busy & !(snoop_open & snoop_line = writeback.line)
==>
begin
  if listed[writeback.line] = HolderOwner then
    memory[writeback.line] := writeback.data;
    listed[writeback.line] := HolderNone;
  end;
  undefine writeback;
  writeback.busy := false;
end;


startstate "reset"
begin
  for w : Way do
    Invalidate(w);
  end;
  for s : 1..4 do
    undefine stage[s];
    stage[s].valid := false;
  end;
  for k : Bank do
    undefine queue[k];
    queue[k].valid := false;
    undefine park[k];
    park[k].valid := false;
  end;
  undefine combine;
  combine.valid := false;
  for f : Fill do
    undefine fill[f];
    fill[f].state := FillIdle;
  end;
  undefine writeback;
  writeback.busy := false;
  undefine snoop_in;
  snoop_in.valid := false;
  snoop_open := false;
  undefine snoop_line;
  hold_open := false;
  undefine hold_line;
  undefine hold_count;
  install_run := 0;
  snoop_phase := false;
  phase_snooped := false;
  drain_owed := false;
  drain_passed := 0;
  for l : Line do
    listed[l] := HolderNone;
    for k : Bank do
      for y : Byte do
        memory[l][k][y] := true;
      end;
    end;
  end;
end;


-- ownership

invariant "a line sits in one way at most"
  forall v : Way do forall w : Way do
    (v != w & state[v] != Invalid & state[w] != Invalid)
    -> pipe_tag[v] != pipe_tag[w]
  end end;

invariant "tag copies agree"
  forall w : Way do
    state[w] != Invalid -> load_tag[w] = pipe_tag[w]
  end;

invariant "queued writes and parked reads belong to an owned line"
  forall k : Bank do
    (queue[k].valid
     -> (state[queue[k].way] = Modified & pipe_tag[queue[k].way] = queue[k].line))
    & (park[k].valid
       -> ((state[park[k].way] = Modified | state[park[k].way] = Exclusive)
           & pipe_tag[park[k].way] = park[k].line))
  end;

invariant "the L2 lists every copy"
  forall w : Way do
    (state[w] != Invalid -> listed[pipe_tag[w]] != HolderNone)
    & ((state[w] = Modified | state[w] = Exclusive)
       -> listed[pipe_tag[w]] = HolderOwner)
  end;

invariant "a held line stays owned until its write performs"
  hold_open
  -> exists w : Way do
       (state[w] = Exclusive | state[w] = Modified)
       & pipe_tag[w] = hold_line
     end;

-- data

invariant "cached bytes hold the last store unless it is still queued"
  forall w : Way do forall k : Bank do forall y : Byte do
    (state[w] != Invalid & !Pending(pipe_tag[w], k, y))
    -> cache_data[w][k][y]
  end end end;

invariant "the L2 copy is current when the node holds no dirty copy"
  forall l : Line do
    ((forall w : Way do !(state[w] = Modified & pipe_tag[w] = l) end)
     & !(InWriteback(l) & !writeback.answered)
     & !(exists s : 1..4 do
           stage[s].valid & stage[s].kind = OpSnoop & stage[s].line = l
         end))
    -> forall k : Bank do forall y : Byte do memory[l][k][y] end end
  end;

-- progress

liveness "drain completes" !CHECK_PROGRESS | !combine.valid;
liveness "snoop answered" !CHECK_PROGRESS | !snoop_open;
liveness "write-back entry frees" !CHECK_PROGRESS | !writeback.busy;
ruleset f : Fill do
  liveness "fill buffer frees" !CHECK_PROGRESS | fill[f].state = FillIdle;
end;
ruleset k : Bank do
  liveness "bank write queue empties" !CHECK_PROGRESS | !queue[k].valid;
  liveness "read slot empties" !CHECK_PROGRESS | !park[k].valid;
end;
