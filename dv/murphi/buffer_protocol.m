-- Buffer and record protocol between enq, qman, deq, alloc and the memory

const
  NBUF: 3;
  NREC: 2;
  NQ: 2;
  NW: 2;
  ND: 2;
  MAXCHAIN: 2;
  BQ: 3;
  RQ: 4;

type
  BufId: 0..NBUF-1;
  RecId: 0..NREC-1;
  QId: 0..NQ-1;
  WId: 0..NW-1;
  DId: 0..ND-1;
  ChainLen: 0..MAXCHAIN;
  ChainPos: 0..MAXCHAIN-1;
  Count: 0..NQ+ND;
  BKind: enum { BFREE, BPENDING, BWRITING, BHELD };

  BufState: record
    kind: BKind;
    owner: 0..1;
    writes: 0..1;
    reads: 0..ND;
  end;

  WriterState: record
    active: boolean;
    chain: array [ChainPos] of BufId;
    length: ChainLen;
    issued: ChainLen;
    answered: ChainLen;
    failed: boolean;
    copies: array [QId] of boolean;
  end;

  RecordState: record
    used: boolean;
    refcount: Count;
    chain: array [ChainPos] of BufId;
    length: ChainLen;
    poison: boolean;
  end;

  QueueState: record
    count: 0..NREC;
    entries: array [0..NREC-1] of RecId;
  end;

  ReaderState: record
    busy: boolean;
    rec: RecId;
    queue: QId;
    issued: ChainLen;
    outstanding: 0..MAXCHAIN;
    aborted: boolean;
  end;

  WriteResp: record
    writer: WId;
    buffer: BufId;
  end;

  ReadResp: record
    reader: DId;
    buffer: BufId;
  end;

var
  buf: array [BufId] of BufState;
  wr: array [WId] of WriterState;
  rec: array [RecId] of RecordState;
  q: array [QId] of QueueState;
  rd: array [DId] of ReaderState;
  bfifo: array [0..BQ-1] of WriteResp;
  bcount: 0..BQ;
  rfifo: array [0..RQ-1] of ReadResp;
  rcount: 0..RQ;
  reserved: 0..NW;

-- Helpers

function references(r: RecId): 0..NQ*NREC+ND;
var n: 0..NQ*NREC+ND;
begin
  n := 0;
  for qi: QId do
    for i: 0..NREC-1 do
      if i < q[qi].count then
        if q[qi].entries[i] = r then n := n + 1; endif;
      endif;
    endfor;
  endfor;
  for d: DId do
    if rd[d].busy then
      if rd[d].rec = r then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function free_buffers(): 0..NBUF;
var n: 0..NBUF;
begin
  n := 0;
  for b: BufId do
    if buf[b].kind = BFREE then n := n + 1; endif;
  endfor;
  return n;
end;

function free_records(): 0..NREC;
var n: 0..NREC;
begin
  n := 0;
  for r: RecId do
    if !rec[r].used then n := n + 1; endif;
  endfor;
  return n;
end;

function in_flight(): boolean;
begin
  return bcount > 0 | rcount > 0;
end;

procedure clear_writer(w: WId);
begin
  wr[w].active := false;
  undefine wr[w].chain;
  undefine wr[w].length;
  undefine wr[w].issued;
  undefine wr[w].answered;
  undefine wr[w].failed;
  undefine wr[w].copies;
end;

procedure clear_record(r: RecId);
begin
  rec[r].used := false;
  undefine rec[r].refcount;
  undefine rec[r].chain;
  undefine rec[r].length;
  undefine rec[r].poison;
end;

procedure clear_reader(d: DId);
begin
  rd[d].busy := false;
  undefine rd[d].rec;
  undefine rd[d].queue;
  undefine rd[d].issued;
  undefine rd[d].outstanding;
  undefine rd[d].aborted;
end;

procedure return_chain(length: ChainLen; chain: array [ChainPos] of BufId);
begin
  for i: ChainPos do
    if i < length then
      assert buf[chain[i]].writes = 0 "chain returned with a write outstanding";
      assert buf[chain[i]].reads = 0 "chain returned with a read outstanding";
      buf[chain[i]].kind := BPENDING;
      undefine buf[chain[i]].owner;
    endif;
  endfor;
end;

-- Record engine decrement, atomic
procedure decrement(r: RecId);
begin
  assert rec[r].used "decrement of a free record";
  assert rec[r].refcount > 0 "decrement below zero";
  rec[r].refcount := rec[r].refcount - 1;
  if rec[r].refcount = 0 & !rec[r].poison then
    return_chain(rec[r].length, rec[r].chain);
    clear_record(r);
  endif;
end;

