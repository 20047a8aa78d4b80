-- Slot pipeline of one fixed leaf and one spare level, cycle by cycle.
--
-- Covers: the slot scheduler (token low then high in the next cycle, write A
-- then B, table writes, lookups and idle slots), the leaf node word at stage 0,
-- its action word one stage later, the spare node words at stage 2, a last
-- stage standing for the rest of the pipeline up to the resolver, pending
-- token writes with the low-to-high forwarding at the leaf pointer, block
-- requests answered two cycles later, verdicts with ECC aborts and waits for
-- blocks in grace, frees and grace, commit table writes with their release,
-- scrub reads and write-backs in idle slots, pages taken and given back by
-- another spare level, and one command at a time in ring order.
--
-- Leaves out: keys and compares (every lookup and token takes the one leaf
-- child that owns the spare pointer), spare levels below the first, the final
-- action read and the resolver, lengths and slots inside the words (a word is
-- its version number, the leaf word also its pointer), bound counters, ECC
-- corrections other than the abort, and more than four commands in a run.
-- Slots move as one shift register because the chain has no stall, so they
-- never pass each other here. The model checks the table versions that each
-- lookup sees instead.

const
  CMD_COUNT: 4;
  BLOCK_COUNT: 2;
  STAGE_COUNT: 4;
  GRANT_DELAY: 2;

  -- Rules under test; run.sh clears each one in turn and expects a failure
  RULE_FORWARD: true;
  RULE_GRACE: true;
  RULE_COMMAND_ORDER: true;
  RULE_SCRUB_READS_MEMORY: true;

type
  CmdT: 0..CMD_COUNT - 1;
  CmdCountT: 0..CMD_COUNT;
  VerT: 0..CMD_COUNT;
  UpdT: 1..CMD_COUNT;
  BlockT: 0..BLOCK_COUNT - 1;
  StageT: 0..STAGE_COUNT - 1;
  BoundT: 0..1;
  TimerT: 0..GRANT_DELAY;

  -- words: 0 leaf node, 1 leaf action, 2 + b spare node of block b
  WordT: 0..1 + BLOCK_COUNT;

  OpT: enum { OP_ADD, OP_DELETE, OP_COMMIT };
  OutcomeT: enum { OUT_OPEN, OUT_DONE, OUT_FAILED };
  KindT: enum { K_IDLE, K_LOOKUP, K_TOKEN_LOW, K_TOKEN_HIGH, K_WRITE_A, K_WRITE_B, K_TABLE_WRITE };
  BlockStateT: enum { BLK_FREE, BLK_TENTATIVE, BLK_OWNED, BLK_GRACE, BLK_OTHER };
  WalkerStateT: enum { W_IDLE, W_LOW, W_HIGH, W_PASS, W_WRITE_A, W_WRITE_B, W_WAIT_GRACE };
  CpStateT: enum { CP_IDLE, CP_TABLE_WRITE, CP_WAIT_SLOT };

  SlotT: record
    kind: KindT;
    cmd: CmdT;
    ptr_valid: boolean;
    ptr_block: BlockT;
    ver_node: VerT;
    ver_action: VerT;
    ver_spare: VerT;
  end;

  PendingT: record
    valid: boolean;
    ver: VerT;
    ptr_valid: boolean;
    ptr_bound: BoundT;
  end;

var
  ring: array [CmdT] of OpT;
  outcome: array [CmdT] of OutcomeT;
  cp_next: CmdCountT;
  cp_state: CpStateT;
  cp_cmd: CmdT;
  cp_release_valid: boolean;
  cp_release_block: BlockT;

  stage: array [StageT] of SlotT;

  -- table words and the updates that wrote or plan to write them
  ver: array [WordT] of VerT;
  history: array [WordT] of array [UpdT] of boolean;
  leaf_ptr_valid: boolean;
  leaf_ptr_block: BlockT;
  pending: array [WordT] of PendingT;

  -- walker head
  w_state: WalkerStateT;
  w_cmd: CmdT;
  w_grant_valid: array [BoundT] of boolean;
  w_grant_block: array [BoundT] of BlockT;
  w_grant_timer: array [BoundT] of TimerT;
  w_retry: boolean;
  w_abort: boolean;
  w_free_valid: boolean;
  w_free_block: BlockT;

  -- allocator, one block per page
  block_state: array [BlockT] of BlockStateT;
  block_grace_cmd: array [BlockT] of CmdT;

  -- scrubber on the leaf node word
  scrub_valid: boolean;
  scrub_touched: boolean;
  scrub_ver: VerT;
  scrub_ptr_valid: boolean;
  scrub_ptr_block: BlockT;


