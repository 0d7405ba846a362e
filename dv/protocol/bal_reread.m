-- Re-read, timeout, abort and reset protocol of the job table

const
  JOBS: 2;
  ENTRIES: 1;
  TAGS: 2;
  EPOCHS: 2;
  GENS: 2;
  PAGES: 2;
  BUFFERS: 2;
  NET: 2;
  SUBMITS: 2;
  RESETS: 2;

type
  job_id_t: scalarset(JOBS);
  entry_t: scalarset(ENTRIES);
  tag_t: scalarset(TAGS);
  page_t: scalarset(PAGES);
  buffer_t: scalarset(BUFFERS);
  slot_t: scalarset(NET);
  epoch_t: 0..EPOCHS-1;
  gen_t: 0..GENS-1;
  count_t: 0..SUBMITS;

  job_state_t: enum { FREE, QUEUED, WAITING, READY, LOADING, DECIDED };
  status_t: enum { OK, UNCORRECTABLE, ABORTED };
  buffer_state_t: enum { POOL, FILLED, HELD };
  phase_t: enum { RUNNING, HALTED, IDLE_SEEN };

  rr_id_t: record
    epoch: epoch_t;
    entry: entry_t;
    gen: gen_t;
  end;

  request_t: record
    valid: boolean;
    id: rr_id_t;
    page: page_t;
  end;

  response_t: record
    valid: boolean;
    id: rr_id_t;
    failed: boolean;
    buffer: buffer_t;
  end;

  job_t: record
    state: job_state_t;
    tag: tag_t;
    page: page_t;
    entry: entry_t;
    aborted: boolean;
    status: status_t;
  end;

  entry_rec_t: record
    held: boolean;
    job: job_id_t;
    gen: gen_t;
    outstanding: boolean;
    has_buffer: boolean;
    buffer: buffer_t;
  end;

var
  epoch: epoch_t;
  phase: phase_t;
  resets_left: 0..RESETS;
  submits_left: count_t;
  jobs: array[job_id_t] of job_t;
  entries: array[entry_t] of entry_rec_t;
  reserved: array[entry_t] of array[gen_t] of boolean;
  offer: request_t;
  requests: array[slot_t] of request_t;
  responses: array[slot_t] of response_t;
  buffer_state: array[buffer_t] of buffer_state_t;
  buffer_page: array[buffer_t] of page_t;
  firmware_open: array[tag_t] of count_t;

  -- Ghost state for the liveness property
  calm: boolean;
  lost: array[entry_t] of array[gen_t] of boolean;

-- Clear idle fields so equal states compare equal
procedure clear_job(j: job_id_t);
begin
  jobs[j].state := FREE;
  undefine jobs[j].tag;
  undefine jobs[j].page;
  undefine jobs[j].entry;
  jobs[j].aborted := false;
  undefine jobs[j].status;
end;

procedure clear_entry(e: entry_t);
begin
  entries[e].held := false;
  undefine entries[e].job;
  entries[e].outstanding := false;
  entries[e].has_buffer := false;
  undefine entries[e].buffer;
end;

procedure clear_request(var request: request_t);
begin
  request.valid := false;
  undefine request.id;
  undefine request.page;
end;

procedure clear_response(var response: response_t);
begin
  response.valid := false;
  undefine response.id;
  undefine response.failed;
  undefine response.buffer;
end;

procedure release_buffer(b: buffer_t);
begin
  assert buffer_state[b] != POOL "buffer released twice";
  buffer_state[b] := POOL;
  undefine buffer_page[b];
end;

-- Set a job's terminal status exactly once and free its entry
procedure decide(j: job_id_t; s: status_t);
var e: entry_t;
begin
  assert jobs[j].state != DECIDED & jobs[j].state != FREE "terminal status set twice";
  if jobs[j].state != QUEUED then
    e := jobs[j].entry;
    assert entries[e].held & entries[e].job = j "job without its entry";
    if entries[e].outstanding then
      reserved[e][entries[e].gen] := true;
    endif;
    if entries[e].has_buffer then
      release_buffer(entries[e].buffer);
    endif;
    clear_entry(e);
  endif;
  jobs[j].state := DECIDED;
  undefine jobs[j].entry;
  jobs[j].aborted := false;
  jobs[j].status := s;
