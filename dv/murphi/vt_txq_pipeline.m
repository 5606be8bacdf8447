-- vt_txq same-line pipeline, one rule per clk cycle, with the scheduler's drain rule

const
  RQ_ENTRIES: 2;
  WQ_ENTRIES: 2;
  OPS: 4;               -- accesses admitted per run
  BYTES: 2;             -- the line is cut to two bytes
  RMW_LATENCY: 2;       -- cycles from RMW read issue to merge
  WRITE_LATENCY: 2;     -- cycles from WR issue to the WDB read that frees the entry
  PRECHARGES: 1;        -- precharges of the line's bank by other traffic per run
  HIGH_MARK: 2;
  LOW_MARK: 1;
  STALL_LIMIT: 4;       -- cycles without progress while work is queued

  -- Fixes under test. Each one set false must make the run fail.
  DRAIN_FIX: true;      -- a WQ entry that waits on a read takes no part in drain
  INSERT_SEES_ISSUE: true;   -- the CAM drops a tail that leaves in the insert cycle
  HIT_FROM_NEXT: true;  -- row hit on insert from the bank's next state
  AGING: true;          -- WQ entries may pass the write age cap

type
  index_t: 0..RQ_ENTRIES+WQ_ENTRIES-1;
  pick_t: 0..RQ_ENTRIES+WQ_ENTRIES;   -- RQ_ENTRIES+WQ_ENTRIES is no pick
  seq_t: 0..OPS;
  op_t: 1..OPS;
  byte_t: 0..BYTES-1;
  line_t: array [byte_t] of seq_t;
  timer_t: 0..2;

  kind_t: enum { K_READ, K_FULL, K_PARTIAL, K_SCRUB };
  insert_t: enum { INS_NONE, INS_READ, INS_FULL, INS_PARTIAL_0, INS_PARTIAL_1, INS_SCRUB };
  outcome_t: enum { ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE };

  -- QUEUED: first column command pending; RMW_WAIT: RMW read out;
  -- MERGED: WR pending; WR_SENT: WR out, data still in the WDB
  state_t: enum { FREE, QUEUED, RMW_WAIT, MERGED, WR_SENT };

  entry_rec: record
    state: state_t;
    kind: kind_t;
    strobe: byte_t;     -- the byte a partial write covers
    seq: op_t;
    pred_valid: boolean;
    pred: index_t;
    tail: boolean;
    hit: boolean;
    waits_read: boolean;
    read_behind: boolean;
    aged: boolean;
    timer: timer_t;
    data: line_t;       -- WDB line
    fill: line_t;       -- RMW read data in flight
  end;

  log_state_t: enum { LOG_PENDING, LOG_DONE, LOG_DROPPED };
  log_rec: record
    kind: kind_t;
    strobe: byte_t;
    state: log_state_t;
  end;

var
  entry: array [index_t] of entry_rec;
  log: array [op_t] of log_rec;
  admitted: seq_t;
  memory: line_t;
  bank_open: boolean;
  precharges: 0..PRECHARGES;
  drain: boolean;
  drain_high: boolean;
  wq_count: 0..WQ_ENTRIES;   -- scheduler's registered write count
  wr_issued: boolean;        -- a WR issued in the previous cycle
  stall: 0..STALL_LIMIT;

-- functions

function is_wq(i: index_t): boolean;
begin
  return i >= RQ_ENTRIES;
end;

function pending(i: index_t): boolean;
begin
  return entry[i].state = QUEUED | entry[i].state = RMW_WAIT | entry[i].state = MERGED;
end;

function live(i: index_t): boolean;
begin
  return entry[i].state != FREE;
end;

function covers(s: op_t; b: byte_t): boolean;
begin
  return log[s].state != LOG_DROPPED
       & (log[s].kind = K_FULL | (log[s].kind = K_PARTIAL & log[s].strobe = b));
end;

