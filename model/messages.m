-- Update protocol between the command processor, update walker, spare allocator
-- and level controllers, one message at a time.
--
-- Covers: command issue in ring order, the read pass with its block request,
-- grants, waits for blocks in grace, stale recycle FIFO entries and their drain,
-- verdicts, tentative grant return on failure, write slots, frees and grace
-- expiry, commit target writes and release lists with owner tags, completions in
-- ring order, the skip state and CTRL.resume, and a host that builds its release
-- lists from the completions it has seen.
--
-- Leaves out: lookups and cycle timing (see pipeline.m), the two bounds of a
-- token (one bound per route here), spare levels 3 and deeper, nodes with more
-- than one block below them, bulk loads and fences, ECMP, AXI errors and halts.
-- A page holds one block, so a page returns to the pool as soon as its block
-- is free and is no longer the level's current page. Page generations do not
-- wrap in a run this short.

const
  CMD_COUNT: 5;
  BLOCK_COUNT: 2;
  POS_COUNT: 3;
  ROUTE_COUNT: 5;
  BOUND_COUNT: 4;
  PIPE_DEPTH: 2;
  GEN_MAX: 7;

  -- Two runs keep the state space small: the ring run uses routes 0 to 2 and
  -- commits, the page run uses routes 0, 3 and 4 and no commits
  PAGE_RUN: false;

  -- Rules under test; run.sh clears each one in turn and expects a failure
  RULE_SKIP: true;
  RULE_OWNER_SEQ: true;
  RULE_STALE_RETRY: true;
  RULE_PAGE_GEN: true;
  RULE_RESUME_WHEN_IDLE: true;

type
  SeqT: 0..CMD_COUNT - 1;
  CountT: 0..CMD_COUNT;
  BlockT: 0..BLOCK_COUNT - 1;
  PageT: 0..BLOCK_COUNT - 1;
  PosT: 0..POS_COUNT - 1;
  RouteT: 0..ROUTE_COUNT - 1;
  BoundT: 0..BOUND_COUNT - 1;
  LevelT: 1..2;
  GenT: 0..GEN_MAX;
  FifoIndexT: 0..BLOCK_COUNT - 1;
  FifoCountT: 0..BLOCK_COUNT;
  PipeCountT: 0..PIPE_DEPTH;
  PipeIndexT: 0..PIPE_DEPTH - 1;
  RouteCountT: 0..2;

  OpT: enum { OP_ADD, OP_DELETE, OP_COMMIT, OP_RELEASE_ONLY };
  StatusT: enum { ST_DONE, ST_REBUILD, ST_ECC_ABORT, ST_BAD_COMMAND, ST_SKIPPED };
  BoundStateT: enum { BND_ABSENT, BND_SPARE, BND_FIXED };
  BlockStateT: enum { BLK_UNUSED, BLK_TENTATIVE, BLK_OWNED, BLK_GRACE, BLK_FIFO };
  PageOwnerT: enum { PG_POOL, PG_LEVEL1, PG_LEVEL2 };

  CpStateT: enum { CP_IDLE, CP_WAIT_VERDICT, CP_WAIT_TARGET, CP_RELEASE, CP_WAIT_ACK };
  WalkerStateT: enum { W_IDLE, W_READ, W_WAIT_GRANT, W_VERDICT, W_WRITE, W_RETRY_GRACE, W_RETRY_STALE };

  AllocMsgT: enum { AM_REQUEST, AM_SETTLE, AM_RETURN };
  GrantMsgT: enum { GM_GRANT, GM_WAIT, GM_STALE, GM_NO_BLOCK };

  RingEntryT: record
    op: OpT;
    route: RouteT;
    release_valid: boolean;
    release_block: BlockT;
    release_seq: SeqT;
  end;

  CompletionT: record
    status: StatusT;
    grant_valid: boolean;
    grant_block: BlockT;
    grant_pos: PosT;
  end;

  -- Messages: idle fields stay undefined
  IssueMsgT: record
    valid: boolean;
    seq: SeqT;
    op: OpT;
    route: RouteT;
  end;

  VerdictMsgT: record
    valid: boolean;
    seq: SeqT;
    status: StatusT;
    grant_valid: boolean;
    grant_block: BlockT;
    grant_pos: PosT;
  end;

  WalkerAllocMsgT: record
    valid: boolean;
    kind: AllocMsgT;
    level: LevelT;
    pos: PosT;
    seq: SeqT;
    grant_valid: boolean;
    grant_block: BlockT;
    free_valid: boolean;
    free_block: BlockT;
  end;

  AllocWalkerMsgT: record
    valid: boolean;
    kind: GrantMsgT;
    block: BlockT;
  end;

  ReleaseMsgT: record
    valid: boolean;
    block: BlockT;
    pos: PosT;
    seq: SeqT;
  end;

  ReleaseAckMsgT: record
    valid: boolean;
    accepted: boolean;
  end;

  FifoEntryT: record
    block: BlockT;
    gen: GenT;
  end;

