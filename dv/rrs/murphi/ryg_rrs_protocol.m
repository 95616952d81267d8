-- =============================================================================
-- ryg_rrs_protocol.m
-- Message-level model of the read-retry sequencer
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  DIE_COUNT    : 2;
  CTX_COUNT    : 3;
  SLOT_COUNT   : 1;
  TAG_COUNT    : 5;
  HARD_LIMIT   : 2;
  SOFT_READS   : 3;
  DOUT_DEPTH   : 2;
  OFFSET_COUNT : 1;

  -- A delivery cut after its first beat while its request carries on leaves
  -- its credit with the consumer and its tag reserved, and the data-out runs
  -- again with a new credit and tag. Set false for the reading that keeps both.
  CUT_DELIVERY_RENEWS : true;

  -- A soft read between the first and the last that is cut after its first
  -- beat has already updated part of the buffer, so the soft attempt starts
  -- again at its first read. Set false to run the cut data-out again.
  CUT_SOFT_RESTARTS   : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  die_t     : scalarset(DIE_COUNT);
  ctx_t     : scalarset(CTX_COUNT);
  tag_t     : scalarset(TAG_COUNT);
  attempt_t : 0..HARD_LIMIT;
  soft_t    : 0..SOFT_READS - 1;
  offset_t  : 0..OFFSET_COUNT - 1;
  rank_t    : 0..CTX_COUNT - 1;
  depth_t   : 0..DOUT_DEPTH;
  slot_t    : 0..DOUT_DEPTH - 1;
  credit_t  : 0..SLOT_COUNT;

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

  status_e : enum {
    StOk,
    StUncorrectable,
    StAborted,
    StPhyTimeout,
    StPhyLength,
    StStatusFail,
    StDieTimeout,
    StVerdictTimeout
  };

  op_e        : enum { OpNone, OpRead };
  burst_e     : enum { BurstPoll, BurstData };
  tag_state_e : enum { TagFree, TagHeld, TagSent, TagEnded };
  slot_e      : enum { SlotFree, SlotReceiving, SlotOwes };
  error_e     : enum { ErrTimeout, ErrLength };

  -- Request context as the scheduler holds it
  ctx_rec : record
    phase     : phase_e;
    die       : die_t;
    attempt   : attempt_t;
    soft_read : soft_t;
    offset    : offset_t;
    buffer    : boolean;
    credit    : boolean;
    tag       : tag_t;
    sent      : boolean;
  end;

  -- Die as the scheduler sees it
  die_rec : record
    known   : boolean;
    owner   : ctx_t;
    polling : boolean;
    cache   : offset_t;
  end;

  -- Die as it is: levels and page register, undefined when mixed or stale
  nand_rec : record
    busy        : boolean;
    fail        : boolean;
    levels      : offset_t;
    page_ctx    : ctx_t;
    page_offset : offset_t;
  end;

  op_rec : record
    kind : op_e;
    die  : die_t;
    ctx  : ctx_t;
  end;

  burst_rec : record
    kind    : burst_e;
    die     : die_t;
    ctx     : ctx_t;
    deliver : boolean;
    started : boolean;
  end;

  -- Ready-and-fail poll of a sensing owner on its way to the scheduler
  poll_report_rec : record
    valid : boolean;
    die   : die_t;
  end;

  -- PHY error on its way to the scheduler. It blames a request, or the
  -- requests waiting for the die when the entry was an unowned poll, or no
  -- request once the blamed one has completed.
  error_rec : record
    valid  : boolean;
    kind   : error_e;
    die    : die_t;
    ctx    : ctx_t;
    orphan : boolean;
  end;

  tag_rec : record
    state : tag_state_e;
    ctx   : ctx_t;
  end;

  -- Consumer slot, with the delivery it holds for the checks
  slot_rec : record
    state   : slot_e;
    tag     : tag_t;
    ctx     : ctx_t;
    attempt : attempt_t;
    cut     : boolean;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  ctx          : array [ctx_t] of ctx_rec;
  order        : array [rank_t] of ctx_t;
  dies         : array [die_t] of die_rec;
  nand         : array [die_t] of nand_rec;
  op           : op_rec;
  douts        : array [slot_t] of burst_rec;
  dout_count   : depth_t;
  poll_report  : poll_report_rec;
  phy_error    : error_rec;
  credits      : credit_t;
  tags         : array [tag_t] of tag_rec;
  buffer_owner : ctx_t;
  consumer     : slot_rec;
  link_granted : boolean;

  -- Checks only
  outstanding  : array [ctx_t] of boolean;
  passed       : array [ctx_t] of boolean;
  failed_soft  : array [ctx_t] of boolean;
  soft_applied : array [soft_t] of boolean;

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

