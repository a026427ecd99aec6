-- =============================================================================
-- mac_merge.m : MAC merge sublayer messages on one link direction
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
const
  NUM_PREEMPTABLE : 2;      -- preemptable frames queued at the transmitter
  FIRST_UNITS     : 6;      -- length of the first preemptable frame
  SECOND_UNITS    : 2;      -- length of the second preemptable frame
  MIN_FRAGMENT    : 1;      -- shortest fragment, in the same units
  COUNT_SPACE     : 4;      -- frame count and fragment count modulo
  VERIFY_LIMIT    : 2;      -- verify mPackets sent before verification fails
  MAX_FAULTS      : 2;      -- lost or corrupted mPackets in one run
  MAX_RESETS      : 1;      -- port resets of the transmitting side in one run
  WIRE_DEPTH      : 2;      -- mPackets in flight in each direction

  -- mCRC and CRC cover the frame so far, rather than each mPacket alone
  CRC_COVERS_FRAME : true;

  -- a receive timeout that closes an open reassembly whenever the line is idle
  RX_IDLE_TIMEOUT  : false;

  -- require the receiver to close every reassembly once the link is quiet
  CHECK_RX_CLOSE   : false;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  frame_t : 0..NUM_PREEMPTABLE;              -- NUM_PREEMPTABLE is the express frame
  units_t : 0..FIRST_UNITS;
  count_t : 0..COUNT_SPACE-1;
  wire_t  : 0..WIRE_DEPTH;

  verify_t  : enum { VERIFY_INIT, VERIFY_SEND, VERIFY_WAIT,
                     VERIFY_SUCCEEDED, VERIFY_FAILED, VERIFY_DISABLED };
  express_t : enum { EXPRESS_ABSENT, EXPRESS_WAITING, EXPRESS_SENT };
  kind_t    : enum { MP_EXPRESS, MP_START, MP_CONTINUE, MP_VERIFY };

  -- one mPacket, whose frame and units only the checker reads
  mpacket_t : record
    kind        : kind_t;
    frame       : frame_t;
    frame_count : count_t;
    frag_count  : count_t;
    first_unit  : units_t;
    last_unit   : units_t;
    final       : boolean;                   -- CRC rather than mCRC
    corrupt     : boolean;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  -- transmitter: verification
  disable_verify : boolean;
  verify_state   : verify_t;
  verify_sent    : 0..VERIFY_LIMIT;

  -- transmitter: scheduler inputs and queues
  hold          : boolean;
  express_state : express_t;
  next_frame    : 0..NUM_PREEMPTABLE;

  -- transmitter: preemptable frame in progress
  tx_active        : boolean;
  tx_frame         : frame_t;
  tx_preemptable   : boolean;
  tx_on_line       : boolean;
  tx_sent          : units_t;
  tx_frag_first    : units_t;
  tx_frame_count   : count_t;
  tx_smd_frag      : count_t;
  tx_next_frag     : count_t;
  next_frame_count : count_t;

  -- link in both directions
  wire         : array [0..WIRE_DEPTH-1] of mpacket_t;
  wire_count   : wire_t;
  respond_wire : array [0..WIRE_DEPTH-1] of boolean;  -- corrupt flag
  respond_count : wire_t;
  faults_left  : 0..MAX_FAULTS;
  resets_left  : 0..MAX_RESETS;

  -- receiver
  respond_pending : boolean;
  rx_open         : boolean;
  rx_frame_count  : count_t;
  rx_next_frag    : count_t;
  rx_frame        : frame_t;
  rx_units        : units_t;
  rx_whole        : boolean;

  -- checker
  verify_ever_sent : boolean;
  delivered    : array [frame_t] of boolean;
  next_in_order : 0..NUM_PREEMPTABLE;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function frame_units(f : frame_t) : units_t;
begin
  if f = 0 then
    return FIRST_UNITS;
  elsif f = NUM_PREEMPTABLE then
    return 1;
  else
    return SECOND_UNITS;
  endif;
end;

function preemption_active() : boolean;
begin
  return verify_state = VERIFY_SUCCEEDED | verify_state = VERIFY_DISABLED;
end;

function line_busy() : boolean;
begin
  return tx_active & tx_on_line;
end;

-- The fragment on the line must end here, because a request is pending and
-- both the fragment and the remainder have their minimum.
function must_cut() : boolean;
begin
  return tx_active & tx_on_line & tx_preemptable &
         (express_state = EXPRESS_WAITING | hold) &
         tx_sent - tx_frag_first >= MIN_FRAGMENT &
         frame_units(tx_frame) - tx_sent >= MIN_FRAGMENT;
end;

