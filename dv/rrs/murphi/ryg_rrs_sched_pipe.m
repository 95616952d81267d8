-- =============================================================================
-- ryg_rrs_sched_pipe.m
-- Cycle model of the scheduler's pick pipeline
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  DIE_COUNT  : 2;
  CTX_COUNT  : 3;
  SLOT_COUNT : 1;
  TAG_COUNT  : 2;

  -- The scheduler picks nothing in a cycle in which it requests a flush or
  -- in the flush cycle, so the first pick after a flush uses candidates
  -- registered from the flushed tables. Set false for the stated rules alone.
  FLUSH_STALLS_PICK : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  die_t    : scalarset(DIE_COUNT);
  ctx_t    : scalarset(CTX_COUNT);
  tag_t    : scalarset(TAG_COUNT);
  rank_t   : 0..CTX_COUNT - 1;
  credit_t : 0..SLOT_COUNT;

  phase_e : enum {
    CtxFree,
    CtxWait,
    CtxRead,
    CtxSense,
    CtxDoutDue,
    CtxDataOut,
    CtxVerdict,
    CtxPosted
  };

  -- One hard attempt, then a soft attempt of a first and a last read
  attempt_e : enum { AtHard, AtSoftFirst, AtSoftLast };

  -- Walker side of a context's data-out
  dout_e : enum { DoutNone, DoutWalk, DoutOut, DoutStreaming };

  poll_e : enum { PollNone, PollWalk, PollOut };

  op_e     : enum { OpNone, OpRead, OpPoll, OpDataOut };
  pick_e   : enum { PickNone, PickRead, PickPoll, PickDout };
  flush_e  : enum { FlushNone, FlushCycle };
  tag_st_e : enum { TagFree, TagHeld, TagSent, TagEnded };
  slot_e   : enum { SlotFree, SlotReceiving, SlotOwes, SlotCredit };
  result_e : enum { ResReady, ResBusy, ResLimit, ResFail };

  ctx_rec : record
    phase   : phase_e;
    die     : die_t;
    attempt : attempt_e;
    buffer  : boolean;
    credit  : boolean;
    tag     : tag_t;
    dout    : dout_e;
  end;

  die_rec : record
    known : boolean;
    owner : ctx_t;
    poll  : poll_e;
  end;

  -- Candidates of one die as registered for the next cycle's pick
  cand_rec : record
    read : ctx_t;
    poll : boolean;
    dout : ctx_t;
  end;

  op_rec : record
    kind : op_e;
    die  : die_t;
    ctx  : ctx_t;
    lost : boolean;
  end;

  tag_rec : record
    state : tag_st_e;
    ctx   : ctx_t;
  end;

  slot_rec : record
    state : slot_e;
    tag   : tag_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  ctx          : array [ctx_t] of ctx_rec;
  order        : array [rank_t] of ctx_t;
  dies         : array [die_t] of die_rec;
  cand_q       : array [die_t] of cand_rec;
  op           : op_rec;
  flush        : flush_e;
  credits      : credit_t;
  tags         : array [tag_t] of tag_rec;
  buffer_owner : ctx_t;
  consumer     : slot_rec;

-- -----------------------------------------------------------------------------
-- Context functions
-- -----------------------------------------------------------------------------
function Running(c : ctx_t) : boolean;
begin
  return ctx[c].phase != CtxFree & ctx[c].phase != CtxPosted;
end;

function Owning(c : ctx_t) : boolean;
begin
  return ctx[c].phase = CtxRead | ctx[c].phase = CtxSense |
         ctx[c].phase = CtxDoutDue | ctx[c].phase = CtxDataOut;
end;

function IsOwner(c : ctx_t; d : die_t) : boolean;
begin
  return !isundefined(dies[d].owner) & dies[d].owner = c;
end;

function Delivering(c : ctx_t) : boolean;
begin
  return ctx[c].attempt != AtSoftFirst;
end;

function NeedsBuffer(c : ctx_t) : boolean;
begin
  return ctx[c].attempt = AtSoftFirst & !ctx[c].buffer;
end;

