-- NVMe queue protocol

const
  SQ_SIZE : 3;
  CQ_SIZE : 2;
  TAG_COUNT : 2;
  CID_COUNT : 3;
  FETCH_SLOTS : 2;
  CLAIM_LIMIT : 2;
  DISABLE_LIMIT : 1;

type
  SqIndex : 0..SQ_SIZE-1;
  CqIndex : 0..CQ_SIZE-1;
  Tag : scalarset(TAG_COUNT);
  Cid : scalarset(CID_COUNT);
  SlotIndex : 0..FETCH_SLOTS-1;
  SlotCount : 0..FETCH_SLOTS;
  EntryIndex : 0..CLAIM_LIMIT-1;
  ClaimCount : 0..CLAIM_LIMIT;
  TagCount : 0..TAG_COUNT;

  -- host side
  HostState : enum {HostOff, HostEnabling, HostOn, HostDisabling};

  HostCommand : record
    outstanding : boolean;
    dispatched : boolean;
    data_landed : boolean;
  end;

  SqEntry : record
    cid : Cid;
    session : boolean;
    fresh : boolean;
  end;

  CqEntry : record
    phase : boolean;
    cid : Cid;
    session : boolean;
    sq_head : SqIndex;
  end;

  -- front end
  SqContext : record
    valid : boolean;
    tail : SqIndex;
    fetch : SqIndex;
    head : SqIndex;
  end;

  CqContext : record
    valid : boolean;
    tail : CqIndex;
    head : CqIndex;
    phase : boolean;
    parked : boolean;
  end;

  SqDoorbell : record
    pending : boolean;
    value : SqIndex;
  end;

  CqDoorbell : record
    pending : boolean;
    value : CqIndex;
  end;

  FetchState : enum {FetchRequested, FetchReturned, FetchParsing};

  FetchEntry : record
    cid : Cid;
    session : boolean;
  end;

  FetchSlot : record
    state : FetchState;
    start : SqIndex;
    count : ClaimCount;
    parsed : ClaimCount;
    entries : array[EntryIndex] of FetchEntry;
  end;

  TagState : enum {TagFree, TagBackEnd, TagDraining, TagPosting, TagCqeWrite};

  TagEntry : record
    state : TagState;
    cid : Cid;
    session : boolean;
    stale : boolean;
    closed : boolean;
    writes : 0..1;
    sq_head : SqIndex;
  end;

  -- back end
  BackEndState : enum {BackIdle, BackQueued, BackDataOffered, BackDataAccepted};

  -- messages
  NetState : enum {NetIdle, NetRequest, NetAck};

  DataWrite : record
    state : NetState;
    cid : Cid;
    session : boolean;
  end;

  CqeWrite : record
    state : NetState;
    slot : CqIndex;
    entry : CqEntry;
  end;

-- The fields session, fresh, dispatched, data_landed and cq_released and the
-- flag quiet are checker state with no hardware behind them.
var
  host : record
    state : HostState;
    sq_tail : SqIndex;
    sq_head : SqIndex;
    sq_doorbell : SqIndex;
    cq_head : CqIndex;
    cq_phase : boolean;
    cq_doorbell : CqIndex;
    disables_left : 0..DISABLE_LIMIT;
    session : boolean;
  end;
  command : array[Cid] of HostCommand;
  sq_memory : array[SqIndex] of SqEntry;
  cq_memory : array[CqIndex] of CqEntry;
  cq_released : array[CqIndex] of boolean;
  quiet : boolean;

  enabled : boolean;
  ready : boolean;
  disabling : boolean;
  sq : SqContext;
  cq : CqContext;
  sq_doorbell : SqDoorbell;
  cq_doorbell : CqDoorbell;
  fetch : array[SlotIndex] of FetchSlot;
  fetch_count : SlotCount;
  promised : TagCount;
  tag : array[Tag] of TagEntry;
  post_queue : array[0..TAG_COUNT-1] of Tag;
  post_count : TagCount;
  interrupt_pending : boolean;

  back_end : array[Tag] of BackEndState;
  completion_request : array[Tag] of boolean;
  data_write : array[Tag] of DataWrite;
  cqe_write : array[Tag] of CqeWrite;
  msix_write : NetState;