function expected(r: op_t; b: byte_t): seq_t;
var value: seq_t;
begin
  value := 0;
  for s: op_t do
    if s < r & covers(s, b) then
      value := s;
    endif;
  endfor;
  return value;
end;

-- WQ entries that count toward the watermarks and may hold a drain
function counted(i: index_t): boolean;
begin
  return is_wq(i) & pending(i) & (!DRAIN_FIX | !entry[i].waits_read);
end;

function counted_total(): 0..WQ_ENTRIES;
var n: 0..WQ_ENTRIES;
begin
  n := 0;
  for i: index_t do
    if counted(i) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- The scheduler sees the count of the previous cycle, less a WR issued in
-- that cycle, so a new write or a chain change is counted a cycle late and a
-- retirement is still counted for a cycle.
function write_total(): 0..WQ_ENTRIES;
begin
  if wq_count = 0 then
    return 0;
  elsif wr_issued then
    return wq_count - 1;
  else
    return wq_count;
  endif;
end;

function reads_eligible(): boolean;
begin
  return exists i: index_t do
    !is_wq(i) & entry[i].state = QUEUED & !entry[i].pred_valid
  endexists;
end;

-- drain mode for this cycle, from the registered queue state
function next_drain(): boolean;
var n: 0..WQ_ENTRIES;
    cause: boolean;
begin
  n := write_total();
  cause := !reads_eligible()
         | (exists i: index_t do counted(i) & (entry[i].read_behind | entry[i].aged) endexists);
  if n = 0 then
    return false;
  elsif n >= HIGH_MARK then
    return true;
  elsif drain & drain_high & n > LOW_MARK then
    return true;
  else
    return cause;
  endif;
end;

function next_drain_high(): boolean;
var n: 0..WQ_ENTRIES;
begin
  n := write_total();
  return n >= HIGH_MARK | (drain & drain_high & n > LOW_MARK);
end;

function column_ready(i: index_t; in_drain: boolean; closing: boolean): boolean;
begin
  if (entry[i].state != QUEUED & entry[i].state != MERGED)
     | entry[i].pred_valid | !entry[i].hit | closing then
    return false;
  endif;
  switch entry[i].state
    case QUEUED:
      switch entry[i].kind
        case K_READ:
          return !in_drain;
        case K_FULL:
          return in_drain;
        else
          -- RMW reads go in both modes
          return true;
      endswitch;
    case MERGED:
      return in_drain;
    else
      return false;
  endswitch;
end;

function any_ready(in_drain: boolean; closing: boolean): boolean;
begin
  return exists i: index_t do column_ready(i, in_drain, closing) endexists;
end;

function returning(): pick_t;
var r: pick_t;
begin
  r := RQ_ENTRIES + WQ_ENTRIES;
  for i: index_t do
    if entry[i].state = RMW_WAIT & entry[i].timer = 0 then
      r := i;
    endif;
  endfor;
  return r;
end;

function merges(r: pick_t; outcome: outcome_t): boolean;
begin
  if r = RQ_ENTRIES + WQ_ENTRIES then
    return false;
  endif;
  return (entry[r].kind = K_PARTIAL & outcome != ECC_UNCORRECTABLE)
       | (entry[r].kind = K_SCRUB & outcome = ECC_CORRECTED);
end;

function free_slot(write: boolean): pick_t;
var f: pick_t;
begin
  f := RQ_ENTRIES + WQ_ENTRIES;
  for i: index_t do
    if entry[i].state = FREE & is_wq(i) = write & f = RQ_ENTRIES + WQ_ENTRIES then
      f := i;
    endif;
  endfor;
  return f;
end;

function oldest_unaged(): pick_t;
var f: pick_t;
    best: seq_t;
begin
  f := RQ_ENTRIES + WQ_ENTRIES;
  best := OPS;
  for i: index_t do
    if counted(i) & !entry[i].aged & entry[i].seq <= best then
      f := i;
      best := entry[i].seq;
    endif;
  endfor;
  return f;
