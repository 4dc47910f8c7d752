-- SIZES
const
  Words: 2;                     -- one bank of two words (BankWords)
  Values: 4;                    -- word data, bit 0 the low byte and bit 1 the high byte
  ScrubStarve: 2;
  InputEntries: 2;
  RspEntries: 3;                -- response entries, three keep the full rate
  Ids: 2;                       -- request numbers after the next push, enough to see a swap
  Scrubber: 1;                  -- 0 raises no scrub read
  MaxFlips: 2;                  -- flipped bits in a run
  Upsets: 1;                    -- upsets in a run, each of one or two bits
  SingleUpsets: 1;              -- 0 leaves out upsets of one bit
  DoubleUpsets: 1;              -- 0 leaves out upsets of two bits
  MemoryUpsets: 1;              -- 0 keeps upsets out of the macro words
  HeldUpsets: 1;                -- 0 keeps upsets out of held write data and write-back words
  Inits: 1;                     -- 0 leaves out software starts of the init sweep
  Injections: 1;                -- arms in a run
  Partials: 1;                  -- 0 leaves out partial writes
  Requests: 8;                  -- reads, full writes of 3, partial writes of the low byte
  WriteBackWithin: 5;           -- cycles from loading to writing, ScrubStarve + 3
  ScrubWithin: 6;               -- cycles from raising to issue, ScrubStarve + 4
  HeadWaitLimit: 4;             -- cycles the oldest request may wait with a free slot
  DrainLimit: 8;                -- host-ready cycles from an init start to its sweep

-- BEHAVIOUR SWITCHES
  Cancel: 1;                    -- 0 lets a write-back survive a younger host write
  Hazard: 1;                    -- 0 issues a request to the word of the partial write in decode
  InitClear: 1;                 -- 0 keeps the write-back registers across the init sweep
  InitDrain: 1;                 -- 0 starts the sweep without waiting for accesses in flight
  InitWaitsForWriteBack: 0;     -- 1 starts the sweep only once the write-back registers are empty
  InjectMarked: 1;              -- 0 hits the next host write stored after arming
  HeldCheck: 1;                 -- 0 merges the held bytes of a partial write unchecked
  ScrubStarveFirst: 1;          -- 0 drops the starving scrub read from the port schedule

type
  Word: 0..Words-1;
  Value: 0..Values-1;
  Flips: 0..2;
  Id: 0..Ids-1;
  Strobe: 0..1;                 -- 0 none, 1 low byte
  Op: enum { Read, Full, Partial };
  InitState: enum { Off, Drain, Sweep };

  -- encoded word, with the number of flipped bits it carries
  Code: record
    data: Value;
    errors: Flips;
  end;

  Request: record
    valid: boolean;
    op: Op;
    word: Word;
    held: Code;                 -- encoded write data
    strobe: Strobe;
    marked: boolean;
    target: boolean;            -- reference: the write the injection must hit
    id: Id;
  end;

  Access: record
    valid: boolean;
    scrub: boolean;
    op: Op;
    word: Word;
    raw: Code;                  -- macro word read at issue
    held: Code;
    strobe: Strobe;
    marked: boolean;
    target: boolean;
    id: Id;
  end;

  MergeWrite: record
    valid: boolean;
    word: Word;
    code: Code;
    marked: boolean;
    target: boolean;
  end;

  WriteBack: record
    valid: boolean;
    word: Word;
    code: Code;
    wait: 0..WriteBackWithin;
    stale: boolean;             -- a host write or the sweep wrote the word after its read
  end;

  ScrubRequest: record
    valid: boolean;
    wait: 0..ScrubWithin;
  end;

var
  memory: array [Word] of Code;
  input: array [0..InputEntries-1] of Request;
  decode: Access;
  merge: MergeWrite;
  reserved: boolean;            -- port reserved this cycle for a merge write
  writeBack: WriteBack;
  scrub: ScrubRequest;
  position: Word;
  init: InitState;
  sweepIndex: Word;
  buffered: 0..RspEntries;
  promised: 0..RspEntries;
  acceptNext: Id;
  armed: boolean;
  injectWeight: Flips;
  storePending: boolean;        -- arm seen, no host write stored yet

  -- reference, not in hardware
  expected: array [Word] of Value;
  outstanding: 0..InputEntries+1+RspEntries;
  initPending: boolean;
  initAfter: 0..InputEntries+1; -- pushes still due before the sweep
  markPending: boolean;
  flips: 0..MaxFlips;
  upsets: 0..Upsets;
  injections: 0..Injections;
  headWait: 0..HeadWaitLimit;
  drain: 0..DrainLimit;