function Older(a : ctx_t; b : ctx_t) : boolean;
begin
  for r : rank_t do
    if !isundefined(order[r]) then
      if order[r] = a then
        return true;
      end;
      if order[r] = b then
        return false;
      end;
    end;
  end;
  return false;
end;

procedure Enqueue(c : ctx_t);
var
  placed : boolean;
begin
  placed := false;
  for r : rank_t do
    if !placed & isundefined(order[r]) then
      order[r] := c;
      placed := true;
    end;
  end;
end;

procedure Dequeue(c : ctx_t);
var
  found : boolean;
begin
  found := false;
  for r : rank_t do
    if !found & !isundefined(order[r]) then
      if order[r] = c then
        found := true;
      end;
    end;
    if found then
      if r = CTX_COUNT - 1 then
        undefine order[r];
      elsif isundefined(order[r + 1]) then
        undefine order[r];
      else
        order[r] := order[r + 1];
      end;
    end;
  end;
end;

function FreeTagExists() : boolean;
begin
  return exists t : tag_t do tags[t].state = TagFree endexists;
end;

-- -----------------------------------------------------------------------------
-- Stage 0 candidates from the tables of this cycle
-- -----------------------------------------------------------------------------
function Eligible(c : ctx_t; d : die_t) : boolean;
begin
  return ctx[c].phase = CtxWait & ctx[c].die = d &
         (!NeedsBuffer(c) | isundefined(buffer_owner));
end;

function ReadCandidate(c : ctx_t) : boolean;
var
  d : die_t;
begin
  if ctx[c].phase != CtxWait then
    return false;
  end;
  d := ctx[c].die;
  if !dies[d].known | !isundefined(dies[d].owner) | !Eligible(c, d) then
    return false;
  end;
  if ctx[c].buffer then
    return true;
  end;
  return !exists o : ctx_t do
            o != c & Eligible(o, d) & (ctx[o].buffer | Older(o, c))
          endexists;
end;

function WaitsFor(c : ctx_t; d : die_t) : boolean;
begin
  return Running(c) & ctx[c].die = d &
         (ctx[c].phase = CtxWait | ctx[c].phase = CtxDoutDue |
          ctx[c].phase = CtxSense);
end;

function PollDue(d : die_t) : boolean;
begin
  if dies[d].poll != PollNone then
    return false;
  end;
  if !isundefined(dies[d].owner) then
    if ctx[dies[d].owner].phase = CtxSense then
      return true;
    end;
  end;
  return !dies[d].known & exists c : ctx_t do WaitsFor(c, d) endexists;
end;

function DoutCandidate(c : ctx_t) : boolean;
begin
  return ctx[c].phase = CtxDoutDue & dies[ctx[c].die].known &
         (!Delivering(c) | ctx[c].credit | (credits > 0 & FreeTagExists()));
end;

-- A ready poll with fail ends a sensing owner and flushes
function PollFlushes(d : die_t; res : result_e) : boolean;
begin
  if res != ResFail | isundefined(dies[d].owner) then
    return false;
  end;
  return ctx[dies[d].owner].phase = CtxSense;
end;

procedure ClearCandidates();
begin
  for d : die_t do
    undefine cand_q[d].read;
    cand_q[d].poll := false;
    undefine cand_q[d].dout;
  end;
end;

procedure RegisterCandidates();
begin
  ClearCandidates();
  for c : ctx_t do
    if ReadCandidate(c) then
      cand_q[ctx[c].die].read := c;
    end;
    if DoutCandidate(c) then
      cand_q[ctx[c].die].dout := c;
    end;
  end;
  for d : die_t do
    cand_q[d].poll := PollDue(d);
  end;
end;

-- -----------------------------------------------------------------------------
-- Stage 1 pick from the registered candidates
-- -----------------------------------------------------------------------------
function PickOffered(p : pick_e; d : die_t) : boolean;
begin
  switch p
  case PickNone:
    return true;
  case PickRead:
    return !isundefined(cand_q[d].read);
  case PickPoll:
    return cand_q[d].poll;
  case PickDout:
    return !isundefined(cand_q[d].dout);
  endswitch;
  return false;
