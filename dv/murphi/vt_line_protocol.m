-- Same-line memory order in vt_txq at message level: two AXI ports and the patrol scrubber on one line

const
  OPS: 4;               -- accesses admitted per run
  BYTES: 2;             -- the line is cut to two bytes
  FIFO_DEPTH: 2;        -- column command and read return FIFOs
  FAULTS: 1;            -- ECC faults injected per run
  -- Release a read-modify-write entry's successor at its RMW read instead of
  -- at its WR or retirement. This is the rejected rule; the run must fail.
  EARLY_RELEASE: false;
  -- Check bus order directly. Off, the data checks must catch a wrong order.
  CHECK_ORDER: true;

type
  seq_t: 0..OPS;        -- admission number, 0 is none (and the initial data)
  op_t: 1..OPS;
  byte_t: 0..BYTES-1;
  line_t: array [byte_t] of seq_t;   -- each byte holds the admission number of its writer
  mask_t: array [byte_t] of boolean;

  -- sources: port 0 read, port 0 write, port 1 read, port 1 write, scrubber
  source_t: enum { P0_READ, P0_WRITE, P1_READ, P1_WRITE, SCRUBBER };
  kind_t: enum { K_READ, K_FULL, K_PARTIAL, K_SCRUB };
  ecc_t: enum { ECC_CLEAN, ECC_SINGLE, ECC_DOUBLE };

  source_state_t: enum { SRC_IDLE, SRC_REQUEST, SRC_WAIT };
  source_rec: record
    state: source_state_t;
    kind: kind_t;
    mask: mask_t;
    seq: seq_t;
  end;

  entry_state_t: enum { ENT_UNUSED, ENT_QUEUED, ENT_RMW_READ, ENT_MERGED, ENT_DONE };
  entry_rec: record
    state: entry_state_t;
    kind: kind_t;
    mask: mask_t;
    source: source_t;
    pred: seq_t;
    dropped: boolean;
    data: line_t;       -- write data buffer line
  end;

  command_t: enum { CMD_RD, CMD_WR };
  command_rec: record
    command: command_t;
    seq: op_t;
    data: line_t;
  end;

  return_rec: record
    seq: op_t;
    data: line_t;
    ecc: ecc_t;
  end;

  message_t: enum { MSG_R, MSG_B, MSG_SCRUB_DONE };
  message_rec: record
    message: message_t;
    destination: source_t;
    failed: boolean;
    data: line_t;
  end;

  count_t: 0..FIFO_DEPTH;
  slot_t: 0..FIFO_DEPTH-1;
  message_count_t: 0..5;
  message_slot_t: 0..4;

var
  source: array [source_t] of source_rec;
  entry: array [op_t] of entry_rec;
  requested: seq_t;
  admitted: seq_t;

  commands: array [slot_t] of command_rec;
  command_count: count_t;
  returns: array [slot_t] of return_rec;
  return_count: count_t;

  -- responses travel unordered
  network: array [message_slot_t] of message_rec;
  message_count: message_count_t;

  memory: line_t;
  memory_ecc: ecc_t;
  faults: 0..FAULTS;

-- functions

function covers(s: op_t; b: byte_t): boolean;
begin
  return !entry[s].dropped
       & (entry[s].kind = K_FULL | (entry[s].kind = K_PARTIAL & entry[s].mask[b]));
end;

-- Reference value of byte b for access r: the last write admitted before r
-- that was not dropped.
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

-- An entry stops holding back its successor when its last column command has
-- gone or it retired without one.
function released(s: seq_t): boolean;
begin
  if s = 0 then
    return true;
  endif;
  return entry[s].state = ENT_DONE
       | (EARLY_RELEASE & (entry[s].state = ENT_RMW_READ | entry[s].state = ENT_MERGED));
end;

function chain_tail(): seq_t;
var tail: seq_t;
begin
  tail := 0;
  for s: op_t do
    if s <= admitted & !released(s) then
      tail := s;
    endif;
  endfor;
  return tail;
end;

procedure send(m: message_t; d: source_t; e: boolean; v: line_t);
begin
  assert message_count < 5 "response network overflow";
  network[message_count].message := m;
  network[message_count].destination := d;
  network[message_count].failed := e;
  network[message_count].data := v;
  message_count := message_count + 1;
end;

procedure push_command(c: command_t; s: op_t);
begin
  -- every earlier access of the line must have finished on the bus
  for t: op_t do
    if t < s then
      assert !CHECK_ORDER | entry[t].state = ENT_DONE "column command out of admission order";
    endif;
  endfor;
  commands[command_count].command := c;
  commands[command_count].seq := s;
  if c = CMD_WR then
    commands[command_count].data := entry[s].data;
  else
    undefine commands[command_count].data;
  endif;
  command_count := command_count + 1;
