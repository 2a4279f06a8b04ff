-- Saltpan-LSU L2 protocol: two request nodes and the L2 home, message level

const
  NODE_COUNT : 2;
  LINE_COUNT : 2;
  VALUE_COUNT : 2;

  -- lines one node can hold at once; below LINE_COUNT, installs must evict
  WAY_COUNT : 1;

  REQUEST_DEPTH : 2;
  RESPONSE_DEPTH : 2;
  SNOOP_DEPTH : 2;
  ACK_DEPTH : 3;
  MAX_DEPTH : 3;

  -- snoop-queue entries per node, and the start value of a hold counter
  SNOOP_ENTRIES : 2;
  HOLD_TICKS : 1;

  -- resets of one node allowed per run; every run also starts once with none
  RESET_BUDGET : 1;

  -- true lets only one node have a write outstanding, so holds can never
  -- wait on each other. The counters are then stopped, to check that a
  -- lone hold never needs one.
  LONE_WRITER : false;

  -- the writes are LR/SC or AMO when true, drains otherwise
  ATOMIC_WRITES : false;

  -- true makes every write wait for an older load of the other line
  DEPENDENT_WRITES : false;

  -- false leaves evictions to installs that need a way
  ANY_EVICTION : true;

  -- protocol rules; each is true here and is switched off one at a time
  -- by the rule-removal runs to show that the model needs it
  RULE_AWAIT_COMPACK : true;
  RULE_WRITEBACK_ANSWERS : true;
  RULE_STALE_PUTM : true;
  RULE_PUTM_PASSES : true;
  RULE_PUTM_AFTER_SNOOP : true;
  RULE_UPGRADE_DATA : true;
  RULE_NO_GET_IN_WRITEBACK : true;
  RULE_PIN_UPGRADE : true;
  RULE_DROPPED_COLLECTS : true;
  RULE_DROPPED_KEEPS_DATA : true;
  RULE_RESET_ANSWERS : true;
  RULE_INSTALL_HOLD : true;
  RULE_ATOMIC_HOLD : true;
  RULE_HOLD_COUNTER : true;
  RULE_HELD_NOT_VICTIM : true;
  RULE_SNOOP_PASSES : true;
  RULE_LINE_ORDER : true;
  RULE_HOLD_LIMIT : true;

type
  Node : scalarset(NODE_COUNT);
  Line : scalarset(LINE_COUNT);
  Value : scalarset(VALUE_COUNT);

  Opcode : enum {
    GetS, GetM, Upgrade, PutM,
    Data, UpgradeAck, PutAck,
    SnpShared, SnpUnique,
    CompAck, SnoopAck, SnoopAckData
  };
  Grant : enum { GrantS, GrantE, GrantM };

  Message : record
    opcode : Opcode;
    line : Line;
    grant : Grant;
    data : Value;
  end;

  Channel : record
    count : 0..MAX_DEPTH;
    slot : array [0..MAX_DEPTH-1] of Message;
  end;

  CacheState : enum { Invalid, Shared, Exclusive, Modified };
  CacheLine : record
    state : CacheState;
    data : Value;
  end;

  FillState : enum { FillIdle, FillWait, FillReady };
  FillBuffer : record
    state : FillState;
    line : Line;
    opcode : Opcode;
    answer : Opcode;
    grant : Grant;
    data : Value;
  end;

  WriteBack : record
    busy : boolean;
    line : Line;
    data : Value;
    answered : boolean;
  end;

  -- The one write a node has outstanding: a drain, or an SC or AMO. It may
  -- wait for an older load of the other line before it can perform. The
  -- window is open from the moment the write has its line in E or M (by an
  -- install it fetched, or an atomic finding the line owned) until it
  -- performs or its counter expires. While the hold is set, snoops to the
  -- line park.
  WriteKind : enum { Drain, Atomic };
  Write : record
    valid : boolean;
    kind : WriteKind;
    line : Line;
    waiting : boolean;
    after : Line;
    window : boolean;
    held : boolean;
    count : 0..HOLD_TICKS;
  end;

  SnoopQueue : record
    count : 0..SNOOP_ENTRIES;
    slot : array [0..SNOOP_ENTRIES-1] of Message;
  end;

  Holder : enum { HolderNone, HolderShared, HolderOwner };
  Phase : enum { Snooping, AwaitCompAck };
  Transaction : record
    active : boolean;
    requester : Node;
    opcode : Opcode;
    phase : Phase;
    awaiting : array [Node] of boolean;
    snoop : Opcode;
    kept_copy : boolean;
    dropped : boolean;
  end;