function drained() : boolean;
begin
  return (verify_state = VERIFY_SUCCEEDED | verify_state = VERIFY_FAILED |
          verify_state = VERIFY_DISABLED) &
         !tx_active & next_frame = NUM_PREEMPTABLE & express_state = EXPRESS_SENT &
         wire_count = 0 & respond_count = 0 & !respond_pending;
end;

-- no fault and no reset so far
function undisturbed() : boolean;
begin
  return faults_left = MAX_FAULTS & resets_left = MAX_RESETS;
end;

procedure push(m : mpacket_t);
begin
  assert wire_count < WIRE_DEPTH "wire overflow";
  wire[wire_count] := m;
  wire_count := wire_count + 1;
end;

procedure pop();
begin
  for i : 0..WIRE_DEPTH-2 do
    if i + 1 < wire_count then
      wire[i] := wire[i + 1];
    endif;
  end;
  wire_count := wire_count - 1;
  undefine wire[wire_count];
end;

procedure pop_respond();
begin
  for i : 0..WIRE_DEPTH-2 do
    if i + 1 < respond_count then
      respond_wire[i] := respond_wire[i + 1];
    endif;
  end;
  respond_count := respond_count - 1;
  undefine respond_wire[respond_count];
end;

-- A frame or fragment is thrown away. Without a fault on the link this is an
-- unexpected message.
procedure discard();
begin
  assert !undisturbed() "discard without a fault on the link";
end;

procedure close_reassembly();
begin
  rx_open := false;
  undefine rx_frame_count;
  undefine rx_next_frag;
  undefine rx_frame;
  undefine rx_units;
  undefine rx_whole;
end;

procedure deliver(f : frame_t; whole : boolean);
begin
  assert whole "corrupted or spliced frame delivered as good";
  assert !delivered[f] "frame delivered twice";
  if f < NUM_PREEMPTABLE then
    assert f >= next_in_order "preemptable frames delivered out of order";
    next_in_order := f + 1;
  endif;
  delivered[f] := true;
end;

procedure end_tx_frame();
begin
  tx_active := false;
  undefine tx_frame;
  undefine tx_preemptable;
  undefine tx_on_line;
  undefine tx_sent;
  undefine tx_frag_first;
  undefine tx_frame_count;
  undefine tx_smd_frag;
  undefine tx_next_frag;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
ruleset disable : boolean do
  startstate "reset"
  begin
    disable_verify := disable;
    verify_state   := VERIFY_INIT;
    verify_sent    := 0;
    hold           := false;
    express_state  := EXPRESS_ABSENT;
    next_frame     := 0;
    next_frame_count := 0;
    tx_active      := false;
    undefine tx_frame;
    undefine tx_preemptable;
    undefine tx_on_line;
    undefine tx_sent;
    undefine tx_frag_first;
    undefine tx_frame_count;
    undefine tx_smd_frag;
    undefine tx_next_frag;

    undefine wire;
    wire_count := 0;
    undefine respond_wire;
    respond_count := 0;
    faults_left := MAX_FAULTS;
    resets_left := MAX_RESETS;
    verify_ever_sent := false;

    respond_pending := false;
    rx_open := false;
    undefine rx_frame_count;
    undefine rx_next_frag;
    undefine rx_frame;
    undefine rx_units;
    undefine rx_whole;

    for f : frame_t do
      delivered[f] := false;
    end;
    next_in_order := 0;
  end;
end;

-- -----------------------------------------------------------------------------
-- Verification at the transmitter
-- -----------------------------------------------------------------------------
rule "link up"
  verify_state = VERIFY_INIT
==>
begin
  if disable_verify then
    verify_state := VERIFY_DISABLED;
  else
    verify_state := VERIFY_SEND;
  endif;
end;

rule "send verify mPacket"
  verify_state = VERIFY_SEND & !line_busy() & wire_count < WIRE_DEPTH
==>
var
  m : mpacket_t;
begin
  undefine m;
  m.kind    := MP_VERIFY;
  m.final   := true;
  m.corrupt := false;
  push(m);
  verify_ever_sent := true;
  verify_sent  := verify_sent + 1;
  verify_state := VERIFY_WAIT;
end;

-- The timer may expire at any time, so a respond can arrive late.
rule "verify timer expires"
  verify_state = VERIFY_WAIT
==>
begin
  if verify_sent < VERIFY_LIMIT then
    verify_state := VERIFY_SEND;
  else
    verify_state := VERIFY_FAILED;
  endif;
end;

rule "receive respond mPacket"
  respond_count > 0
==>
begin
  if respond_wire[0] then
    -- bad mCRC
  elsif verify_state = VERIFY_WAIT then
    verify_state := VERIFY_SUCCEEDED;
  elsif verify_state = VERIFY_SEND | verify_state = VERIFY_SUCCEEDED |
        verify_state = VERIFY_FAILED then
    -- late or repeated respond, ignored by the verify process
    cover "late respond ignored" true;
  else
    -- in INIT or DISABLED only a respond from before a port reset is possible
    assert verify_ever_sent "respond mPacket without a verify mPacket";
  endif;
  pop_respond();