end;

function AnyOffered() : boolean;
begin
  return exists d : die_t do
    !isundefined(cand_q[d].read) | cand_q[d].poll | !isundefined(cand_q[d].dout)
  endexists;
end;

-- The pick stage runs when no operation is in progress. It must pick when a
-- candidate is registered, and only then may it pick nothing.
function PickAllowed(p : pick_e; d : die_t; flushing : boolean) : boolean;
begin
  if op.kind != OpNone | (FLUSH_STALLS_PICK & (flushing | flush = FlushCycle)) then
    return p = PickNone;
  end;
  if p = PickNone then
    return !AnyOffered();
  end;
  return PickOffered(p, d);
end;

procedure PickWrite(p : pick_e; d : die_t; flushing : boolean);
var
  c : ctx_t;
  taken : boolean;
begin
  switch p
  case PickNone:
    return;

  case PickRead:
    c := cand_q[d].read;
    assert ctx[c].phase = CtxWait "stale read candidate: request no longer waits";
    assert ctx[c].die = d "stale read candidate: request on another die";
    assert dies[d].known "stale read candidate: die became unknown";
    assert isundefined(dies[d].owner) "stale read candidate: die owned";
    assert !NeedsBuffer(c) | isundefined(buffer_owner)
      "stale read candidate: soft buffer taken";
    if NeedsBuffer(c) then
      buffer_owner := c;
      ctx[c].buffer := true;
    end;
    dies[d].owner := c;
    ctx[c].phase := CtxRead;
    op.kind := OpRead;
    op.ctx := c;

  case PickPoll:
    assert PollDue(d) "stale poll candidate: die needs no poll";
    dies[d].poll := PollWalk;
    op.kind := OpPoll;
    undefine op.ctx;

  case PickDout:
    c := cand_q[d].dout;
    assert ctx[c].phase = CtxDoutDue "stale data-out candidate: data-out no longer due";
    assert dies[d].known "stale data-out candidate: die became unknown";
    assert IsOwner(c, d) "stale data-out candidate: die has another owner";
    if Delivering(c) & !ctx[c].credit then
      assert credits > 0 "stale data-out candidate: credit gone";
      credits := credits - 1;
      ctx[c].credit := true;
      taken := false;
      for t : tag_t do
        if !taken & tags[t].state = TagFree then
          tags[t].state := TagHeld;
          tags[t].ctx := c;
          ctx[c].tag := t;
          taken := true;
        end;
      end;
      assert taken "stale data-out candidate: no free tag";
    end;
    ctx[c].phase := CtxDataOut;
    ctx[c].dout := DoutWalk;
    op.kind := OpDataOut;
    op.ctx := c;
  endswitch;

  op.die := d;

  -- The level unit drops its operation in the flush cycle
  op.lost := flushing | flush = FlushCycle;
end;

-- -----------------------------------------------------------------------------
-- Table updates of events
-- -----------------------------------------------------------------------------
procedure ClearOp();
begin
  op.kind := OpNone;
  undefine op.die;
  undefine op.ctx;
  op.lost := false;
end;

procedure MakeUnknown(d : die_t);
begin
  dies[d].known := false;
end;

procedure FreeTag(t : tag_t);
begin
  tags[t].state := TagFree;
  undefine tags[t].ctx;
end;

procedure Finish(c : ctx_t);
var
  d : die_t;
  t : tag_t;
begin
  d := ctx[c].die;
  if IsOwner(c, d) then
    undefine dies[d].owner;
  end;
  if !isundefined(buffer_owner) then
    if buffer_owner = c then
      undefine buffer_owner;
    end;
  end;
  if ctx[c].credit then
    credits := credits + 1;
  end;
  if !isundefined(ctx[c].tag) then
    t := ctx[c].tag;
    if tags[t].state = TagHeld then
      FreeTag(t);
    end;
  end;
  ctx[c].phase := CtxPosted;
  undefine ctx[c].die;
  undefine ctx[c].attempt;
  undefine ctx[c].tag;
  ctx[c].buffer := false;
  ctx[c].credit := false;
  ctx[c].dout := DoutNone;