var
  request : array [Node] of Channel;
  response : array [Node] of Channel;
  snoop : array [Node] of Channel;
  ack : array [Node] of Channel;

  cache : array [Node] of array [Line] of CacheLine;
  fill : array [Node] of FillBuffer;
  writeback : array [Node] of WriteBack;
  write : array [Node] of Write;
  snoop_queue : array [Node] of SnoopQueue;

  directory : array [Line] of array [Node] of Holder;
  transaction : array [Line] of Transaction;
  memory : array [Line] of Value;

  -- last value stored to each line, for the data check
  latest : array [Line] of Value;
  resets_left : 0..RESET_BUDGET;


-- channel helpers

procedure Push(var channel : Channel; depth : 1..MAX_DEPTH; message : Message);
begin
  if channel.count >= depth then
    error "channel overflow";
  end;
  channel.slot[channel.count] := message;
  channel.count := channel.count + 1;
end;

procedure Pop(var channel : Channel);
begin
  for i : 0..MAX_DEPTH-2 do
    if i + 1 < channel.count then
      channel.slot[i] := channel.slot[i + 1];
    end;
  end;
  channel.count := channel.count - 1;
  undefine channel.slot[channel.count];
end;

procedure Discard(var channel : Channel);
begin
  channel.count := 0;
  undefine channel.slot;
end;

procedure Send(var channel : Channel; depth : 1..MAX_DEPTH; opcode : Opcode; line : Line);
var message : Message;
begin
  undefine message;
  message.opcode := opcode;
  message.line := line;
  Push(channel, depth, message);
end;

procedure SendData(var channel : Channel; depth : 1..MAX_DEPTH; opcode : Opcode; line : Line; data : Value);
var message : Message;
begin
  undefine message;
  message.opcode := opcode;
  message.line := line;
  message.data := data;
  Push(channel, depth, message);
end;

procedure SendFill(n : Node; line : Line; grant : Grant);
var message : Message;
begin
  undefine message;
  message.opcode := Data;
  message.line := line;
  message.grant := grant;
  message.data := memory[line];
  Push(response[n], RESPONSE_DEPTH, message);
end;


-- node side

function HeldLines(n : Node) : 0..LINE_COUNT;
var count : 0..LINE_COUNT;
begin
  count := 0;
  for l : Line do
    if cache[n][l].state != Invalid then
      count := count + 1;
    end;
  end;
  return count;
end;

function WritebackHolds(n : Node; l : Line) : boolean;
begin
  return writeback[n].busy & writeback[n].line = l;
end;

function UpgradePinned(n : Node; l : Line) : boolean;
begin
  return RULE_PIN_UPGRADE
       & fill[n].state != FillIdle
       & fill[n].opcode = Upgrade
       & fill[n].line = l;
end;

function Held(n : Node; l : Line) : boolean;
begin
  return write[n].valid & write[n].held & write[n].line = l;
end;

function Owned(n : Node; l : Line) : boolean;
begin
  return cache[n][l].state = Exclusive | cache[n][l].state = Modified;
end;

-- A node keeps at most SNOOP_ENTRIES - 1 holds open, so a snoop to a line
-- without a hold always finds an entry. With one write per node this
-- allows a hold at two entries and none at one.
function HoldAllowed(n : Node) : boolean;
begin
  return !RULE_HOLD_LIMIT | SNOOP_ENTRIES > 1;
end;

-- A node that may not hold gives the write no window either.
procedure OpenWindow(n : Node);
begin
  if HoldAllowed(n) then
    write[n].window := true;
    write[n].count := HOLD_TICKS;
    if write[n].kind = Atomic then
      write[n].held := RULE_ATOMIC_HOLD;
    else
      write[n].held := RULE_INSTALL_HOLD;
    end;
  end;
