-- Dispatch, trap and fence handshake between the scalar core, bv_disp and the bv_lsu probe

const
  QUEUE_DEPTH: 2;
  SEQ_DEPTH: 2;
  PAGE_QUEUE_DEPTH: 1;
  PAGES: 2;
  TAGS: 8;

  -- Core rule: a fence with micro-TLB flush follows every change of privilege,
  -- satp, SUM or MXR. Set to false to see the stale translation it prevents.
  FLUSH_AFTER_CONTEXT: true;

type
  tag_t: 0..TAGS-1;
  page_t: 0..PAGES-1;
  page_count_t: 1..PAGES;
  queue_count_t: 0..QUEUE_DEPTH;
  kind_t: enum { ARITH, ILLEGAL, MEM, MEM_FF };
  answer_t: enum { ACCEPT, ILLEGAL_INSN, FAULT };
  probe_state_t: enum { PROBE_IDLE, PROBE_LOOKUP, PROBE_WAIT_TLB, PROBE_PUSH };

  request_t: record
    kind: kind_t;
    pages: page_count_t;
    tag: tag_t;
  end;

  response_msg_t: record
    valid: boolean;
    tag: tag_t;
    answer: answer_t;
  end;

  probe_request_msg_t: record
    valid: boolean;
    pages: page_count_t;
    first_fault: boolean;
  end;

  probe_answer_msg_t: record
    valid: boolean;
    fault: boolean;
  end;

  fence_request_msg_t: record
    valid: boolean;
    flush: boolean;
  end;

  translate_request_msg_t: record
    valid: boolean;
    page: page_t;
  end;

  translate_answer_msg_t: record
    valid: boolean;
    page: page_t;
    ok: boolean;
    context: boolean;
  end;

  utlb_entry_t: record
    valid: boolean;
    context: boolean;
  end;

var
  -- scalar core
  core_context: boolean;
  core_need_flush: boolean;
  core_valid: boolean;
  core_request: request_t;
  core_next_tag: tag_t;
  core_head_tag: tag_t;
  core_unanswered: 0..QUEUE_DEPTH + 2;
  core_in_trap: boolean;
  core_fence: boolean;

  -- channels
  msg_response: response_msg_t;
  msg_trap_ack: boolean;
  msg_probe_request: probe_request_msg_t;
  msg_probe_answer: probe_answer_msg_t;
  msg_fence_request: fence_request_msg_t;
  msg_fence_ack: boolean;
  msg_translate_request: translate_request_msg_t;
  msg_translate_answer: translate_answer_msg_t;

  -- bv_disp
  disp_ready: boolean;
  disp_queue: array [0..QUEUE_DEPTH - 1] of request_t;
  disp_count: queue_count_t;
  disp_wait_probe: boolean;
  disp_wait_tag: tag_t;
  disp_trap: boolean;

  -- bv_seq
  seq_arith: 0..SEQ_DEPTH;

  -- bv_lsu
  lsu_ops: 0..SEQ_DEPTH;
  probe_state: probe_state_t;
  probe_page: page_t;
  probe_pages: page_count_t;
  probe_first_fault: boolean;
  probe_ok: boolean;
  utlb: array [page_t] of utlb_entry_t;
  page_queue: array [0..PAGE_QUEUE_DEPTH - 1] of boolean;
  page_queue_head: 0..PAGE_QUEUE_DEPTH - 1;
  page_queue_count: 0..PAGE_QUEUE_DEPTH;

  -- reference state
  ghost_unfinished: 0..QUEUE_DEPTH + SEQ_DEPTH + 2;
  ghost_mem_unanswered: boolean;
  ghost_discarded: queue_count_t;

procedure send_response(tag: tag_t; answer: answer_t);
begin
  assert !msg_response.valid "response channel overrun";
  msg_response.valid := true;
  msg_response.tag := tag;
  msg_response.answer := answer;
end;

procedure pop_disp_queue();
begin
  for i: 0..QUEUE_DEPTH - 2 do
    disp_queue[i] := disp_queue[i + 1];
  end;
  undefine disp_queue[QUEUE_DEPTH - 1];
  disp_count := disp_count - 1;