end;

-- -----------------------------------------------------------------------------
-- Scheduler and MAC client inputs
-- -----------------------------------------------------------------------------
rule "express frame queued"
  express_state = EXPRESS_ABSENT
==>
begin
  express_state := EXPRESS_WAITING;
end;

rule "hold asserted"
  !hold
==>
begin
  hold := true;
end;

rule "hold released"
  hold
==>
begin
  hold := false;
end;

-- -----------------------------------------------------------------------------
-- Transmit processing
-- -----------------------------------------------------------------------------
rule "send express frame"
  express_state = EXPRESS_WAITING & !line_busy() & wire_count < WIRE_DEPTH
==>
var
  m : mpacket_t;
begin
  undefine m;
  m.kind       := MP_EXPRESS;
  m.frame      := NUM_PREEMPTABLE;
  m.first_unit := 0;
  m.last_unit  := 1;
  m.final      := true;
  m.corrupt    := false;
  push(m);
  express_state := EXPRESS_SENT;
end;

-- Without preemption a preemptable frame is sent whole, as an express frame.
rule "start preemptable frame"
  !tx_active & next_frame < NUM_PREEMPTABLE & !hold & express_state != EXPRESS_WAITING
==>
begin
  tx_active      := true;
  tx_frame       := next_frame;
  tx_preemptable := preemption_active();
  tx_on_line     := true;
  tx_sent        := 0;
  tx_frag_first  := 0;
  if tx_preemptable then
    tx_frame_count   := next_frame_count;
    tx_next_frag     := 0;
    next_frame_count := (next_frame_count + 1) % COUNT_SPACE;
  endif;
end;

rule "send one unit"
  tx_active & tx_on_line & tx_sent < frame_units(tx_frame) & !must_cut()
==>
begin
  tx_sent := tx_sent + 1;
end;

rule "end frame"
  tx_active & tx_on_line & tx_sent = frame_units(tx_frame) & wire_count < WIRE_DEPTH
==>
var
  m : mpacket_t;
begin
  undefine m;
  m.frame      := tx_frame;
  m.first_unit := tx_frag_first;
  m.last_unit  := tx_sent;
  m.final      := true;
  m.corrupt    := false;
  if !tx_preemptable then
    m.kind := MP_EXPRESS;
  elsif tx_frag_first = 0 then
    m.kind        := MP_START;
    m.frame_count := tx_frame_count;
  else
    m.kind        := MP_CONTINUE;
    m.frame_count := tx_frame_count;
    m.frag_count  := tx_smd_frag;
  endif;
  push(m);
  end_tx_frame();
  next_frame := next_frame + 1;
end;

rule "preempt fragment"
  must_cut() & wire_count < WIRE_DEPTH
==>
var
  m : mpacket_t;
begin
  undefine m;
  m.frame       := tx_frame;
  m.frame_count := tx_frame_count;
  m.first_unit  := tx_frag_first;
  m.last_unit   := tx_sent;
  m.final       := false;
  m.corrupt     := false;
  if tx_frag_first = 0 then
    m.kind := MP_START;
  else
    m.kind       := MP_CONTINUE;
    m.frag_count := tx_smd_frag;
  endif;
  cover "cut at the last allowed point" frame_units(tx_frame) - tx_sent = MIN_FRAGMENT;
  push(m);
  tx_on_line := false;
  undefine tx_smd_frag;
end;

rule "resume preemptable frame"
  tx_active & !tx_on_line & !hold & express_state != EXPRESS_WAITING
==>
begin
  tx_on_line    := true;
  tx_frag_first := tx_sent;
  tx_smd_frag   := tx_next_frag;
  tx_next_frag  := (tx_next_frag + 1) % COUNT_SPACE;
end;

-- -----------------------------------------------------------------------------
-- Port reset of the transmitting side
-- -----------------------------------------------------------------------------
-- The frame in progress is abandoned and its fragment on the line is cut
-- short, which the receiver sees as a bad CRC. Queued frames stay queued.
rule "port reset"
  resets_left > 0 & (!line_busy() | wire_count < WIRE_DEPTH)
==>
var
  m : mpacket_t;