end;

procedure CloseWindow(n : Node);
begin
  write[n].window := false;
  write[n].held := false;
  undefine write[n].count;
end;

procedure Invalidate(n : Node; l : Line);
begin
  cache[n][l].state := Invalid;
  undefine cache[n][l].data;
end;

-- Clean lines leave silently. A dirty line moves to the write-back
-- buffer and leaves as PutM.
procedure Evict(n : Node; l : Line);
begin
  if cache[n][l].state = Modified then
    if writeback[n].busy then
      error "eviction into a busy write-back buffer";
    end;
    writeback[n].busy := true;
    writeback[n].line := l;
    writeback[n].data := cache[n][l].data;
    writeback[n].answered := false;
    SendData(request[n], REQUEST_DEPTH, PutM, l, cache[n][l].data);
  end;
  Invalidate(n, l);
end;

function CanEvict(n : Node; l : Line) : boolean;
begin
  return cache[n][l].state != Invalid
       & !UpgradePinned(n, l)
       & !(RULE_HELD_NOT_VICTIM & Held(n, l))
       & (cache[n][l].state != Modified | !writeback[n].busy);
end;

procedure StartFill(n : Node; l : Line; opcode : Opcode);
begin
  fill[n].state := FillWait;
  fill[n].line := l;
  fill[n].opcode := opcode;
  Send(request[n], REQUEST_DEPTH, opcode, l);
end;

procedure FinishFill(n : Node);
var l : Line;
begin
  l := fill[n].line;
  if fill[n].answer = UpgradeAck then
    if cache[n][l].state != Shared then
      error "UpgradeAck without a shared copy to upgrade";
    end;
    cache[n][l].state := Modified;
  else
    switch fill[n].grant
      case GrantS: cache[n][l].state := Shared;
      case GrantE: cache[n][l].state := Exclusive;
      case GrantM: cache[n][l].state := Modified;
    endswitch;
    cache[n][l].data := fill[n].data;
  end;

  -- A write's own ownership fill opens its window.
  if fill[n].opcode != GetS & write[n].valid & write[n].line = l
     & !write[n].window then
    OpenWindow(n);
  end;

  Send(ack[n], ACK_DEPTH, CompAck, l);
  undefine fill[n];
  fill[n].state := FillIdle;
end;

function OtherWriter(n : Node) : boolean;
begin
  return exists m : Node do m != n & write[m].valid end;
end;

ruleset n : Node; l : Line do

  rule "load miss"
    cache[n][l].state = Invalid
    & fill[n].state = FillIdle
    & (!RULE_NO_GET_IN_WRITEBACK | !WritebackHolds(n, l))
  ==>
  begin
    StartFill(n, l, GetS);
  end;

  -- A write with an older load of the other line cannot perform before
  -- that load does.
  ruleset kind : WriteKind; after : Line; dependent : boolean do
    rule "write issues"
      !write[n].valid
      & (kind = Atomic) = ATOMIC_WRITES
      & dependent = DEPENDENT_WRITES
      & (dependent | after = l)
      & !(dependent & after = l)
      & !(LONE_WRITER & OtherWriter(n))
    ==>
    begin
      write[n].valid := true;
      write[n].kind := kind;
      write[n].line := l;
      write[n].waiting := dependent;
      if dependent then
        write[n].after := after;
      end;
      CloseWindow(n);

      -- An LR, SC or AMO that finds its line owned opens its window here.
      if kind = Atomic & Owned(n, l) then
        OpenWindow(n);
      end;
    end;
  end;

  rule "ownership miss"
    write[n].valid & write[n].line = l
    & !Owned(n, l)
    & fill[n].state = FillIdle
    & (!RULE_NO_GET_IN_WRITEBACK | !WritebackHolds(n, l))
  ==>
  begin
    if cache[n][l].state = Shared then
      StartFill(n, l, Upgrade);
    else
      StartFill(n, l, GetM);
    end;
  end;

  rule "older load performs"
    write[n].valid & write[n].waiting & write[n].after = l
    & cache[n][l].state != Invalid
  ==>
  begin
    write[n].waiting := false;
    undefine write[n].after;
  end;

  -- Writing the value the line already has could hide nothing, so the
  -- write always changes it.
  ruleset v : Value do
    rule "write performs"
      write[n].valid & write[n].line = l & !write[n].waiting
      & Owned(n, l) & v != latest[l]
    ==>
    begin
      cache[n][l].state := Modified;
      cache[n][l].data := v;
      latest[l] := v;
      undefine write[n];
      write[n].valid := false;
    end;
  end;

  rule "evict"
    ANY_EVICTION & CanEvict(n, l)
  ==>
  begin
    Evict(n, l);
  end;

  -- The victim is any other held line. An install that needs a way while
  -- its only victim is dirty and the write-back buffer is busy waits.
  rule "install"
    fill[n].state = FillReady
    & fill[n].line = l
    & (fill[n].answer = UpgradeAck
       | cache[n][l].state != Invalid
       | HeldLines(n) < WAY_COUNT)
  ==>
  begin
    FinishFill(n);
  end;

  ruleset victim : Line do
    rule "install with eviction"
      fill[n].state = FillReady
      & fill[n].line = l
      & fill[n].answer = Data
      & cache[n][l].state = Invalid
      & HeldLines(n) >= WAY_COUNT
      & victim != l
      & CanEvict(n, victim)
    ==>
    begin
      Evict(n, victim);
      FinishFill(n);
    end;
  end;