function OnDie(c : ctx_t; d : die_t) : boolean;
begin
  return Running(c) & ctx[c].die = d;
end;

function IsOwner(c : ctx_t; d : die_t) : boolean;
begin
  return !isundefined(dies[d].owner) & dies[d].owner = c;
end;

function Delivering(c : ctx_t) : boolean;
begin
  return ctx[c].attempt < HARD_LIMIT | ctx[c].soft_read = SOFT_READS - 1;
end;

function NeedsBuffer(c : ctx_t) : boolean;
begin
  return ctx[c].attempt = HARD_LIMIT & ctx[c].soft_read = 0 & !ctx[c].buffer;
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
  assert placed "acceptance order has no room";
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
  assert found "completed context missing from the acceptance order";
end;

-- -----------------------------------------------------------------------------
-- Candidates and due operations
-- -----------------------------------------------------------------------------
function Eligible(c : ctx_t; d : die_t) : boolean;
begin
  return ctx[c].phase = CtxWait & ctx[c].die = d &
         (!NeedsBuffer(c) | isundefined(buffer_owner));
end;

function IsCandidate(c : ctx_t) : boolean;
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

-- A request waits for an unknown die when its next operation needs the die
function WaitsFor(c : ctx_t; d : die_t) : boolean;
begin
  return OnDie(c, d) &
         (ctx[c].phase = CtxWait | ctx[c].phase = CtxDoutDue |
          ctx[c].phase = CtxSense);
end;

function PollDue(d : die_t) : boolean;
begin
  if dies[d].polling then
    return false;
  end;
  if !isundefined(dies[d].owner) then
    if ctx[dies[d].owner].phase = CtxSense then
      return true;
    end;
  end;
  return !dies[d].known & exists c : ctx_t do WaitsFor(c, d) endexists;
end;

function HeldCredits() : 0..CTX_COUNT;
var
  count : 0..CTX_COUNT;
begin
  count := 0;
  for c : ctx_t do
    if ctx[c].credit then
      count := count + 1;
    end;
  end;
  return count;
end;

function ReservedTags() : 0..TAG_COUNT;
var
  count : 0..TAG_COUNT;
begin
  count := 0;
  for t : tag_t do
    if tags[t].state != TagFree then
      count := count + 1;
    end;
  end;
  return count;
end;

-- The scheduler takes a report in the cycle after its beat and picks
-- nothing in that cycle
function Idle() : boolean;
begin
  return op.kind = OpNone & !poll_report.valid & !phy_error.valid;
end;

procedure PushDout(k : burst_e; d : die_t);
begin
  douts[dout_count].kind := k;
  douts[dout_count].die := d;
  douts[dout_count].deliver := false;
  douts[dout_count].started := false;
  dout_count := dout_count + 1;
end;

-- -----------------------------------------------------------------------------
-- Table updates
-- -----------------------------------------------------------------------------
procedure MakeUnknown(d : die_t);
begin
  dies[d].known := false;
  undefine dies[d].cache;
end;

procedure ClearOp();
begin
  op.kind := OpNone;
  undefine op.die;
  undefine op.ctx;
end;

procedure PopDout();
begin
  for i : slot_t do
    if i = DOUT_DEPTH - 1 then
      undefine douts[i];
    else
      douts[i] := douts[i + 1];
    end;
  end;
  dout_count := dout_count - 1;
end;

procedure FreeTag(t : tag_t);
begin
  tags[t].state := TagFree;
  undefine tags[t].ctx;
end;

procedure ReleaseBuffer();
begin
  undefine buffer_owner;
  for k : soft_t do
    soft_applied[k] := false;
  end;
end;

-- Closing beat of a delivery that sent a beat. The request lets go of the
-- tag, which stays reserved until the consumer's verdict.
procedure CloseDelivery(c : ctx_t; rerun : boolean);
var
  t : tag_t;