begin
  resets_left := resets_left - 1;
  if line_busy() then
    undefine m;
    m.frame      := tx_frame;
    m.first_unit := tx_frag_first;
    m.last_unit  := tx_sent;
    m.final      := false;
    m.corrupt    := true;
    if !tx_preemptable then
      m.kind := MP_EXPRESS;
    elsif tx_frag_first = 0 then
      m.kind        := MP_START;
      m.frame_count := tx_frame_count;
    else
      m.kind        := MP_CONTINUE;
      m.frame_count := tx_frame_count;
      m.frag_count  := tx_smd_frag;
    endif;
    push(m);
  endif;
  if tx_active then
    end_tx_frame();
    next_frame := next_frame + 1;
  endif;
  verify_state     := VERIFY_INIT;
  verify_sent      := 0;
  next_frame_count := 0;
end;

-- -----------------------------------------------------------------------------
-- Link faults
-- -----------------------------------------------------------------------------
rule "mPacket lost"
  faults_left > 0 & wire_count > 0
==>
begin
  faults_left := faults_left - 1;
  pop();
end;

rule "mPacket corrupted"
  faults_left > 0 & wire_count > 0 & !wire[0].corrupt
==>
begin
  faults_left := faults_left - 1;
  wire[0].corrupt := true;
end;

rule "respond mPacket lost"
  faults_left > 0 & respond_count > 0
==>
begin
  faults_left := faults_left - 1;
  pop_respond();
end;

rule "respond mPacket corrupted"
  faults_left > 0 & respond_count > 0 & !respond_wire[0]
==>
begin
  faults_left := faults_left - 1;
  respond_wire[0] := true;
end;

-- -----------------------------------------------------------------------------
-- Receive processing
-- -----------------------------------------------------------------------------
-- A corrupted mPacket fails its mCRC or CRC. With CRC_COVERS_FRAME the check
-- also fails, as the running CRC does, when the fragments so far are not one
-- unbroken start of one frame. Without it only the SMD and counts guard this.
rule "receive mPacket"
  wire_count > 0
==>
var
  m : mpacket_t;
begin
  m := wire[0];
  pop();

  switch m.kind
  case MP_VERIFY:
    if m.corrupt then
      -- bad mCRC, no respond
    else
      respond_pending := true;
    endif;

  -- an express frame interleaves with an open reassembly and leaves it alone
  case MP_EXPRESS:
    if m.corrupt then
      discard();
    else
      cover "express frame between fragments" rx_open;
      cover "preemptable frame sent whole" m.frame < NUM_PREEMPTABLE;
      deliver(m.frame, m.first_unit = 0 & m.last_unit = frame_units(m.frame));
    endif;

  case MP_START:
    if rx_open then
      -- the open frame lost its tail
      cover "open frame ended by SMD-S" true;
      discard();
      close_reassembly();
    endif;
    if m.corrupt then
      discard();
    elsif m.final then
      deliver(m.frame, m.first_unit = 0 & m.last_unit = frame_units(m.frame));
    else
      rx_open        := true;
      rx_frame_count := m.frame_count;
      rx_next_frag   := 0;
      rx_frame       := m.frame;
      rx_units       := m.last_unit;
      rx_whole       := m.first_unit = 0;
    endif;

  case MP_CONTINUE:
    if !rx_open then
      -- SMD-C without SMD-S
      cover "SMD-C without SMD-S" true;
      discard();
    elsif m.frame_count != rx_frame_count | m.frag_count != rx_next_frag | m.corrupt then
      cover "fragment count out of sequence" m.frag_count != rx_next_frag;
      discard();
      close_reassembly();
    elsif CRC_COVERS_FRAME & !(rx_whole & m.frame = rx_frame & m.first_unit = rx_units) then
      -- the running CRC does not match the frame so far
      discard();
      close_reassembly();
    else
      cover "fragment count wraps" m.frag_count = 0 & m.first_unit > COUNT_SPACE * MIN_FRAGMENT;
      rx_whole     := rx_whole & m.frame = rx_frame & m.first_unit = rx_units;
      rx_units     := m.last_unit;
      rx_next_frag := (rx_next_frag + 1) % COUNT_SPACE;
      if m.final then
        cover "preempted frame reassembled" true;
        deliver(rx_frame, rx_whole & rx_units = frame_units(rx_frame));
        close_reassembly();
      endif;
    endif;
  endswitch;
end;

rule "send respond mPacket"
  respond_pending & respond_count < WIRE_DEPTH
==>
begin
  respond_wire[respond_count] := false;
  respond_count := respond_count + 1;
  respond_pending := false;
end;

rule "reassembly timeout"
  RX_IDLE_TIMEOUT & rx_open & wire_count = 0
==>
begin
  discard();
  close_reassembly();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "fault-free link delivers every frame"
  drained() & undisturbed() ->
    !rx_open & forall f : frame_t do delivered[f] endforall;

cover "verification failed" verify_state = VERIFY_FAILED;

liveness "transmitter drains and verification settles"
  drained();

liveness "receiver closes every reassembly"
  !CHECK_RX_CLOSE | (drained() & !rx_open);