var
  -- host ring and completions
  ring: array [SeqT] of RingEntryT;
  ring_prod: CountT;
  completion: array [SeqT] of CompletionT;
  cpl_prod: CountT;

  -- command processor
  cp_state: CpStateT;
  cp_cons: CountT;
  cp_skipping: boolean;
  cmd_result_valid: array [SeqT] of boolean;
  cmd_result: array [SeqT] of CompletionT;

  -- walker head
  w_state: WalkerStateT;
  w_seq: SeqT;
  w_op: OpT;
  w_route: RouteT;
  w_grant_valid: boolean;
  w_grant_block: BlockT;
  w_free_valid: boolean;
  w_free_block: BlockT;

  -- mailboxes
  cp_walker: IssueMsgT;
  walker_cp: VerdictMsgT;
  walker_alloc: WalkerAllocMsgT;
  alloc_walker: AllocWalkerMsgT;
  cp_alloc: ReleaseMsgT;
  alloc_cp: ReleaseAckMsgT;

  -- write and table-write slots in flight, oldest first
  pipe: array [PipeIndexT] of SeqT;
  pipe_count: PipeCountT;

  -- allocator
  block_state: array [BlockT] of BlockStateT;
  block_level: array [BlockT] of LevelT;
  block_owner_pos: array [BlockT] of PosT;
  block_owner_seq: array [BlockT] of SeqT;
  block_grace_seq: array [BlockT] of SeqT;
  page_owner: array [PageT] of PageOwnerT;
  page_gen: array [PageT] of GenT;
  page_unused: array [PageT] of boolean;
  current_valid: array [LevelT] of boolean;
  current_page: array [LevelT] of PageT;
  fifo: array [LevelT] of array [FifoIndexT] of FifoEntryT;
  fifo_count: array [LevelT] of FifoCountT;
  draining: array [LevelT] of boolean;

  -- table state seen by lookups
  bound_state: array [BoundT] of BoundStateT;
  bound_count: array [BoundT] of RouteCountT;
  ptr_valid: array [PosT] of boolean;
  ptr_block: array [PosT] of BlockT;
  installed: array [RouteT] of boolean;


-- Fixed shape: routes 0 and 1 share bound 0 and route 2 has bound 1, both
-- under position 0. Route 3 has bound 2 under position 1, and route 4 has
-- bound 3 under position 2, which is at spare level 2.
function route_bound(r: RouteT): BoundT;
begin
  if r <= 1 then return 0; else return r - 1; endif;
end;

function bound_pos(b: BoundT): PosT;
begin
  if b <= 1 then return 0; else return b - 1; endif;
end;

function route_active(r: RouteT): boolean;
begin
  if PAGE_RUN then return r = 0 | r >= 3; else return r <= 2; endif;
end;

function pos_level(p: PosT): LevelT;
begin
  if p = 2 then return 2; else return 1; endif;
end;

function page_of(b: BlockT): PageT;
begin
  return b;
end;

function level_owner(l: LevelT): PageOwnerT;
begin
  if l = 1 then return PG_LEVEL1; else return PG_LEVEL2; endif;
end;

function spare_bounds_at(p: PosT): 0..BOUND_COUNT;
var n: 0..BOUND_COUNT;
begin
  n := 0;
  for b: BoundT do
    if bound_pos(b) = p & bound_state[b] = BND_SPARE then n := n + 1; endif;
  endfor;
  return n;
end;

function installed_on(b: BoundT): 0..ROUTE_COUNT;
var n: 0..ROUTE_COUNT;
begin
  n := 0;
  for r: RouteT do
    if route_bound(r) = b & installed[r] then n := n + 1; endif;
  endfor;
  return n;
end;

function grace_blocks(): 0..BLOCK_COUNT;
var n: 0..BLOCK_COUNT;
begin
  n := 0;
  for b: BlockT do
    if block_state[b] = BLK_GRACE then n := n + 1; endif;
  endfor;
  return n;
end;

function entry_fresh(e: FifoEntryT): boolean;
begin
  if RULE_PAGE_GEN then
    return e.gen = page_gen[page_of(e.block)];
  else
    return true;
  endif;