begin
  t := ctx[c].tag;
  assert consumer.state = SlotReceiving & consumer.tag = t
    "closing beat with no open delivery at the consumer";
  consumer.state := SlotOwes;
  consumer.cut := true;
  tags[t].state := TagEnded;
  if rerun & !CUT_DELIVERY_RENEWS then
    ctx[c].credit := true;
  else
    undefine ctx[c].tag;
    ctx[c].sent := false;
  end;
end;

-- The status is checked as it is posted, and is not kept, so completions
-- waiting for the host merge
procedure Finish(c : ctx_t; s : status_e);
var
  d : die_t;
  t : tag_t;
begin
  assert Running(c) "a request ended twice";
  assert passed[c] = (s = StOk)
    "status OK does not follow the consumer's passing verdict";
  assert s != StUncorrectable | failed_soft[c]
    "UNCORRECTABLE without a failing verdict on the soft delivery";
  passed[c] := false;
  failed_soft[c] := false;
  assert !(op.kind != OpNone & !isundefined(op.ctx) & op.ctx = c)
    "request ended with its operation still in the walker";
  d := ctx[c].die;
  if IsOwner(c, d) then
    undefine dies[d].owner;
  end;
  if !isundefined(buffer_owner) then
    if buffer_owner = c then
      ReleaseBuffer();
    end;
  end;
  if ctx[c].credit & !ctx[c].sent then
    credits := credits + 1;
  end;
  if !isundefined(ctx[c].tag) then
    t := ctx[c].tag;
    if tags[t].state = TagHeld then
      FreeTag(t);
    end;
  end;
  if phy_error.valid & !isundefined(phy_error.ctx) then
    if phy_error.ctx = c then
      undefine phy_error.ctx;
      phy_error.orphan := true;
    end;
  end;
  ctx[c].phase := CtxPosted;
  undefine ctx[c].die;
  undefine ctx[c].attempt;
  undefine ctx[c].soft_read;
  undefine ctx[c].offset;
  undefine ctx[c].tag;
  ctx[c].buffer := false;
  ctx[c].credit := false;
  ctx[c].sent := false;
end;

-- Flush of the walker's read and every outstanding DOUT
procedure Flush();
var
  d : die_t;
  c : ctx_t;
begin
  if op.kind = OpRead then
    d := op.die;
    c := op.ctx;
    MakeUnknown(d);
    undefine nand[d].levels;
    undefine dies[d].owner;
    ctx[c].phase := CtxWait;
    undefine ctx[c].offset;
    ClearOp();
  end;

  for i : slot_t do
    if i < dout_count then
      d := douts[i].die;
      MakeUnknown(d);
      if douts[i].kind = BurstPoll then
        dies[d].polling := false;
      else
        c := douts[i].ctx;
        ctx[c].phase := CtxDoutDue;
        if douts[i].started & douts[i].deliver then
          CloseDelivery(c, true);
        end;
        if douts[i].started & !douts[i].deliver & ctx[c].soft_read != 0 &
           CUT_SOFT_RESTARTS then
          ctx[c].phase := CtxWait;
          ctx[c].soft_read := 0;
          undefine ctx[c].offset;
          undefine dies[d].owner;
        end;
      end;
      undefine douts[i];
    end;
  end;
  dout_count := 0;
end;

-- Verdicts
function Matches(t : tag_t) : boolean;
var
  c : ctx_t;
begin
  if tags[t].state != TagEnded then
    return false;
  end;
  c := tags[t].ctx;
  return ctx[c].phase = CtxVerdict & !isundefined(ctx[c].tag) & ctx[c].tag = t;
end;

procedure TakeVerdict(t : tag_t; pass : boolean);
var
  c : ctx_t;
begin
  -- Stray verdicts leave no trace
  if tags[t].state != TagEnded then
    return;
  end;

  -- Late verdicts only free the tag
  c := tags[t].ctx;
  if !Matches(t) then
    FreeTag(t);
    return;
  end;

  FreeTag(t);
  undefine ctx[c].tag;
  ctx[c].sent := false;
  if pass then
    Finish(c, StOk);
  elsif ctx[c].attempt < HARD_LIMIT then
    ctx[c].attempt := ctx[c].attempt + 1;
    if ctx[c].attempt = HARD_LIMIT then
      ctx[c].soft_read := 0;
    end;
    ctx[c].phase := CtxWait;
  else
    Finish(c, StUncorrectable);
  end;