end;

ruleset n : Node do

  -- The RTL counter counts cycles. Here it may run down at any step, which
  -- covers every expiry time.
  rule "hold counter"
    write[n].valid & write[n].window & RULE_HOLD_COUNTER & !LONE_WRITER
  ==>
  begin
    if write[n].count > 1 then
      write[n].count := write[n].count - 1;
    else
      CloseWindow(n);
    end;
  end;

  rule "take response"
    response[n].count > 0
  ==>
  var message : Message;
  begin
    message := response[n].slot[0];
    Pop(response[n]);

    switch message.opcode
      case Data:
        if fill[n].state != FillWait | fill[n].line != message.line then
          error "Data without a waiting fill buffer";
        end;
        if fill[n].opcode = GetS & message.grant = GrantM then
          error "GetS granted M";
        end;
        if fill[n].opcode != GetS & message.grant != GrantM then
          error "ownership request granted S or E";
        end;
        fill[n].state := FillReady;
        fill[n].answer := Data;
        fill[n].grant := message.grant;
        fill[n].data := message.data;

      case UpgradeAck:
        if fill[n].state != FillWait | fill[n].line != message.line
           | fill[n].opcode != Upgrade then
          error "UpgradeAck without a waiting Upgrade";
        end;
        fill[n].state := FillReady;
        fill[n].answer := UpgradeAck;
        fill[n].grant := GrantM;

      case PutAck:
        if !WritebackHolds(n, message.line) then
          error "PutAck without a write-back entry";
        end;
        if exists i : 0..SNOOP_ENTRIES-1 do
             i < snoop_queue[n].count & snoop_queue[n].slot[i].line = message.line
           end then
          error "PutAck while a snoop of its line is unanswered";
        end;
        undefine writeback[n];
        writeback[n].busy := false;

    else
      error "unexpected opcode on the response channel";
    endswitch;
  end;

  -- The snoop channel feeds the snoop queue while it has a free entry.
  rule "take snoop"
    snoop[n].count > 0
    & snoop_queue[n].count < SNOOP_ENTRIES
  ==>
  begin
    if snoop[n].slot[0].opcode != SnpShared
       & snoop[n].slot[0].opcode != SnpUnique then
      error "unexpected opcode on the snoop channel";
    end;
    snoop_queue[n].slot[snoop_queue[n].count] := snoop[n].slot[0];
    snoop_queue[n].count := snoop_queue[n].count + 1;
    Pop(snoop[n]);
  end;

  -- Any entry whose line has no hold may be answered, unless an older
  -- entry has the same line. Answers to different lines therefore leave
  -- out of arrival order.
  ruleset i : 0..SNOOP_ENTRIES-1 do
    rule "answer snoop"
      i < snoop_queue[n].count
      & !Held(n, snoop_queue[n].slot[i].line)
      & (RULE_SNOOP_PASSES | i = 0)
      & (!RULE_LINE_ORDER
         | !exists j : 0..SNOOP_ENTRIES-1 do
              j < i & snoop_queue[n].slot[j].line = snoop_queue[n].slot[i].line
            end)
    ==>
    var message : Message;
        l : Line;
    begin
      message := snoop_queue[n].slot[i];
      l := message.line;
      for j : 0..SNOOP_ENTRIES-1 do
        if j >= i & j + 1 < snoop_queue[n].count then
          snoop_queue[n].slot[j] := snoop_queue[n].slot[j + 1];
        end;
      end;
      snoop_queue[n].count := snoop_queue[n].count - 1;
      undefine snoop_queue[n].slot[snoop_queue[n].count];

      if fill[n].state = FillReady & fill[n].line = l
         & fill[n].answer = Data then
        error "snoop met a fill that is waiting to install";
      end;

      if cache[n][l].state != Invalid then
        if cache[n][l].state = Modified then
          SendData(ack[n], ACK_DEPTH, SnoopAckData, l, cache[n][l].data);
        else
          Send(ack[n], ACK_DEPTH, SnoopAck, l);
        end;
        if message.opcode = SnpShared then
          cache[n][l].state := Shared;
        else
          Invalidate(n, l);
        end;

      elsif WritebackHolds(n, l) & !writeback[n].answered
            & RULE_WRITEBACK_ANSWERS then
        SendData(ack[n], ACK_DEPTH, SnoopAckData, l, writeback[n].data);
        writeback[n].answered := true;

      else
        Send(ack[n], ACK_DEPTH, SnoopAck, l);
      end;
    end;
  end;