-- ring helpers
function sq_distance(origin : SqIndex; target : SqIndex) : 0..SQ_SIZE-1;
begin
  return (target + SQ_SIZE - origin) % SQ_SIZE;
end;

function cq_distance(origin : CqIndex; target : CqIndex) : 0..CQ_SIZE-1;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function sq_next(index : SqIndex; step : 0..SQ_SIZE) : SqIndex;
begin
  return (index + step) % SQ_SIZE;
end;

function cq_next(index : CqIndex) : CqIndex;
begin
  return (index + 1) % CQ_SIZE;
end;

function free_tags() : TagCount;
var count : TagCount;
begin
  count := 0;
  for t : Tag do
    if tag[t].state = TagFree then
      count := count + 1;
    end;
  end;
  return count;
end;

function host_access_outstanding() : boolean;
begin
  for k : SlotIndex do
    if k < fetch_count & fetch[k].state = FetchRequested then
      return true;
    end;
  end;
  for t : Tag do
    if data_write[t].state != NetIdle | cqe_write[t].state != NetIdle then
      return true;
    end;
  end;
  return msix_write != NetIdle;
end;

function being_read(index : SqIndex) : boolean;
begin
  for k : SlotIndex do
    if k < fetch_count & fetch[k].state = FetchRequested
       & sq_distance(fetch[k].start, index) < fetch[k].count then
      return true;
    end;
  end;
  return false;
end;

procedure clear_tag(t : Tag);
begin
  undefine tag[t];
  tag[t].state := TagFree;
  tag[t].stale := false;
  tag[t].closed := false;
  tag[t].writes := 0;
end;

procedure pop_fetch_slot();
begin
  for k : SlotIndex do
    if k + 1 < fetch_count then
      fetch[k] := fetch[k + 1];
    end;
  end;
  fetch_count := fetch_count - 1;
  undefine fetch[fetch_count];
end;

procedure pop_post_queue();
begin
  for k := 0 to TAG_COUNT - 2 do
    if k + 1 < post_count then
      post_queue[k] := post_queue[k + 1];
    end;
  end;
  post_count := post_count - 1;
  undefine post_queue[post_count];
end;

procedure check_quiet();
begin
  if quiet then
    error "host access of the function between CSTS.RDY clear and the next enable";
  end;
end;

-- host

rule "host sets CC.EN"
  host.state = HostOff & !ready
==>
begin
  host.state := HostEnabling;
  host.sq_tail := 0;
  host.sq_head := 0;
  host.sq_doorbell := 0;
  host.cq_head := 0;
  host.cq_phase := true;
  host.cq_doorbell := 0;
  for i : CqIndex do
    undefine cq_memory[i];
    cq_memory[i].phase := false;
    cq_released[i] := true;
  end;
  host.session := !host.session;
  quiet := false;
  enabled := true;
end;

rule "host sees CSTS.RDY set"
  host.state = HostEnabling & ready
==>
begin
  host.state := HostOn;
end;

ruleset c : Cid do
  rule "host writes SQ entry"
    host.state = HostOn & !command[c].outstanding
    & sq_next(host.sq_tail, 1) != host.sq_head
  ==>
  begin
    if sq_memory[host.sq_tail].fresh then
      error "host overwrote an SQ entry that was never fetched";
    end;
    if being_read(host.sq_tail) then
      error "host overwrote an SQ entry that is still being read";
    end;

    command[c].outstanding := true;
    command[c].dispatched := false;
    command[c].data_landed := false;
    sq_memory[host.sq_tail].cid := c;
    sq_memory[host.sq_tail].session := host.session;
    sq_memory[host.sq_tail].fresh := true;
    host.sq_tail := sq_next(host.sq_tail, 1);
  end;
end;

rule "host rings SQ tail doorbell"
  host.state = HostOn & host.sq_doorbell != host.sq_tail