-- HELPERS
function lowByte(v: Value): 0..1;
begin
  return v % 2;
end;

function highByte(v: Value): 0..1;
begin
  return v / 2;
end;

function merged(old: Value; new: Value; s: Strobe): Value;
begin
  if s = 1 then
    return 2 * highByte(old) + lowByte(new);
  end;
  return old;
end;

-- the held byte as an unchecked merge takes it when the upset hit that byte
function flipped(v: Value; s: Strobe): Value;
begin
  if s = 1 then
    return 2 * highByte(v) + 1 - lowByte(v);
  end;
  return v;
end;

procedure clearRequest(i: 0..InputEntries-1);
begin
  undefine input[i];
  input[i].valid := false;
end;

procedure clearWriteBack();
begin
  undefine writeBack;
  writeBack.valid := false;
end;

function count(): 0..InputEntries;
var n: 0..InputEntries;
begin
  n := 0;
  for i: 0..InputEntries-1 do
    if input[i].valid then n := n + 1; end;
  end;
  return n;
end;

-- a partial write to the word issued in the cycle before
function held(w: Word): boolean;
begin
  return Hazard = 1 & decode.valid & !decode.scrub & decode.op = Partial & decode.word = w;
end;

function idle(): boolean;
begin
  return !input[0].valid & !input[1].valid & !decode.valid & !reserved & !merge.valid;
end;

function allowed(weight: Flips): boolean;
begin
  return flips + weight <= MaxFlips & ((weight = 1 & SingleUpsets = 1) | (weight = 2 & DoubleUpsets = 1));
end;

-- A host write is stored with the injection mask when it is the marked write. The
-- faulty rule hits whichever host write is stored first after arming.
procedure store(w: Word; c: Code; marked: boolean; target: boolean);
var hit: boolean;
begin
  if InjectMarked = 1 then
    hit := marked;
  else
    hit := storePending;
  end;
  memory[w] := c;
  if hit then
    assert markPending & target "injection hits the marked write";
    markPending := false;
    storePending := false;
    memory[w].errors := c.errors + injectWeight;
    undefine injectWeight;
  end;
end;

-- START
startstate
begin
  for w: Word do
    memory[w].data := 0;
    memory[w].errors := 0;
    expected[w] := 0;
  end;
  for i: 0..InputEntries-1 do
    clearRequest(i);
  end;
  undefine decode;
  decode.valid := false;
  undefine merge;
  merge.valid := false;
  reserved := false;
  clearWriteBack();
  undefine scrub;
  scrub.valid := false;
  position := 0;
  init := Off;
  undefine sweepIndex;
  buffered := 0;
  promised := 0;
  acceptNext := 0;
  armed := false;
  undefine injectWeight;
  storePending := false;
  outstanding := 0;
  initPending := false;
  undefine initAfter;
  markPending := false;
  flips := 0;
  upsets := 0;
  injections := 0;
  headWait := 0;
  drain := 0;
end;