end;

function slot_in_pipe(s: SeqT): boolean;
begin
  for i: PipeIndexT do
    if i < pipe_count then
      if pipe[i] = s then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Software view: replay the ring, leaving out commands that it knows failed
function believed_installed(r: RouteT): boolean;
var state: boolean;
begin
  state := false;
  for i: SeqT do
    if i < ring_prod & ring[i].op != OP_COMMIT & ring[i].op != OP_RELEASE_ONLY then
      if ring[i].route = r & (i >= cpl_prod | completion[i].status = ST_DONE) then
        state := ring[i].op = OP_ADD;
      endif;
    endif;
  endfor;
  return state;
end;

-- A commit at index c detaches the leaf instance that holds position 0,
-- unless its completion already told software that it did not run
function detached_before(s: SeqT; limit: CountT): boolean;
begin
  for c: SeqT do
    if c > s & c < limit then
      if ring[c].op = OP_COMMIT & (c >= cpl_prod | completion[c].status = ST_DONE) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function known_grant_at_pos0(s: SeqT; b: BlockT): boolean;
begin
  return s < cpl_prod & completion[s].grant_valid & completion[s].grant_block = b
         & completion[s].grant_pos = 0;
end;

procedure fifo_push(l: LevelT; b: BlockT);
begin
  assert fifo_count[l] < BLOCK_COUNT "recycle FIFO overflow";
  fifo[l][fifo_count[l]].block := b;
  fifo[l][fifo_count[l]].gen := page_gen[page_of(b)];
  fifo_count[l] := fifo_count[l] + 1;
end;

procedure fifo_pop(l: LevelT);
begin
  for i: FifoIndexT do
    if i + 1 < fifo_count[l] then
      fifo[l][i] := fifo[l][i + 1];
    endif;
  endfor;
  fifo_count[l] := fifo_count[l] - 1;
  undefine fifo[l][fifo_count[l]];
end;

-- A block that leaves the live states may let its page go back to the pool
procedure block_to_fifo(b: BlockT);
var l: LevelT; p: PageT;
begin
  l := block_level[b];
  p := page_of(b);
  block_state[b] := BLK_FIFO;
  undefine block_owner_pos[b];
  undefine block_owner_seq[b];
  undefine block_grace_seq[b];
  fifo_push(l, b);
  if !(current_valid[l] & current_page[l] = p) then
    page_owner[p] := PG_POOL;
    assert page_gen[p] < GEN_MAX "page generation overflow in the model";
    page_gen[p] := page_gen[p] + 1;
    page_unused[p] := true;
    block_state[b] := BLK_UNUSED;
    undefine block_level[b];
  endif;
end;

procedure grant(l: LevelT; b: BlockT);
begin
  assert block_state[b] = BLK_FIFO | block_state[b] = BLK_UNUSED "grant of a block that is not free";
  block_state[b] := BLK_TENTATIVE;
  block_level[b] := l;
  alloc_walker.valid := true;
  alloc_walker.kind := GM_GRANT;
  alloc_walker.block := b;
end;

procedure answer(k: GrantMsgT);
begin
  alloc_walker.valid := true;
  alloc_walker.kind := k;
  undefine alloc_walker.block;
end;

procedure pipe_push(s: SeqT);
begin
  assert pipe_count < PIPE_DEPTH "pipe overflow";
  pipe[pipe_count] := s;
  pipe_count := pipe_count + 1;
end;


startstate
begin
  undefine ring;
  ring_prod := 0;
  undefine completion;
  cpl_prod := 0;

  cp_state := CP_IDLE;
  cp_cons := 0;
  cp_skipping := false;
  for s: SeqT do cmd_result_valid[s] := false; endfor;
  undefine cmd_result;

  w_state := W_IDLE;
  undefine w_seq;
  undefine w_op;
  undefine w_route;
  w_grant_valid := false;
  undefine w_grant_block;
  w_free_valid := false;
  undefine w_free_block;

  undefine cp_walker; cp_walker.valid := false;
  undefine walker_cp; walker_cp.valid := false;
  undefine walker_alloc; walker_alloc.valid := false;
  undefine alloc_walker; alloc_walker.valid := false;
  undefine cp_alloc; cp_alloc.valid := false;
  undefine alloc_cp; alloc_cp.valid := false;

  undefine pipe;
  pipe_count := 0;

  for b: BlockT do
    block_state[b] := BLK_UNUSED;
  endfor;
  undefine block_level;
  undefine block_owner_pos;
  undefine block_owner_seq;
  undefine block_grace_seq;
  for p: PageT do
    page_owner[p] := PG_POOL;
    page_gen[p] := 0;
    page_unused[p] := true;
  endfor;
  for l: LevelT do
    current_valid[l] := false;
    fifo_count[l] := 0;
    draining[l] := false;
  endfor;
  undefine current_page;
  undefine fifo;

  for b: BoundT do
    bound_state[b] := BND_ABSENT;
    bound_count[b] := 0;
  endfor;
  for p: PosT do
    ptr_valid[p] := false;
  endfor;
  undefine ptr_block;
  for r: RouteT do installed[r] := false; endfor;