==>
begin
  host.sq_doorbell := host.sq_tail;
  sq_doorbell.pending := true;
  sq_doorbell.value := host.sq_tail;
end;

rule "host consumes CQE"
  host.state = HostOn & cq_memory[host.cq_head].phase = host.cq_phase
==>
var entry : CqEntry;
begin
  entry := cq_memory[host.cq_head];

  -- check the command it completes
  if !command[entry.cid].outstanding | entry.session != host.session then
    error "CQE for a command the host does not have outstanding";
  end;
  if !command[entry.cid].dispatched then
    error "CQE for a command that was never dispatched";
  end;
  if !command[entry.cid].data_landed then
    error "CQE visible before its data";
  end;
  if sq_distance(host.sq_head, entry.sq_head) > sq_distance(host.sq_head, host.sq_tail) then
    error "SQ head in CQE moved backward or past the tail";
  end;

  -- free the buffer and advance
  command[entry.cid].outstanding := false;
  command[entry.cid].dispatched := false;
  command[entry.cid].data_landed := false;
  undefine cq_memory[host.cq_head];
  cq_memory[host.cq_head].phase := entry.phase;
  host.sq_head := entry.sq_head;
  host.cq_head := cq_next(host.cq_head);
  if host.cq_head = 0 then
    host.cq_phase := !host.cq_phase;
  end;
end;

rule "host rings CQ head doorbell"
  host.state = HostOn & host.cq_doorbell != host.cq_head
==>
begin
  while host.cq_doorbell != host.cq_head do
    cq_released[host.cq_doorbell] := true;
    host.cq_doorbell := cq_next(host.cq_doorbell);
  end;
  cq_doorbell.pending := true;
  cq_doorbell.value := host.cq_head;
end;

rule "host clears CC.EN"
  host.state = HostOn & host.disables_left > 0
==>
begin
  host.state := HostDisabling;
  host.disables_left := host.disables_left - 1;
  enabled := false;

  -- start the disable
  disabling := true;
  for t : Tag do
    if tag[t].state != TagFree then
      tag[t].stale := true;
      tag[t].closed := true;
    end;
  end;
end;

rule "host sees CSTS.RDY clear"
  host.state = HostDisabling & !ready
==>
begin
  host.state := HostOff;
  for c : Cid do
    command[c].outstanding := false;
    command[c].dispatched := false;
    command[c].data_landed := false;
  end;
  for i : SqIndex do
    undefine sq_memory[i];
    sq_memory[i].fresh := false;
  end;
  undefine host.sq_tail;
  undefine host.sq_head;
  undefine host.sq_doorbell;
  undefine host.cq_head;
  undefine host.cq_phase;
  undefine host.cq_doorbell;
end;

-- host memory

ruleset k : SlotIndex do
  rule "host memory serves SQ fetch"
    k < fetch_count & fetch[k].state = FetchRequested
  ==>
  var index : SqIndex;
  begin
    check_quiet();
    for e : EntryIndex do
      if e < fetch[k].count then
        index := sq_next(fetch[k].start, e);
        if !sq_memory[index].fresh then
          error "SQ entry fetched twice or never written";
        end;
        fetch[k].entries[e].cid := sq_memory[index].cid;
        fetch[k].entries[e].session := sq_memory[index].session;
        undefine sq_memory[index];
        sq_memory[index].fresh := false;
      end;
    end;
    fetch[k].state := FetchReturned;
  end;
end;

ruleset t : Tag do
  rule "host memory takes data write"
    data_write[t].state = NetRequest
  ==>
  begin
    check_quiet();
    if !command[data_write[t].cid].outstanding
       | data_write[t].session != host.session then
      error "data written to a buffer the host has freed";
    end;
    command[data_write[t].cid].data_landed := true;
    data_write[t].state := NetAck;
  end;

  rule "host memory takes CQE write"
    cqe_write[t].state = NetRequest
  ==>
  begin
    check_quiet();
    if !cq_released[cqe_write[t].slot] then
      error "CQ overrun: CQE written to a slot the host has not released";
    end;
    if !command[cqe_write[t].entry.cid].data_landed then
      error "CQE written before its data";
    end;
    cq_memory[cqe_write[t].slot] := cqe_write[t].entry;
    cq_released[cqe_write[t].slot] := false;
    cqe_write[t].state := NetAck;
  end;