end;

-- Trap decision: ready drops in the same step and younger entries go.
procedure decide_trap(tag: tag_t; answer: answer_t; younger: queue_count_t);
begin
  send_response(tag, answer);
  disp_trap := true;
  disp_ready := false;
  ghost_unfinished := ghost_unfinished - disp_count;
  ghost_discarded := younger;
  disp_count := 0;
  undefine disp_queue;
end;

function translation_current(context: boolean): boolean;
begin
  return context = core_context;
end;

startstate
begin
  core_context := false;
  core_need_flush := false;
  core_valid := false;
  undefine core_request;
  core_next_tag := 0;
  core_head_tag := 0;
  core_unanswered := 0;
  core_in_trap := false;
  core_fence := false;

  msg_response.valid := false;
  undefine msg_response.tag;
  undefine msg_response.answer;
  msg_trap_ack := false;
  msg_probe_request.valid := false;
  undefine msg_probe_request.pages;
  undefine msg_probe_request.first_fault;
  msg_probe_answer.valid := false;
  undefine msg_probe_answer.fault;
  msg_fence_request.valid := false;
  undefine msg_fence_request.flush;
  msg_fence_ack := false;
  msg_translate_request.valid := false;
  undefine msg_translate_request.page;
  msg_translate_answer.valid := false;
  undefine msg_translate_answer.page;
  undefine msg_translate_answer.ok;
  undefine msg_translate_answer.context;

  disp_ready := false;
  undefine disp_queue;
  disp_count := 0;
  disp_wait_probe := false;
  undefine disp_wait_tag;
  disp_trap := false;

  seq_arith := 0;

  lsu_ops := 0;
  probe_state := PROBE_IDLE;
  undefine probe_page;
  undefine probe_pages;
  undefine probe_first_fault;
  undefine probe_ok;
  for p: page_t do
    utlb[p].valid := false;
    undefine utlb[p].context;
  end;
  undefine page_queue;
  page_queue_head := 0;
  page_queue_count := 0;

  ghost_unfinished := 0;
  ghost_mem_unanswered := false;
  ghost_discarded := 0;
end;

------------------------------------------------------------------------------
-- scalar core

ruleset kind: kind_t; pages: page_count_t do
  rule "core presents request"
    !core_valid & !core_in_trap & !core_fence & !core_need_flush
    & (pages = 1 | kind = MEM | kind = MEM_FF)
  ==>
    core_valid := true;
    core_request.kind := kind;
    core_request.pages := pages;
    undefine core_request.tag;
  end;
end;

rule "core withdraws request in trap window"
  core_valid & core_in_trap
==>
  core_valid := false;
  undefine core_request;
end;

rule "core receives response"
  msg_response.valid
==>
  assert core_unanswered > 0 "response without a request";
  assert msg_response.tag = core_head_tag "response out of order";
  core_head_tag := (core_head_tag + 1) % TAGS;
  core_unanswered := core_unanswered - 1;
  if msg_response.answer != ACCEPT then
    -- every younger transferred request was discarded
    core_in_trap := true;
    assert core_unanswered = ghost_discarded "discarded count differs";
    core_head_tag := core_next_tag;
    core_unanswered := 0;
    ghost_discarded := 0;
  end;
  msg_response.valid := false;
  undefine msg_response.tag;
  undefine msg_response.answer;
end;

rule "core pulses trap-acknowledge"
  core_in_trap & !core_valid & !msg_trap_ack
==>
  msg_trap_ack := true;
  core_in_trap := false;
end;

ruleset flush: boolean do
  rule "core sends fence"
    !core_valid & !core_fence & (flush | !core_need_flush)
  ==>
    assert !msg_fence_request.valid "fence channel overrun";
    msg_fence_request.valid := true;
    msg_fence_request.flush := flush;
    core_fence := true;
  end;
end;

rule "core receives fence acknowledge"
  msg_fence_ack
==>
  assert core_fence "fence acknowledge without fence";
  assert ghost_unfinished = 0 "fence answered before an older request finished";
  msg_fence_ack := false;
  core_fence := false;
  core_need_flush := false;