end;

-- home side

procedure Respond(l : Line);
var r : Node;
    others : boolean;
begin
  alias t : transaction[l] do
    r := t.requester;

    if t.dropped then
      undefine t;
      t.active := false;
    else
      switch t.opcode
        case GetS:
          others := exists m : Node do m != r & directory[l][m] != HolderNone end;
          if others then
            directory[l][r] := HolderShared;
            SendFill(r, l, GrantS);
          else
            directory[l][r] := HolderOwner;
            SendFill(r, l, GrantE);
          end;
        case GetM:
          directory[l][r] := HolderOwner;
          SendFill(r, l, GrantM);
        case Upgrade:
          directory[l][r] := HolderOwner;
          if t.kept_copy | !RULE_UPGRADE_DATA then
            Send(response[r], RESPONSE_DEPTH, UpgradeAck, l);
          else
            SendFill(r, l, GrantM);
          end;
      endswitch;

      if RULE_AWAIT_COMPACK then
        t.phase := AwaitCompAck;
        undefine t.awaiting;
        undefine t.snoop;
      else
        undefine t;
        t.active := false;
      end;
    end;
  end;
end;

-- A snoop goes straight into a free queue entry when none waits ahead of
-- it in the channel. The node accepts snoops whenever it has an entry, so
-- this only leaves out steps that commute with every other.
procedure SendSnoop(m : Node; opcode : Opcode; l : Line);
var message : Message;
begin
  undefine message;
  message.opcode := opcode;
  message.line := l;
  if snoop[m].count = 0 & snoop_queue[m].count < SNOOP_ENTRIES then
    snoop_queue[m].slot[snoop_queue[m].count] := message;
    snoop_queue[m].count := snoop_queue[m].count + 1;
  else
    Push(snoop[m], SNOOP_DEPTH, message);
  end;
end;

function Awaiting(l : Line) : boolean;
begin
  return exists m : Node do transaction[l].awaiting[m] end;
end;

