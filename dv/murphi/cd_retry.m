-- Cordierite-D2D link retry protocol between two ends over a lossy channel

const
  MSGS: 2;              -- messages each way
  MSGS_AT_RESET: 2;     -- queued at reset, the rest arrive later
  SEQ_MOD: 8;           -- sequence modulus
  WINDOW: 2;            -- replay buffer entries, below SEQ_MOD / 2
  SEQ_BASE: 6;          -- first sequence number, so the run wraps
  CREDITS: true;        -- credit gating on, else credits never run out
  CREDIT_CAP: 1;        -- receive buffer, in messages
  CREDIT_MOD: 4;        -- cumulative credit counter modulus
  CREDIT_BASE: 3;       -- sender's initial use count, so the counter wraps
  CHAN_DEPTH: 2;        -- flits in flight on one direction
  WIDTH_CHANGE: false;  -- each transmitter may narrow once
  NAK_PER_IDLE_RUN: true;   -- an idle run re-arms the NAK
  CTRL_AT_NEW_WIDTH: false; -- control flits skip a replay's old width
  DISCARD_HEADERS: true;    -- a discarding receiver still takes good control headers
  TIMER_AFTER_LOSS: false;  -- replay timer only once a flit was lost or a header garbled
  FILL_HOLD: true;          -- a message being packed holds back control flits
  WIDE: 0;
  NARROW: 1;

type
  Side: scalarset(2);
  Seq: 0..SEQ_MOD-1;
  Credit: 0..CREDIT_MOD-1;
  Width: 0..1;
  FlitCount: 0..MSGS+1;
  FlitIndex: 0..MSGS;
  Kind: enum { DATA, CTRL, NAK };
  LmState: enum { LM_NONE, LM_WANT, LM_SENT };

  -- idx is the flit's place in the sender's data stream and only the
  -- checks read it; the receiver works from the sequence number it implies
  Flit: record
    kind: Kind;
    idx: FlitIndex;
    lm: boolean;
    ack: Seq;
    credit: Credit;
    starved: boolean;
    width: Width;
    gap: boolean;
  end;

  Channel: record
    count: 0..CHAN_DEPTH;
    slot: array [0..CHAN_DEPTH-1] of Flit;
  end;

  Tx: record
    arrived: 0..MSGS;
    taken: 0..MSGS;
    lm_state: LmState;
    lm_idx: FlitIndex;
    acked: FlitCount;
    replay_ptr: FlitCount;
    gap_next: boolean;
    credit_seen: Credit;
    standby: boolean;
    filling: boolean;
  end;

  -- header_owed stands for ACK owed, credits owed and an answer owed to a
  -- starved flag, and answer_owed for the answer to a NAK, because any flit
  -- settles all of them
  Rx: record
    expected: FlitCount;
    nak_pending: boolean;
    sync_lost: boolean;
    width: Width;
    held: 0..CREDIT_CAP;
    freed: 0..MSGS;
    header_owed: boolean;
    answer_owed: boolean;
    nak_owed: boolean;
  end;

var
  tx: array [Side] of Tx;
  rx: array [Side] of Rx;
  chan: array [Side] of Channel;
  lossy: boolean;

-- Helpers

function other(e: Side): Side;
begin
  for f: Side do
    if f != e then
      return f;
    endif;
  endfor;
  error "no other side";
end;

function sent(e: Side): FlitCount;
begin
  if tx[e].lm_state = LM_SENT then
    return tx[e].taken + 1;
  endif;
  return tx[e].taken;
end;

function queued(e: Side): 0..MSGS;
begin
  return tx[e].arrived - tx[e].taken;
end;

function credits_free(e: Side): Credit;
begin
  if !CREDITS then
    return 1;
  endif;
  return (tx[e].credit_seen + CREDIT_MOD - (CREDIT_BASE + tx[e].taken) % CREDIT_MOD) % CREDIT_MOD;
end;

function starved(e: Side): boolean;
begin
  return queued(e) > 0 & credits_free(e) = 0;
end;

function is_lm(e: Side; k: FlitIndex): boolean;
begin
  return tx[e].lm_state = LM_SENT & tx[e].lm_idx = k;
end;

-- Width of data flit k follows from its place in sequence order
function width_of(e: Side; k: FlitCount): Width;
begin
  if tx[e].lm_state = LM_SENT & k > tx[e].lm_idx then
    return NARROW;
  endif;
  return WIDE;
end;

