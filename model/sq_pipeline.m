-- SQ context pipeline

const
  QUEUE_COUNT : 1;
  MIN_SIZE : 2;
  MAX_SIZE : 3;
  PAGE_ENTRIES : 2;    -- entries per host page
  BYPASS_STAGES : 3;   -- stages from S3 on that feed S2
  FULL_QUEUES : 1;     -- queues driven by every client

type
  Queue : 0..QUEUE_COUNT-1;
  Index : 0..MAX_SIZE-1;
  Size : MIN_SIZE..MAX_SIZE;
  Count : 0..MAX_SIZE-1;
  Limit : 1..MAX_SIZE-1;

  OpKind : enum {OpNone, OpCreate, OpDelete, OpTailCommit, OpHeadRead, OpClaim, OpRetire};

  Op : record
    kind : OpKind;
    queue : Queue;
    size : Size;
    value : Index;
    count : Count;
    fail : boolean;
  end;

  RamData : record
    size : Size;
    tail : Index;
    fetch : Index;
    head : Index;
  end;

  Context : record
    data : RamData;
    valid : boolean;
    failed : boolean;
    deleting : boolean;
  end;

  Result : record
    accepted : boolean;
    start : Index;
    count : Count;
  end;

  ReadStage : record
    op : Op;
    data : RamData;
  end;

  WriteStage : record
    op : Op;
    context : Context;
    result : Result;
  end;

  HistoryStage : record
    live : boolean;
    queue : Queue;
    context : Context;
  end;

  SlotState : enum {SlotEmpty, SlotPosted, SlotClaimed};

var
  ram : array[Queue] of RamData;
  valid_flop : array[Queue] of boolean;
  failed_flop : array[Queue] of boolean;
  deleting_flop : array[Queue] of boolean;
  ready_flop : array[Queue] of boolean;

  s1 : ReadStage;
  s2 : ReadStage;
  s3 : WriteStage;
  s4 : HistoryStage;
  s5 : HistoryStage;

  shadow : array[Queue] of Context;
  slot : array[Queue] of array[Index] of SlotState;
  claims : array[Queue] of array[0..MAX_SIZE-2] of Count;
  claim_count : array[Queue] of 0..MAX_SIZE-1;

-- ring helpers
function distance(origin : Index; target : Index; size : Size) : Count;
begin
  return (target + size - origin) % size;
end;

function advance(index : Index; step : Count; size : Size) : Index;
begin
  return (index + step) % size;
end;

function ready_of(context : Context) : boolean;
begin
  return context.valid & !context.failed & !context.deleting
         & context.data.fetch != context.data.tail;
end;

function same_context(a : Context; b : Context) : boolean;
begin
  if a.valid != b.valid | a.failed != b.failed | a.deleting != b.deleting then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  return a.data.size = b.data.size & a.data.tail = b.data.tail
         & a.data.fetch = b.data.fetch & a.data.head = b.data.head;
end;

-- sequential behaviour of one op
procedure apply(var context : Context; var result : Result; op : Op);
var used : Count;
    added : Count;
    count : Count;
    size : Size;
begin
  result.accepted := false;
  result.start := 0;
  result.count := 0;

  switch op.kind
  case OpCreate:
    context.data.size := op.size;
    context.data.tail := 0;
    context.data.fetch := 0;
    context.data.head := 0;
    context.valid := true;
    context.failed := false;
    context.deleting := false;
    result.accepted := true;

  case OpDelete:
    if context.valid then
      if context.data.fetch = context.data.head then
        undefine context.data;
        context.valid := false;
        context.failed := false;
        context.deleting := false;
      else
        context.deleting := true;
      end;
      result.accepted := true;
    end;

  case OpTailCommit:
    if context.valid & !context.deleting & op.value < context.data.size then
      size := context.data.size;
      used := distance(context.data.head, context.data.tail, size);
      added := distance(context.data.tail, op.value, size);
      if added <= size - 1 - used then
        context.data.tail := op.value;
        result.accepted := true;
      end;
    end;

  case OpHeadRead:
    if context.valid then
      result.start := context.data.head;
      result.accepted := true;
    end;

  case OpClaim:
    if context.valid & !context.failed & !context.deleting then
      size := context.data.size;
      count := distance(context.data.fetch, context.data.tail, size);
      if op.count < count then
        count := op.count;
      end;
      if size - context.data.fetch < count then
        count := size - context.data.fetch;
      end;
      if PAGE_ENTRIES - context.data.fetch % PAGE_ENTRIES < count then
        count := PAGE_ENTRIES - context.data.fetch % PAGE_ENTRIES;
      end;
      result.start := context.data.fetch;
      result.count := count;
      result.accepted := true;
      context.data.fetch := advance(context.data.fetch, count, size);
    end;

  case OpRetire:
    if context.valid then
      context.data.head := advance(context.data.head, op.count, context.data.size);
      if op.fail then
        context.failed := true;
      end;
      if context.deleting & context.data.head = context.data.fetch then
        undefine context.data;
        context.valid := false;
        context.failed := false;
        context.deleting := false;
      end;
      result.accepted := true;
    end;
  end;