end;

-- Poll result in the scheduler
procedure TakePollResult(d : die_t; ready : boolean; fail : boolean; limit : boolean);
var
  o : ctx_t;
begin
  dies[d].polling := false;
  if !isundefined(dies[d].owner) & ctx[dies[d].owner].phase = CtxSense then
    o := dies[d].owner;
    if ready & fail then
      Flush();
      Finish(o, StStatusFail);
      MakeUnknown(d);
    elsif ready then
      dies[d].known := true;
      ctx[o].phase := CtxDoutDue;
      nand[d].fail := false;
    elsif limit then
      Finish(o, StDieTimeout);
      MakeUnknown(d);
    end;
  else
    assert !dies[d].known "poll result for a known die with no sensing owner";
    if ready then
      dies[d].known := true;
      nand[d].fail := false;
    elsif limit then
      for c : ctx_t do
        if WaitsFor(c, d) then
          Finish(c, StDieTimeout);
        end;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "reset, dies busy with untracked operations"
begin
  for c : ctx_t do
    ctx[c].phase := CtxFree;
    undefine ctx[c].die;
    undefine ctx[c].attempt;
    undefine ctx[c].soft_read;
    undefine ctx[c].offset;
    undefine ctx[c].tag;
    ctx[c].buffer := false;
    ctx[c].credit := false;
    ctx[c].sent := false;
    outstanding[c] := false;
    passed[c] := false;
    failed_soft[c] := false;
  end;
  for r : rank_t do
    undefine order[r];
  end;
  for d : die_t do
    dies[d].known := false;
    undefine dies[d].owner;
    dies[d].polling := false;
    undefine dies[d].cache;
    nand[d].busy := true;
    nand[d].fail := false;
    undefine nand[d].levels;
    undefine nand[d].page_ctx;
    undefine nand[d].page_offset;
  end;
  ClearOp();
  for i : slot_t do
    undefine douts[i];
  end;
  dout_count := 0;
  poll_report.valid := false;
  undefine poll_report.die;
  phy_error.valid := false;
  undefine phy_error.kind;
  undefine phy_error.die;
  undefine phy_error.ctx;
  phy_error.orphan := false;
  credits := 0;
  for t : tag_t do
    FreeTag(t);
  end;
  undefine buffer_owner;
  for k : soft_t do
    soft_applied[k] := false;
  end;
  consumer.state := SlotFree;
  undefine consumer.tag;
  undefine consumer.ctx;
  undefine consumer.attempt;
  consumer.cut := false;
  link_granted := false;
end;

-- -----------------------------------------------------------------------------
-- Host
-- -----------------------------------------------------------------------------
ruleset c : ctx_t; d : die_t do
rule "host request accepted"
  ctx[c].phase = CtxFree
==>
begin
  ctx[c].phase := CtxWait;
  ctx[c].die := d;
  ctx[c].attempt := 0;
  outstanding[c] := true;
  passed[c] := false;
  failed_soft[c] := false;
  if !isundefined(consumer.ctx) then
    if consumer.ctx = c then
      undefine consumer.ctx;
      undefine consumer.attempt;
    end;
  end;
  Enqueue(c);
end;
end;

ruleset c : ctx_t do
rule "host takes completion"
  ctx[c].phase = CtxPosted
==>
begin
  assert outstanding[c] "completion of a request that is not outstanding";
  outstanding[c] := false;
  ctx[c].phase := CtxFree;
  Dequeue(c);
end;
end;

rule "CMD.ABORT"
  exists c : ctx_t do Running(c) endexists
==>
begin
  Flush();
  poll_report.valid := false;
  undefine poll_report.die;
  phy_error.valid := false;
  undefine phy_error.kind;
  undefine phy_error.die;
  undefine phy_error.ctx;
  phy_error.orphan := false;
  for c : ctx_t do
    if Running(c) then
      Finish(c, StAborted);
    end;
  end;
  for d : die_t do
    MakeUnknown(d);
    undefine dies[d].owner;
    dies[d].polling := false;
  end;
  ReleaseBuffer();