function word_spare(b: BlockT): WordT;
begin
  return 2 + b;
end;

-- Table contents that the commands applied in ring order must leave
function reference_ptr_valid(): boolean;
var v: boolean;
begin
  v := false;
  for c: CmdT do
    if outcome[c] = OUT_DONE then
      v := ring[c] = OP_ADD;
    endif;
  endfor;
  return v;
end;

-- A lookup is consistent when one point in the update order explains every
-- word it read
function consistent(s: SlotT): boolean;
var ok: boolean;
begin
  for t: VerT do
    ok := s.ver_node <= t & s.ver_action <= t;
    if s.ptr_valid then ok := ok & s.ver_spare <= t; endif;
    for u: UpdT do
      if u <= t then
        if u > s.ver_node & history[0][u] then ok := false; endif;
        if u > s.ver_action & history[1][u] then ok := false; endif;
        if s.ptr_valid then
          if u > s.ver_spare & history[word_spare(s.ptr_block)][u] then ok := false; endif;
        endif;
      endif;
    endfor;
    if ok then return true; endif;
  endfor;
  return false;
end;

function grant_block_of(bd: BoundT): BlockT;
begin
  return w_grant_block[bd];
end;

function in_flight(k: KindT): boolean;
begin
  return exists i: StageT do stage[i].kind = k endexists;
end;

procedure clear_slot(var s: SlotT);
begin
  undefine s;
  s.kind := K_IDLE;
end;

procedure plan(w: WordT; u: UpdT);
begin
  history[w][u] := true;
end;

procedure write_word(w: WordT; v: VerT);
begin
  assert v >= ver[w] "a word goes back to an older version";
  ver[w] := v;
  if w = 0 then scrub_touched := true; endif;
end;

procedure drop_pass(u: UpdT);
begin
  for w: WordT do
    undefine pending[w];
    pending[w].valid := false;
    history[w][u] := false;
  endfor;
end;

procedure release_block(b: BlockT);
begin
  block_state[b] := BLK_FREE;
  undefine block_grace_cmd[b];
end;

-- Token walk at one stage: the low bound opens the pending entry and the high
-- bound merges into it
procedure token_walk(i: StageT; high: boolean);
var c: CmdT; u: UpdT; op: OpT; ptr_seen: boolean; ptr_block_seen: BlockT; bd: BoundT;
begin
  c := stage[i].cmd;
  u := c + 1;
  op := ring[c];
  if high then bd := 1; else bd := 0; endif;
  switch i
  case 0:
    -- pointer as this bound sees it: the pending entry when forwarded
    if high & RULE_FORWARD & pending[0].valid then
      ptr_seen := pending[0].ptr_valid;
    else
      ptr_seen := leaf_ptr_valid;
    endif;
    if op = OP_ADD then
      if !ptr_seen then
        w_grant_timer[bd] := GRANT_DELAY;
        pending[0].ptr_valid := true;
        pending[0].ptr_bound := bd;
      elsif !pending[0].valid then
        pending[0].ptr_valid := true;
        undefine pending[0].ptr_bound;
      endif;
    elsif op = OP_DELETE & ptr_seen then
      pending[0].ptr_valid := false;
      undefine pending[0].ptr_bound;
      w_free_valid := true;
      w_free_block := leaf_ptr_block;
    elsif !pending[0].valid then
      pending[0].ptr_valid := leaf_ptr_valid;
      undefine pending[0].ptr_bound;
    endif;
    pending[0].valid := true;
    pending[0].ver := u;
    plan(0, u);
    scrub_touched := true;
  case 1:
    pending[1].valid := true;
    pending[1].ver := u;
    plan(1, u);
  case 2:
    -- the spare node is written whole when the add populates it
    if op = OP_ADD & high then
      pending[2].valid := true;
      pending[2].ver := u;
    endif;
  endswitch;
end;