procedure pop_queue(qi: QId);
begin
  for i: 0..NREC-2 do
    if i + 1 < q[qi].count then
      q[qi].entries[i] := q[qi].entries[i + 1];
    else
      undefine q[qi].entries[i];
    endif;
  endfor;
  undefine q[qi].entries[NREC - 1];
  q[qi].count := q[qi].count - 1;
end;

procedure reset_all();
begin
  for b: BufId do
    buf[b].kind := BFREE;
    undefine buf[b].owner;
    buf[b].writes := 0;
    buf[b].reads := 0;
  endfor;
  for w: WId do clear_writer(w); endfor;
  for r: RecId do clear_record(r); endfor;
  for qi: QId do
    q[qi].count := 0;
    undefine q[qi].entries;
  endfor;
  for d: DId do clear_reader(d); endfor;
  undefine bfifo;
  bcount := 0;
  undefine rfifo;
  rcount := 0;
  reserved := 0;
end;

startstate "reset"
  reset_all();
endstartstate;

-- Admission and write start: one or two buffers, copies to one or both queues
ruleset w: WId; length: 1..MAXCHAIN; mask: 1..3 do
  rule "admit packet"
    !wr[w].active & free_buffers() >= length & free_records() > reserved
  ==>
  var k: ChainLen;
  begin
    wr[w].active := true;
    wr[w].length := length;
    wr[w].issued := 0;
    wr[w].answered := 0;
    wr[w].failed := false;
    wr[w].copies[0] := (mask = 1 | mask = 3);
    wr[w].copies[1] := (mask = 2 | mask = 3);
    undefine wr[w].chain;
    k := 0;
    for b: BufId do
      if k < length & buf[b].kind = BFREE then
        buf[b].kind := BWRITING;
        buf[b].owner := w;
        wr[w].chain[k] := b;
        k := k + 1;
      endif;
    endfor;
    reserved := reserved + 1;
  endrule;
endruleset;

-- Write burst per buffer
ruleset w: WId do
  rule "write burst"
    wr[w].active & wr[w].issued < wr[w].length & bcount < BQ
  ==>
  var b: BufId;
  begin
    b := wr[w].chain[wr[w].issued];
    assert buf[b].kind = BWRITING & buf[b].owner = w "write to a buffer the writer does not own";
    buf[b].writes := buf[b].writes + 1;
    bfifo[bcount].writer := w;
    bfifo[bcount].buffer := b;
    bcount := bcount + 1;
    wr[w].issued := wr[w].issued + 1;
  endrule;
endruleset;

-- Write response in order, OKAY or SLVERR
ruleset okay: boolean do
  rule "write response"
    bcount > 0
  ==>
  var w: WId; b: BufId;
  begin
    w := bfifo[0].writer;
    b := bfifo[0].buffer;
    assert wr[w].active & wr[w].answered < wr[w].issued "unexpected write response";
    buf[b].writes := buf[b].writes - 1;
    wr[w].answered := wr[w].answered + 1;
    if !okay then wr[w].failed := true; endif;
    for i: 0..BQ-2 do
      if i + 1 < bcount then bfifo[i] := bfifo[i + 1]; else undefine bfifo[i]; endif;
    endfor;
    undefine bfifo[BQ - 1];
    bcount := bcount - 1;
  endrule;
endruleset;

-- Visibility after the last response, or abandon
ruleset w: WId do
  rule "packet complete"
    wr[w].active & wr[w].answered = wr[w].length
  ==>
  var r: RecId; found: boolean; n: Count;
  begin
    reserved := reserved - 1;
    if wr[w].failed then
      return_chain(wr[w].length, wr[w].chain);
    else
      found := false;
      for x: RecId do
        if !found & !rec[x].used then r := x; found := true; endif;
      endfor;
      assert found "no record for a reserved packet";
      n := 0;
      for qi: QId do
        if wr[w].copies[qi] then n := n + 1; endif;
      endfor;
      rec[r].used := true;
      rec[r].refcount := n;
      undefine rec[r].chain;
      for i: ChainPos do
        if i < wr[w].length then rec[r].chain[i] := wr[w].chain[i]; endif;
      endfor;
      rec[r].length := wr[w].length;
      rec[r].poison := false;
      for i: ChainPos do
        if i < wr[w].length then
          buf[wr[w].chain[i]].kind := BHELD;
          buf[wr[w].chain[i]].owner := r;
        endif;
      endfor;
      for qi: QId do
        if wr[w].copies[qi] then
          assert q[qi].count < NREC "queue overflow";
          q[qi].entries[q[qi].count] := r;
          q[qi].count := q[qi].count + 1;
        endif;
      endfor;
    endif;
    clear_writer(w);
  endrule;
endruleset;

-- Splice of a returned chain onto the free list
ruleset b: BufId do
  rule "splice"
    buf[b].kind = BPENDING
  ==>
  begin
    buf[b].kind := BFREE;
  endrule;