-- A control flit goes at the width of the flit the replay sends next, or
-- with CTRL_AT_NEW_WIDTH at the width of the next new flit
function ctrl_width(e: Side): Width;
begin
  if CTRL_AT_NEW_WIDTH then
    return width_of(e, sent(e));
  endif;
  return width_of(e, tx[e].replay_ptr);
end;

function seq_of(k: FlitCount): Seq;
begin
  return (SEQ_BASE + k) % SEQ_MOD;
end;

function ack_of(e: Side): Seq;
begin
  return (SEQ_BASE + rx[e].expected + SEQ_MOD - 1) % SEQ_MOD;
end;

function grant_of(e: Side): Credit;
begin
  if !CREDITS then
    return 0;
  endif;
  return (CREDIT_BASE + CREDIT_CAP + rx[e].freed) % CREDIT_MOD;
end;

function owes(e: Side): boolean;
begin
  return rx[e].header_owed | rx[e].answer_owed | rx[e].nak_owed;
end;

function has_work(e: Side): boolean;
begin
  return queued(e) > 0 | tx[e].lm_state = LM_WANT | owes(e);
end;

function data_ready(e: Side): boolean;
begin
  return tx[e].replay_ptr < sent(e) |
         (sent(e) - tx[e].acked < WINDOW &
          (tx[e].lm_state = LM_WANT |
           (queued(e) > 0 & !tx[e].filling & credits_free(e) > 0)));
end;

-- A message that fits is being packed and will leave as a data flit, so an
-- owed header waits for it until the hold runs out
function on_its_way(e: Side): boolean;
begin
  return tx[e].filling & queued(e) > 0 & credits_free(e) > 0 & sent(e) - tx[e].acked < WINDOW;
end;

-- What a control flit without a NAK goes for: a header owed, the answer to a
-- NAK, or the poll of a starved sender with an empty replay buffer
function ctrl_wanted(e: Side): boolean;
begin
  return !data_ready(e) &
         (rx[e].answer_owed | rx[e].header_owed | (starved(e) & sent(e) = tx[e].acked));
end;

-- Channel

procedure push(e: Side; f: Flit);
begin
  assert chan[e].count < CHAN_DEPTH "channel overflow";
  chan[e].slot[chan[e].count] := f;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e: Side);
begin
  for i := 0 to CHAN_DEPTH - 1 do
    if i + 1 < chan[e].count then
      chan[e].slot[i] := chan[e].slot[i + 1];
    endif;
  endfor;
  chan[e].count := chan[e].count - 1;
  undefine chan[e].slot[chan[e].count];
end;

-- Header fields, and the owed flags they settle
procedure fill_header(e: Side; var f: Flit);
begin
  f.ack := ack_of(e);
  f.credit := grant_of(e);
  f.starved := starved(e);
  rx[e].header_owed := false;
  rx[e].answer_owed := false;
end;

-- Transmitter side of a received header

procedure take_ack(e: Side; a: Seq);
var
  last: Seq;
  gain: 0..SEQ_MOD-1;
begin
  last := (SEQ_BASE + tx[e].acked + SEQ_MOD - 1) % SEQ_MOD;
  gain := (a + SEQ_MOD - last) % SEQ_MOD;
  assert gain <= sent(e) - tx[e].acked "ACK beyond the last flit sent";
  if gain > 0 then
    tx[e].acked := tx[e].acked + gain;
    if tx[e].replay_ptr < tx[e].acked then
      tx[e].replay_ptr := tx[e].acked;
    endif;
  endif;
end;

procedure rewind(e: Side);
begin
  if sent(e) > tx[e].acked then
    tx[e].replay_ptr := tx[e].acked;
    tx[e].gap_next := true;
  endif;
end;

-- Receiver

-- Without the hold the answer to a NAK is an owed header like any other, and
-- keeping it apart would only add states
procedure answer_nak(e: Side);
begin
  if FILL_HOLD then
    rx[e].answer_owed := true;
  else
    rx[e].header_owed := true;
  endif;
end;

-- An idle run restores framing and lets the next error send a new NAK
procedure resync(e: Side);
begin
  rx[e].sync_lost := false;
  if NAK_PER_IDLE_RUN then
    rx[e].nak_pending := false;
  endif;
end;

procedure crc_error(e: Side);
begin
  rx[e].sync_lost := true;
  if !rx[e].nak_pending then
    rx[e].nak_owed := true;
    rx[e].nak_pending := true;
  endif;
end;

