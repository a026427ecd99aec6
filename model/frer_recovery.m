-- =============================================================================
-- frer_recovery.m : FRER completion pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
const
  SEQ_SPACE   : 8;      -- 3-bit sequence number
  HISTORY     : 3;      -- vector recovery history length
  NUM_FRAMES  : 10;     -- frames sent by the talker, enough to wrap once
  FIRST_SEQ   : 7;      -- sequence number of the talker's first frame
  MAX_SKEW    : 2;      -- frames one path may run ahead of the other
  MAX_TICKS   : 1;      -- reset timeouts in one run
  NUM_COPIES  : 2;      -- destination copies of every frame
  QUEUE_SLOTS : 1;      -- frames each destination queue holds

  ARCH_SPECULATIVE   : 0;
  ARCH_COMMITTED     : 1;
  FIX_PROVISIONAL    : 2;
  FIX_REFUND_FORWARD : 3;
  PIPELINE           : FIX_REFUND_FORWARD;

  VECTOR    : 0;
  MATCH     : 1;
  ALGORITHM : VECTOR;

  CHECK_DUPLICATE : true;
  CHECK_LOSS      : true;
  CHECK_HISTORY   : true;
  CHECK_ADMISSION : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  seq_t      : 0..SEQ_SPACE-1;
  delta_t    : -SEQ_SPACE..SEQ_SPACE;
  frame_id_t : 0..NUM_FRAMES-1;
  path_t     : 0..1;
  copy_t     : 0..NUM_COPIES-1;
  slots_t    : 0..QUEUE_SLOTS;

  recovery_t : record
    take_any  : boolean;
    recov_seq : seq_t;
    history   : array [0..HISTORY-1] of boolean;
  end;

  verdict_t : enum { PASS, DUPLICATE, ROGUE };

  -- one pipeline register
  stage_t : record
    valid       : boolean;
    has_frame   : boolean;
    frame_id    : frame_id_t;
    tick        : boolean;
    verdict     : verdict_t;
    state_reset : recovery_t;
    state_pass  : recovery_t;
    admitted    : array [copy_t] of boolean;
    ram_sample  : recovery_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  -- talker and the two member paths
  path_next  : array [path_t] of 0..NUM_FRAMES;
  ticks_left : 0..MAX_TICKS;

  -- recovery table entry of the stream
  recovery_ram : recovery_t;

  -- architecture pipeline registers
  arch_adm_q : stage_t;
  arch_wr_q  : stage_t;

  -- corrected pipeline register and write bypass
  fix_dec_q      : stage_t;
  bypass_valid_q : boolean;
  bypass_state_q : recovery_t;

  -- destination queues, charged by admission
  queue_charged : array [copy_t] of slots_t;

  -- sequential reference in commit order
  ref_state  : recovery_t;
  ref_queued : array [copy_t] of slots_t;
  ref_passed : array [frame_id_t] of boolean;

-- -----------------------------------------------------------------------------
-- Recovery function
-- -----------------------------------------------------------------------------
function seq_of(id : frame_id_t) : seq_t;
begin
  return (id + FIRST_SEQ) % SEQ_SPACE;
end;

function seq_delta(a : seq_t; b : seq_t) : delta_t;
var
  d : 0..SEQ_SPACE-1;
begin
  d := (a + SEQ_SPACE - b) % SEQ_SPACE;
  if d >= SEQ_SPACE / 2 then
    return d - SEQ_SPACE;
  else
    return d;
  endif;
end;

function reset_state() : recovery_t;
var
  s : recovery_t;
begin
  s.take_any  := true;
  s.recov_seq := 0;
  for i : 0..HISTORY-1 do
    s.history[i] := false;
  end;
  return s;
end;

function verdict_of(s : recovery_t; seq : seq_t) : verdict_t;
var
  delta : delta_t;