procedure Open(r : Node; opcode : Opcode; l : Line);
var snooped : boolean;
begin
  alias t : transaction[l] do
    t.active := true;
    t.requester := r;
    t.opcode := opcode;
    t.phase := Snooping;
    t.dropped := false;
    t.kept_copy := directory[l][r] = HolderShared
                   | directory[l][r] = HolderOwner;
    if opcode != Upgrade then
      undefine t.kept_copy;
    end;

    -- A requester listed as holder dropped its clean copy silently.
    if opcode != Upgrade then
      directory[l][r] := HolderNone;
    end;

    snooped := false;
    for m : Node do
      t.awaiting[m] := false;
      if m != r then
        if opcode = GetS & directory[l][m] = HolderOwner then
          SendSnoop(m, SnpShared, l);
          t.awaiting[m] := true;
          snooped := true;
        elsif opcode != GetS & directory[l][m] != HolderNone then
          SendSnoop(m, SnpUnique, l);
          t.awaiting[m] := true;
          snooped := true;
        end;
      end;
    end;

    if snooped then
      if opcode = GetS then
        t.snoop := SnpShared;
      else
        t.snoop := SnpUnique;
      end;
    else
      undefine t.snoop;
      Respond(l);
    end;
  end;
end;

-- A snoop answer from m: data goes to memory, then the directory drops or
-- downgrades m whether or not m still had the line.
procedure SnoopAnswered(l : Line; m : Node);
begin
  alias t : transaction[l] do
    t.awaiting[m] := false;
    if t.snoop = SnpShared then
      directory[l][m] := HolderShared;
    else
      directory[l][m] := HolderNone;
    end;
    if !Awaiting(l) then
      Respond(l);
    end;
  end;
end;

ruleset n : Node do

  -- A PutM does not wait for the transaction on its line, only for the
  -- answer to a snoop of that line to its sender.
  rule "home takes request"
    request[n].count > 0
    & (!transaction[request[n].slot[0].line].active
       | (RULE_PUTM_PASSES & request[n].slot[0].opcode = PutM
          & !(RULE_PUTM_AFTER_SNOOP
              & transaction[request[n].slot[0].line].phase = Snooping
              & transaction[request[n].slot[0].line].awaiting[n])))
  ==>
  var message : Message;
      l : Line;
  begin
    message := request[n].slot[0];
    l := message.line;
    Pop(request[n]);

    switch message.opcode
      -- The sender keeps no copy of a line it writes back, so it is listed
      -- as none whether or not its PutM is stale.
      case PutM:
        if directory[l][n] = HolderOwner then
          memory[l] := message.data;
        elsif !RULE_STALE_PUTM then
          memory[l] := message.data;
        end;
        directory[l][n] := HolderNone;
        Send(response[n], RESPONSE_DEPTH, PutAck, l);
      case GetS, GetM, Upgrade:
        Open(n, message.opcode, l);
    else
      error "unexpected opcode on the request channel";
    endswitch;
  end;

  rule "home takes acknowledge"
    ack[n].count > 0
  ==>
  var message : Message;
      l : Line;
  begin
    message := ack[n].slot[0];
    l := message.line;
    Pop(ack[n]);

    alias t : transaction[l] do
      switch message.opcode
        case CompAck:
          -- Without the CompAck wait the home has already closed the line.
          if RULE_AWAIT_COMPACK then
            if !t.active | t.phase != AwaitCompAck | t.requester != n then
              error "CompAck without a transaction waiting for it";
            end;
            undefine t;
            t.active := false;
          end;
        case SnoopAck, SnoopAckData:
          if !t.active | t.phase != Snooping | !t.awaiting[n] then
            error "snoop answer without a snoop";
          end;
          if message.opcode = SnoopAckData
             & (RULE_DROPPED_KEEPS_DATA | !t.dropped) then
            memory[l] := message.data;
          end;
          SnoopAnswered(l, n);
      else
        error "unexpected opcode on the acknowledge channel";
      endswitch;
    end;
  end;

end;


-- reset of one node

function DirtyAt(n : Node; l : Line) : boolean;
begin
  return cache[n][l].state = Modified
       | (WritebackHolds(n, l) & !writeback[n].answered
          & directory[l][n] = HolderOwner)
       | exists i : 0..MAX_DEPTH-1 do
           i < ack[n].count
           & ack[n].slot[i].opcode = SnoopAckData
           & ack[n].slot[i].line = l
         end;
end;