-- ACK and NAK of a good control flit that arrives while framing is lost
procedure receive_discarded(e: Side; f: Flit);
begin
  take_ack(e, f.ack);
  if f.kind = NAK then
    rewind(e);
    answer_nak(e);
  endif;
end;

procedure receive_good(e: Side; f: Flit);
var
  distance: 0..SEQ_MOD-1;
begin
  take_ack(e, f.ack);
  if CREDITS then
    tx[e].credit_seen := f.credit;
  endif;
  if f.starved then
    rx[e].header_owed := true;
  endif;
  if f.kind = NAK then
    rewind(e);
    answer_nak(e);
  endif;

  if f.kind = DATA then
    distance := (seq_of(f.idx) + SEQ_MOD - seq_of(rx[e].expected)) % SEQ_MOD;
    if distance = 0 then
      assert f.idx = rx[e].expected "flit accepted out of order or twice";
      rx[e].expected := rx[e].expected + 1;
      rx[e].nak_pending := false;
      rx[e].header_owed := true;
      if f.lm then
        rx[e].width := NARROW;
      elsif CREDITS then
        assert rx[e].held < CREDIT_CAP "message beyond the credit grant";
        rx[e].held := rx[e].held + 1;
      else
        rx[e].freed := rx[e].freed + 1;
      endif;
    elsif distance >= SEQ_MOD - WINDOW then
      assert f.idx < rx[e].expected "new flit taken for a duplicate";
      rx[e].header_owed := true;
    else
      assert f.idx > rx[e].expected "old flit taken for a gap";
      if !rx[e].nak_pending then
        rx[e].nak_owed := true;
        rx[e].nak_pending := true;
      endif;
    endif;
  endif;
end;

-- Start

startstate "reset"
begin
  for e: Side do
    undefine tx[e];
    tx[e].arrived := MSGS_AT_RESET;
    tx[e].taken := 0;
    tx[e].lm_state := LM_NONE;
    tx[e].acked := 0;
    tx[e].replay_ptr := 0;
    tx[e].gap_next := false;
    tx[e].credit_seen := (CREDIT_BASE + CREDIT_CAP) % CREDIT_MOD;
    if !CREDITS then
      tx[e].credit_seen := 0;
    endif;
    tx[e].standby := false;
    tx[e].filling := false;

    undefine rx[e];
    rx[e].expected := 0;
    rx[e].nak_pending := false;
    rx[e].sync_lost := false;
    rx[e].width := WIDE;
    rx[e].held := 0;
    rx[e].freed := 0;
    rx[e].header_owed := false;
    rx[e].answer_owed := false;
    rx[e].nak_owed := false;

    undefine chan[e];
    chan[e].count := 0;
  endfor;
  lossy := false;
end;