end;

-- -----------------------------------------------------------------------------
-- Scheduler picks
-- -----------------------------------------------------------------------------
ruleset c : ctx_t; v : offset_t do
rule "pick read"
  Idle() & IsCandidate(c)
==>
var
  d : die_t;
begin
  d := ctx[c].die;
  if NeedsBuffer(c) then
    buffer_owner := c;
    ctx[c].buffer := true;
  end;
  assert ctx[c].attempt < HARD_LIMIT | ctx[c].buffer
    "soft read picked without a soft buffer";
  assert !nand[d].busy "read picked on a busy die";
  dies[d].owner := c;
  ctx[c].phase := CtxRead;
  ctx[c].offset := v;

  -- Page registers holding this request's older reads are stale now
  for e : die_t do
    if !isundefined(nand[e].page_ctx) then
      if nand[e].page_ctx = c then
        undefine nand[e].page_ctx;
        undefine nand[e].page_offset;
      end;
    end;
  end;

  op.kind := OpRead;
  op.die := d;
  op.ctx := c;
end;
end;

ruleset d : die_t do
rule "pick poll, entries accepted"
  Idle() & PollDue(d) & dout_count < DOUT_DEPTH
==>
begin
  dies[d].polling := true;
  PushDout(BurstPoll, d);
end;
end;

ruleset c : ctx_t do
rule "pick data-out needing no new credit, entries accepted"
  Idle() & dout_count < DOUT_DEPTH & ctx[c].phase = CtxDoutDue &
  dies[ctx[c].die].known & (!Delivering(c) | ctx[c].credit)
==>
begin
  assert IsOwner(c, ctx[c].die) "data-out picked by a request that does not own the die";
  ctx[c].phase := CtxDataOut;
  douts[dout_count].ctx := c;
  PushDout(BurstData, ctx[c].die);
  douts[dout_count - 1].deliver := Delivering(c);
end;
end;

ruleset c : ctx_t; t : tag_t do
rule "pick data-out taking a credit and a free tag, entries accepted"
  Idle() & dout_count < DOUT_DEPTH & ctx[c].phase = CtxDoutDue &
  dies[ctx[c].die].known & Delivering(c) & !ctx[c].credit & credits > 0 &
  tags[t].state = TagFree
==>
begin
  assert IsOwner(c, ctx[c].die) "data-out picked by a request that does not own the die";
  assert isundefined(ctx[c].tag) "second tag taken for one delivery";
  credits := credits - 1;
  ctx[c].credit := true;
  ctx[c].tag := t;
  tags[t].state := TagHeld;
  tags[t].ctx := c;
  ctx[c].phase := CtxDataOut;
  douts[dout_count].ctx := c;
  PushDout(BurstData, ctx[c].die);
  douts[dout_count - 1].deliver := true;
end;
end;

-- -----------------------------------------------------------------------------
-- Walker and PHY
-- -----------------------------------------------------------------------------
rule "read: level changes and array read accepted"
  op.kind = OpRead
==>
var
  d : die_t;
  c : ctx_t;
begin
  d := op.die;
  c := op.ctx;
  assert dies[d].known "read sent to a die of unknown state";
  assert !nand[d].busy "read sent to a busy die, which ignores it";
  if isundefined(dies[d].cache) | dies[d].cache != ctx[c].offset then
    nand[d].levels := ctx[c].offset;
  end;
  dies[d].cache := ctx[c].offset;
  nand[d].page_ctx := c;
  if isundefined(nand[d].levels) then
    undefine nand[d].page_offset;
  else
    nand[d].page_offset := nand[d].levels;
  end;
  nand[d].busy := true;
  nand[d].fail := false;
  ctx[c].phase := CtxSense;
  ClearOp();
end;

-- A busy die finishes its array read when a poll looks at it, because reads
-- and data-outs see the die only after a ready poll. The scheduler takes the
-- result with the beat, except the status fail of a sensing owner, whose
-- flush comes later so that the next burst can start.
ruleset finish : boolean; f : boolean; limit : boolean do
rule "poll status beat"
  dout_count > 0 & douts[0].kind = BurstPoll & !poll_report.valid &
  (finish | !f) & (nand[douts[0].die].busy | !finish) &
  (!limit | nand[douts[0].die].busy & !finish)