end;

rule "host takes MSI-X write"
  msix_write = NetRequest
==>
begin
  check_quiet();
  msix_write := NetIdle;
end;

-- doorbells and controller state

rule "front end enables"
  enabled & !ready & !disabling
==>
begin
  sq.valid := true;
  sq.tail := 0;
  sq.fetch := 0;
  sq.head := 0;
  cq.valid := true;
  cq.tail := 0;
  cq.head := 0;
  cq.phase := true;
  cq.parked := false;
  ready := true;
end;

rule "drain SQ tail doorbell"
  sq_doorbell.pending
==>
var used : 0..SQ_SIZE-1;
    added : 0..SQ_SIZE-1;
begin
  sq_doorbell.pending := false;
  if sq.valid then
    used := sq_distance(sq.head, sq.tail);
    added := sq_distance(sq.tail, sq_doorbell.value);
    if added > SQ_SIZE - 1 - used then
      error "tail commit of a well-behaved host rejected";
    end;
    sq.tail := sq_doorbell.value;
  end;
  undefine sq_doorbell.value;
end;

rule "drain CQ head doorbell"
  cq_doorbell.pending
==>
begin
  cq_doorbell.pending := false;
  if cq.valid then
    if cq_distance(cq.head, cq_doorbell.value) > cq_distance(cq.head, cq.tail) then
      error "head commit of a well-behaved host rejected";
    end;
    cq.head := cq_doorbell.value;
    cq.parked := false;
  end;
  undefine cq_doorbell.value;
end;

rule "finish disable"
  disabling & !host_access_outstanding() & fetch_count = 0
==>
begin
  -- discard queued and parked completions
  for k := 0 to TAG_COUNT - 1 do
    if k < post_count then
      clear_tag(post_queue[k]);
    end;
  end;
  post_count := 0;
  undefine post_queue;
  interrupt_pending := false;

  -- delete queues
  undefine sq;
  sq.valid := false;
  undefine cq;
  cq.valid := false;
  sq_doorbell.pending := false;
  undefine sq_doorbell.value;
  cq_doorbell.pending := false;
  undefine cq_doorbell.value;

  disabling := false;
  ready := false;
  quiet := true;
end;

-- claim, fetch and dispatch

ruleset limit : 1..CLAIM_LIMIT do
  rule "claim SQ entries"
    ready & !disabling & sq.valid & sq.fetch != sq.tail
    & fetch_count < FETCH_SLOTS & free_tags() > promised
  ==>
  var count : ClaimCount;
  begin
    count := limit;
    if sq_distance(sq.fetch, sq.tail) < count then
      count := sq_distance(sq.fetch, sq.tail);
    end;
    if SQ_SIZE - sq.fetch < count then
      count := SQ_SIZE - sq.fetch;
    end;
    if free_tags() - promised < count then
      count := free_tags() - promised;
    end;

    promised := promised + count;
    fetch[fetch_count].state := FetchRequested;
    fetch[fetch_count].start := sq.fetch;
    fetch[fetch_count].count := count;
    fetch[fetch_count].parsed := 0;
    fetch_count := fetch_count + 1;
    sq.fetch := sq_next(sq.fetch, count);
  end;
end;

rule "retire oldest fetch"
  fetch_count > 0 & fetch[0].state = FetchReturned
==>
begin
  sq.head := sq_next(sq.head, fetch[0].count);
  fetch[0].state := FetchParsing;
end;

rule "parser discards entry"
  fetch_count > 0 & fetch[0].state = FetchParsing & (disabling | !ready)
==>
begin
  promised := promised - 1;
  undefine fetch[0].entries[fetch[0].parsed];
  fetch[0].parsed := fetch[0].parsed + 1;
  if fetch[0].parsed = fetch[0].count then
    pop_fetch_slot();
  end;
