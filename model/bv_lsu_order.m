-- bv_lsu load and store pipes, one rule per clock cycle

const
  BEAT_BYTES: 2;
  BEATS: 2;
  BYTES: BEAT_BYTES * BEATS;
  OPS: 3;
  LRB_ENTRIES: 2;
  PAGE_QUEUE_DEPTH: 1;
  WRITES: 2;

  -- One page is one beat here, so a read never crosses a page and an op of
  -- two beats has more pages than the page queue and its page slot hold.

  -- Kept beat rule: a load's last beat may be reused only if no store that
  -- overlaps the beat is unacknowledged when the read is issued or launches
  -- before the next load takes the beat.
  KEPT_BEAT_FIX: true;

  -- A load that takes the kept beat counts as received only when the read
  -- that filled the beat has returned.
  KEPT_SOURCE_RECEIVED: true;

  -- Set to true to make an op wait for its own last page to reach its page
  -- slot before its first request, as a check of the op's whole range would.
  OWN_RANGE_WAIT: false;

  -- A store leaves the store pipe with its last write. From then on the write
  -- table (one entry per write awaiting its response) stands for its bytes in
  -- the load's ordering check and in the kept-beat rule. False gives the
  -- older rule, where a load waits for the whole range of every older store
  -- that is not fully acknowledged.
  WRITE_TABLE: true;

  -- A fence sits before the last op or nowhere. With the fence, a scalar
  -- store writes SCALAR to byte SCALAR_BYTE when the fence is answered.
  SCALAR: OPS + 1;
  SCALAR_BYTE: 1;

type
  op_t: 0..OPS - 1;
  op_count_t: 0..OPS;
  beat_t: 0..BEATS - 1;
  byte_t: 0..BYTES - 1;
  value_t: 0..OPS + 1;
  entry_t: 0..LRB_ENTRIES - 1;
  kind_t: enum { LOAD, STORE };
  entry_state_t: enum { FREE, ISSUED, FILLED };

  lrb_entry_t: record
    state: entry_state_t;
    op: op_t;
    beat: beat_t;
    data: array [0..BEAT_BYTES - 1] of value_t;
  end;

  write_t: record
    op: op_t;
    beat: beat_t;
    committed: boolean;
  end;

  page_entry_t: record
    op: op_t;
    beat: beat_t;
  end;

var
  -- program, fixed at start
  op_kind: array [op_t] of kind_t;
  op_low: array [op_t] of byte_t;
  op_high: array [op_t] of byte_t;

  -- fence before op fence_at (OPS for none), then a scalar store to
  -- scalar_byte (BYTES for none)
  fence_at: 1..OPS;
  scalar_byte: 0..BYTES;
  fence_done: boolean;

  -- memory
  memory: array [byte_t] of value_t;

  -- probe and page queue
  probe_op: op_count_t;
  probe_beat: beat_t;
  page_queue: array [0..PAGE_QUEUE_DEPTH - 1] of page_entry_t;
  page_queue_head: 0..PAGE_QUEUE_DEPTH - 1;
  page_queue_count: 0..PAGE_QUEUE_DEPTH;
  slot_valid: array [op_t] of boolean;
  slot_beat: array [op_t] of beat_t;
  last_page_seen: array [op_t] of boolean;

  -- launch from the memory queue, in program order
  launched: op_count_t;

  -- per op progress
  op_generated: array [op_t] of boolean;
  op_next_beat: array [op_t] of beat_t;
  op_outstanding: array [op_t] of 0..BEATS;
  op_from_kept: array [op_t] of boolean;
  op_kept_source: array [op_t] of op_t;
  op_drained: array [op_t] of boolean;
  store_data_ready: array [op_t] of boolean;

  -- load reorder buffer
  lrb: array [entry_t] of lrb_entry_t;
  lrb_head: entry_t;
  lrb_tail: entry_t;

  -- drain position
  drain_op: op_count_t;
  drain_beat: beat_t;

  -- kept beat: candidate chosen at issue, data captured at drain
  candidate_valid: boolean;
  candidate_usable: boolean;
  candidate_beat: beat_t;
  candidate_op: op_t;
  kept_valid: boolean;
  kept_beat: beat_t;
  kept_data: array [0..BEAT_BYTES - 1] of value_t;

  -- writes in flight, one AWID so responses come in order
  writes: array [0..WRITES - 1] of write_t;
  write_count: 0..WRITES;

------------------------------------------------------------------------------
-- helpers