-- CLOCK
-- One rule is one cycle. Its inputs are the request taken at its end (0 none, then reads,
-- full writes and partial writes), the response port ready and a scrub request raised at
-- its end. Every decision is made on the state as the cycle starts.
ruleset request: 0..Requests; ready: boolean; raise: boolean do
  rule "cycle"
    (request = 0 | (count() < InputEntries & init = Off & (Partials = 1 | request <= 4)))
  ==>
  var issued: Access;
      hostIssue: boolean;
      writeWord: Word;
      hostWrite: boolean;
      wbWritten: boolean;
      scrubIssue: boolean;
      slotFree: boolean;
      popped: boolean;
      swept: boolean;
      correction: boolean;
      correctWord: Word;
      correctData: Value;
      loaded: boolean;
      wbValid: boolean;
      wbRepeat: boolean;
      wbFreed: boolean;
      nextMerge: MergeWrite;
      failed: boolean;
      heldData: Value;
      entry: Request;
      selector: 0..Requests-1;
  begin
    undefine issued;
    issued.valid := false;
    hostIssue := false;
    hostWrite := false;
    undefine writeWord;
    wbWritten := false;
    scrubIssue := false;
    swept := false;
    correction := false;
    undefine correctWord;
    undefine correctData;
    undefine nextMerge;
    nextMerge.valid := false;
    slotFree := buffered + promised < RspEntries;
    loaded := false;

    -- init sweep starts once nothing is in flight
    if init = Drain & ((idle() & (InitWaitsForWriteBack = 0 | !writeBack.valid)) | InitDrain = 0) then
      init := Sweep;
      sweepIndex := 0;
      if InitClear = 1 then
        clearWriteBack();
      end;
    end;

    -- DECODE
    if decode.valid & decode.scrub then
      if decode.raw.errors = 1 then
        correction := true;
        correctWord := decode.word;
        correctData := decode.raw.data;
      end;
    elsif decode.valid then
      assert outstanding > buffered "one response per request";
      assert decode.id = 0 "responses in request order";
      for i: 0..InputEntries-1 do
        if input[i].valid then
          input[i].id := (input[i].id + Ids - 1) % Ids;
        end;
      end;
      acceptNext := (acceptNext + Ids - 1) % Ids;
      promised := promised - 1;
      buffered := buffered + 1;
      alias a: decode; w: decode.word do
        switch a.op
        case Read:
          if a.raw.errors = 1 then
            correction := true;
            correctWord := w;
            correctData := a.raw.data;
          end;
        case Full:
        case Partial:
          failed := a.raw.errors = 2 | (a.held.errors = 2 & HeldCheck = 1);
          heldData := a.held.data;
          if HeldCheck = 0 & a.held.errors > 0 then
            heldData := flipped(heldData, a.strobe);
          end;
          if failed then
            if a.target then
              markPending := false;
              undefine injectWeight;
            end;
          else
            nextMerge.valid := true;
            nextMerge.word := w;
            nextMerge.code.data := merged(a.raw.data, heldData, a.strobe);
            nextMerge.code.errors := 0;
            nextMerge.marked := a.marked;
            nextMerge.target := a.target;
            expected[w] := merged(expected[w], a.held.data, a.strobe);
          end;
        end;
      end;

      -- the init start follows the last request taken before it
      if initPending then
        initAfter := initAfter - 1;
        if initAfter = 0 then
          for w: Word do expected[w] := 0; end;
          initPending := false;
          undefine initAfter;
        end;
      end;
    end;

    wbValid := writeBack.valid;

    -- PORT SCHEDULE
    if reserved then
      if merge.valid then
        store(merge.word, merge.code, merge.marked, merge.target);
      end;
    elsif init = Sweep then
      memory[sweepIndex].data := 0;
      memory[sweepIndex].errors := 0;
      if writeBack.valid & writeBack.word = sweepIndex then
        writeBack.stale := true;
      end;
      swept := true;
    elsif writeBack.valid & writeBack.wait >= ScrubStarve & init = Off then
      wbWritten := true;
    elsif ScrubStarveFirst = 1 & scrub.valid & scrub.wait >= ScrubStarve & !held(position) then
      scrubIssue := true;
    elsif input[0].valid & slotFree & !held(input[0].word)
          & !(ScrubStarveFirst = 1 & scrub.valid & scrub.wait >= ScrubStarve) then
      -- a starving scrub read held by the hazard still holds the host back
      hostIssue := true;
    elsif writeBack.valid & init = Off then
      wbWritten := true;
    elsif scrub.valid & !held(position) then
      scrubIssue := true;
    end;

    -- write-back
    if wbWritten then
      assert !writeBack.stale "write-back never follows a younger write";
      memory[writeBack.word] := writeBack.code;
    end;

    -- scrub read
    if scrubIssue then
      issued.valid := true;
      issued.scrub := true;
      issued.word := position;
      issued.raw := memory[position];
      if issued.raw.errors != 1 then
        undefine issued.word;
        undefine issued.raw.data;
      end;
      position := (position + 1) % Words;
      undefine scrub;
      scrub.valid := false;
    end;

    -- host access
    if hostIssue then
      entry := input[0];
      issued.valid := true;
      issued.scrub := false;
      issued.op := entry.op;
      issued.id := entry.id;
      if entry.op != Full then
        issued.word := entry.word;
        issued.raw := memory[entry.word];
        if issued.raw.errors < 2 then
          assert issued.raw.data = expected[entry.word] "read returns the last write";
        end;
      end;
      if entry.op = Read & issued.raw.errors != 1 then
        undefine issued.word;
        undefine issued.raw.data;
      end;
      if entry.op != Read then
        hostWrite := true;
        writeWord := entry.word;
      end;
      if entry.op = Partial then
        issued.held := entry.held;
        issued.strobe := entry.strobe;
        issued.marked := entry.marked;
        issued.target := entry.target;
      end;
      if entry.op = Full then
        store(entry.word, entry.held, entry.marked, entry.target);
        expected[entry.word] := entry.held.data;
      end;
      promised := promised + 1;
      input[0] := input[1];
      clearRequest(1);
    end;

    wbRepeat := false;
    if correction & writeBack.valid then
      wbRepeat := writeBack.word = correctWord;
    end;

    -- write-back cancelled by a younger host write, or written
    wbFreed := wbWritten;
    if hostWrite & writeBack.valid & writeBack.word = writeWord then
      writeBack.stale := true;
      if Cancel = 1 then
        clearWriteBack();
        wbFreed := true;
      end;
    end;
    if wbWritten then
      clearWriteBack();
    end;

    -- correction: a repeat of the waiting word is dropped, another word skipped while the
    -- register stays, a host write issuing now cancels it, and a freed register takes it
    if correction then
      if wbRepeat then
        -- dropped
      elsif wbValid & !wbFreed then
        -- skipped
      elsif hostWrite & writeWord = correctWord & Cancel = 1 then
        -- cancelled before it is loaded
      else
        writeBack.valid := true;
        writeBack.word := correctWord;
        writeBack.code.data := correctData;
        writeBack.code.errors := 0;
        writeBack.wait := 0;
        writeBack.stale := hostWrite & writeWord = correctWord;
        loaded := true;
      end;
    end;
    if writeBack.valid & !wbWritten & !loaded & init = Off then
      assert writeBack.wait < WriteBackWithin - 1 "write-back written within the bound";
      writeBack.wait := writeBack.wait + 1;
    end;

    -- scrub request
    if scrub.valid then
      assert scrub.wait < ScrubWithin - 1 "scrub read issued within the bound";
      scrub.wait := scrub.wait + 1;
    end;
    if Scrubber = 1 & raise & !scrub.valid & init = Off then
      scrub.valid := true;
      scrub.wait := 0;
    end;

    -- oldest request waits only for the reasons listed
    if hostIssue then
      headWait := 0;
    elsif input[0].valid & slotFree & init != Sweep then
      assert headWait < HeadWaitLimit "request waits at most four cycles";
      headWait := headWait + 1;
    end;

    -- request taken at the end of the cycle
    if request != 0 then
      selector := request - 1;
      entry.valid := true;
      entry.id := acceptNext;
      undefine entry.held;
      undefine entry.strobe;
      if selector < 2 then
        entry.op := Read;
        entry.word := selector;
      elsif selector < 4 then
        entry.op := Full;
        entry.word := selector - 2;
        entry.held.data := Values - 1;
        entry.held.errors := 0;
      else
        entry.op := Partial;
        entry.word := (selector - 4) / 2;
        entry.strobe := 1;
        entry.held.data := (selector - 4) % 2;
        entry.held.errors := 0;
      end;
      entry.marked := armed & entry.op != Read;
      entry.target := armed & entry.op != Read;
      if entry.marked then
        armed := false;
        markPending := true;
      end;
      if input[0].valid then
        input[1] := entry;
      else
        input[0] := entry;
        headWait := 0;
      end;
      acceptNext := (acceptNext + 1) % Ids;
      outstanding := outstanding + 1;
    end;

    -- response port
    popped := ready & buffered > 0;
    if popped then
      buffered := buffered - 1;
      outstanding := outstanding - 1;
    end;

    -- the sweep starts while the host takes responses
    if init != Drain then
      drain := 0;
    elsif ready then
      assert drain < DrainLimit "no deadlock";
      drain := drain + 1;
    end;

    -- pipeline advance
    reserved := decode.valid & !decode.scrub & decode.op = Partial;
    merge := nextMerge;
    decode := issued;
    if init = Sweep & swept then
      if sweepIndex = Words - 1 then
        init := Off;
        undefine sweepIndex;
      else
        sweepIndex := sweepIndex + 1;
      end;
    end;
  end;