-- Write slot A applies the pending entry of its stage's word
procedure apply_write(i: StageT);
var u: UpdT; b: BlockT;
begin
  switch i
  case 0:
    if pending[0].valid then
      write_word(0, pending[0].ver);
      leaf_ptr_valid := pending[0].ptr_valid;
      if pending[0].ptr_valid then
        if !isundefined(pending[0].ptr_bound) then
          leaf_ptr_block := w_grant_block[pending[0].ptr_bound];
        endif;
      else
        undefine leaf_ptr_block;
      endif;
      -- the spare word of the new block is planned now that the block is known
      if leaf_ptr_valid & pending[2].valid then
        plan(word_spare(leaf_ptr_block), pending[2].ver);
      endif;
      undefine pending[0];
      pending[0].valid := false;
    endif;
  case 1:
    if pending[1].valid then
      write_word(1, pending[1].ver);
      undefine pending[1];
      pending[1].valid := false;
    endif;
  case 2:
    if pending[2].valid then
      if leaf_ptr_valid then
        b := leaf_ptr_block;
        write_word(word_spare(b), pending[2].ver);
      endif;
      undefine pending[2];
      pending[2].valid := false;
    endif;
  endswitch;
end;


ruleset op0: OpT; op1: OpT; op2: OpT; op3: OpT do
startstate
begin
  ring[0] := op0;
  ring[1] := op1;
  ring[2] := op2;
  ring[3] := op3;
  for c: CmdT do outcome[c] := OUT_OPEN; endfor;
  cp_next := 0;
  cp_state := CP_IDLE;
  undefine cp_cmd;
  cp_release_valid := false;
  undefine cp_release_block;

  for i: StageT do clear_slot(stage[i]); endfor;

  for w: WordT do
    ver[w] := 0;
    for u: UpdT do history[w][u] := false; endfor;
    undefine pending[w];
    pending[w].valid := false;
  endfor;
  leaf_ptr_valid := false;
  undefine leaf_ptr_block;

  w_state := W_IDLE;
  undefine w_cmd;
  for bd: BoundT do
    w_grant_valid[bd] := false;
    w_grant_timer[bd] := 0;
  endfor;
  undefine w_grant_block;
  w_retry := false;
  w_abort := false;
  w_free_valid := false;
  undefine w_free_block;

  for b: BlockT do block_state[b] := BLK_FREE; endfor;
  undefine block_grace_cmd;

  scrub_valid := false;
  scrub_touched := false;
  undefine scrub_ver;
  undefine scrub_ptr_valid;
  undefine scrub_ptr_block;
end;
endruleset;


-- Command processor: one command at a time, the next one starting only after
-- the last slot of the previous one was launched
rule "cp starts a command"
  cp_state = CP_IDLE & w_state = W_IDLE & cp_next < CMD_COUNT
  | (!RULE_COMMAND_ORDER & cp_state = CP_IDLE & cp_next < CMD_COUNT
     & ring[cp_next] = OP_COMMIT)
==>
begin
  if ring[cp_next] = OP_COMMIT then
    cp_state := CP_TABLE_WRITE;
    cp_cmd := cp_next;
  else
    w_state := W_LOW;
    w_cmd := cp_next;
  endif;
  cp_next := cp_next + 1;
end;

-- Another spare level takes a free page and gives it back later
ruleset b: BlockT do
  rule "another level takes a page"
    block_state[b] = BLK_FREE
  ==>
  begin
    block_state[b] := BLK_OTHER;
  end;

  rule "another level returns a page"
    block_state[b] = BLK_OTHER
  ==>
  begin
    block_state[b] := BLK_FREE;
  end;
endruleset;