end;


-- Host: write one command into the ring

ruleset r: RouteT do
  rule "host writes add"
    ring_prod < CMD_COUNT & route_active(r) & !believed_installed(r)
  ==>
  begin
    ring[ring_prod].op := OP_ADD;
    ring[ring_prod].route := r;
    ring[ring_prod].release_valid := false;
    ring_prod := ring_prod + 1;
  end;

  rule "host writes delete"
    ring_prod < CMD_COUNT & route_active(r) & believed_installed(r)
  ==>
  begin
    ring[ring_prod].op := OP_DELETE;
    ring[ring_prod].route := r;
    ring[ring_prod].release_valid := false;
    ring_prod := ring_prod + 1;
  end;
endruleset;

rule "host writes commit with empty release list"
  ring_prod < CMD_COUNT & !PAGE_RUN
==>
begin
  ring[ring_prod].op := OP_COMMIT;
  ring[ring_prod].release_valid := false;
  ring_prod := ring_prod + 1;
end;

-- The release list names any block that a completion reported as granted to
-- position 0 of a leaf instance that a commit in the ring has detached. It can
-- be stale: the block may have been freed and granted again since.
ruleset b: BlockT; s: SeqT do
  rule "host writes commit with release"
    ring_prod < CMD_COUNT & !PAGE_RUN & known_grant_at_pos0(s, b) & s < ring_prod
  ==>
  begin
    ring[ring_prod].op := OP_COMMIT;
    ring[ring_prod].release_valid := true;
    ring[ring_prod].release_block := b;
    ring[ring_prod].release_seq := s;
    ring_prod := ring_prod + 1;
  end;

  rule "host writes release-only commit"
    ring_prod < CMD_COUNT & !PAGE_RUN & known_grant_at_pos0(s, b)
    & detached_before(s, ring_prod)
  ==>
  begin
    ring[ring_prod].op := OP_RELEASE_ONLY;
    ring[ring_prod].release_valid := true;
    ring[ring_prod].release_block := b;
    ring[ring_prod].release_seq := s;
    ring_prod := ring_prod + 1;
  end;
endruleset;

-- Software resumes once every command it wrote has completed. With the rule
-- cleared it resumes as soon as it sees the failing completion.
rule "host writes CTRL.resume"
  cp_skipping
  & (RULE_RESUME_WHEN_IDLE -> (cpl_prod = ring_prod & cp_cons = ring_prod))
  & (!RULE_RESUME_WHEN_IDLE -> cpl_prod = cp_cons)
==>
begin
  cp_skipping := false;
end;


-- Command processor

rule "cp fetches a command"
  cp_state = CP_IDLE & cp_cons < ring_prod
  & (cp_skipping | ring[cp_cons].op != OP_COMMIT | pipe_count < PIPE_DEPTH)
==>
var e: RingEntryT;
begin
  e := ring[cp_cons];
  if cp_skipping then
    cmd_result[cp_cons].status := ST_SKIPPED;
    cmd_result[cp_cons].grant_valid := false;
    cmd_result_valid[cp_cons] := true;
    cp_cons := cp_cons + 1;
  else
    switch e.op
    case OP_ADD, OP_DELETE:
      if cp_walker.valid then error "issue while the walker mailbox is full"; endif;
      cp_walker.valid := true;
      cp_walker.seq := cp_cons;
      cp_walker.op := e.op;
      cp_walker.route := e.route;
      cp_state := CP_WAIT_VERDICT;
    case OP_COMMIT:
      -- The new leaf image holds the spare bounds of position 0 in its fixed
      -- part and has no spare pointer. Its blocks stay owned until released.
      pipe_push(cp_cons);
      for bd: BoundT do
        if bound_pos(bd) = 0 & bound_state[bd] = BND_SPARE then
          bound_state[bd] := BND_FIXED;
          bound_count[bd] := 0;
        endif;
      endfor;
      ptr_valid[0] := false;
      undefine ptr_block[0];
      cp_state := CP_WAIT_TARGET;
    case OP_RELEASE_ONLY:
      cp_state := CP_RELEASE;
    endswitch;
  endif;