function first_beat(op: op_t): beat_t;
begin
  return op_low[op] / BEAT_BYTES;
end;

function last_beat(op: op_t): beat_t;
begin
  return op_high[op] / BEAT_BYTES;
end;

function covers(op: op_t; b: byte_t): boolean;
begin
  return op_low[op] <= b & b <= op_high[op];
end;

-- op touches bytes [low, high] of the beat
function overlaps(op: op_t; beat: beat_t; low: byte_t; high: byte_t): boolean;
begin
  for b: byte_t do
    if b / BEAT_BYTES = beat & low <= b & b <= high & covers(op, b) then
      return true;
    end;
  end;
  return false;
end;

function beat_low(beat: beat_t): byte_t;
begin
  return beat * BEAT_BYTES;
end;

function beat_high(beat: beat_t): byte_t;
begin
  return beat * BEAT_BYTES + BEAT_BYTES - 1;
end;

function store_acknowledged(op: op_t): boolean;
begin
  return op_generated[op] & op_outstanding[op] = 0;
end;

function load_received(op: op_t): boolean;
begin
  if !(op_generated[op] & op_outstanding[op] = 0) then
    return false;
  end;
  if KEPT_SOURCE_RECEIVED & op_from_kept[op] then
    return load_received(op_kept_source[op]);
  end;
  return true;
end;

-- value a load must return: the youngest older store to the byte
function expected(op: op_t; b: byte_t): value_t;
var
  value: value_t;
begin
  value := 0;
  for j: op_t do
    if j = fence_at & j <= op & scalar_byte = b then
      value := SCALAR;
    end;
    if j < op & op_kind[j] = STORE & covers(j, b) then
      value := j + 1;
    end;
  end;
  return value;
end;

-- the youngest store before op LIMIT to the byte
function stored_before(limit: op_count_t; b: byte_t): value_t;
var
  value: value_t;
begin
  value := 0;
  for j: op_t do
    if j < limit & op_kind[j] = STORE & covers(j, b) then
      value := j + 1;
    end;
  end;
  return value;
end;

-- ordering check of one request against the complete ranges of older ops
function load_blocked(op: op_t; beat: beat_t): boolean;
begin
  if OWN_RANGE_WAIT & !last_page_seen[op] then
    return true;
  end;
  for j: op_t do
    if j < op & op_kind[j] = STORE
       & (WRITE_TABLE ? !op_generated[j] : !store_acknowledged(j))
       & overlaps(j, beat, op_low[op], op_high[op]) then
      return true;
    end;
  end;

  -- writes awaiting a response, whatever their age
  if WRITE_TABLE then
    for w: 0..WRITES - 1 do
      if w < write_count then
        if writes[w].beat = beat & overlaps(writes[w].op, beat, op_low[op], op_high[op]) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function store_blocked(op: op_t; beat: beat_t): boolean;
begin
  if OWN_RANGE_WAIT & !last_page_seen[op] then
    return true;
  end;
  for j: op_t do
    if j < op & op_kind[j] = LOAD & !load_received(j)
       & overlaps(j, beat, op_low[op], op_high[op]) then
      return true;
    end;
  end;
  return false;
end;

function live_store_on_beat(beat: beat_t): boolean;
begin
  for j: op_t do
    if j < launched & op_kind[j] = STORE
       & (WRITE_TABLE ? !op_generated[j] : !store_acknowledged(j))
       & overlaps(j, beat, beat_low(beat), beat_high(beat)) then
      return true;
    end;
  end;
  if WRITE_TABLE then
    for w: 0..WRITES - 1 do
      if w < write_count then
        if writes[w].beat = beat then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- loads before the fence drained, stores before it out of the store pipe,
-- and no write awaiting its response
function fence_can_answer(): boolean;
begin
  if fence_at = OPS | fence_done | write_count != 0 then
    return false;
  end;
  for j: op_t do
    if j < fence_at then
      if op_kind[j] = LOAD & !op_drained[j] then
        return false;
      end;
      if op_kind[j] = STORE & !op_generated[j] then
        return false;
      end;
    end;
  end;
  return true;
end;

-- oldest launched op of a kind still generating requests
function current_op(kind: kind_t): op_count_t;
begin
  for j: op_t do
    if j < launched & op_kind[j] = kind & !op_generated[j] then
      return j;
    end;
  end;
  return OPS;
end;

function next_load(op: op_t): op_count_t;
begin
  for j: op_t do
    if j > op & op_kind[j] = LOAD then
      return j;
    end;
  end;
  return OPS;