end;

ruleset t : Tag do
  rule "parser dispatches entry"
    fetch_count > 0 & fetch[0].state = FetchParsing & !disabling & ready
    & tag[t].state = TagFree
  ==>
  var entry : FetchEntry;
  begin
    entry := fetch[0].entries[fetch[0].parsed];
    if back_end[t] != BackIdle | completion_request[t]
       | data_write[t].state != NetIdle | cqe_write[t].state != NetIdle then
      error "tag reused while owned";
    end;
    if !command[entry.cid].outstanding | entry.session != host.session then
      error "dispatched an entry the host did not submit";
    end;
    if command[entry.cid].dispatched then
      error "entry dispatched twice";
    end;
    command[entry.cid].dispatched := true;

    -- allocate tag and hand to back end
    tag[t].state := TagBackEnd;
    tag[t].cid := entry.cid;
    tag[t].session := entry.session;
    back_end[t] := BackQueued;
    promised := promised - 1;

    undefine fetch[0].entries[fetch[0].parsed];
    fetch[0].parsed := fetch[0].parsed + 1;
    if fetch[0].parsed = fetch[0].count then
      pop_fetch_slot();
    end;
  end;
end;

-- back end and write mover

ruleset t : Tag do
  rule "back end takes command and sends D2H data"
    back_end[t] = BackQueued
  ==>
  begin
    back_end[t] := BackDataOffered;
  end;

  rule "write mover accepts D2H data"
    back_end[t] = BackDataOffered
  ==>
  begin
    back_end[t] := BackDataAccepted;
    if tag[t].state != TagBackEnd then
      error "D2H data for a tag the back end does not own";
    end;
    if !tag[t].closed then
      if data_write[t].state != NetIdle then
        error "second data write in flight for one tag";
      end;
      data_write[t].state := NetRequest;
      data_write[t].cid := tag[t].cid;
      data_write[t].session := tag[t].session;
      tag[t].writes := 1;
    end;
  end;

  rule "back end sends completion"
    back_end[t] = BackDataAccepted
  ==>
  begin
    if completion_request[t] then
      error "second completion for one tag";
    end;
    back_end[t] := BackIdle;
    completion_request[t] := true;
  end;

  rule "write mover gets write response"
    data_write[t].state = NetAck
  ==>
  begin
    if tag[t].writes = 0 then
      error "write response for a tag with no write outstanding";
    end;
    tag[t].writes := 0;
    undefine data_write[t];
    data_write[t].state := NetIdle;
  end;
end;

-- completion engine and interrupts

ruleset t : Tag do
  rule "completion request arrives"
    completion_request[t]
  ==>
  begin
    completion_request[t] := false;
    if tag[t].state != TagBackEnd then
      error "completion for a tag the back end does not own";
    end;
    tag[t].state := TagDraining;
  end;

  rule "drain done, close tag and read consumed SQ head"
    tag[t].state = TagDraining & tag[t].writes = 0
  ==>
  begin
    if tag[t].stale | disabling then
      clear_tag(t);
    else
      tag[t].closed := true;
      tag[t].sq_head := sq.head;
      tag[t].state := TagPosting;
      post_queue[post_count] := t;
      post_count := post_count + 1;
    end;
  end;

  rule "CQE write acknowledged"
    cqe_write[t].state = NetAck
  ==>
  begin
    if tag[t].state != TagCqeWrite then
      error "CQE acknowledgement for a tag that has no CQE write";
    end;
    undefine cqe_write[t];
    cqe_write[t].state := NetIdle;
    clear_tag(t);
    if !disabling then
      interrupt_pending := true;
    end;
  end;
end;

rule "post completion to CQ"
  post_count > 0 & !disabling & !cq.parked