end;

-- track every entry
procedure track(queue : Queue; op : Op; before : Context; after : Context; result : Result);
var index : Index;
begin
  switch op.kind
  case OpCreate:
    for i : Index do
      if slot[queue][i] != SlotEmpty then
        error "queue created over live entries";
      end;
    end;

  case OpTailCommit:
    cover "tail commit rejected" before.valid & !result.accepted;
    if result.accepted then
      index := before.data.tail;
      while index != after.data.tail do
        if slot[queue][index] != SlotEmpty then
          error "tail commit posted over a live entry";
        end;
        slot[queue][index] := SlotPosted;
        index := advance(index, 1, after.data.size);
      end;
    end;

  case OpClaim:
    cover "claim of zero entries" result.count = 0;
    cover "claim cut at a page boundary"
      MAX_SIZE <= PAGE_ENTRIES
      | (result.count > 0 & result.count < op.count
         & (result.start + result.count) % PAGE_ENTRIES = 0
         & result.start + result.count < after.data.size);
    for e : Count do
      if e < result.count then
        index := advance(result.start, e, after.data.size);
        if slot[queue][index] != SlotPosted then
          error "entry claimed twice or before it was posted";
        end;
        slot[queue][index] := SlotClaimed;
      end;
    end;
    if result.count > 0 then
      claims[queue][claim_count[queue]] := result.count;
      claim_count[queue] := claim_count[queue] + 1;
    end;

  case OpRetire:
    if !result.accepted then
      error "retire of a queue that is not valid";
    end;
    cover "retire marks the queue failed" op.fail;
    cover "last retire completes a delete" before.deleting & !after.valid;
    index := before.data.head;
    for e : Count do
      if e < op.count then
        if slot[queue][index] != SlotClaimed then
          error "consumed head passed the fetch pointer";
        end;
        slot[queue][index] := SlotEmpty;
        index := advance(index, 1, before.data.size);
      end;
    end;
  end;

  -- drop posted entries of a deleted queue
  if before.valid & !after.valid then
    for i : Index do
      if slot[queue][i] = SlotClaimed then
        error "queue deleted with an entry still claimed";
      end;
      slot[queue][i] := SlotEmpty;
    end;
  end;
end;

procedure cycle(op : Op);
var read : RamData;
    context : Context;
    result : Result;
    expected : Context;
    expected_result : Result;
    computed : WriteStage;
begin
  -- read the context RAM at S0, before this cycle's write
  undefine read;
  if op.kind != OpNone & op.kind != OpCreate then
    read := ram[op.queue];
  end;

  -- compute at S2 on the youngest matching context
  undefine computed;
  computed.op := s2.op;
  if s2.op.kind != OpNone then
    cover "bypass passes over an op of another queue"
      QUEUE_COUNT = 1 | (s3.op.kind != OpNone & s3.op.queue != s2.op.queue
                         & s4.live & s4.queue = s2.op.queue);
    if s3.op.kind != OpNone & s3.op.queue = s2.op.queue then
      cover "bypass from S3" true;
      context := s3.context;
    elsif BYPASS_STAGES >= 2 & s4.live & s4.queue = s2.op.queue then
      cover "bypass from S4" true;
      context := s4.context;
    elsif BYPASS_STAGES >= 3 & s5.live & s5.queue = s2.op.queue then
      cover "bypass from S5" true;
      context := s5.context;
    else
      context.data := s2.data;
      context.valid := valid_flop[s2.op.queue];
      context.failed := failed_flop[s2.op.queue];
      context.deleting := deleting_flop[s2.op.queue];
    end;
    apply(context, result, s2.op);
    computed.context := context;
    computed.result := result;
  end;

  -- write back at S3, update flops and check against the shadow
  if s3.op.kind != OpNone then
    alias target : s3.op.queue do
      expected := shadow[target];
      apply(expected, expected_result, s3.op);
      if !same_context(s3.context, expected) | s3.result != expected_result then
        error "op did not see the result of the op before it";
      end;
      track(target, s3.op, shadow[target], expected, expected_result);
      shadow[target] := expected;

      ram[target] := s3.context.data;
      valid_flop[target] := s3.context.valid;
      failed_flop[target] := s3.context.failed;
      deleting_flop[target] := s3.context.deleting;
      ready_flop[target] := ready_of(s3.context);
    end;
  end;

  -- advance every stage
  s5 := s4;
  undefine s4;
  s4.live := s3.op.kind != OpNone;
  if s4.live then
    s4.queue := s3.op.queue;
    s4.context := s3.context;
  end;
  s3 := computed;
  s2 := s1;
  s1.op := op;
  s1.data := read;
end;