end;

-- SOFTWARE
-- A start takes effect at the end of its setup cycle, so a request taken in that cycle
-- is already in the input register.
rule "init start"
  Inits = 1 & init = Off
==>
begin
  init := Drain;
  undefine scrub;
  scrub.valid := false;
  initPending := true;
  initAfter := count();
  if decode.valid & !decode.scrub then
    initAfter := initAfter + 1;
  end;
  if initAfter = 0 then
    for w: Word do expected[w] := 0; end;
    initPending := false;
    undefine initAfter;
  end;
end;

-- Injection runs carry no upsets, so a word never holds more than two flipped bits.
ruleset weight: 1..2 do
  rule "inject arm"
    injections < Injections & Upsets = 0 & !armed
  ==>
  begin
    armed := true;
    injections := injections + 1;
    injectWeight := weight;
    storePending := InjectMarked = 0;
  end;
end;

-- UPSETS
-- A flip of one or two bits lands between two cycles. Each flip hits another bit.
ruleset weight: 1..2 do
  ruleset w: Word do
    rule "memory flip"
      MemoryUpsets = 1 & upsets < Upsets & allowed(weight)
    ==>
    begin
      memory[w].errors := memory[w].errors + weight;
      flips := flips + weight;
      upsets := upsets + 1;
    end;
  end;

  ruleset i: 0..InputEntries-1 do
    rule "held write flip"
      HeldUpsets = 1 & upsets < Upsets & allowed(weight) & input[i].valid & input[i].op != Read
    ==>
    begin
      input[i].held.errors := input[i].held.errors + weight;
      flips := flips + weight;
      upsets := upsets + 1;
    end;
  end;

  rule "held partial flip in decode"
    HeldUpsets = 1 & upsets < Upsets & allowed(weight) & decode.valid & !decode.scrub & decode.op = Partial
  ==>
  begin
    decode.held.errors := decode.held.errors + weight;
    flips := flips + weight;
    upsets := upsets + 1;
  end;

  rule "merge word flip"
    HeldUpsets = 1 & upsets < Upsets & allowed(weight) & merge.valid
  ==>
  begin
    merge.code.errors := merge.code.errors + weight;
    flips := flips + weight;
    upsets := upsets + 1;
  end;

  rule "write-back word flip"
    HeldUpsets = 1 & upsets < Upsets & allowed(weight) & writeBack.valid
  ==>
  begin
    writeBack.code.errors := writeBack.code.errors + weight;
    flips := flips + weight;
    upsets := upsets + 1;
  end;
end;

-- PROPERTIES
-- A cover of a feature that a run leaves out is hit in the start state.

cover "write-back loaded" Upsets = 0 | SingleUpsets = 0 | (writeBack.valid & writeBack.wait = 0);
cover "starving write-back" Upsets = 0 | SingleUpsets = 0 | (writeBack.valid & writeBack.wait >= ScrubStarve);
cover "drain with a write-back waiting" Inits = 0 | Upsets = 0 | (init = Drain & writeBack.valid & decode.valid);
cover "marked partial write in decode"
  Injections = 0 | Partials = 0 | (decode.valid & !decode.scrub & decode.op = Partial & decode.marked);
cover "starving scrub read" Scrubber = 0 | (scrub.valid & scrub.wait >= ScrubStarve);
cover "two reserved cycles" Partials = 0 | reserved & decode.valid & !decode.scrub & decode.op = Partial;
cover "response buffer full" buffered = RspEntries;
cover "double error in memory"
  Upsets = 0 | DoubleUpsets = 0 | MemoryUpsets = 0 | exists w: Word do memory[w].errors = 2 end;