end;

function issued_entries(op: op_t): 0..LRB_ENTRIES;
var
  n: 0..LRB_ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if lrb[e].state = ISSUED then
      if lrb[e].op = op then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function open_writes(op: op_t): 0..WRITES;
var
  n: 0..WRITES;
begin
  n := 0;
  for w: 0..WRITES - 1 do
    if w < write_count then
      if writes[w].op = op then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- entries from head to tail are in use and the rest are free
function buffer_in_order(): boolean;
var
  used: 0..LRB_ENTRIES;
begin
  used := 0;
  for e: entry_t do
    if lrb[e].state != FREE then
      used := used + 1;
    end;
  end;
  for k: 0..LRB_ENTRIES - 1 do
    if (k < used) != (lrb[(lrb_head + k) % LRB_ENTRIES].state != FREE) then
      return false;
    end;
  end;
  return (lrb_head + used) % LRB_ENTRIES = lrb_tail;
end;

function all_done(): boolean;
begin
  for j: op_t do
    if op_kind[j] = LOAD & !op_drained[j] then
      return false;
    end;
    if op_kind[j] = STORE & !store_acknowledged(j) then
      return false;
    end;
  end;
  return true;
end;

------------------------------------------------------------------------------
-- programs: two loads and one store, any byte ranges

ruleset store_at: op_t; low0: byte_t; high0: byte_t; low1: byte_t; high1: byte_t;
        low2: byte_t; high2: byte_t; fence: OPS - 1..OPS do
  startstate
  begin
    fence_at := fence;
    scalar_byte := (fence < OPS) ? SCALAR_BYTE : BYTES;
    fence_done := false;
    for j: op_t do
      op_kind[j] := (j = store_at) ? STORE : LOAD;
    end;
    op_low[0] := low0;
    op_high[0] := high0;
    op_low[1] := low1;
    op_high[1] := high1;
    op_low[2] := low2;
    op_high[2] := high2;

    for b: byte_t do
      memory[b] := 0;
    end;

    probe_op := 0;
    probe_beat := low0 / BEAT_BYTES;
    undefine page_queue;
    page_queue_head := 0;
    page_queue_count := 0;
    for j: op_t do
      slot_valid[j] := false;
      undefine slot_beat[j];
      last_page_seen[j] := false;
      op_generated[j] := false;
      op_next_beat[j] := op_low[j] / BEAT_BYTES;
      op_outstanding[j] := 0;
      op_from_kept[j] := false;
      undefine op_kept_source[j];
      op_drained[j] := false;
      store_data_ready[j] := false;
    end;
    launched := 0;

    for e: entry_t do
      lrb[e].state := FREE;
      undefine lrb[e].op;
      undefine lrb[e].beat;
      undefine lrb[e].data;
    end;
    lrb_head := 0;
    lrb_tail := 0;

    drain_op := (store_at = 0) ? 1 : 0;
    drain_beat := op_low[drain_op] / BEAT_BYTES;

    candidate_valid := false;
    candidate_usable := false;
    undefine candidate_beat;
    undefine candidate_op;
    kept_valid := false;
    undefine kept_beat;
    undefine kept_data;

    undefine writes;
    write_count := 0;
  end;
end;

assume "ranges are ordered"
  forall j: op_t do op_low[j] <= op_high[j] end;

------------------------------------------------------------------------------
-- one clock cycle; the parameters are what the memory, the register file
-- and the sequencer do in it