end;

function next_gen(e: entry_t): gen_t;
begin
  return (entries[e].gen + 1) % GENS;
end;

function carried(epoch_value: epoch_t; e: entry_t; g: gen_t): boolean;
begin
  if offer.valid & offer.id.epoch = epoch_value & offer.id.entry = e & offer.id.gen = g then
    return true;
  endif;
  for s: slot_t do
    if requests[s].valid & requests[s].id.epoch = epoch_value & requests[s].id.entry = e
      & requests[s].id.gen = g then
      return true;
    endif;
    if responses[s].valid & responses[s].id.epoch = epoch_value & responses[s].id.entry = e
      & responses[s].id.gen = g then
      return true;
    endif;
  endfor;
  return false;
end;

function epoch_in_flight(epoch_value: epoch_t): boolean;
begin
  if offer.valid & offer.id.epoch = epoch_value then return true; endif;
  for s: slot_t do
    if requests[s].valid & requests[s].id.epoch = epoch_value then return true; endif;
    if responses[s].valid & responses[s].id.epoch = epoch_value then return true; endif;
  endfor;
  return false;
end;

function live_jobs(t: tag_t): count_t;
var n: count_t;
begin
  n := 0;
  for j: job_id_t do
    if jobs[j].state != FREE & jobs[j].tag = t then n := n + 1; endif;
  endfor;
  return n;
end;

function buffer_holders(b: buffer_t): 0..NET+ENTRIES;
var n: 0..NET+ENTRIES;
begin
  n := 0;
  for s: slot_t do
    if responses[s].valid & !responses[s].failed & responses[s].buffer = b then n := n + 1; endif;
  endfor;
  for e: entry_t do
    if entries[e].has_buffer & entries[e].buffer = b then n := n + 1; endif;
  endfor;
  return n;
end;

-- An entry that only a lost request keeps from being taken, which the specification allows
function blocked_by_loss(e: entry_t): boolean;
begin
  return !entries[e].held & reserved[e][next_gen(e)] & lost[e][next_gen(e)];
end;

-- Firmware submits a RECOVER job
ruleset j: job_id_t; t: tag_t; p: page_t do
  rule "submit"
    jobs[j].state = FREE & submits_left > 0 & phase = RUNNING & firmware_open[t] < SUBMITS
  ==>
  begin
    jobs[j].state := QUEUED;
    jobs[j].tag := t;
    jobs[j].page := p;
    firmware_open[t] := firmware_open[t] + 1;
    submits_left := submits_left - 1;
  end;
endruleset;

-- Take a free entry at its next generation and offer the read
ruleset j: job_id_t; e: entry_t do
  rule "issue"
    jobs[j].state = QUEUED & !entries[e].held & !reserved[e][next_gen(e)] & !offer.valid
    & phase = RUNNING
  ==>
  begin
    entries[e].held := true;
    entries[e].job := j;
    entries[e].gen := next_gen(e);
    entries[e].outstanding := true;
    jobs[j].state := WAITING;
    jobs[j].entry := e;
    offer.valid := true;
    offer.id.epoch := epoch;
    offer.id.entry := e;
    offer.id.gen := entries[e].gen;
    offer.page := jobs[j].page;
  end;
endruleset;

-- Sequencer accepts the offered request
ruleset s: slot_t do
  rule "accept"
    offer.valid & !requests[s].valid
  ==>
  begin
    requests[s] := offer;
    clear_request(offer);
  end;
endruleset;

-- Sequencer answers in any order, reading into a free buffer
ruleset s: slot_t; r: slot_t; b: buffer_t do
  rule "answer"
    requests[s].valid & !responses[r].valid & buffer_state[b] = POOL
  ==>
  begin
    buffer_state[b] := FILLED;
    buffer_page[b] := requests[s].page;
    responses[r].valid := true;
    responses[r].id := requests[s].id;
    responses[r].failed := false;
    responses[r].buffer := b;
    clear_request(requests[s]);
  end;