ruleset n : Node do
  rule "reset one node"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;

    -- The node loses its dirty data, so a later read may only see what the
    -- home holds.
    for l : Line do
      if DirtyAt(n, l) then
        latest[l] := memory[l];
      end;
    end;

    Discard(request[n]);
    Discard(response[n]);
    Discard(snoop[n]);
    Discard(ack[n]);
    snoop_queue[n].count := 0;
    undefine snoop_queue[n].slot;
    for l : Line do
      Invalidate(n, l);
    end;
    undefine fill[n];
    fill[n].state := FillIdle;
    undefine writeback[n];
    writeback[n].busy := false;
    undefine write[n];
    write[n].valid := false;

    for l : Line do
      directory[l][n] := HolderNone;
      alias t : transaction[l] do
        if t.active then
          if t.requester = n then
            if t.phase = AwaitCompAck | !RULE_DROPPED_COLLECTS then
              undefine t;
              t.active := false;
            else
              t.dropped := true;
            end;
          elsif t.phase = Snooping & t.awaiting[n] & RULE_RESET_ANSWERS then
            t.awaiting[n] := false;
            if !Awaiting(l) then
              Respond(l);
            end;
          end;
        end;
      end;
    end;
  end;
end;


-- start

ruleset budget : 0..RESET_BUDGET do
  startstate "start"
  begin
    for n : Node do
      Discard(request[n]);
      Discard(response[n]);
      Discard(snoop[n]);
      Discard(ack[n]);
      for l : Line do
        Invalidate(n, l);
      end;
      undefine fill[n];
      fill[n].state := FillIdle;
      undefine writeback[n];
      writeback[n].busy := false;
      undefine write[n];
      write[n].valid := false;
      snoop_queue[n].count := 0;
      undefine snoop_queue[n].slot;
    end;

    for l : Line do
      for m : Node do
        directory[l][m] := HolderNone;
      end;
      undefine transaction[l];
      transaction[l].active := false;
      for v : Value do
        memory[l] := v;
        latest[l] := v;
      end;
    end;

    resets_left := budget;
  end;
end;


-- ownership

invariant "one owner"
  forall l : Line do forall n : Node do forall m : Node do
    (n != m & (cache[n][l].state = Modified | cache[n][l].state = Exclusive))
    -> cache[m][l].state = Invalid
  end end end;

invariant "the directory lists every copy"
  forall l : Line do forall n : Node do
    (cache[n][l].state != Invalid -> directory[l][n] != HolderNone)
    & ((cache[n][l].state = Modified | cache[n][l].state = Exclusive)
       -> directory[l][n] = HolderOwner)
  end end;

-- data

invariant "readable copies hold the last store"
  forall l : Line do forall n : Node do
    cache[n][l].state != Invalid -> cache[n][l].data = latest[l]
  end end;

invariant "fills carry the last store"
  forall n : Node do
    (fill[n].state = FillReady & fill[n].answer = Data)
    -> fill[n].data = latest[fill[n].line]
  end;

invariant "clean home copy when nobody owns the line"
  forall l : Line do
    (!transaction[l].active
     & forall n : Node do !DirtyAt(n, l) end)
    -> memory[l] = latest[l]
  end;

-- A write that has its line in E or M keeps it until it performs or its
-- counter expires. This is the safety form of the progress bound: every
-- ownership a write fetches gives it one window.
invariant "a write keeps its line through its window"
  forall n : Node do
    (write[n].valid & write[n].window) -> Owned(n, write[n].line)
  end;

-- order

invariant "a line in a fill is not held by another node in M or E"
  forall n : Node do forall m : Node do
    (n != m & fill[n].state = FillReady)
    -> (cache[m][fill[n].line].state != Modified
        & cache[m][fill[n].line].state != Exclusive)
  end end;

-- progress

ruleset n : Node do
  liveness "fill buffer frees" fill[n].state = FillIdle;
  liveness "write-back entry frees" !writeback[n].busy;
  liveness "request channel drains" request[n].count = 0;
  liveness "response channel drains" response[n].count = 0;
  liveness "snoop channel drains" snoop[n].count = 0;
  liveness "snoop queue drains" snoop_queue[n].count = 0;
  liveness "write performs or its window ends"
    !write[n].valid | !write[n].window;
  liveness "write performs" !write[n].valid;
  liveness "acknowledge channel drains" ack[n].count = 0;
end;

ruleset l : Line do
  liveness "home transaction ends" !transaction[l].active;
end;