ruleset respond: 0..LRB_ENTRIES; commit: boolean; acknowledge: boolean;
        drain_stall: boolean; data_arrives: boolean do
  rule "cycle"
    !all_done()
    & (respond = LRB_ENTRIES | lrb[respond].state = ISSUED)
  ==>
  var
    load_op: op_count_t;
    store_op: op_count_t;
    beat: beat_t;
    do_drain: boolean;
    drain_from_kept: boolean;
    do_load_issue: boolean;
    do_load_take: boolean;
    do_store_issue: boolean;
    do_commit: boolean;
    do_acknowledge: boolean;
    do_distribute: boolean;
    do_probe: boolean;
    do_launch: boolean;
    entry: lrb_entry_t;
    head: page_entry_t;
    oldest_open: 0..WRITES;
  begin
    -- decisions, all from the state at the clock edge
    load_op := current_op(LOAD);
    store_op := current_op(STORE);

    do_load_take := false;
    do_load_issue := false;
    if load_op < OPS then
      beat := op_next_beat[load_op];
      if slot_valid[load_op] & slot_beat[load_op] = beat then
        if beat = first_beat(load_op) & candidate_valid & candidate_usable
           & candidate_beat = beat then
          do_load_take := true;
        elsif lrb[lrb_tail].state = FREE & !load_blocked(load_op, beat) then
          do_load_issue := true;
        end;
      end;
    end;

    do_store_issue := false;
    if store_op < OPS then
      if slot_valid[store_op] & slot_beat[store_op] = op_next_beat[store_op]
         & store_data_ready[store_op] & write_count < WRITES
         & !store_blocked(store_op, op_next_beat[store_op]) then
        do_store_issue := true;
      end;
    end;

    oldest_open := WRITES;
    for w := WRITES - 1 to 0 by -1 do
      if w < write_count then
        if !writes[w].committed then
          oldest_open := w;
        end;
      end;
    end;
    do_commit := commit & oldest_open < WRITES;
    do_acknowledge := acknowledge & write_count > 0;
    if do_acknowledge then
      do_acknowledge := writes[0].committed;
    end;

    do_drain := false;
    drain_from_kept := false;
    if drain_op < OPS & !drain_stall then
      if drain_beat = first_beat(drain_op) & op_from_kept[drain_op] then
        drain_from_kept := true;
        do_drain := true;
      elsif lrb[lrb_head].state = FILLED then
        assert lrb[lrb_head].op = drain_op & lrb[lrb_head].beat = drain_beat
          "load reorder buffer head out of order";
        do_drain := true;
      end;
    end;

    do_distribute := false;
    if page_queue_count > 0 then
      head := page_queue[page_queue_head];
      do_distribute := !slot_valid[head.op];
    end;
    do_probe := probe_op < OPS & page_queue_count < PAGE_QUEUE_DEPTH
                & (probe_op != fence_at | fence_done);
    do_launch := launched < OPS & launched <= probe_op;

    -- fence answer: the core sees every effect of the ops before it, then
    -- stores its scalar byte, which a kept beat read before the fence misses
    if fence_can_answer() then
      for b: byte_t do
        assert memory[b] = stored_before(fence_at, b)
          "fence answered before an older write reached memory";
      end;
      fence_done := true;
      if scalar_byte < BYTES then
        memory[scalar_byte] := SCALAR;
      end;
      candidate_valid := false;
      candidate_usable := false;
      undefine candidate_beat;
      undefine candidate_op;
    end;

    -- read data: the memory samples at the response
    if respond < LRB_ENTRIES then
      for i: 0..BEAT_BYTES - 1 do
        lrb[respond].data[i] := memory[beat_low(lrb[respond].beat) + i];
      end;
      lrb[respond].state := FILLED;
      op_outstanding[lrb[respond].op] := op_outstanding[lrb[respond].op] - 1;
    end;

    -- write commit and response
    if do_commit then
      for b: byte_t do
        if b / BEAT_BYTES = writes[oldest_open].beat & covers(writes[oldest_open].op, b) then
          memory[b] := writes[oldest_open].op + 1;
        end;
      end;
      writes[oldest_open].committed := true;
    end;
    if do_acknowledge then
      op_outstanding[writes[0].op] := op_outstanding[writes[0].op] - 1;
      for w: 0..WRITES - 2 do
        writes[w] := writes[w + 1];
      end;
      undefine writes[WRITES - 1];
      write_count := write_count - 1;
    end;

    -- drain one beat into the register file
    if do_drain then
      if drain_from_kept then
        assert kept_valid & kept_beat = drain_beat "kept beat missing at drain";
        for i: 0..BEAT_BYTES - 1 do
          if covers(drain_op, beat_low(drain_beat) + i) then
            assert kept_data[i] = expected(drain_op, beat_low(drain_beat) + i)
              "load returned a wrong byte from the kept beat";
          end;
        end;
      else
        entry := lrb[lrb_head];
        for i: 0..BEAT_BYTES - 1 do
          if covers(drain_op, beat_low(drain_beat) + i) then
            assert entry.data[i] = expected(drain_op, beat_low(drain_beat) + i)
              "load returned a wrong byte";
          end;
        end;
        if drain_beat = last_beat(drain_op) then
          kept_valid := true;
          kept_beat := drain_beat;
          kept_data := entry.data;
        end;
        lrb[lrb_head].state := FREE;
        undefine lrb[lrb_head].op;
        undefine lrb[lrb_head].beat;
        undefine lrb[lrb_head].data;
        lrb_head := (lrb_head + 1) % LRB_ENTRIES;
      end;
      if drain_beat = last_beat(drain_op) then
        op_drained[drain_op] := true;
        drain_op := next_load(drain_op);
        if drain_op < OPS then
          drain_beat := first_beat(drain_op);
        else
          undefine drain_beat;
        end;
      else
        drain_beat := drain_beat + 1;
      end;
    end;

    -- load address generator
    if do_load_take | do_load_issue then
      beat := op_next_beat[load_op];
      if do_load_take then
        op_from_kept[load_op] := true;
        op_kept_source[load_op] := candidate_op;
      else
        lrb[lrb_tail].state := ISSUED;
        lrb[lrb_tail].op := load_op;
        lrb[lrb_tail].beat := beat;
        lrb_tail := (lrb_tail + 1) % LRB_ENTRIES;
        op_outstanding[load_op] := op_outstanding[load_op] + 1;
        if beat = last_beat(load_op) then
          candidate_valid := true;
          candidate_beat := beat;
          candidate_op := load_op;
          candidate_usable := !KEPT_BEAT_FIX | !live_store_on_beat(beat);
        end;
      end;
      slot_valid[load_op] := false;
      undefine slot_beat[load_op];
      if beat = last_beat(load_op) then
        op_generated[load_op] := true;
      else
        op_next_beat[load_op] := beat + 1;
      end;
    end;

    -- store address generator, address and data together
    if do_store_issue then
      beat := op_next_beat[store_op];
      writes[write_count].op := store_op;
      writes[write_count].beat := beat;
      writes[write_count].committed := false;
      write_count := write_count + 1;
      op_outstanding[store_op] := op_outstanding[store_op] + 1;
      slot_valid[store_op] := false;
      undefine slot_beat[store_op];
      if beat = last_beat(store_op) then
        op_generated[store_op] := true;
      else
        op_next_beat[store_op] := beat + 1;
      end;
    end;

    -- page queue to the op's page slot
    if do_distribute then
      slot_valid[head.op] := true;
      slot_beat[head.op] := head.beat;
      if head.beat = last_beat(head.op) then
        last_page_seen[head.op] := true;
      end;
      undefine page_queue[page_queue_head];
      page_queue_head := (page_queue_head + 1) % PAGE_QUEUE_DEPTH;
      page_queue_count := page_queue_count - 1;
    end;

    -- probe translates one page a cycle
    if do_probe then
      page_queue[(page_queue_head + page_queue_count) % PAGE_QUEUE_DEPTH].op := probe_op;
      page_queue[(page_queue_head + page_queue_count) % PAGE_QUEUE_DEPTH].beat := probe_beat;
      page_queue_count := page_queue_count + 1;
      if probe_beat = last_beat(probe_op) then
        probe_op := probe_op + 1;
        if probe_op < OPS then
          probe_beat := first_beat(probe_op);
        else
          undefine probe_beat;
        end;
      else
        probe_beat := probe_beat + 1;
      end;
    end;

    -- launch; a store entering the pipe drops a kept beat it overlaps
    if do_launch then
      if KEPT_BEAT_FIX & op_kind[launched] = STORE & candidate_valid then
        if overlaps(launched, candidate_beat, beat_low(candidate_beat),
                    beat_high(candidate_beat)) then
          candidate_usable := false;
        end;
      end;
      launched := launched + 1;
    end;

    -- store data from the register file
    if data_arrives & store_op < OPS then
      store_data_ready[store_op] := true;
    end;
  end;
end;

------------------------------------------------------------------------------
-- properties

invariant "every read in flight has exactly one buffer entry"
  forall j: op_t do
    op_kind[j] = LOAD -> op_outstanding[j] = issued_entries(j)
  end;

invariant "every write in flight awaits exactly one response"
  forall j: op_t do
    op_kind[j] = STORE -> op_outstanding[j] = open_writes(j)
  end;

invariant "buffer entries allocated and released in order"
  buffer_in_order();

invariant "the write table holds writes in program order"
  forall w: 0..WRITES - 2 do
    w + 1 < write_count -> writes[w].op <= writes[w + 1].op
  end;

invariant "a write in the table belongs to a store that has issued it"
  forall w: 0..WRITES - 1 do
    w < write_count -> (op_kind[writes[w].op] = STORE & writes[w].op < launched)
  end;

liveness "every op completes"
  all_done();