==>
var
  d : die_t;
  ready : boolean;
  fail : boolean;
  sensing : boolean;
begin
  d := douts[0].die;
  if finish then
    nand[d].busy := false;
    nand[d].fail := f;
  end;
  ready := !nand[d].busy;
  fail := ready & nand[d].fail;
  PopDout();
  sensing := false;
  if !isundefined(dies[d].owner) then
    sensing := ctx[dies[d].owner].phase = CtxSense;
  end;
  if ready & fail & sensing then
    poll_report.valid := true;
    poll_report.die := d;
  else
    TakePollResult(d, ready, fail, limit);
  end;
end;
end;

rule "first beat of a data-out"
  dout_count > 0 & douts[0].kind = BurstData & !douts[0].started
==>
var
  d : die_t;
  c : ctx_t;
  t : tag_t;
begin
  d := douts[0].die;
  c := douts[0].ctx;
  assert !nand[d].busy "data-out from a busy die returns no page";
  assert !isundefined(nand[d].page_ctx) & !isundefined(nand[d].page_offset)
    "data-out returns a stale page or one read at mixed levels";
  assert nand[d].page_ctx = c & nand[d].page_offset = ctx[c].offset
    "data-out returns another read's page";
  if douts[0].deliver then
    t := ctx[c].tag;
    assert consumer.state = SlotFree "delivery starts with no free slot at the consumer";
    assert ctx[c].credit "delivery starts without a credit";
    consumer.state := SlotReceiving;
    consumer.tag := t;
    consumer.ctx := c;
    consumer.attempt := ctx[c].attempt;
    consumer.cut := false;
    tags[t].state := TagSent;
    ctx[c].credit := false;
    ctx[c].sent := true;
    if ctx[c].attempt = HARD_LIMIT then
      for k : soft_t do
        assert k = SOFT_READS - 1 | soft_applied[k]
          "soft delivery combines a buffer that misses a read";
      end;
    end;
  else
    assert !isundefined(buffer_owner) "soft read with no buffer";
    assert buffer_owner = c "soft read into a buffer held by another request";
    if ctx[c].soft_read = 0 then
      for k : soft_t do
        soft_applied[k] := false;
      end;
    else
      assert !soft_applied[ctx[c].soft_read] "soft read applied twice to its buffer";
    end;
    soft_applied[ctx[c].soft_read] := true;
  end;
  douts[0].started := true;
end;

rule "last beat of a data-out"
  dout_count > 0 & douts[0].kind = BurstData & douts[0].started
==>
var
  d : die_t;
  c : ctx_t;
begin
  d := douts[0].die;
  c := douts[0].ctx;
  PopDout();
  undefine dies[d].owner;
  if Delivering(c) then
    consumer.state := SlotOwes;
    tags[ctx[c].tag].state := TagEnded;
    ctx[c].phase := CtxVerdict;
    if ctx[c].attempt = HARD_LIMIT then
      ReleaseBuffer();
      ctx[c].buffer := false;
    end;
  else
    ctx[c].soft_read := ctx[c].soft_read + 1;
    ctx[c].phase := CtxWait;
  end;
  undefine ctx[c].offset;
end;

rule "data-out burst breaks the length rule"
  dout_count > 0 & douts[0].kind = BurstData & !phy_error.valid
==>
var
  c : ctx_t;
  t : tag_t;
begin
  c := douts[0].ctx;
  if douts[0].deliver then
    t := ctx[c].tag;
    if !douts[0].started then
      assert consumer.state = SlotFree "closing beat with no free slot at the consumer";
      consumer.state := SlotReceiving;
      consumer.tag := t;
      consumer.ctx := c;
      consumer.attempt := ctx[c].attempt;
      ctx[c].credit := false;
      ctx[c].sent := true;
    end;
    CloseDelivery(c, false);
  end;
  phy_error.valid := true;
  phy_error.orphan := false;
  phy_error.kind := ErrLength;
  phy_error.die := douts[0].die;
  phy_error.ctx := c;
  PopDout();
end;

rule "PHY watchdog expires"
  !phy_error.valid & (dout_count > 0 | op.kind != OpNone)
==>
var
  d : die_t;