-- client conditions
function stage_holds(kind : OpKind; queue : Queue) : boolean;
begin
  return (s1.op.kind = kind & s1.op.queue = queue)
       | (s2.op.kind = kind & s2.op.queue = queue)
       | (s3.op.kind = kind & s3.op.queue = queue);
end;

function controller_busy() : boolean;
begin
  return exists q : Queue do stage_holds(OpCreate, q) | stage_holds(OpDelete, q) end;
end;

function new_op(kind : OpKind; queue : Queue) : Op;
var op : Op;
begin
  undefine op;
  op.kind := kind;
  op.queue := queue;
  return op;
end;

rule "idle cycle"
  true
==>
var op : Op;
begin
  undefine op;
  op.kind := OpNone;
  cycle(op);
end;

ruleset queue : Queue do
  ruleset size : Size do
    rule "controller creates"
      queue < FULL_QUEUES & !valid_flop[queue] & !controller_busy()
    ==>
    var op : Op;
    begin
      op := new_op(OpCreate, queue);
      op.size := size;
      cycle(op);
    end;
  end;

  rule "controller deletes"
    queue < FULL_QUEUES & valid_flop[queue] & !deleting_flop[queue] & !controller_busy()
  ==>
  begin
    cycle(new_op(OpDelete, queue));
  end;

  ruleset value : Index do
    rule "doorbell drain commits tail"
      true
    ==>
    var op : Op;
    begin
      op := new_op(OpTailCommit, queue);
      op.value := value;
      cycle(op);
    end;
  end;

  rule "completion engine reads head"
    queue < FULL_QUEUES
  ==>
  begin
    cycle(new_op(OpHeadRead, queue));
  end;

  ruleset limit : Limit do
    rule "arbiter claims"
      !stage_holds(OpClaim, queue)
    ==>
    var op : Op;
    begin
      op := new_op(OpClaim, queue);
      op.count := limit;
      cycle(op);
    end;
  end;

  ruleset fail : boolean do
    rule "fetcher retires"
      claim_count[queue] > 0 & (queue < FULL_QUEUES | !fail)
    ==>
    var op : Op;
    begin
      op := new_op(OpRetire, queue);
      op.count := claims[queue][0];
      op.fail := fail;
      for k := 0 to MAX_SIZE - 2 do
        if k + 1 < claim_count[queue] then
          claims[queue][k] := claims[queue][k + 1];
        end;
      end;
      claim_count[queue] := claim_count[queue] - 1;
      undefine claims[queue][claim_count[queue]];
      cycle(op);
    end;
  end;
end;

startstate
begin
  undefine ram;
  for q : Queue do
    valid_flop[q] := false;
    failed_flop[q] := false;
    deleting_flop[q] := false;
    ready_flop[q] := false;
    undefine shadow[q];
    shadow[q].valid := false;
    shadow[q].failed := false;
    shadow[q].deleting := false;
    for i : Index do
      slot[q][i] := SlotEmpty;
    end;
    undefine claims[q];
    claim_count[q] := 0;

    -- Queues from FULL_QUEUES up are created at reset and get only tail
    -- commits, claims and retires, which keeps the two-queue run short.
    if q >= FULL_QUEUES then
      valid_flop[q] := true;
      shadow[q].valid := true;
      shadow[q].data.size := MIN_SIZE;
      shadow[q].data.tail := 0;
      shadow[q].data.fetch := 0;
      shadow[q].data.head := 0;
      ram[q] := shadow[q].data;
    end;
  end;
  undefine s1;
  s1.op.kind := OpNone;
  undefine s2;
  s2.op.kind := OpNone;
  undefine s3;
  s3.op.kind := OpNone;
  undefine s4;
  s4.live := false;
  undefine s5;
  s5.live := false;
end;

invariant "flops match the context"
  forall q : Queue do
    valid_flop[q] = shadow[q].valid & failed_flop[q] = shadow[q].failed
    & deleting_flop[q] = shadow[q].deleting & ready_flop[q] = ready_of(shadow[q])
  end;

invariant "head, fetch pointer and tail keep their order"
  forall q : Queue do
    shadow[q].valid ->
      forall i : Index do
        i < shadow[q].data.size ->
          (distance(shadow[q].data.head, i, shadow[q].data.size)
             < distance(shadow[q].data.head, shadow[q].data.fetch, shadow[q].data.size)
             -> slot[q][i] = SlotClaimed)
          & (distance(shadow[q].data.head, i, shadow[q].data.size)
             >= distance(shadow[q].data.head, shadow[q].data.fetch, shadow[q].data.size)
             & distance(shadow[q].data.head, i, shadow[q].data.size)
             < distance(shadow[q].data.head, shadow[q].data.tail, shadow[q].data.size)
             -> slot[q][i] = SlotPosted)
          & (distance(shadow[q].data.head, i, shadow[q].data.size)
             >= distance(shadow[q].data.head, shadow[q].data.tail, shadow[q].data.size)
             -> slot[q][i] = SlotEmpty)
      end
  end;