endruleset;

-- A failed read returns no buffer
ruleset s: slot_t; r: slot_t do
  rule "fail"
    requests[s].valid & !responses[r].valid
  ==>
  begin
    responses[r].valid := true;
    responses[r].id := requests[s].id;
    responses[r].failed := true;
    undefine responses[r].buffer;
    clear_request(requests[s]);
  end;
endruleset;

-- Sequencer may lose a request outright
ruleset s: slot_t do
  rule "lose"
    requests[s].valid & !calm
  ==>
  begin
    if requests[s].id.epoch = epoch then
      lost[requests[s].id.entry][requests[s].id.gen] := true;
    endif;
    clear_request(requests[s]);
  end;
endruleset;

-- Job table takes a response, dropping stale ids
ruleset r: slot_t do
  rule "respond"
    responses[r].valid
  ==>
  var id: rr_id_t;
  var e: entry_t;
  begin
    id := responses[r].id;
    e := id.entry;
    if id.epoch = epoch & entries[e].held & entries[e].gen = id.gen & entries[e].outstanding then
      entries[e].outstanding := false;
      if responses[r].failed then
        decide(entries[e].job, UNCORRECTABLE);
      else
        buffer_state[responses[r].buffer] := HELD;
        entries[e].buffer := responses[r].buffer;
        entries[e].has_buffer := true;
        jobs[entries[e].job].state := READY;
      endif;
    else
      if id.epoch = epoch then
        reserved[e][id.gen] := false;
        lost[e][id.gen] := false;
      endif;
      if !responses[r].failed then
        release_buffer(responses[r].buffer);
      endif;
    endif;
    clear_response(responses[r]);
  end;
endruleset;

-- A read that the sequencer has accepted times out
ruleset e: entry_t do
  rule "timeout"
    entries[e].held & entries[e].outstanding
    & !(offer.valid & offer.id.epoch = epoch & offer.id.entry = e)
  ==>
  begin
    decide(entries[e].job, UNCORRECTABLE);
  end;
endruleset;

-- Core starts the DMA read of the buffer
ruleset j: job_id_t do
  rule "load"
    jobs[j].state = READY & phase = RUNNING
  ==>
  begin
    jobs[j].state := LOADING;
  end;
endruleset;

-- DMA read ends and the decode decides
-- A stale page may still look like a codeword.
ruleset j: job_id_t; ok: boolean do
  rule "decode"
    jobs[j].state = LOADING
  ==>
  var e: entry_t;
  begin
    e := jobs[j].entry;
    assert entries[e].has_buffer & buffer_state[entries[e].buffer] = HELD
      & buffer_page[entries[e].buffer] = jobs[j].page "decode reads a buffer that is not its own page";
    if jobs[j].aborted then
      decide(j, ABORTED);
    elsif ok then
      decide(j, OK);
    else
      decide(j, UNCORRECTABLE);
    endif;
  end;
endruleset;

-- Abort by tag
-- A job in a core ends once its DMA read has drained.
ruleset t: tag_t do
  rule "abort"
    !calm
    & exists j: job_id_t do
      (jobs[j].state = QUEUED | jobs[j].state = WAITING | jobs[j].state = READY
        | (jobs[j].state = LOADING & !jobs[j].aborted)) & jobs[j].tag = t
    endexists
  ==>
  begin
    for j: job_id_t do
      if jobs[j].state = LOADING & jobs[j].tag = t then
        jobs[j].aborted := true;
      elsif (jobs[j].state = QUEUED | jobs[j].state = WAITING | jobs[j].state = READY) & jobs[j].tag = t then
        decide(j, ABORTED);
      endif;
    endfor;
  end;
endruleset;

-- Completion record reaches firmware
ruleset j: job_id_t do
  rule "complete"
    jobs[j].state = DECIDED
  ==>
  begin
    assert firmware_open[jobs[j].tag] > 0 "record for a tag with no open job";
    firmware_open[jobs[j].tag] := firmware_open[jobs[j].tag] - 1;
    clear_job(j);
  end;
endruleset;