end;

-- Closing beat of a cut delivery
procedure CloseDelivery(c : ctx_t);
begin
  consumer.state := SlotOwes;
  tags[ctx[c].tag].state := TagEnded;
  undefine ctx[c].tag;
end;

-- Flush of the walker's operation and every outstanding DOUT
procedure Flush();
var
  d : die_t;
begin
  if op.kind != OpNone then
    d := op.die;
    MakeUnknown(d);
    if op.kind = OpRead & !op.lost then
      undefine dies[d].owner;
      ctx[op.ctx].phase := CtxWait;
    end;
    if op.kind = OpPoll then
      dies[d].poll := PollNone;
    end;
    if op.kind = OpDataOut & !op.lost then
      ctx[op.ctx].phase := CtxDoutDue;
      ctx[op.ctx].dout := DoutNone;
    end;
    if !op.lost then
      ClearOp();
    end;
  end;
  for d : die_t do
    if dies[d].poll = PollOut then
      dies[d].poll := PollNone;
      MakeUnknown(d);
    end;
  end;
  for c : ctx_t do
    if ctx[c].dout = DoutOut | ctx[c].dout = DoutStreaming then
      MakeUnknown(ctx[c].die);
      if ctx[c].dout = DoutStreaming then
        CloseDelivery(c);
      end;
      ctx[c].phase := CtxDoutDue;
      ctx[c].dout := DoutNone;
    end;
  end;
  flush := FlushCycle;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for c : ctx_t do
    ctx[c].phase := CtxFree;
    undefine ctx[c].die;
    undefine ctx[c].attempt;
    undefine ctx[c].tag;
    ctx[c].buffer := false;
    ctx[c].credit := false;
    ctx[c].dout := DoutNone;
  end;
  for r : rank_t do
    undefine order[r];
  end;
  for d : die_t do
    dies[d].known := false;
    undefine dies[d].owner;
    dies[d].poll := PollNone;
  end;
  ClearCandidates();
  ClearOp();
  flush := FlushNone;
  credits := SLOT_COUNT;
  for t : tag_t do
    FreeTag(t);
  end;
  undefine buffer_owner;
  consumer.state := SlotFree;
  undefine consumer.tag;
end;

-- -----------------------------------------------------------------------------
-- Cycles
-- -----------------------------------------------------------------------------
-- Every rule is one clock cycle with at most one event from outside the
-- scheduler. The pick of stage 1 uses the candidates registered in the
-- cycle before, stage 0 registers new ones from the tables as they were at
-- the start of the cycle, and the event and pick writes land at the edge.

ruleset p : pick_e; pd : die_t do

rule "cycle with no event"
  PickAllowed(p, pd, false)
==>
begin
  RegisterCandidates();
  PickWrite(p, pd, false);
  flush := FlushNone;
end;

ruleset c : ctx_t; d : die_t do
rule "cycle: request starts"
  PickAllowed(p, pd, false) & ctx[c].phase = CtxFree
==>
begin
  RegisterCandidates();
  PickWrite(p, pd, false);
  flush := FlushNone;
  ctx[c].phase := CtxWait;
  ctx[c].die := d;
  ctx[c].attempt := AtHard;
  Enqueue(c);
end;
end;

ruleset c : ctx_t do
rule "cycle: host takes completion"
  PickAllowed(p, pd, false) & ctx[c].phase = CtxPosted
==>
begin
  RegisterCandidates();
  PickWrite(p, pd, false);
  flush := FlushNone;
  ctx[c].phase := CtxFree;
  Dequeue(c);
end;
end;

rule "cycle: walker finishes the operation"
  op.kind != OpNone & !op.lost & flush = FlushNone & PickAllowed(p, pd, false)
==>
var
  d : die_t;
begin
  RegisterCandidates();
  d := op.die;
  switch op.kind
  case OpRead:
    ctx[op.ctx].phase := CtxSense;
  case OpPoll:
    dies[d].poll := PollOut;
  case OpDataOut:
    ctx[op.ctx].dout := DoutOut;
  endswitch;
  ClearOp();
  PickWrite(p, pd, false);
  flush := FlushNone;