end;

rule "core changes privilege or satp"
  !core_valid & !core_fence & !core_in_trap & core_unanswered = 0
==>
  core_context := !core_context;
  if FLUSH_AFTER_CONTEXT then
    core_need_flush := true;
  end;
end;

------------------------------------------------------------------------------
-- request channel and bv_disp

rule "request transfer"
  core_valid & disp_ready
==>
  assert !disp_trap "request accepted in the not-ready window";
  assert disp_count < QUEUE_DEPTH "dispatch queue overrun";
  disp_queue[disp_count] := core_request;
  disp_queue[disp_count].tag := core_next_tag;
  disp_count := disp_count + 1;
  core_next_tag := (core_next_tag + 1) % TAGS;
  core_unanswered := core_unanswered + 1;
  ghost_unfinished := ghost_unfinished + 1;
  core_valid := false;
  undefine core_request;
  if disp_count = QUEUE_DEPTH then
    disp_ready := false;
  end;
end;

-- Ready is a register: it rises one step after the reason to hold it low is gone.
rule "disp ready rises"
  !disp_ready & !disp_trap & disp_count < QUEUE_DEPTH
==>
  disp_ready := true;
end;

rule "disp decodes"
  disp_count > 0 & !disp_wait_probe & !disp_trap & !msg_response.valid
  & (disp_queue[0].kind = ILLEGAL | seq_arith + lsu_ops < SEQ_DEPTH)
  & (disp_queue[0].kind != MEM & disp_queue[0].kind != MEM_FF
     | !msg_probe_request.valid)
==>
  assert !ghost_mem_unanswered "decode ahead of an unanswered memory instruction";
  switch disp_queue[0].kind
  case ARITH:
    seq_arith := seq_arith + 1;
    send_response(disp_queue[0].tag, ACCEPT);
    pop_disp_queue();
  case ILLEGAL:
    decide_trap(disp_queue[0].tag, ILLEGAL_INSN, disp_count - 1);
  case MEM, MEM_FF:
    -- issued into bv_seq and sent to the probe in the same cycle
    lsu_ops := lsu_ops + 1;
    msg_probe_request.valid := true;
    msg_probe_request.pages := disp_queue[0].pages;
    msg_probe_request.first_fault := disp_queue[0].kind = MEM_FF;
    disp_wait_probe := true;
    disp_wait_tag := disp_queue[0].tag;
    ghost_mem_unanswered := true;
    pop_disp_queue();
  end;
end;

rule "disp receives probe answer"
  msg_probe_answer.valid & !msg_response.valid
==>
  assert disp_wait_probe "probe answer without a probe";
  if msg_probe_answer.fault then
    decide_trap(disp_wait_tag, FAULT, disp_count);
  else
    send_response(disp_wait_tag, ACCEPT);
  end;
  disp_wait_probe := false;
  undefine disp_wait_tag;
  ghost_mem_unanswered := false;
  msg_probe_answer.valid := false;
  undefine msg_probe_answer.fault;
end;

rule "disp receives trap-acknowledge"
  msg_trap_ack
==>
  assert disp_trap "trap-acknowledge outside a trap window";
  disp_trap := false;
  msg_trap_ack := false;
end;

rule "seq completes arithmetic op"
  seq_arith > 0
==>
  seq_arith := seq_arith - 1;
  ghost_unfinished := ghost_unfinished - 1;
end;

------------------------------------------------------------------------------
-- probe, micro-TLB and page queue

rule "probe takes request"
  msg_probe_request.valid & probe_state = PROBE_IDLE
==>
  probe_state := PROBE_LOOKUP;
  probe_page := 0;
  probe_pages := msg_probe_request.pages;
  probe_first_fault := msg_probe_request.first_fault;
  msg_probe_request.valid := false;
  undefine msg_probe_request.pages;
  undefine msg_probe_request.first_fault;
end;

rule "probe looks up micro-TLB"
  probe_state = PROBE_LOOKUP & !msg_translate_request.valid