-- Every cycle: pick the slot to launch, shift the pipeline, let every slot
-- act at its stage. An uncorrectable read in the pass shows up at the verdict.
ruleset free_choice: boolean; ecc_abort: boolean do
  rule "clock"
    true
  ==>
  var launch: SlotT; leaving: SlotT; u: UpdT; got: boolean; c: CmdT;
  begin
    clear_slot(launch);
    if w_state = W_HIGH then
      launch.kind := K_TOKEN_HIGH;
      launch.cmd := w_cmd;
      w_state := W_PASS;
    elsif w_state = W_LOW then
      launch.kind := K_TOKEN_LOW;
      launch.cmd := w_cmd;
      w_state := W_HIGH;
    elsif w_state = W_WRITE_A then
      launch.kind := K_WRITE_A;
      launch.cmd := w_cmd;
      w_state := W_WRITE_B;
    elsif w_state = W_WRITE_B then
      launch.kind := K_WRITE_B;
      launch.cmd := w_cmd;
      w_state := W_IDLE;
      outcome[w_cmd] := OUT_DONE;
      undefine w_cmd;
      for bd: BoundT do
        w_grant_valid[bd] := false;
      endfor;
      undefine w_grant_block;
    elsif cp_state = CP_TABLE_WRITE then
      launch.kind := K_TABLE_WRITE;
      launch.cmd := cp_cmd;
      plan(0, cp_cmd + 1);
      cp_state := CP_WAIT_SLOT;
    elsif free_choice then
      launch.kind := K_LOOKUP;
    endif;

    -- shift
    leaving := stage[STAGE_COUNT - 1];
    for i: StageT do
      if i > 0 then stage[STAGE_COUNT - i] := stage[STAGE_COUNT - 1 - i]; endif;
    endfor;
    stage[0] := launch;

    -- slot leaving the last stage
    switch leaving.kind
    case K_LOOKUP:
      assert consistent(leaving) "a lookup sees one table version";
    case K_TOKEN_HIGH:
      -- verdict
      c := leaving.cmd;
      assert w_grant_timer[0] = 0 & w_grant_timer[1] = 0 "a grant arrives before the verdict";
      if ecc_abort then w_abort := true; endif;
      if w_retry | w_abort then
        for bd: BoundT do
          if w_grant_valid[bd] then
            release_block(w_grant_block[bd]);
            w_grant_valid[bd] := false;
          endif;
        endfor;
        undefine w_grant_block;
        drop_pass(c + 1);
        w_free_valid := false;
        undefine w_free_block;
        if w_retry then
          w_state := W_WAIT_GRACE;
        else
          outcome[c] := OUT_FAILED;
          w_state := W_IDLE;
          undefine w_cmd;
        endif;
        w_retry := false;
        w_abort := false;
      else
        for bd: BoundT do
          if w_grant_valid[bd] then
            block_state[w_grant_block[bd]] := BLK_OWNED;
          endif;
        endfor;
        if w_free_valid then
          if RULE_GRACE then
            block_state[w_free_block] := BLK_GRACE;
            block_grace_cmd[w_free_block] := c;
          else
            release_block(w_free_block);
          endif;
          w_free_valid := false;
          undefine w_free_block;
        endif;
        w_state := W_WRITE_A;
      endif;
    case K_WRITE_B:
      for b: BlockT do
        if block_state[b] = BLK_GRACE then
          if block_grace_cmd[b] = leaving.cmd then release_block(b); endif;
        endif;
      endfor;
    case K_TABLE_WRITE:
      -- the commit releases the detached block once its slot has left
      if cp_release_valid then
        assert block_state[cp_release_block] = BLK_OWNED "release of a block that is not owned";
        release_block(cp_release_block);
      endif;
      cp_release_valid := false;
      undefine cp_release_block;
      outcome[leaving.cmd] := OUT_DONE;
      cp_state := CP_IDLE;
      undefine cp_cmd;
    else
    endswitch;

    -- block requests answered GRANT_DELAY cycles after the leaf stage
    for bd: BoundT do
      if w_grant_timer[bd] > 0 then
        w_grant_timer[bd] := w_grant_timer[bd] - 1;
        if w_grant_timer[bd] = 0 then
          got := false;
          for b: BlockT do
            if !got & block_state[b] = BLK_FREE then
              got := true;
              block_state[b] := BLK_TENTATIVE;
              w_grant_valid[bd] := true;
              w_grant_block[bd] := b;
            endif;
          endfor;
          if !got then
            if exists b: BlockT do block_state[b] = BLK_GRACE endexists then
              w_retry := true;
            else
              -- rebuild needed, handled like an abort
              w_abort := true;
            endif;
          endif;
        endif;
      endif;
    endfor;

    -- each slot acts at its stage
    for i: StageT do
      switch stage[i].kind
      case K_LOOKUP:
        switch i
        case 0:
          stage[i].ptr_valid := leaf_ptr_valid;
          if leaf_ptr_valid then stage[i].ptr_block := leaf_ptr_block; endif;
          stage[i].ver_node := ver[0];
        case 1:
          stage[i].ver_action := ver[1];
        case 2:
          if stage[i].ptr_valid then
            assert block_state[stage[i].ptr_block] = BLK_OWNED
                   | block_state[stage[i].ptr_block] = BLK_GRACE
              "a lookup reaches a block that its level does not own";
            stage[i].ver_spare := ver[word_spare(stage[i].ptr_block)];
          endif;
        endswitch;
      case K_TOKEN_LOW:
        token_walk(i, false);
      case K_TOKEN_HIGH:
        token_walk(i, true);
      case K_WRITE_A:
        apply_write(i);
      case K_TABLE_WRITE:
        if i = 0 then
          -- new leaf image without a spare pointer; the old block is released
          if leaf_ptr_valid then
            cp_release_valid := true;
            cp_release_block := leaf_ptr_block;
          endif;
          write_word(0, stage[i].cmd + 1);
          leaf_ptr_valid := false;
          undefine leaf_ptr_block;
        endif;
      case K_IDLE:
        if i = 0 then
          if !scrub_valid then
            scrub_valid := true;
            scrub_touched := false;
            if !RULE_SCRUB_READS_MEMORY & pending[0].valid then
              scrub_ver := pending[0].ver;
              scrub_ptr_valid := pending[0].ptr_valid;
              if pending[0].ptr_valid & !isundefined(pending[0].ptr_bound) then
                if w_grant_valid[pending[0].ptr_bound] then
                  scrub_ptr_block := w_grant_block[pending[0].ptr_bound];
                else
                  scrub_ptr_valid := false;
                endif;
              elsif pending[0].ptr_valid then
                scrub_ptr_block := leaf_ptr_block;
              endif;
            else
              scrub_ver := ver[0];
              scrub_ptr_valid := leaf_ptr_valid;
              if leaf_ptr_valid then scrub_ptr_block := leaf_ptr_block; endif;
            endif;
          else
            if !scrub_touched then
              ver[0] := scrub_ver;
              leaf_ptr_valid := scrub_ptr_valid;
              if scrub_ptr_valid then
                leaf_ptr_block := scrub_ptr_block;
              else
                undefine leaf_ptr_block;
              endif;
            endif;
            scrub_valid := false;
            scrub_touched := false;
            undefine scrub_ver;
            undefine scrub_ptr_valid;
            undefine scrub_ptr_block;
          endif;
        endif;
      else
      endswitch;
    endfor;
  end;