-- Firmware sets HALT, reads IDLE, resets and writes the next epoch
rule "halt"
  phase = RUNNING & resets_left > 0 & !calm
==>
begin
  phase := HALTED;
end;

rule "idle"
  phase = HALTED & !offer.valid & forall j: job_id_t do jobs[j].state != LOADING endforall
==>
begin
  phase := IDLE_SEEN;
end;

-- Firmware writes only an epoch that no message carries
rule "reset"
  phase = IDLE_SEEN & !epoch_in_flight((epoch + 1) % EPOCHS)
==>
begin
  assert !offer.valid "reset withdraws a re-read request offer";
  assert forall j: job_id_t do jobs[j].state != LOADING endforall "reset with a DMA read outstanding";

  -- Sequencer takes back every buffer that it handed over
  for b: buffer_t do
    if buffer_state[b] = HELD then
      buffer_state[b] := POOL;
      undefine buffer_page[b];
    endif;
  endfor;

  for j: job_id_t do clear_job(j); endfor;
  for e: entry_t do
    clear_entry(e);
    entries[e].gen := 0;
    for g: gen_t do
      reserved[e][g] := false;
      lost[e][g] := false;
    endfor;
  endfor;
  for t: tag_t do firmware_open[t] := 0; endfor;
  epoch := (epoch + 1) % EPOCHS;
  phase := RUNNING;
  resets_left := resets_left - 1;
end;

-- Start another round once every job has left
rule "quiet"
  submits_left = 0 & forall j: job_id_t do jobs[j].state = FREE endforall
==>
begin
  submits_left := SUBMITS;
end;

-- From here on firmware neither aborts nor resets, and the sequencer loses nothing
rule "calm"
  !calm
==>
begin
  calm := true;
end;

startstate
begin
  epoch := 0;
  phase := RUNNING;
  resets_left := RESETS;
  submits_left := SUBMITS;
  for j: job_id_t do clear_job(j); endfor;
  for e: entry_t do
    clear_entry(e);
    entries[e].gen := 0;
    for g: gen_t do
      reserved[e][g] := false;
      lost[e][g] := false;
    endfor;
  endfor;
  clear_request(offer);
  for s: slot_t do
    clear_request(requests[s]);
    clear_response(responses[s]);
  endfor;
  for b: buffer_t do
    buffer_state[b] := POOL;
    undefine buffer_page[b];
  endfor;
  for t: tag_t do firmware_open[t] := 0; endfor;
  calm := false;
end;

-- Every open tag is held by a live job
invariant "no lost tag"
  forall t: tag_t do
    firmware_open[t] <= live_jobs(t)
  endforall;

-- A held entry belongs to exactly one undecided job, which holds only it
invariant "entry held until terminal status"
  forall e: entry_t do
    entries[e].held ->
      (jobs[entries[e].job].state = WAITING | jobs[entries[e].job].state = READY
       | jobs[entries[e].job].state = LOADING) & jobs[entries[e].job].entry = e
  endforall
  & forall j: job_id_t do
    (jobs[j].state = WAITING | jobs[j].state = READY | jobs[j].state = LOADING) ->
      entries[jobs[j].entry].held & entries[jobs[j].entry].job = j
  endforall;

-- A handed-over buffer has one holder until its single release
invariant "every buffer released once"
  forall b: buffer_t do
    (buffer_state[b] = POOL -> buffer_holders(b) = 0)
    & (buffer_state[b] = FILLED -> buffer_holders(b) = 1
       & exists s: slot_t do responses[s].valid & !responses[s].failed & responses[s].buffer = b endexists)
    & (buffer_state[b] = HELD -> buffer_holders(b) = 1
       & exists e: entry_t do entries[e].has_buffer & entries[e].buffer = b endexists)
  endforall;

-- Once firmware is calm every job ends and every buffer comes back
liveness "every job ends"
  calm
  & forall j: job_id_t do
    jobs[j].state = FREE
    | (jobs[j].state = QUEUED & forall e: entry_t do blocked_by_loss(e) endforall)
  endforall
  & forall b: buffer_t do buffer_state[b] = POOL endforall;