end;

rule "cp receives a verdict"
  walker_cp.valid
==>
begin
  if cp_state != CP_WAIT_VERDICT | walker_cp.seq != cp_cons then
    error "verdict that the command processor does not expect";
  endif;
  cmd_result[cp_cons].status := walker_cp.status;
  cmd_result[cp_cons].grant_valid := walker_cp.grant_valid;
  if walker_cp.grant_valid then
    cmd_result[cp_cons].grant_block := walker_cp.grant_block;
    cmd_result[cp_cons].grant_pos := walker_cp.grant_pos;
  endif;
  cmd_result_valid[cp_cons] := true;
  if walker_cp.status != ST_DONE & RULE_SKIP then
    cp_skipping := true;
  endif;
  cp_cons := cp_cons + 1;
  cp_state := CP_IDLE;
  undefine walker_cp;
  walker_cp.valid := false;
end;

rule "cp sees the commit target slot leave"
  cp_state = CP_WAIT_TARGET & !slot_in_pipe(cp_cons)
==>
begin
  cp_state := CP_RELEASE;
end;

rule "cp sends a release"
  cp_state = CP_RELEASE
==>
var e: RingEntryT;
begin
  e := ring[cp_cons];
  if e.release_valid then
    if cp_alloc.valid then error "release while the allocator mailbox is full"; endif;
    cp_alloc.valid := true;
    cp_alloc.block := e.release_block;
    cp_alloc.pos := 0;
    cp_alloc.seq := e.release_seq;
    cp_state := CP_WAIT_ACK;
  else
    cmd_result[cp_cons].status := ST_DONE;
    cmd_result[cp_cons].grant_valid := false;
    cmd_result_valid[cp_cons] := true;
    cp_cons := cp_cons + 1;
    cp_state := CP_IDLE;
  endif;
end;

rule "cp receives a release answer"
  alloc_cp.valid
==>
begin
  if cp_state != CP_WAIT_ACK then
    error "release answer that the command processor does not expect";
  endif;
  -- a refused release is reported in the completion and is not an error
  cmd_result[cp_cons].status := ST_DONE;
  cmd_result[cp_cons].grant_valid := false;
  cmd_result_valid[cp_cons] := true;
  cp_cons := cp_cons + 1;
  cp_state := CP_IDLE;
  undefine alloc_cp;
  alloc_cp.valid := false;
end;

rule "cp writes the next completion"
  cpl_prod < cp_cons & cmd_result_valid[cpl_prod] & !slot_in_pipe(cpl_prod)
==>
begin
  completion[cpl_prod] := cmd_result[cpl_prod];
  cmd_result_valid[cpl_prod] := false;
  undefine cmd_result[cpl_prod];
  cpl_prod := cpl_prod + 1;
end;


-- Update walker head

rule "walker receives a command"
  cp_walker.valid
==>
begin
  if w_state != W_IDLE then
    error "command issued while the walker is busy";
  endif;
  w_seq := cp_walker.seq;
  w_op := cp_walker.op;
  w_route := cp_walker.route;
  w_state := W_READ;
  undefine cp_walker;
  cp_walker.valid := false;
end;

rule "walker read pass"
  w_state = W_READ & !walker_alloc.valid
==>
var bd: BoundT; p: PosT;
begin
  bd := route_bound(w_route);
  p := bound_pos(bd);
  if w_op = OP_ADD & bound_state[bd] = BND_ABSENT & !ptr_valid[p] then
    walker_alloc.valid := true;
    walker_alloc.kind := AM_REQUEST;
    walker_alloc.level := pos_level(p);
    walker_alloc.pos := p;
    walker_alloc.seq := w_seq;
    w_state := W_WAIT_GRANT;
  else
    -- a delete whose bound is not stored ends in bad command below
    w_state := W_VERDICT;
  endif;
end;

rule "walker receives an allocator answer"
  alloc_walker.valid
==>
begin
  if w_state != W_WAIT_GRANT then
    error "allocator answer that the walker does not expect";
  endif;
  switch alloc_walker.kind
  case GM_GRANT:
    w_grant_valid := true;
    w_grant_block := alloc_walker.block;
    w_state := W_VERDICT;
  case GM_WAIT:
    w_state := W_RETRY_GRACE;
  case GM_STALE:
    w_state := W_RETRY_STALE;
  case GM_NO_BLOCK:
    -- verdict rebuild needed, sent by the failure rule below
    w_state := W_VERDICT;
  endswitch;
  undefine alloc_walker;
  alloc_walker.valid := false;