begin
  phy_error.valid := true;
  phy_error.orphan := false;
  phy_error.kind := ErrTimeout;
  if dout_count > 0 then
    d := douts[0].die;
    if douts[0].kind = BurstData then
      phy_error.ctx := douts[0].ctx;
    elsif !isundefined(dies[d].owner) then
      phy_error.ctx := dies[d].owner;
    else
      undefine phy_error.ctx;
    end;
  else
    d := op.die;
    phy_error.ctx := op.ctx;
  end;
  phy_error.die := d;
end;

-- -----------------------------------------------------------------------------
-- Scheduler reports
-- -----------------------------------------------------------------------------
rule "scheduler takes a status fail"
  poll_report.valid
==>
var
  d : die_t;
begin
  d := poll_report.die;
  poll_report.valid := false;
  undefine poll_report.die;
  TakePollResult(d, true, true, false);
end;

rule "scheduler takes a PHY error"
  phy_error.valid
==>
var
  d : die_t;
  c : ctx_t;
  s : status_e;
begin
  d := phy_error.die;
  if phy_error.kind = ErrLength then
    s := StPhyLength;
  else
    s := StPhyTimeout;
  end;
  Flush();
  if !isundefined(phy_error.ctx) then
    c := phy_error.ctx;
    assert Running(c) "PHY error blames a request that is not running";
    Finish(c, s);
  elsif !phy_error.orphan then
    for e : ctx_t do
      if WaitsFor(e, d) then
        Finish(e, s);
      end;
    end;
  end;
  MakeUnknown(d);
  phy_error.valid := false;
  undefine phy_error.kind;
  undefine phy_error.die;
  undefine phy_error.ctx;
  phy_error.orphan := false;
end;

ruleset c : ctx_t do
rule "VERDICT_TIMEOUT expires"
  ctx[c].phase = CtxVerdict
==>
begin
  Finish(c, StVerdictTimeout);
end;
end;

-- -----------------------------------------------------------------------------
-- Consumer
-- -----------------------------------------------------------------------------
rule "link up, consumer grants its free slots"
  !link_granted
==>
begin
  credits := SLOT_COUNT;
  link_granted := true;
end;

-- The credit comes back with the verdict. A later credit only delays the
-- next delivery, and its meeting with a pick is in the pipeline model.
ruleset pass : boolean do
rule "consumer returns a verdict and the credit"
  consumer.state = SlotOwes
==>
var
  t : tag_t;
  c : ctx_t;
  current : boolean;
begin
  t := consumer.tag;

  -- What the consumer knows of the delivery
  current := false;
  if !isundefined(consumer.ctx) & !consumer.cut then
    c := consumer.ctx;
    if ctx[c].phase = CtxVerdict then
      current := ctx[c].attempt = consumer.attempt;
    end;
  end;
  if current then
    if pass then
      passed[c] := true;
    elsif consumer.attempt = HARD_LIMIT then
      failed_soft[c] := true;
    end;
  end;

  -- Matching in the block
  assert tags[t].state != TagFree "verdict for a tag that is not reserved";
  assert tags[t].state = TagEnded "verdict for a delivery that has not sent its last beat";
  if Matches(t) then
    assert current "verdict matched to a delivery other than the one it judged";
    assert consumer.ctx = tags[t].ctx "verdict matched to another request's delivery";
  end;
  TakeVerdict(t, pass);

  consumer.state := SlotFree;
  undefine consumer.tag;
  undefine consumer.ctx;
  undefine consumer.attempt;
  consumer.cut := false;
  credits := credits + 1;
end;
end;

-- A passing verdict for a delivery that is still open, the stray that could
-- do harm
ruleset t : tag_t do
rule "stray verdict"
  tags[t].state = TagHeld | tags[t].state = TagSent
==>
begin
  TakeVerdict(t, true);
end;
end;