endruleset;

rule "walker reruns after grace"
  w_state = W_WAIT_GRACE & !exists b: BlockT do block_state[b] = BLK_GRACE endexists
==>
begin
  w_state := W_LOW;
end;


-- Ownership: every owned block is reachable from the leaf, its pending write,
-- or the release of a commit in flight
invariant "an owned block is reachable"
  forall b: BlockT do
    block_state[b] = BLK_OWNED ->
      ((leaf_ptr_valid & leaf_ptr_block = b)
       | (pending[0].valid & pending[0].ptr_valid & !isundefined(pending[0].ptr_bound)
          & w_grant_valid[pending[0].ptr_bound] & w_grant_block[pending[0].ptr_bound] = b)
       | (cp_release_valid & cp_release_block = b)
       | (w_state = W_PASS & exists bd: BoundT do w_grant_valid[bd] & w_grant_block[bd] = b endexists))
  endforall;

-- Data: once no command is open, the table is what ring order gives
invariant "the table matches the commands applied in ring order"
  (cp_next = CMD_COUNT & w_state = W_IDLE & cp_state = CP_IDLE
   & !in_flight(K_WRITE_A) & !in_flight(K_TABLE_WRITE))
  -> leaf_ptr_valid = reference_ptr_valid();

liveness "every command completes"
  forall c: CmdT do outcome[c] != OUT_OPEN endforall;

cover "a lookup runs between a token and its write slots"
  exists i: StageT do stage[i].kind = K_LOOKUP endexists & w_state = W_WRITE_A;

cover "a scrub read meets a pending write"
  scrub_valid & pending[0].valid;

cover "a walker waits for a block in grace"
  w_state = W_WAIT_GRACE;

cover "a lookup reads a spare node"
  stage[2].kind = K_LOOKUP & stage[2].ptr_valid;