end;

procedure finish(s: op_t);
begin
  entry[s].state := ENT_DONE;
  undefine entry[s].data;
  undefine entry[s].pred;
end;

procedure clear_source(s: source_t);
begin
  source[s].state := SRC_IDLE;
  undefine source[s].kind;
  undefine source[s].mask;
  undefine source[s].seq;
end;

procedure reset_all();
begin
  for s: source_t do
    clear_source(s);
  endfor;
  for s: op_t do
    entry[s].state := ENT_UNUSED;
    undefine entry[s].kind;
    undefine entry[s].mask;
    undefine entry[s].source;
    undefine entry[s].pred;
    undefine entry[s].dropped;
    undefine entry[s].data;
  endfor;
  requested := 0;
  admitted := 0;
  undefine commands;
  command_count := 0;
  undefine returns;
  return_count := 0;
  undefine network;
  message_count := 0;
  for b: byte_t do
    memory[b] := 0;
  endfor;
  memory_ecc := ECC_CLEAN;
  faults := 0;
end;

startstate "reset"
  reset_all();
end;

-- sources

ruleset p: source_t do
  rule "read request"
    (p = P0_READ | p = P1_READ) & source[p].state = SRC_IDLE & requested < OPS
  ==>
    source[p].state := SRC_REQUEST;
    source[p].kind := K_READ;
    requested := requested + 1;
  end;
endruleset;

ruleset p: source_t; m: 0..2 do
  rule "write request"
    (p = P0_WRITE | p = P1_WRITE) & source[p].state = SRC_IDLE & requested < OPS
  ==>
    source[p].state := SRC_REQUEST;
    requested := requested + 1;
    if m = 0 then
      source[p].kind := K_FULL;
      undefine source[p].mask;
    else
      source[p].kind := K_PARTIAL;
      for b: byte_t do
        source[p].mask[b] := (b = m - 1);
      endfor;
    endif;
  end;
endruleset;

rule "scrub request"
  source[SCRUBBER].state = SRC_IDLE & requested < OPS
==>
  source[SCRUBBER].state := SRC_REQUEST;
  source[SCRUBBER].kind := K_SCRUB;
  requested := requested + 1;
end;

-- admission: the chain tail becomes the predecessor

ruleset p: source_t do
  rule "admit"
    source[p].state = SRC_REQUEST
  ==>
  var s: op_t;
  begin
    s := admitted + 1;
    entry[s].pred := chain_tail();
    admitted := s;
    entry[s].state := ENT_QUEUED;
    entry[s].kind := source[p].kind;
    entry[s].source := p;
    entry[s].dropped := false;
    source[p].state := SRC_WAIT;
    source[p].seq := s;
    switch source[p].kind
      case K_FULL:
        undefine entry[s].mask;
        for b: byte_t do
          entry[s].data[b] := s;
        endfor;
        -- a full line is committed at admission
        send(MSG_B, p, false, memory);
        undefine network[message_count - 1].data;
      case K_PARTIAL:
        entry[s].mask := source[p].mask;
        for b: byte_t do
          if source[p].mask[b] then
            entry[s].data[b] := s;
          else
            undefine entry[s].data[b];
          endif;
        endfor;
      else
        undefine entry[s].mask;
        undefine entry[s].data;
    endswitch;
  end;
endruleset;

-- column commands

ruleset s: op_t do
  rule "first column command"
    entry[s].state = ENT_QUEUED & released(entry[s].pred) & command_count < FIFO_DEPTH
  ==>
    switch entry[s].kind
      case K_READ:
        push_command(CMD_RD, s);
        finish(s);
      case K_FULL:
        push_command(CMD_WR, s);
        finish(s);
      else
        push_command(CMD_RD, s);
        entry[s].state := ENT_RMW_READ;
        undefine entry[s].pred;
    endswitch;
  end;

  rule "write after merge"
    entry[s].state = ENT_MERGED & command_count < FIFO_DEPTH
  ==>
    push_command(CMD_WR, s);
    if entry[s].kind = K_SCRUB then
      send(MSG_SCRUB_DONE, entry[s].source, false, memory);
      undefine network[message_count - 1].data;
    endif;
    finish(s);
  end;
endruleset;

-- memory

rule "memory executes command"
  command_count > 0 & (commands[0].command = CMD_WR | return_count < FIFO_DEPTH)
==>
var head: command_rec;
begin
  head := commands[0];
  for i: slot_t do
    if i < command_count - 1 then
      commands[i] := commands[i + 1];
    endif;
  endfor;
  command_count := command_count - 1;
  undefine commands[command_count];

  if head.command = CMD_WR then
    memory := head.data;
    memory_ecc := ECC_CLEAN;
  else
    returns[return_count].seq := head.seq;
    returns[return_count].data := memory;
    returns[return_count].ecc := memory_ecc;
    return_count := return_count + 1;
  endif;