-- -----------------------------------------------------------------------------
-- Progress
-- -----------------------------------------------------------------------------
-- Guards of the rules that move a request on without an error, a timeout,
-- an abort or a new request
function ProductiveStep() : boolean;
begin
  if op.kind = OpRead | poll_report.valid | phy_error.valid |
     consumer.state = SlotOwes | !link_granted then
    return true;
  end;
  if dout_count > 0 then
    return douts[0].kind = BurstData | !poll_report.valid;
  end;
  if !Idle() then
    return false;
  end;
  return exists c : ctx_t do
           IsCandidate(c) |
           ctx[c].phase = CtxDoutDue & dies[ctx[c].die].known &
             (!Delivering(c) | ctx[c].credit |
              credits > 0 & exists t : tag_t do tags[t].state = TagFree endexists)
         endexists |
         exists d : die_t do PollDue(d) endexists;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "a die has one owner, the request whose read it runs"
  forall d : die_t do
    forall c : ctx_t do
      (Owning(c) & ctx[c].die = d) = IsOwner(c, d)
    endforall
  endforall;

invariant "a die of unknown state gets nothing but polls"
  (op.kind != OpRead | dies[op.die].known) &
  forall i : slot_t do
    i >= dout_count | douts[i].kind = BurstPoll | dies[douts[i].die].known
  endforall;

invariant "operations on the channel belong to the die's owner"
  (op.kind != OpRead | IsOwner(op.ctx, op.die)) &
  forall i : slot_t do
    i >= dout_count | douts[i].kind = BurstPoll | IsOwner(douts[i].ctx, douts[i].die)
  endforall;

invariant "every credit is in the count, held by a request or at the consumer"
  credits + HeldCredits() + (consumer.state = SlotFree ? 0 : 1) =
  (link_granted ? SLOT_COUNT : 0);

invariant "a reserved tag has one delivery and the consumer agrees"
  forall t : tag_t do
    (tags[t].state = TagFree) = isundefined(tags[t].ctx) &
    (tags[t].state != TagHeld |
       (ctx[tags[t].ctx].credit & !isundefined(ctx[tags[t].ctx].tag) &
        ctx[tags[t].ctx].tag = t)) &
    ((tags[t].state = TagSent | tags[t].state = TagEnded) =
       ((consumer.state = SlotReceiving | consumer.state = SlotOwes) &
        consumer.tag = t))
  endforall &
  forall c : ctx_t do
    isundefined(ctx[c].tag) |
      (tags[ctx[c].tag].state != TagFree & tags[ctx[c].tag].ctx = c)
  endforall;

invariant "tags in use never exceed the credits outside the count"
  ReservedTags() + credits <= SLOT_COUNT;

invariant "one soft buffer, held by one request"
  forall c : ctx_t do
    ctx[c].buffer = (!isundefined(buffer_owner) & buffer_owner = c)
  endforall;

invariant "a request is outstanding from acceptance to its completion"
  forall c : ctx_t do
    outstanding[c] = (ctx[c].phase != CtxFree)
  endforall;

invariant "a running request always has a step that needs no error or timeout"
  !(exists c : ctx_t do Running(c) endexists) | ProductiveStep();

liveness "running requests can always drain"
  forall c : ctx_t do
    !Running(c)
  endforall;

-- -----------------------------------------------------------------------------
-- Reachability of the colliding cases
-- -----------------------------------------------------------------------------
cover "both dies sensing"
  forall d : die_t do nand[d].busy & !isundefined(dies[d].owner) endforall;

cover "soft request waits while another holds the buffer on its die"
  exists a : ctx_t do exists b : ctx_t do
    a != b & ctx[a].buffer & ctx[a].phase = CtxWait & ctx[b].phase = CtxWait &
    NeedsBuffer(b) & ctx[b].die = ctx[a].die
  endexists endexists;

cover "cut delivery awaits its verdict while its request runs on"
  exists t : tag_t do
    tags[t].state = TagEnded & Running(tags[t].ctx) &
    ctx[tags[t].ctx].phase != CtxVerdict & ctx[tags[t].ctx].phase != CtxDataOut
  endexists;

cover "tag reserved after its request completed"
  exists t : tag_t do
    tags[t].state = TagEnded & !Running(tags[t].ctx)
  endexists;

cover "status fail pending while a delivery streams"
  poll_report.valid & dout_count > 0 & douts[0].started & douts[0].deliver;

cover "soft delivery streams"
  dout_count > 0 & douts[0].started & douts[0].deliver &
  ctx[douts[0].ctx].attempt = HARD_LIMIT;

cover "unknown die polled while its last read still senses"
  exists d : die_t do
    !dies[d].known & dies[d].polling & nand[d].busy
  endexists;