begin
  if s.take_any then
    return PASS;
  endif;
  delta := seq_delta(seq, s.recov_seq);

  if ALGORITHM = MATCH then
    if delta = 0 then
      return DUPLICATE;
    endif;
    return PASS;
  endif;

  if delta >= HISTORY | delta <= -HISTORY then
    return ROGUE;
  endif;
  if delta > 0 then
    return PASS;
  endif;
  if s.history[-delta] then
    return DUPLICATE;
  endif;
  return PASS;
end;

-- state after passing seq
function accept(s : recovery_t; seq : seq_t) : recovery_t;
var
  next  : recovery_t;
  delta : delta_t;
begin
  next := s;
  if s.take_any | ALGORITHM = MATCH then
    next.take_any  := false;
    next.recov_seq := seq;
    for i : 0..HISTORY-1 do
      next.history[i] := (i = 0);
    end;
    return next;
  endif;

  delta := seq_delta(seq, s.recov_seq);
  if delta > 0 then
    for i : 0..HISTORY-1 do
      if i >= delta then
        next.history[i] := s.history[i - delta];
      else
        next.history[i] := false;
      endif;
    end;
    next.history[0] := true;
    next.recov_seq  := seq;
  else
    next.history[-delta] := true;
  endif;
  return next;
end;

function any_admitted(r : stage_t) : boolean;
begin
  return exists c : copy_t do r.admitted[c] endexists;
end;

-- the write stage writes a tick, or a passed frame with a copy
function arch_writes(r : stage_t) : boolean;
begin
  return r.valid & (r.tick | (r.has_frame & r.verdict = PASS & any_admitted(r)));
end;

function arch_write_value(r : stage_t) : recovery_t;
begin
  if r.has_frame & r.verdict = PASS & any_admitted(r) then
    return r.state_pass;
  endif;
  return r.state_reset;
end;

-- a copy meets admission in this cycle
function admission_busy(arriving : boolean) : boolean;
begin
  if PIPELINE = ARCH_SPECULATIVE | PIPELINE = ARCH_COMMITTED then
    return arch_adm_q.valid & arch_adm_q.has_frame & arch_adm_q.verdict = PASS;
  endif;
  return arriving;
end;

-- -----------------------------------------------------------------------------
-- Reference commit
-- -----------------------------------------------------------------------------
-- Every operation on the entry is applied to ref_state once, in the order in
-- which the pipeline commits it, with the admission outcome the pipeline saw.
procedure commit_tick();
begin
  ref_state := reset_state();
  for id : frame_id_t do
    ref_passed[id] := false;
  end;
end;

procedure commit_frame(id : frame_id_t; verdict : verdict_t; admitted : boolean);
var
  ref_verdict : verdict_t;
  delivered   : boolean;
begin
  ref_verdict := verdict_of(ref_state, seq_of(id));
  delivered   := verdict = PASS & admitted;
  cover "duplicate eliminated" verdict = DUPLICATE;
  cover "sequence number wrapped" delivered & seq_of(id) = 0 & id > 0;

  if CHECK_DUPLICATE & delivered then
    if ALGORITHM = VECTOR then
      assert !ref_passed[id] "sequence number passed twice within the history";
    endif;
    assert ref_verdict = PASS "frame passed that sequential recovery discards";
  endif;

  if CHECK_LOSS & verdict != PASS then
    assert ref_verdict != PASS "sequence number lost: copy discarded that sequential recovery passes";
  endif;

  if delivered then
    ref_passed[id] := true;
    if ref_verdict = PASS then
      ref_state := accept(ref_state, seq_of(id));
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for p : path_t do
    path_next[p] := 0;
  end;
  ticks_left   := MAX_TICKS;
  recovery_ram := reset_state();
  ref_state    := reset_state();
  for id : frame_id_t do
    ref_passed[id] := false;
  end;
  for c : copy_t do
    queue_charged[c] := 0;
    ref_queued[c]    := 0;
  end;

  undefine arch_adm_q;
  arch_adm_q.valid := false;
  undefine arch_wr_q;
  arch_wr_q.valid := false;
  undefine fix_dec_q;
  fix_dec_q.valid := false;
  bypass_valid_q := false;
  undefine bypass_state_q;
end;