end;

rule "walker reruns after grace"
  w_state = W_RETRY_GRACE & grace_blocks() = 0
==>
begin
  w_state := W_READ;
end;

rule "walker reruns after the drain"
  w_state = W_RETRY_STALE & !draining[pos_level(bound_pos(route_bound(w_route)))]
==>
begin
  w_state := W_READ;
end;

-- Verdict done: the grant and any free are settled at the allocator first,
-- then the write slots are issued, so a free is registered before its slot
-- can leave the pipeline
rule "walker verdict done"
  w_state = W_VERDICT & !walker_alloc.valid
  & !(w_op = OP_ADD & bound_state[route_bound(w_route)] = BND_ABSENT
      & !ptr_valid[bound_pos(route_bound(w_route))] & !w_grant_valid)
  & !(w_op = OP_DELETE & bound_state[route_bound(w_route)] = BND_ABSENT)
==>
var bd: BoundT; p: PosT;
begin
  bd := route_bound(w_route);
  p := bound_pos(bd);
  w_free_valid := w_op = OP_DELETE & bound_state[bd] = BND_SPARE & bound_count[bd] = 1
                  & spare_bounds_at(p) = 1;
  if w_free_valid then
    w_free_block := ptr_block[p];
  endif;

  if w_grant_valid | w_free_valid then
    walker_alloc.valid := true;
    walker_alloc.kind := AM_SETTLE;
    walker_alloc.pos := p;
    walker_alloc.seq := w_seq;
    walker_alloc.grant_valid := w_grant_valid;
    if w_grant_valid then walker_alloc.grant_block := w_grant_block; endif;
    walker_alloc.free_valid := w_free_valid;
    if w_free_valid then walker_alloc.free_block := w_free_block; endif;
  endif;
  w_state := W_WRITE;
end;

rule "walker issues the write slots"
  w_state = W_WRITE & !walker_alloc.valid & !walker_cp.valid & pipe_count < PIPE_DEPTH
==>
var bd: BoundT; p: PosT;
begin
  bd := route_bound(w_route);
  p := bound_pos(bd);

  -- table words as the write slots leave them
  if w_op = OP_ADD then
    switch bound_state[bd]
    case BND_FIXED:
    case BND_SPARE:
      bound_count[bd] := bound_count[bd] + 1;
    case BND_ABSENT:
      bound_state[bd] := BND_SPARE;
      bound_count[bd] := 1;
      if w_grant_valid then
        ptr_valid[p] := true;
        ptr_block[p] := w_grant_block;
      endif;
    endswitch;
    installed[w_route] := true;
  else
    if bound_state[bd] = BND_SPARE then
      bound_count[bd] := bound_count[bd] - 1;
      if bound_count[bd] = 0 then
        bound_state[bd] := BND_ABSENT;
      endif;
    endif;
    if w_free_valid then
      ptr_valid[p] := false;
      undefine ptr_block[p];
    endif;
    installed[w_route] := false;
  endif;

  pipe_push(w_seq);

  walker_cp.valid := true;
  walker_cp.seq := w_seq;
  walker_cp.status := ST_DONE;
  walker_cp.grant_valid := w_grant_valid;
  if w_grant_valid then
    walker_cp.grant_block := w_grant_block;
    walker_cp.grant_pos := p;
  endif;

  w_state := W_IDLE;
  undefine w_seq;
  undefine w_op;
  undefine w_route;
  w_grant_valid := false;
  undefine w_grant_block;
  w_free_valid := false;
  undefine w_free_block;
end;

-- Any other verdict: nothing written, the tentative grant goes back
ruleset status: StatusT do
  rule "walker verdict failed"
    w_state = W_VERDICT & !walker_alloc.valid & !walker_cp.valid
    & (status = ST_ECC_ABORT
       | (status = ST_REBUILD & w_op = OP_ADD & !w_grant_valid
          & bound_state[route_bound(w_route)] = BND_ABSENT
          & !ptr_valid[bound_pos(route_bound(w_route))])
       | (status = ST_BAD_COMMAND & w_op = OP_DELETE
          & bound_state[route_bound(w_route)] = BND_ABSENT))
  ==>
  begin
    if w_grant_valid then
      walker_alloc.valid := true;
      walker_alloc.kind := AM_RETURN;
      walker_alloc.grant_valid := true;
      walker_alloc.grant_block := w_grant_block;
    endif;

    walker_cp.valid := true;
    walker_cp.seq := w_seq;
    walker_cp.status := status;
    walker_cp.grant_valid := false;

    w_state := W_IDLE;
    undefine w_seq;
    undefine w_op;
    undefine w_route;
    w_grant_valid := false;
    undefine w_grant_block;
  end;