ruleset e: Side do

  -- Traffic sources and sinks

  -- One message waits at a time, which is enough to reach every wake cause
  rule "message arrives"
    tx[e].arrived < MSGS & queued(e) = 0
  ==>
  begin
    tx[e].arrived := tx[e].arrived + 1;
    tx[e].filling := FILL_HOLD;
  end;

  rule "message packed"
    tx[e].filling
  ==>
  begin
    tx[e].filling := false;
  end;

  rule "width change requested"
    WIDTH_CHANGE & tx[e].lm_state = LM_NONE
  ==>
  begin
    tx[e].lm_state := LM_WANT;
  end;

  rule "consumer frees a message"
    rx[e].held > 0
  ==>
  begin
    rx[e].held := rx[e].held - 1;
    rx[e].freed := rx[e].freed + 1;
    rx[e].header_owed := true;
  end;

  -- Transmitter, a NAK goes first and a header-only flit only when no
  -- data flit is ready. An owed header or starved answer also waits while a
  -- message is being packed, and the answer to a NAK does not.

  rule "send data flit"
    !tx[e].standby & chan[e].count < CHAN_DEPTH & !rx[e].nak_owed &
    data_ready(e)
  ==>
  var
    f: Flit;
    k: FlitCount;
  begin
    k := tx[e].replay_ptr;
    if k = sent(e) then
      -- LM messages go ahead of every class
      if tx[e].lm_state = LM_WANT then
        tx[e].lm_state := LM_SENT;
        tx[e].lm_idx := k;
      else
        tx[e].taken := tx[e].taken + 1;
      endif;
    endif;
    undefine f;
    f.kind := DATA;
    f.idx := k;
    f.lm := is_lm(e, k);
    f.width := width_of(e, k);
    f.gap := tx[e].gap_next;
    tx[e].gap_next := false;
    fill_header(e, f);
    push(e, f);
    tx[e].replay_ptr := k + 1;
    if f.lm then
      -- idle run after the LM flit
      tx[e].gap_next := true;
    endif;
  end;

  rule "send control flit"
    !tx[e].standby & chan[e].count < CHAN_DEPTH &
    (rx[e].nak_owed | rx[e].answer_owed & !data_ready(e) |
     (ctrl_wanted(e) & !on_its_way(e)))
  ==>
  var
    f: Flit;
  begin
    undefine f;
    if rx[e].nak_owed then
      f.kind := NAK;
      rx[e].nak_owed := false;
    else
      f.kind := CTRL;
    endif;
    f.width := ctrl_width(e);
    f.gap := false;
    fill_header(e, f);
    push(e, f);
  end;

  -- The hold has a bound in cycles, which this model has not, so it may run
  -- out at any time before the message is packed
  rule "send control flit after the hold"
    !tx[e].standby & chan[e].count < CHAN_DEPTH & !rx[e].nak_owed &
    ctrl_wanted(e) & on_its_way(e)
  ==>
  var
    f: Flit;
  begin
    undefine f;
    f.kind := CTRL;
    f.width := ctrl_width(e);
    f.gap := false;
    fill_header(e, f);
    push(e, f);
  end;

  -- The timer is longer than the round trip, so it runs out only once the
  -- flits it covers have left the channel
  rule "replay timeout"
    !tx[e].standby & sent(e) > tx[e].acked & chan[e].count = 0 &
    (!TIMER_AFTER_LOSS | lossy)
  ==>
  begin
    rewind(e);
  end;

  rule "enter standby"
    !tx[e].standby & sent(e) = tx[e].acked & !has_work(e)
  ==>
  begin
    tx[e].standby := true;
  end;

  rule "wake from standby"
    tx[e].standby & has_work(e)
  ==>
  begin
    tx[e].standby := false;
  end;

  -- Channel from side e to the other side

  rule "flit received"
    chan[e].count > 0
  ==>
  var
    f: Flit;
    r: Side;
  begin
    f := chan[e].slot[0];
    r := other(e);
    pop(e);
    if f.gap then
      resync(r);
    endif;
    if !rx[r].sync_lost then
      if f.width != rx[r].width then
        crc_error(r);
      else
        receive_good(r, f);
      endif;
    elsif DISCARD_HEADERS & f.kind != DATA & f.width = rx[r].width then
      receive_discarded(r, f);
    endif;
  end;

  rule "flit received with CRC error"
    chan[e].count > 0
  ==>
  var
    f: Flit;
    r: Side;
  begin
    f := chan[e].slot[0];
    r := other(e);
    pop(e);
    if f.gap then
      resync(r);
    endif;
    if !rx[r].sync_lost then
      crc_error(r);
    endif;
    if TIMER_AFTER_LOSS & f.kind != DATA then
      lossy := true;
    endif;
  end;

  rule "flit lost"
    chan[e].count > 0
  ==>
  begin
    pop(e);
    if TIMER_AFTER_LOSS then
      lossy := true;
    endif;
  end;

  -- An empty channel can mean idle beats on the wire
  rule "idle run received"
    chan[e].count = 0 &
    (rx[other(e)].sync_lost | (NAK_PER_IDLE_RUN & rx[other(e)].nak_pending))
  ==>
  begin
    resync(other(e));
  end;

endruleset;

rule "quiescent"
  forall e: Side do
    tx[e].taken = MSGS & tx[e].lm_state != LM_WANT & tx[e].acked = sent(e)
  endforall
==>
begin
end;

-- Properties

invariant "freed only under a cumulative ACK"
  forall e: Side do
    tx[e].acked <= rx[other(e)].expected
  endforall;

invariant "receiver never ahead of the sender"
  forall e: Side do
    rx[other(e)].expected <= sent(e)
  endforall;

invariant "window respected"
  forall e: Side do
    sent(e) - tx[e].acked <= WINDOW
  endforall;

invariant "no standby with flits in the replay buffer"
  forall e: Side do
    tx[e].standby -> sent(e) = tx[e].acked
  endforall;

invariant "sender within its credit grant"
  forall e: Side do
    CREDITS -> tx[e].taken <= CREDIT_CAP + rx[other(e)].freed
  endforall;

liveness "every message delivered and acknowledged"
  forall e: Side do
    tx[e].taken = MSGS & tx[e].lm_state != LM_WANT & tx[e].acked = sent(e)
  endforall;