end;

procedure check_order(s: op_t);
begin
  for t: op_t do
    if t < s then
      assert log[t].state != LOG_PENDING "column command out of admission order";
    endif;
  endfor;
end;

procedure close_log(s: op_t; st: log_state_t);
begin
  assert log[s].state = LOG_PENDING "access finished twice";
  log[s].state := st;
end;

procedure free_entry(i: index_t);
begin
  entry[i].state := FREE;
  undefine entry[i].kind;
  undefine entry[i].strobe;
  undefine entry[i].seq;
  entry[i].pred_valid := false;
  undefine entry[i].pred;
  entry[i].tail := false;
  undefine entry[i].hit;
  undefine entry[i].waits_read;
  undefine entry[i].read_behind;
  undefine entry[i].aged;
  undefine entry[i].timer;
  undefine entry[i].data;
  undefine entry[i].fill;
end;

procedure reset_all();
begin
  for i: index_t do
    free_entry(i);
  endfor;
  undefine log;
  admitted := 0;
  for b: byte_t do
    memory[b] := 0;
  endfor;
  bank_open := false;
  precharges := 0;
  drain := false;
  drain_high := false;
  wq_count := 0;
  wr_issued := false;
  stall := 0;
end;

startstate "reset"
  reset_all();
end;

-- one clk cycle