endruleset;


-- Spare allocator

rule "allocator receives a walker message"
  walker_alloc.valid & !alloc_walker.valid
==>
var l: LevelT; b: BlockT; found: boolean;
begin
  switch walker_alloc.kind
  case AM_REQUEST:
    l := walker_alloc.level;
    if w_state != W_WAIT_GRANT then error "block request outside a read pass"; endif;
    if fifo_count[l] > 0 then
      if entry_fresh(fifo[l][0]) then
        b := fifo[l][0].block;
        fifo_pop(l);
        grant(l, b);
      elsif RULE_STALE_RETRY then
        draining[l] := true;
        answer(GM_STALE);
      else
        answer(GM_NO_BLOCK);
      endif;
    else
      found := false;
      if current_valid[l] then
        if page_unused[current_page[l]] then
          found := true;
          page_unused[current_page[l]] := false;
          grant(l, current_page[l]);
        endif;
      endif;
      if !found then
        for p: PageT do
          if !found & page_owner[p] = PG_POOL then
            found := true;
            page_owner[p] := level_owner(l);
            page_unused[p] := false;
            current_valid[l] := true;
            current_page[l] := p;
            grant(l, p);
          endif;
        endfor;
      endif;
      if !found then
        if grace_blocks() > 0 then
          answer(GM_WAIT);
        else
          answer(GM_NO_BLOCK);
        endif;
      endif;
    endif;

    -- rebuild needed only when no block can be had at this level
    if alloc_walker.kind = GM_NO_BLOCK then
      for i: FifoIndexT do
        if i < fifo_count[l] then
          assert !(fifo[l][i].gen = page_gen[page_of(fifo[l][i].block)])
            "rebuild needed while the level holds a free block";
        endif;
      endfor;
      for p: PageT do
        assert page_owner[p] != PG_POOL "rebuild needed while the pool holds a page";
      endfor;
    endif;

  case AM_SETTLE:
    if walker_alloc.grant_valid then
      b := walker_alloc.grant_block;
      if block_state[b] != BLK_TENTATIVE then error "settle of a block that is not tentative"; endif;
      block_state[b] := BLK_OWNED;
      block_owner_pos[b] := walker_alloc.pos;
      block_owner_seq[b] := walker_alloc.seq;
    endif;
    if walker_alloc.free_valid then
      b := walker_alloc.free_block;
      if block_state[b] != BLK_OWNED then error "free of a block that is not owned"; endif;
      block_state[b] := BLK_GRACE;
      block_grace_seq[b] := walker_alloc.seq;
    endif;

  case AM_RETURN:
    b := walker_alloc.grant_block;
    if block_state[b] != BLK_TENTATIVE then error "return of a block that is not tentative"; endif;
    block_to_fifo(b);
  endswitch;
  undefine walker_alloc;
  walker_alloc.valid := false;
end;

rule "allocator drains a stale entry"
  exists l: LevelT do draining[l] endexists
==>
begin
  for l: LevelT do
    if draining[l] then
      if fifo_count[l] > 0 then
        if !entry_fresh(fifo[l][0]) then
          fifo_pop(l);
        else
          draining[l] := false;
        endif;
      else
        draining[l] := false;
      endif;
    endif;
  endfor;
end;

rule "allocator receives a release"
  cp_alloc.valid & !alloc_cp.valid
==>
var b: BlockT; ok: boolean;
begin
  if cp_state != CP_WAIT_ACK then error "release outside a commit"; endif;
  b := cp_alloc.block;
  ok := block_state[b] = BLK_OWNED;
  if ok then
    ok := block_owner_pos[b] = cp_alloc.pos;
    if ok & RULE_OWNER_SEQ then
      ok := block_owner_seq[b] = cp_alloc.seq;
    endif;
  endif;
  -- the commit target slot has left already, so the grace period is over
  if ok then
    block_to_fifo(b);
  endif;
  alloc_cp.valid := true;
  alloc_cp.accepted := ok;
  undefine cp_alloc;
  cp_alloc.valid := false;
end;


-- Level controllers: the oldest slot leaves the last stage, ending the grace
-- period of every block that its write freed
rule "slot leaves the last stage"
  pipe_count > 0