==>
var t : Tag;
begin
  t := post_queue[0];

  -- park on a full CQ
  if cq_next(cq.tail) = cq.head then
    cq.parked := true;
  else
    for k : SlotIndex do
      if k < fetch_count & fetch[k].state = FetchRequested
         & sq_distance(tag[t].sq_head, sq.fetch) < sq_distance(fetch[k].start, sq.fetch) then
        error "CQE reports an SQ head past an entry still being read";
      end;
    end;
    if data_write[t].state != NetIdle then
      error "CQE issued before its data write was acknowledged";
    end;
    if cqe_write[t].state != NetIdle then
      error "second CQE write in flight for one tag";
    end;

    cqe_write[t].state := NetRequest;
    cqe_write[t].slot := cq.tail;
    cqe_write[t].entry.phase := cq.phase;
    cqe_write[t].entry.cid := tag[t].cid;
    cqe_write[t].entry.session := tag[t].session;
    cqe_write[t].entry.sq_head := tag[t].sq_head;
    undefine tag[t].cid;
    undefine tag[t].session;
    undefine tag[t].sq_head;
    cq.tail := cq_next(cq.tail);
    if cq.tail = 0 then
      cq.phase := !cq.phase;
    end;
    tag[t].state := TagCqeWrite;
    pop_post_queue();
  end;
end;

rule "issue MSI-X write"
  interrupt_pending & msix_write = NetIdle & !disabling & ready
==>
begin
  interrupt_pending := false;
  msix_write := NetRequest;
end;

startstate
begin
  host.state := HostOff;
  host.disables_left := DISABLE_LIMIT;
  host.session := false;
  undefine host.sq_tail;
  for c : Cid do
    command[c].outstanding := false;
    command[c].dispatched := false;
    command[c].data_landed := false;
  end;
  for i : SqIndex do
    undefine sq_memory[i];
    sq_memory[i].fresh := false;
  end;
  for i : CqIndex do
    undefine cq_memory[i];
    cq_memory[i].phase := false;
    cq_released[i] := true;
  end;
  quiet := true;

  enabled := false;
  ready := false;
  disabling := false;
  undefine sq;
  sq.valid := false;
  undefine cq;
  cq.valid := false;
  sq_doorbell.pending := false;
  cq_doorbell.pending := false;
  undefine fetch;
  fetch_count := 0;
  promised := 0;
  for t : Tag do
    clear_tag(t);
    back_end[t] := BackIdle;
    completion_request[t] := false;
    undefine data_write[t];
    data_write[t].state := NetIdle;
    undefine cqe_write[t];
    cqe_write[t].state := NetIdle;
  end;
  undefine post_queue;
  post_count := 0;
  interrupt_pending := false;
  msix_write := NetIdle;
end;

-- properties
invariant "no tag reused while owned"
  forall t : Tag do
    tag[t].state = TagFree ->
      (back_end[t] = BackIdle & !completion_request[t]
       & data_write[t].state = NetIdle & cqe_write[t].state = NetIdle)
  end;

invariant "promised tags are free"
  promised <= free_tags();

invariant "consumed head never passes fetch pointer"
  sq.valid -> sq_distance(sq.head, sq.fetch) <= sq_distance(sq.head, sq.tail);

liveness "every submitted command can complete"
  host.state = HostOn & forall c : Cid do !command[c].outstanding end;

-- reachability
cover "completion parked on a full CQ"
  cq.valid & cq.parked & post_count = 2;

cover "two fetches in flight"
  fetch_count = 2 & fetch[1].state = FetchRequested;

cover "claim of two entries"
  exists k : SlotIndex do k < fetch_count & fetch[k].count = 2 end;

cover "host holds every CID"
  forall c : Cid do command[c].outstanding end;

cover "disable with a data write in flight"
  disabling & exists t : Tag do data_write[t].state = NetRequest end;

cover "disable with a CQE write in flight"
  disabling & exists t : Tag do cqe_write[t].state = NetRequest end;

cover "stale tag drains after re-enable"
  ready & exists t : Tag do tag[t].stale & tag[t].state = TagDraining end;

cover "stale D2H data dropped after re-enable"
  ready & exists t : Tag do tag[t].stale & back_end[t] = BackDataOffered end;