end;

ruleset d : die_t; res : result_e do
rule "cycle: poll result"
  dies[d].poll = PollOut & PickAllowed(p, pd, PollFlushes(d, res))
==>
var
  o : ctx_t;
  flushing : boolean;
begin
  RegisterCandidates();
  dies[d].poll := PollNone;
  flushing := false;
  if !isundefined(dies[d].owner) & ctx[dies[d].owner].phase = CtxSense then
    o := dies[d].owner;
    switch res
    case ResReady:
      dies[d].known := true;
      ctx[o].phase := CtxDoutDue;
    case ResFail:
      Flush();
      flushing := true;
      Finish(o);
      MakeUnknown(d);
    case ResLimit:
      Finish(o);
      MakeUnknown(d);
    case ResBusy:
    endswitch;
  else
    switch res
    case ResReady, ResFail:
      dies[d].known := true;
    case ResLimit:
      for e : ctx_t do
        if WaitsFor(e, d) then
          Finish(e);
        end;
      end;
    case ResBusy:
    endswitch;
  end;
  PickWrite(p, pd, flushing);
  if !flushing then
    flush := FlushNone;
  end;
end;
end;

ruleset c : ctx_t do
rule "cycle: first beat of a delivery"
  ctx[c].dout = DoutOut & Delivering(c) & flush = FlushNone & PickAllowed(p, pd, false)
==>
begin
  RegisterCandidates();
  assert consumer.state = SlotFree "delivery starts with no free slot at the consumer";
  assert ctx[c].credit "delivery starts without a credit";
  consumer.state := SlotReceiving;
  consumer.tag := ctx[c].tag;
  tags[ctx[c].tag].state := TagSent;
  ctx[c].credit := false;
  ctx[c].dout := DoutStreaming;
  PickWrite(p, pd, false);
  flush := FlushNone;
end;
end;

ruleset c : ctx_t do
rule "cycle: burst ends"
  (ctx[c].dout = DoutStreaming | ctx[c].dout = DoutOut & !Delivering(c)) &
  flush = FlushNone & PickAllowed(p, pd, false)
==>
var
  d : die_t;
begin
  RegisterCandidates();
  d := ctx[c].die;
  undefine dies[d].owner;
  ctx[c].dout := DoutNone;
  if Delivering(c) then
    consumer.state := SlotOwes;
    tags[ctx[c].tag].state := TagEnded;
    ctx[c].phase := CtxVerdict;
    if ctx[c].attempt = AtSoftLast then
      undefine buffer_owner;
      ctx[c].buffer := false;
    end;
  else
    ctx[c].attempt := AtSoftLast;
    ctx[c].phase := CtxWait;
  end;
  PickWrite(p, pd, false);
  flush := FlushNone;
end;
end;

-- A watchdog or length error reported by the walker or data path, blaming
-- the request whose operation or burst it hit
ruleset c : ctx_t do
rule "cycle: PHY error of a request"
  (ctx[c].phase = CtxRead | ctx[c].phase = CtxDataOut) & PickAllowed(p, pd, true)
==>
var
  d : die_t;
begin
  RegisterCandidates();
  d := ctx[c].die;
  Flush();
  Finish(c);
  MakeUnknown(d);
  PickWrite(p, pd, true);
end;
end;

ruleset pass : boolean do
rule "cycle: verdict"
  consumer.state = SlotOwes & PickAllowed(p, pd, false)
==>
var
  t : tag_t;
  c : ctx_t;
begin
  RegisterCandidates();
  t := consumer.tag;
  assert tags[t].state = TagEnded "verdict for a tag that is not awaiting one";
  c := tags[t].ctx;
  FreeTag(t);
  if ctx[c].phase = CtxVerdict & !isundefined(ctx[c].tag) & ctx[c].tag = t then
    undefine ctx[c].tag;
    if pass | ctx[c].attempt = AtSoftLast then
      Finish(c);
    else
      ctx[c].attempt := AtSoftFirst;
      ctx[c].phase := CtxWait;
    end;
  end;
  consumer.state := SlotCredit;
  undefine consumer.tag;
  PickWrite(p, pd, false);
  flush := FlushNone;