==>
var s: SeqT;
begin
  s := pipe[0];
  for i: PipeIndexT do
    if i + 1 < pipe_count then pipe[i] := pipe[i + 1]; endif;
  endfor;
  pipe_count := pipe_count - 1;
  undefine pipe[pipe_count];
  for b: BlockT do
    if block_state[b] = BLK_GRACE then
      if block_grace_seq[b] = s then
        block_to_fifo(b);
      endif;
    endif;
  endfor;
end;

rule "run complete"
  cpl_prod = CMD_COUNT & pipe_count = 0 & !cp_skipping
==>
begin
end;


-- Ownership

invariant "a pointer names an owned block of its own position"
  forall p: PosT do
    ptr_valid[p] -> ((block_state[ptr_block[p]] = BLK_OWNED
                      & block_owner_pos[ptr_block[p]] = p)
                     | (block_state[ptr_block[p]] = BLK_GRACE & w_state = W_WRITE
                        & w_free_valid & w_free_block = ptr_block[p]))
  endforall;

invariant "no block is pointed to twice"
  forall p: PosT do forall q: PosT do
    (p != q & ptr_valid[p] & ptr_valid[q]) -> ptr_block[p] != ptr_block[q]
  endforall endforall;

invariant "a spare node exists exactly where spare bounds are stored"
  forall p: PosT do
    ptr_valid[p] = (spare_bounds_at(p) > 0)
  endforall;

invariant "a tentative block belongs to the walker"
  forall b: BlockT do
    block_state[b] = BLK_TENTATIVE ->
      ((w_grant_valid & w_grant_block = b)
       | (alloc_walker.valid & alloc_walker.kind = GM_GRANT & alloc_walker.block = b)
       | (walker_alloc.valid & walker_alloc.kind = AM_RETURN & walker_alloc.grant_block = b))
  endforall;

invariant "a block in grace waits for a slot in flight"
  forall b: BlockT do
    block_state[b] = BLK_GRACE ->
      (slot_in_pipe(block_grace_seq[b]) | (w_state = W_WRITE & w_seq = block_grace_seq[b]))
  endforall;

invariant "a free block sits exactly once in its level recycle FIFO"
  forall b: BlockT do
    block_state[b] = BLK_FIFO ->
      (page_owner[page_of(b)] = level_owner(block_level[b])
       & exists i: FifoIndexT do
           i < fifo_count[block_level[b]]
           & fifo[block_level[b]][i].block = b
           & fifo[block_level[b]][i].gen = page_gen[page_of(b)]
         endexists)
  endforall;

invariant "a fresh FIFO entry names a free block of that level"
  forall l: LevelT do forall i: FifoIndexT do
    (i < fifo_count[l] & fifo[l][i].gen = page_gen[page_of(fifo[l][i].block)]) ->
      (block_state[fifo[l][i].block] = BLK_FIFO & block_level[fifo[l][i].block] = l)
  endforall endforall;

invariant "an unused block belongs to a pool page or the current page"
  forall b: BlockT do
    block_state[b] = BLK_UNUSED -> page_unused[page_of(b)]
  endforall;

invariant "the walker holds no grant when idle"
  w_state = W_IDLE -> !w_grant_valid;

-- Data: every stored spare bound carries exactly the routes installed on it
invariant "bound counters match the installed routes"
  forall b: BoundT do
    (bound_state[b] = BND_SPARE -> bound_count[b] = installed_on(b))
    & (bound_state[b] = BND_ABSENT -> installed_on(b) = 0)
  endforall;

-- Progress
liveness "every written command completes"
  cpl_prod = ring_prod & pipe_count = 0;

-- Each run must reach the cases it is there for
cover "a command completes skipped"
  PAGE_RUN | exists s: SeqT do s < cpl_prod & completion[s].status = ST_SKIPPED endexists;

cover "a stale release is refused"
  PAGE_RUN | (alloc_cp.valid & !alloc_cp.accepted);

cover "a block is granted again to position 0"
  PAGE_RUN | (ptr_valid[0] & block_owner_seq[ptr_block[0]] > 1);

cover "a request meets a stale FIFO entry"
  !PAGE_RUN | (alloc_walker.valid & alloc_walker.kind = GM_STALE);

cover "a request waits for blocks in grace"
  !PAGE_RUN | w_state = W_RETRY_GRACE;

cover "an add fails with rebuild needed"
  !PAGE_RUN | (walker_cp.valid & walker_cp.status = ST_REBUILD);