endruleset;

-- Pop of a queue head to a reader slot
ruleset qi: QId; d: DId do
  rule "pop"
    q[qi].count > 0 & !rd[d].busy
  ==>
  begin
    rd[d].busy := true;
    rd[d].rec := q[qi].entries[0];
    rd[d].queue := qi;
    rd[d].issued := 0;
    rd[d].outstanding := 0;
    rd[d].aborted := false;
    pop_queue(qi);
  endrule;
endruleset;

-- Age drop before any read
ruleset d: DId do
  rule "age drop"
    rd[d].busy & rd[d].issued = 0
  ==>
  begin
    decrement(rd[d].rec);
    clear_reader(d);
  endrule;
endruleset;

-- Read burst per buffer
ruleset d: DId do
  rule "read burst"
    rd[d].busy & !rd[d].aborted & rd[d].issued < rec[rd[d].rec].length & rcount < RQ
  ==>
  var b: BufId;
  begin
    b := rec[rd[d].rec].chain[rd[d].issued];
    assert buf[b].kind = BHELD & buf[b].owner = rd[d].rec "read of a buffer the record does not hold";
    assert buf[b].writes = 0 "read overtakes a write";
    buf[b].reads := buf[b].reads + 1;
    rfifo[rcount].reader := d;
    rfifo[rcount].buffer := b;
    rcount := rcount + 1;
    rd[d].issued := rd[d].issued + 1;
    rd[d].outstanding := rd[d].outstanding + 1;
  endrule;
endruleset;

-- Read response in order, OKAY or SLVERR
ruleset okay: boolean do
  rule "read response"
    rcount > 0
  ==>
  var d: DId; b: BufId;
  begin
    d := rfifo[0].reader;
    b := rfifo[0].buffer;
    assert rd[d].busy & rd[d].outstanding > 0 "unexpected read response";
    buf[b].reads := buf[b].reads - 1;
    rd[d].outstanding := rd[d].outstanding - 1;
    if !okay then rd[d].aborted := true; endif;
    for i: 0..RQ-2 do
      if i + 1 < rcount then rfifo[i] := rfifo[i + 1]; else undefine rfifo[i]; endif;
    endfor;
    undefine rfifo[RQ - 1];
    rcount := rcount - 1;
  endrule;
endruleset;

-- Uncorrectable link word met by the reader
ruleset d: DId do
  rule "poison"
    rd[d].busy & !rd[d].aborted & rd[d].issued > 0
  ==>
  begin
    rd[d].aborted := true;
    rec[rd[d].rec].poison := true;
  endrule;
endruleset;

-- Copy finish after its last read beat
ruleset d: DId do
  rule "copy finish"
    rd[d].busy & rd[d].issued > 0 & rd[d].outstanding = 0 &
    (rd[d].aborted | rd[d].issued = rec[rd[d].rec].length)
  ==>
  begin
    decrement(rd[d].rec);
    clear_reader(d);
  endrule;
endruleset;

-- Flush of one queued copy
ruleset qi: QId do
  rule "flush"
    q[qi].count > 0
  ==>
  var r: RecId;
  begin
    r := q[qi].entries[0];
    pop_queue(qi);
    decrement(r);
  endrule;
endruleset;

-- Datapath soft reset once every AXI4 transaction has completed
rule "soft reset"
  !in_flight()
==>
begin
  reset_all();
endrule;

-- Ownership: each buffer belongs to exactly one place
invariant "buffer ownership"
  forall b: BufId do
    (buf[b].kind = BWRITING ->
       (wr[buf[b].owner].active &
        exists i: ChainPos do i < wr[buf[b].owner].length & wr[buf[b].owner].chain[i] = b endexists)) &
    (buf[b].kind = BHELD ->
       (rec[buf[b].owner].used &
        exists i: ChainPos do i < rec[buf[b].owner].length & rec[buf[b].owner].chain[i] = b endexists))
  endforall;

invariant "chains disjoint"
  forall r1: RecId do forall r2: RecId do
    (r1 != r2 & rec[r1].used & rec[r2].used) ->
      forall i: ChainPos do forall j: ChainPos do
        (i < rec[r1].length & j < rec[r2].length) -> rec[r1].chain[i] != rec[r2].chain[j]
      endforall endforall
  endforall endforall;

invariant "free buffers idle"
  forall b: BufId do
    (buf[b].kind = BFREE | buf[b].kind = BPENDING) -> (buf[b].writes = 0 & buf[b].reads = 0)
  endforall;

invariant "reference count"
  forall r: RecId do
    rec[r].used -> rec[r].refcount = references(r)
  endforall;

invariant "queued records used"
  forall qi: QId do forall i: 0..NREC-1 do
    i < q[qi].count -> rec[q[qi].entries[i]].used
  endforall endforall;