ruleset insert: insert_t; pick: pick_t; outcome: outcome_t; precharge: boolean; age: boolean do
  rule "cycle"
    -- environment choices that make sense in this state
    (admitted < OPS | insert = INS_NONE)
    & (!precharge | (bank_open & precharges < PRECHARGES))
    & (outcome = ECC_CLEAN | returning() != RQ_ENTRIES + WQ_ENTRIES)
    & (!age | (AGING & oldest_unaged() != RQ_ENTRIES + WQ_ENTRIES))
    & (insert != INS_READ | free_slot(false) != RQ_ENTRIES + WQ_ENTRIES)
    & (insert = INS_NONE | insert = INS_READ | free_slot(true) != RQ_ENTRIES + WQ_ENTRIES)
    -- merges win the WDB write port over admission of write data
    & (!(insert = INS_FULL | insert = INS_PARTIAL_0 | insert = INS_PARTIAL_1)
       | !merges(returning(), outcome))
    -- the column pick issues whenever something is eligible
    & (pick = RQ_ENTRIES + WQ_ENTRIES
       -> !any_ready(next_drain(), precharge))
    & (pick != RQ_ENTRIES + WQ_ENTRIES
       -> column_ready(pick, next_drain(), precharge))
  ==>
  var
    prev: array [index_t] of entry_rec;
    in_drain: boolean;
    in_drain_high: boolean;
    activate: boolean;
    leaving: array [index_t] of boolean;   -- last column command, retirement or drop this cycle
    progress: boolean;
    count: 0..WQ_ENTRIES;
    r: pick_t;
    k: index_t;
    slot: pick_t;
    tail: pick_t;
    aging: pick_t;
    s: op_t;
  begin
    prev := entry;
    count := counted_total();
    r := returning();
    aging := oldest_unaged();
    if insert = INS_NONE then
      slot := RQ_ENTRIES + WQ_ENTRIES;
    else
      -- an entry freed this cycle is not reused until the next
      slot := free_slot(insert != INS_READ);
    endif;
    in_drain := next_drain();
    in_drain_high := next_drain_high();
    progress := false;
    for i: index_t do
      leaving[i] := false;
    endfor;

    -- row command
    activate := !bank_open
              & (exists i: index_t do
                   (prev[i].state = QUEUED | prev[i].state = MERGED) & !prev[i].pred_valid
                 endexists);
    assert !(bank_open & (exists i: index_t do
               (prev[i].state = QUEUED | prev[i].state = MERGED) & !prev[i].pred_valid & !prev[i].hit
             endexists)) "row miss queued for an open row";
    if precharge then
      precharges := precharges + 1;
    endif;

    -- column command
    if pick != RQ_ENTRIES + WQ_ENTRIES then
      k := pick;
      assert bank_open "column command to a closed bank";
      progress := true;
      switch prev[k].state
        case QUEUED:
          check_order(prev[k].seq);
          switch prev[k].kind
            case K_READ:
              for b: byte_t do
                assert memory[b] = expected(prev[k].seq, b) "read returned stale data";
              endfor;
              close_log(prev[k].seq, LOG_DONE);
              leaving[k] := true;
              free_entry(k);
            case K_FULL:
              memory := prev[k].data;
              close_log(prev[k].seq, LOG_DONE);
              leaving[k] := true;
              entry[k].state := WR_SENT;
              entry[k].timer := WRITE_LATENCY - 1;
              entry[k].tail := false;
              entry[k].pred_valid := false;
              undefine entry[k].pred;
              undefine entry[k].hit;
              undefine entry[k].waits_read;
              undefine entry[k].read_behind;
              undefine entry[k].aged;
            else
              entry[k].state := RMW_WAIT;
              entry[k].fill := memory;
              entry[k].timer := RMW_LATENCY - 1;
          endswitch;
        case MERGED:
          memory := prev[k].data;
          close_log(prev[k].seq, LOG_DONE);
          leaving[k] := true;
          entry[k].state := WR_SENT;
          entry[k].timer := WRITE_LATENCY - 1;
          entry[k].tail := false;
          undefine entry[k].hit;
          undefine entry[k].waits_read;
          undefine entry[k].read_behind;
          undefine entry[k].aged;
          undefine entry[k].fill;
        else
          error "column command for an entry with nothing to issue";
      endswitch;
    endif;

    -- timers: RMW read return and WDB read-out
    for i: index_t do
      if pick != i then
        if prev[i].state = WR_SENT then
          if prev[i].timer = 0 then
            free_entry(i);
            progress := true;
          else
            entry[i].timer := prev[i].timer - 1;
          endif;
        elsif prev[i].state = RMW_WAIT & prev[i].timer > 0 then
          entry[i].timer := prev[i].timer - 1;
        endif;
      endif;
    endfor;

    if r != RQ_ENTRIES + WQ_ENTRIES then
      k := r;
      progress := true;
      if merges(r, outcome) then
        for b: byte_t do
          if prev[k].kind = K_SCRUB | prev[k].strobe != b then
            entry[k].data[b] := prev[k].fill[b];
            assert entry[k].data[b] = expected(prev[k].seq, b) "merge took stale data";
          else
            assert entry[k].data[b] = prev[k].seq "merge overwrote request bytes";
          endif;
        endfor;
        entry[k].state := MERGED;
        undefine entry[k].timer;
        undefine entry[k].fill;
      else
        -- scrub retires clean or uncorrectable, a partial write is dropped
        if prev[k].kind = K_PARTIAL then
          close_log(prev[k].seq, LOG_DROPPED);
        else
          close_log(prev[k].seq, LOG_DONE);
        endif;
        leaving[k] := true;
        free_entry(k);
      endif;
    endif;

    -- broadcasts to queued entries
    for i: index_t do
      if live(i) & entry[i].state != WR_SENT then
        if activate then
          entry[i].hit := true;
        elsif precharge then
          entry[i].hit := false;
        endif;
        if prev[i].pred_valid & leaving[prev[i].pred] then
          entry[i].pred_valid := false;
          undefine entry[i].pred;
        endif;
      endif;
    endfor;
    for i: index_t do
      -- the waits-on-a-read flag moves one link per cycle
      if is_wq(i) & pending(i) then
        if entry[i].pred_valid then
          entry[i].waits_read := !is_wq(entry[i].pred) | prev[entry[i].pred].waits_read;
        else
          entry[i].waits_read := false;
        endif;
      endif;
    endfor;
    if age & pending(aging) then
      entry[aging].aged := true;
    endif;

    -- insert against this cycle's events
    if insert != INS_NONE then
      k := slot;
      s := admitted + 1;
      admitted := s;
      tail := RQ_ENTRIES + WQ_ENTRIES;
      for i: index_t do
        if prev[i].tail & (!INSERT_SEES_ISSUE | !leaving[i]) then
          tail := i;
        endif;
      endfor;

      entry[k].state := QUEUED;
      entry[k].seq := s;
      entry[k].tail := true;
      if HIT_FROM_NEXT then
        entry[k].hit := activate | (bank_open & !precharge);
      else
        entry[k].hit := bank_open;
      endif;
      if tail = RQ_ENTRIES + WQ_ENTRIES then
        entry[k].pred_valid := false;
      else
        entry[k].pred_valid := true;
        entry[k].pred := tail;
        entry[tail].tail := false;
      endif;

      switch insert
        case INS_READ:
          entry[k].kind := K_READ;
        case INS_FULL:
          entry[k].kind := K_FULL;
          for b: byte_t do
            entry[k].data[b] := s;
          endfor;
        case INS_PARTIAL_0, INS_PARTIAL_1:
          entry[k].kind := K_PARTIAL;
          if insert = INS_PARTIAL_0 then
            entry[k].strobe := 0;
          else
            entry[k].strobe := 1;
          endif;
          entry[k].data[entry[k].strobe] := s;
        case INS_SCRUB:
          entry[k].kind := K_SCRUB;
      endswitch;
      if is_wq(k) then
        entry[k].waits_read := entry[k].pred_valid
                             & (!is_wq(tail) | prev[tail].waits_read);
        entry[k].read_behind := false;
        entry[k].aged := false;
      elsif entry[k].pred_valid & is_wq(tail) then
        entry[tail].read_behind := true;
      endif;

      log[s].kind := entry[k].kind;
      log[s].state := LOG_PENDING;
      if entry[k].kind = K_PARTIAL then
        log[s].strobe := entry[k].strobe;
      endif;
    endif;

    -- bank and mode registers
    if activate then
      bank_open := true;
    elsif precharge then
      bank_open := false;
    endif;
    drain := in_drain;
    drain_high := in_drain_high;
    wq_count := count;
    wr_issued := pick != RQ_ENTRIES + WQ_ENTRIES
               & (prev[pick].state = MERGED | (prev[pick].state = QUEUED & prev[pick].kind = K_FULL));

    -- bounded progress
    if progress | !(exists i: index_t do live(i) endexists) then
      stall := 0;
    else
      assert stall < STALL_LIMIT "queued entries make no progress";
      stall := stall + 1;
    endif;
  end;
endruleset;

-- run complete: every access finished exactly once

rule "restart"
  admitted = OPS & (forall i: index_t do !live(i) endforall)
==>
  for s: op_t do
    assert log[s].state != LOG_PENDING "access lost";
  endfor;
  reset_all();
end;

-- properties

invariant "predecessor names a live entry that still holds its successor"
  forall i: index_t do
    (live(i) & entry[i].pred_valid)
    -> (pending(entry[i].pred) & entry[entry[i].pred].seq < entry[i].seq)
  endforall;

invariant "one tail, the youngest pending entry"
  forall i: index_t do
    entry[i].tail = (pending(i)
                     & forall j: index_t do pending(j) -> entry[j].seq <= entry[i].seq endforall)
  endforall;

invariant "row-hit bit matches the bank"
  forall i: index_t do
    pending(i) -> entry[i].hit = bank_open
  endforall;

invariant "one waiter per predecessor"
  forall i: index_t do forall j: index_t do
    (i != j & live(i) & live(j) & entry[i].pred_valid & entry[j].pred_valid)
    -> entry[i].pred != entry[j].pred
  endforall endforall;

liveness "queues empty"
  forall i: index_t do !live(i) endforall;