end;
end;

-- The pick sees the old count, and the returned credit counts next cycle
rule "cycle: credit returned"
  consumer.state = SlotCredit & PickAllowed(p, pd, false)
==>
begin
  RegisterCandidates();
  PickWrite(p, pd, false);
  consumer.state := SlotFree;
  credits := credits + 1;
  flush := FlushNone;
end;

ruleset c : ctx_t do
rule "cycle: VERDICT_TIMEOUT"
  ctx[c].phase = CtxVerdict & PickAllowed(p, pd, false)
==>
begin
  RegisterCandidates();
  Finish(c);
  PickWrite(p, pd, false);
  flush := FlushNone;
end;
end;

rule "cycle: CMD.ABORT"
  (exists c : ctx_t do Running(c) endexists) & PickAllowed(p, pd, true)
==>
begin
  RegisterCandidates();
  Flush();
  for c : ctx_t do
    if Running(c) then
      Finish(c);
    end;
  end;
  for d : die_t do
    MakeUnknown(d);
    undefine dies[d].owner;
    dies[d].poll := PollNone;
  end;
  undefine buffer_owner;
  PickWrite(p, pd, true);
end;

end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "no operation is lost between the scheduler and the walker"
  !op.lost;

invariant "a die has one owner, the request whose read it runs"
  forall d : die_t do
    forall c : ctx_t do
      (Owning(c) & ctx[c].die = d) = IsOwner(c, d)
    endforall
  endforall;

invariant "the operation in progress belongs to a running request that expects it"
  op.kind = OpNone |
  (op.kind = OpRead & ctx[op.ctx].phase = CtxRead & IsOwner(op.ctx, op.die)) |
  (op.kind = OpDataOut & ctx[op.ctx].phase = CtxDataOut & ctx[op.ctx].dout = DoutWalk) |
  (op.kind = OpPoll & dies[op.die].poll = PollWalk);

invariant "reads and data-outs go to known dies only"
  op.kind = OpNone | op.kind = OpPoll | dies[op.die].known;

invariant "every credit is in the count, held by a request or at the consumer"
  credits +
  ((exists c : ctx_t do ctx[c].credit endexists) ? 1 : 0) +
  (consumer.state = SlotFree ? 0 : 1) = SLOT_COUNT &
  forall a : ctx_t do forall b : ctx_t do
    a = b | !(ctx[a].credit & ctx[b].credit)
  endforall endforall;

invariant "a reserved tag has one delivery"
  forall t : tag_t do
    (tags[t].state = TagFree) = isundefined(tags[t].ctx) &
    (tags[t].state != TagHeld |
       (!isundefined(ctx[tags[t].ctx].tag) & ctx[tags[t].ctx].tag = t)) &
    ((tags[t].state = TagSent | tags[t].state = TagEnded) =
       ((consumer.state = SlotReceiving | consumer.state = SlotOwes) &
        consumer.tag = t))
  endforall;

invariant "one soft buffer, held by one request"
  forall c : ctx_t do
    ctx[c].buffer = (!isundefined(buffer_owner) & buffer_owner = c)
  endforall;

liveness "running requests can always drain"
  forall c : ctx_t do
    !Running(c)
  endforall;

-- -----------------------------------------------------------------------------
-- Reachability of the colliding cases
-- -----------------------------------------------------------------------------
cover "read candidate registered in the cycle of a flush request"
  flush = FlushCycle & exists d : die_t do !isundefined(cand_q[d].read) endexists;

cover "data-out candidate registered while its credit is still held"
  exists d : die_t do
    !isundefined(cand_q[d].dout) & ctx[cand_q[d].dout].credit
  endexists;

cover "soft buffer held while another soft request waits"
  !isundefined(buffer_owner) &
  exists c : ctx_t do ctx[c].phase = CtxWait & NeedsBuffer(c) endexists;
