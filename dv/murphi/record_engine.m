-- Record engine read-modify-write pipeline, cycle by cycle

const
  NREC: 2;
  MAXREF: 2;

type
  RecId: 0..NREC-1;
  Ref: 0..MAXREF;
  Op: enum { IDLE, CREATE, READ, DECREMENT };
  Stage: enum { S_NONE, S_READ, S_MODIFY, S_WRITE };

  Word: record
    refcount: Ref;
  end;

var
  ram: array [RecId] of Word;
  -- engine pipeline
  stage: Stage;
  op: Op;
  target: RecId;
  data: Ref;
  -- free-list view: a record is free, live or being freed
  live: array [RecId] of boolean;
  expected: array [RecId] of Ref;
  pending_dec: array [RecId] of Ref;
  freed: array [RecId] of 0..1;

startstate "reset"
begin
  for r: RecId do
    ram[r].refcount := 0;
    live[r] := false;
    expected[r] := 0;
    pending_dec[r] := 0;
    freed[r] := 0;
  endfor;
  stage := S_NONE;
  op := IDLE;
  undefine target;
  undefine data;
endstartstate;

-- Decrement requests arrive from deq and qman
ruleset r: RecId do
  rule "request decrement"
    live[r] & expected[r] > pending_dec[r]
  ==>
  begin
    pending_dec[r] := pending_dec[r] + 1;
  endrule;
endruleset;

-- One clock: the engine advances, or grants a new request when idle
ruleset r: RecId; choice: Op; count: 1..MAXREF do
  rule "clock"
    true
  ==>
  begin
    if stage = S_READ then
      data := ram[target].refcount;
      stage := S_MODIFY;
    elsif stage = S_MODIFY then
      assert data > 0 "decrement of a zero count";
      data := data - 1;
      stage := S_WRITE;
    elsif stage = S_WRITE then
      ram[target].refcount := data;
      if data = 0 then
        live[target] := false;
        freed[target] := freed[target] + 1;
      endif;
      stage := S_NONE;
      op := IDLE;
      undefine target;
      undefine data;
    else
      -- Grant order: decrement, read, create
      if choice = DECREMENT & pending_dec[r] > 0 then
        pending_dec[r] := pending_dec[r] - 1;
        expected[r] := expected[r] - 1;
        op := DECREMENT;
        target := r;
        stage := S_READ;
      elsif choice = READ & live[r] then
        assert ram[r].refcount = expected[r] "read of a stale record";
      elsif choice = CREATE & !live[r] & freed[r] <= 1 then
        ram[r].refcount := count;
        live[r] := true;
        expected[r] := count;
        freed[r] := 0;
      endif;
    endif;
  endrule;
endruleset;

invariant "idle engine holds the expected counts"
  stage = S_NONE -> forall r: RecId do live[r] -> ram[r].refcount = expected[r] endforall;

invariant "count never below outstanding decrements"
  forall r: RecId do live[r] -> expected[r] >= pending_dec[r] endforall;

invariant "freed exactly once"
  forall r: RecId do freed[r] <= 1 endforall;

invariant "a free record has no decrement waiting"
  forall r: RecId do !live[r] -> pending_dec[r] = 0 endforall;