==>
  if utlb[probe_page].valid then
    assert translation_current(utlb[probe_page].context)
      "micro-TLB hit on a translation of an old context";
    probe_ok := true;
    probe_state := PROBE_PUSH;
  else
    msg_translate_request.valid := true;
    msg_translate_request.page := probe_page;
    probe_state := PROBE_WAIT_TLB;
  end;
end;

rule "probe receives translation"
  msg_translate_answer.valid
==>
  assert probe_state = PROBE_WAIT_TLB "translation answer without a request";
  assert msg_translate_answer.page = probe_page "translation of the wrong page";
  if msg_translate_answer.ok then
    assert translation_current(msg_translate_answer.context)
      "translation of an old context";
    utlb[probe_page].valid := true;
    utlb[probe_page].context := msg_translate_answer.context;
  end;
  probe_ok := msg_translate_answer.ok;
  probe_state := PROBE_PUSH;
  msg_translate_answer.valid := false;
  undefine msg_translate_answer.page;
  undefine msg_translate_answer.ok;
  undefine msg_translate_answer.context;
end;

-- The answer goes out with the push of the last page or of the stop marker.
rule "probe pushes page"
  probe_state = PROBE_PUSH & page_queue_count < PAGE_QUEUE_DEPTH
  & !msg_probe_answer.valid
==>
  page_queue[(page_queue_head + page_queue_count) % PAGE_QUEUE_DEPTH]
    := !probe_ok | probe_page = probe_pages - 1;
  page_queue_count := page_queue_count + 1;
  if !probe_ok | probe_page = probe_pages - 1 then
    msg_probe_answer.valid := true;
    -- fault-only-first past element 0 is accepted with a trimmed vl
    msg_probe_answer.fault := !probe_ok & !(probe_first_fault & probe_page > 0);
    probe_state := PROBE_IDLE;
    undefine probe_page;
    undefine probe_pages;
    undefine probe_first_fault;
  else
    probe_page := probe_page + 1;
    probe_state := PROBE_LOOKUP;
  end;
  undefine probe_ok;
end;

-- Execution reads the queue only; the last entry or a stop marker ends the op.
rule "lsu executes page"
  page_queue_count > 0
==>
  if page_queue[page_queue_head] then
    assert lsu_ops > 0 "page queue entry without an op";
    lsu_ops := lsu_ops - 1;
    ghost_unfinished := ghost_unfinished - 1;
  end;
  undefine page_queue[page_queue_head];
  page_queue_head := (page_queue_head + 1) % PAGE_QUEUE_DEPTH;
  page_queue_count := page_queue_count - 1;
end;

rule "lsu answers fence"
  msg_fence_request.valid & !msg_fence_ack
  & disp_count = 0 & !disp_wait_probe & seq_arith = 0 & lsu_ops = 0
  & probe_state = PROBE_IDLE & !msg_probe_request.valid
==>
  if msg_fence_request.flush then
    for p: page_t do
      utlb[p].valid := false;
      undefine utlb[p].context;
    end;
  end;
  msg_fence_ack := true;
  msg_fence_request.valid := false;
  undefine msg_fence_request.flush;
end;

------------------------------------------------------------------------------
-- translation port: the answer for a page may change from one request to the next

ruleset ok: boolean do
  rule "tlb answers"
    msg_translate_request.valid & !msg_translate_answer.valid
  ==>
    msg_translate_answer.valid := true;
    msg_translate_answer.page := msg_translate_request.page;
    msg_translate_answer.ok := ok;
    msg_translate_answer.context := core_context;
    msg_translate_request.valid := false;
    undefine msg_translate_request.page;
  end;
end;

------------------------------------------------------------------------------
-- properties

invariant "unanswered count matches channels"
  core_unanswered = disp_count + (disp_wait_probe ? 1 : 0)
    + (msg_response.valid ? 1 : 0) + ghost_discarded;

invariant "no transfer window during a trap"
  disp_trap -> !disp_ready;

liveness "every request answered and every op finished"
  core_unanswered = 0 & ghost_unfinished = 0 & !core_fence;