end;

ruleset e: ecc_t do
  rule "fault injection"
    e != ECC_CLEAN & faults < FAULTS & memory_ecc != e
  ==>
    memory_ecc := e;
    faults := faults + 1;
  end;
endruleset;

-- read return in RD order

rule "read return"
  return_count > 0
==>
var head: return_rec;
    s: op_t;
    uncorrectable: boolean;
begin
  head := returns[0];
  for i: slot_t do
    if i < return_count - 1 then
      returns[i] := returns[i + 1];
    endif;
  endfor;
  return_count := return_count - 1;
  undefine returns[return_count];

  s := head.seq;
  uncorrectable := head.ecc = ECC_DOUBLE;
  switch entry[s].kind
    case K_READ:
      send(MSG_R, entry[s].source, uncorrectable, head.data);
    case K_PARTIAL:
      if entry[s].state != ENT_RMW_READ then
        error "read data for an entry that is not waiting for it";
      endif;
      if uncorrectable then
        -- drop the write, SLVERR on B
        entry[s].dropped := true;
        send(MSG_B, entry[s].source, true, head.data);
        undefine network[message_count - 1].data;
        finish(s);
      else
        -- merge the corrected line under the request's strobes
        for b: byte_t do
          if !entry[s].mask[b] then
            entry[s].data[b] := head.data[b];
            assert entry[s].data[b] = expected(s, b) "merge took stale data";
          else
            assert entry[s].data[b] = s "merge overwrote request bytes";
          endif;
        endfor;
        entry[s].state := ENT_MERGED;
        send(MSG_B, entry[s].source, false, head.data);
        undefine network[message_count - 1].data;
      endif;
    case K_SCRUB:
      if entry[s].state != ENT_RMW_READ then
        error "read data for an entry that is not waiting for it";
      endif;
      if head.ecc = ECC_SINGLE then
        entry[s].data := head.data;
        entry[s].state := ENT_MERGED;
      else
        send(MSG_SCRUB_DONE, entry[s].source, false, head.data);
        undefine network[message_count - 1].data;
        finish(s);
      endif;
    else
      error "read data for a full write";
  endswitch;
end;

-- responses

ruleset i: message_slot_t do
  rule "deliver response"
    i < message_count
  ==>
  var m: message_rec;
      d: source_t;
  begin
    m := network[i];
    for j: message_slot_t do
      if j >= i & j < message_count - 1 then
        network[j] := network[j + 1];
      endif;
    endfor;
    message_count := message_count - 1;
    undefine network[message_count];

    d := m.destination;
    if source[d].state != SRC_WAIT then
      error "response to a source with nothing outstanding";
    endif;
    switch m.message
      case MSG_R:
        if source[d].kind != K_READ then
          error "R response to a write or scrub";
        endif;
        if !m.failed then
          for b: byte_t do
            assert m.data[b] = expected(source[d].seq, b) "read returned stale or foreign data";
          endfor;
        endif;
      case MSG_B:
        if source[d].kind != K_FULL & source[d].kind != K_PARTIAL then
          error "B response to a read or scrub";
        endif;
        assert !m.failed | source[d].kind = K_PARTIAL "SLVERR on a full write";
      case MSG_SCRUB_DONE:
        if source[d].kind != K_SCRUB then
          error "scrub completion to a port";
        endif;
    endswitch;
    clear_source(d);
  end;
endruleset;

-- run complete: every access answered exactly once

rule "restart"
  admitted = OPS & message_count = 0 & command_count = 0 & return_count = 0
  & (forall s: op_t do entry[s].state = ENT_DONE endforall)
  & (forall p: source_t do source[p].state = SRC_IDLE endforall)
==>
  reset_all();
end;

-- properties

invariant "predecessor admitted earlier"
  forall s: op_t do
    entry[s].state = ENT_QUEUED -> entry[s].pred < s
  endforall;

invariant "one waiter per predecessor"
  forall s: op_t do forall t: op_t do
    (s != t & entry[s].state = ENT_QUEUED & entry[t].state = ENT_QUEUED
     & entry[s].pred != 0) -> entry[s].pred != entry[t].pred
  endforall endforall;

invariant "every admitted access has a response owner"
  forall p: source_t do
    source[p].state = SRC_WAIT -> (source[p].seq >= 1 & source[p].seq <= admitted)
  endforall;

liveness "run completes"
  admitted = OPS & message_count = 0 & command_count = 0 & return_count = 0;