-- -----------------------------------------------------------------------------
-- Environment
-- -----------------------------------------------------------------------------
-- A copy lost on its member path never reaches the switch.
ruleset p : path_t do
  rule "copy lost on path"
    path_next[p] < NUM_FRAMES &
    path_next[p] + 1 - path_next[1 - p] <= MAX_SKEW
  ==>
  begin
    path_next[p] := path_next[p] + 1;
  end;
end;

-- An egress port sends the frame at the head of a queue.
ruleset c : copy_t do
  rule "queue sends a frame"
    ref_queued[c] > 0
  ==>
  begin
    ref_queued[c]    := ref_queued[c] - 1;
    queue_charged[c] := queue_charged[c] - 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- One core cycle
-- -----------------------------------------------------------------------------
-- arrival: 0 none, 1 copy from path 0, 2 copy from path 1
-- tick: the reset timeout fires in this cycle
-- other_drop: copies refused for a reason other than queue space
ruleset arrival : 0..2 do
ruleset tick : boolean do
ruleset other_drop : 0..(1 << NUM_COPIES) - 1 do
  rule "core cycle"
    (arrival = 0 |
     (path_next[arrival - 1] < NUM_FRAMES &
      path_next[arrival - 1] + 1 - path_next[2 - arrival] <= MAX_SKEW)) &
    (!tick | ticks_left > 0) &
    (other_drop = 0 | admission_busy(arrival != 0))
  ==>
  var
    arriving    : boolean;
    arriving_id : frame_id_t;
    state_in    : recovery_t;
    ram_start   : recovery_t;
    charged_in  : array [copy_t] of slots_t;
    seen        : slots_t;
    next_adm    : stage_t;
    next_wr     : stage_t;
    next_dec    : stage_t;
    verdict     : verdict_t;
    delivered   : boolean;
    space_drop  : boolean;
  begin
    arriving := arrival != 0;
    if arriving then
      arriving_id := path_next[arrival - 1];
      path_next[arrival - 1] := path_next[arrival - 1] + 1;
    endif;
    if tick then
      ticks_left := ticks_left - 1;
    endif;
    ram_start := recovery_ram;
    for c : copy_t do
      charged_in[c] := queue_charged[c];
    end;

    -- =========================================================================
    -- Architecture pipeline: read, admission, write
    -- =========================================================================
    if PIPELINE = ARCH_SPECULATIVE | PIPELINE = ARCH_COMMITTED then

      -- write stage
      if arch_wr_q.valid then
        if arch_wr_q.tick then
          commit_tick();
        endif;
        if arch_wr_q.has_frame then
          commit_frame(arch_wr_q.frame_id, arch_wr_q.verdict, any_admitted(arch_wr_q));
        endif;
        if arch_writes(arch_wr_q) then
          recovery_ram := arch_write_value(arch_wr_q);
        endif;
        if CHECK_HISTORY then
          assert recovery_ram = ref_state "history write lost an update";
        endif;
      endif;

      -- admission stage, charging only frames that recovery passed
      next_wr := arch_adm_q;
      if arch_adm_q.valid & arch_adm_q.has_frame & arch_adm_q.verdict = PASS then
        for c : copy_t do
          space_drop := charged_in[c] >= QUEUE_SLOTS;
          next_wr.admitted[c] := !space_drop & ((other_drop >> c) & 1) = 0;
          if next_wr.admitted[c] then
            queue_charged[c] := queue_charged[c] + 1;
            ref_queued[c]    := ref_queued[c] + 1;
          endif;
        end;
      endif;

      -- read stage, newest in-flight state of the entry first
      state_in := ram_start;
      if arch_writes(arch_wr_q) then
        state_in := arch_write_value(arch_wr_q);
      endif;
      if arch_adm_q.valid then
        if arch_adm_q.tick then
          state_in := arch_adm_q.state_reset;
        endif;
        if PIPELINE = ARCH_SPECULATIVE & arch_adm_q.has_frame & arch_adm_q.verdict = PASS then
          state_in := arch_adm_q.state_pass;
        endif;
      endif;

      undefine next_adm;
      next_adm.valid     := arriving | tick;
      next_adm.has_frame := arriving;
      next_adm.tick      := tick;
      if tick then
        state_in := reset_state();
        next_adm.state_reset := state_in;
      endif;
      if arriving then
        next_adm.frame_id := arriving_id;
        next_adm.verdict  := verdict_of(state_in, seq_of(arriving_id));
        if next_adm.verdict = PASS then
          next_adm.state_pass := accept(state_in, seq_of(arriving_id));
        endif;
        for c : copy_t do
          next_adm.admitted[c] := false;
        end;
      endif;
      if !next_adm.valid then
        undefine next_adm;
        next_adm.valid := false;
      endif;

      arch_wr_q  := next_wr;
      arch_adm_q := next_adm;

    -- =========================================================================
    -- Corrected pipeline: admission, then decision and write in one stage
    -- =========================================================================
    else

      -- decision stage
      if fix_dec_q.valid | tick then
        if fix_dec_q.valid then
          if bypass_valid_q then
            state_in := bypass_state_q;
          else
            state_in := fix_dec_q.ram_sample;
          endif;
        else
          state_in := ram_start;
        endif;

        if tick then
          cover "reset timeout with a frame in the decision stage" fix_dec_q.valid;
          state_in := reset_state();
          commit_tick();
        endif;

        delivered := false;
        if fix_dec_q.valid then
          verdict   := verdict_of(state_in, seq_of(fix_dec_q.frame_id));
          delivered := verdict = PASS & any_admitted(fix_dec_q);
          commit_frame(fix_dec_q.frame_id, verdict, any_admitted(fix_dec_q));
          if delivered then
            state_in := accept(state_in, seq_of(fix_dec_q.frame_id));
          endif;

          -- confirm or refund the provisional charge
          for c : copy_t do
            if fix_dec_q.admitted[c] then
              if delivered then
                ref_queued[c] := ref_queued[c] + 1;
              else
                cover "provisional charge refunded" true;
                queue_charged[c] := queue_charged[c] - 1;
              endif;
            endif;
          end;
        endif;

        if tick | delivered then
          recovery_ram   := state_in;
          bypass_valid_q := true;
          bypass_state_q := state_in;
        else
          bypass_valid_q := false;
          undefine bypass_state_q;
        endif;
        if CHECK_HISTORY then
          assert recovery_ram = ref_state "history write lost an update";
        endif;
      else
        bypass_valid_q := false;
        undefine bypass_state_q;
      endif;

      -- admission stage, with provisional charges and the RAM read
      undefine next_dec;
      next_dec.valid := arriving;
      cover "copies of one frame in consecutive cycles"
        arriving & fix_dec_q.valid & fix_dec_q.frame_id = arriving_id;
      if arriving then
        next_dec.has_frame  := true;
        next_dec.frame_id   := arriving_id;
        next_dec.tick       := false;
        next_dec.ram_sample := ram_start;
        for c : copy_t do
          if PIPELINE = FIX_REFUND_FORWARD then
            seen := queue_charged[c];
          else
            seen := charged_in[c];
          endif;
          space_drop := seen >= QUEUE_SLOTS;
          cover "copy refused for queue space" space_drop;
          if CHECK_ADMISSION & space_drop then
            assert ref_queued[c] >= QUEUE_SLOTS "copy refused for a duplicate's provisional charge";
          endif;
          next_dec.admitted[c] := !space_drop & ((other_drop >> c) & 1) = 0;
          if next_dec.admitted[c] then
            queue_charged[c] := queue_charged[c] + 1;
          endif;
        end;
      endif;
      fix_dec_q := next_dec;
    endif;
  end;
end;
end;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
-- Queue charges equal the frames queued plus the provisional charges in flight.
invariant "queue charge matches queued frames"
  forall c : copy_t do
    queue_charged[c] = ref_queued[c] +
      (PIPELINE >= FIX_PROVISIONAL & fix_dec_q.valid & fix_dec_q.admitted[c] ? 1 : 0)
  endforall;
