-- cd_rtx transmit pipeline, one rule firing per lclk cycle

const
  SEQ_MOD: 8;           -- sequence modulus
  WINDOW: 4;            -- replay buffer flits, addressed by seq % WINDOW
  ID_MOD: 16;           -- flit identity, twice SEQ_MOD to catch aliasing
  BEATS: 2;             -- beats per flit
  GAP: 2;               -- idle beats in front of a replay
  STALLS: true;         -- cd_lan may hold lan_rtx_ready low
  HOLES: true;          -- cd_pck may drop valid inside a flit
  DRAIN_BOUND: 40;      -- cycles a calm link may take to drain

type
  Seq: 0..SEQ_MOD-1;
  Id: 0..ID_MOD-1;
  Beat: 0..BEATS-1;
  Source: enum { SRC_NEW, SRC_REPLAY, SRC_CTRL };
  Kind: enum { DATA, CTRL, NAK };
  Header: enum { HDR_NONE, HDR_ACK, HDR_NAK, HDR_TIMEOUT };
  Local: enum { LOCAL_NONE, LOCAL_NAK, LOCAL_CTRL };

  -- What a beat carries, as far as the checks care
  Payload: record
    id: Id;
    beat: Beat;
  end;

  Stage: record
    valid: boolean;
    beat: Beat;
    kind: Kind;
    seq: Seq;
    data: Payload;
  end;

var
  -- Sequence state
  next_seq: Seq;
  acked: Seq;

  -- Sequencer
  in_flit: boolean;
  beat: Beat;
  src: Source;
  kind: Kind;
  seq: Seq;
  squash: boolean;
  replay_active: boolean;
  replay_ptr: Seq;
  replay_gap: boolean;
  gap_count: 0..GAP;
  nak_owed: boolean;

  -- Replay buffer, read before write
  ram: array [0..WINDOW-1] of array [Beat] of Payload;

  -- Pipeline
  s1: Stage;
  s2: Stage;
  s3: Stage;

  -- cd_pck, offering flits in order
  pck_id: Id;
  pck_beat: Beat;

  -- Checker: identities of the open flits and the far receiver
  next_id: Id;
  acked_id: Id;
  far_id: Id;
  far_in_flit: boolean;
  far_kind: Kind;
  far_seq: Seq;
  far_flit_id: Id;
  far_beat: Beat;
  far_bad: boolean;
  far_idle: 0..GAP;
  wire_next: Id;
  wire_new: Id;
  issue_next: Seq;
  calm: boolean;
  calm_cycles: 0..DRAIN_BOUND;

-- Helpers

function seq_add(a: Seq; b: 0..SEQ_MOD): Seq;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_dist(a: Seq; b: Seq): Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function id_add(a: Id; b: 0..ID_MOD): Id;
begin
  return (a + b) % ID_MOD;
end;

function id_dist(a: Id; b: Id): Id;
begin
  return (a + ID_MOD - b) % ID_MOD;
end;

function outstanding(): Seq;
begin
  return seq_dist(next_seq, seq_add(acked, 1));
end;

function far_ahead(): Id;
begin
  return id_dist(far_id, acked_id);
end;

function replay_going(): boolean;
var
  first_open: Seq;
  replay_seq: Seq;
begin
  first_open := seq_add(acked, 1);
  if seq_dist(replay_ptr, first_open) > outstanding() then
    replay_seq := first_open;
  else
    replay_seq := replay_ptr;
  endif;
  return replay_active & replay_seq != next_seq;
end;

-- Header input: none, a timeout, an ACK with gain 1 to WINDOW, or a NAK
-- with gain 0 to WINDOW
function header_of(choice: 0..2*WINDOW+2): Header;
begin
  if choice = 0 then
    return HDR_NONE;
  elsif choice = 1 then
    return HDR_TIMEOUT;
  elsif choice <= WINDOW + 1 then
    return HDR_ACK;
  endif;
  return HDR_NAK;
end;

function gain_of(choice: 0..2*WINDOW+2): 0..WINDOW;
begin
  if choice <= 1 then
    return 0;
  elsif choice <= WINDOW + 1 then
    return choice - 1;
  endif;
  return choice - WINDOW - 2;
end;

function pipeline_empty(): boolean;
begin
  return !in_flit & !s1.valid & !s2.valid & !s3.valid;
end;

-- In a calm link cd_lan is always ready, cd_pck only finishes its flit, no bit
-- errors occur, every flit the far receiver has accepted is acknowledged at
-- once and the replay timer runs out only when no flit or replay is under way
function calm_header(): Header;
begin
  if far_ahead() > 0 then
    return HDR_ACK;
  elsif outstanding() != 0 & pipeline_empty() & !replay_going() & !far_in_flit then
    return HDR_TIMEOUT;
  endif;
  return HDR_NONE;
end;

-- Inputs that cannot change the next state are held at one value, to
-- avoid firing the same cycle several times. These conditions must not
-- copy the design's own, or they would hide its faults.
function pck_matters(): boolean;
begin
  return !in_flit | src = SRC_NEW;
end;

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

-- Far receiver, one wire beat
procedure far_receive(s: Stage; error_beat: boolean);
begin
  if !s.valid then
    if far_in_flit then
      far_bad := true;
      far_in_flit := false;
    endif;
    if far_idle < GAP then
      far_idle := far_idle + 1;
    endif;
    return;
  endif;

  if s.beat = 0 then
    far_in_flit := true;
    far_kind := s.kind;
    far_seq := s.seq;
    far_bad := error_beat;
    far_beat := 0;
    if s.kind = DATA then
      far_flit_id := s.data.id;
      assert s.data.beat = 0 "payload beat out of place";
      -- Any data flit that neither follows the last one nor is new starts a
      -- replay, a skip over acknowledged flits included
      if s.data.id != wire_next & s.data.id != wire_new then
        assert far_idle >= GAP "replay without its idle run";
      endif;
      if s.data.id = wire_new then
        wire_new := id_add(wire_new, 1);
      endif;
      wire_next := id_add(s.data.id, 1);
    else
      undefine far_flit_id;
    endif;
  else
    assert far_in_flit "beat with no flit start";
    assert s.beat = far_beat + 1 "flit beats out of order";
    assert s.kind = far_kind & s.seq = far_seq "flit header changed mid-flit";
    if s.kind = DATA then
      assert s.data.id = far_flit_id "flit built from two replay entries";
      assert s.data.beat = s.beat "payload beat out of place";
    endif;
    far_beat := s.beat;
    if error_beat then
      far_bad := true;
    endif;
  endif;
  far_idle := 0;

  if far_in_flit & far_beat = BEATS - 1 then
    far_in_flit := false;
    if !far_bad & far_kind = DATA & far_seq = far_id % SEQ_MOD then
      assert far_flit_id = far_id "sequence number carries the wrong flit";
      far_id := id_add(far_id, 1);
    endif;
    undefine far_kind;
    undefine far_seq;
    undefine far_flit_id;
    undefine far_beat;
    far_bad := false;
  endif;
end;

-- Start

startstate "reset"
begin
  next_seq := 0;
  acked := SEQ_MOD - 1;
  in_flit := false;
  beat := 0;
  src := SRC_NEW;
  kind := CTRL;
  seq := 0;
  squash := false;
  replay_active := false;
  replay_ptr := 0;
  replay_gap := false;
  gap_count := 0;
  nak_owed := false;
  undefine ram;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  pck_id := 0;
  pck_beat := 0;
  next_id := 0;
  acked_id := 0;
  far_id := 0;
  far_in_flit := false;
  undefine far_kind;
  undefine far_seq;
  undefine far_flit_id;
  undefine far_beat;
  far_bad := false;
  far_idle := GAP;
  wire_next := 0;
  wire_new := 0;
  issue_next := 0;
  calm := false;
  calm_cycles := 0;
end;

-- One cycle. The inputs are cd_lan ready, cd_pck valid, the header the
-- local receiver decoded (ACK gain, NAK or a replay timeout), a NAK or
-- control flit owed by the local receiver, and a bit error on the wire.
ruleset ready: boolean; pck_valid: boolean; choice: 0..2*WINDOW+2;
        local: Local; wire_error: boolean do
  alias
    header: header_of(choice);
    gain: gain_of(choice)
  do
  rule "cycle"
    (ready | STALLS) &
    (wire_error -> ready & s3.valid & s3.kind = DATA & s3.beat = BEATS - 1) &
    (local = LOCAL_CTRL -> ready & !in_flit) &
    (calm -> ready & !wire_error & local = LOCAL_NONE) &
    (pck_valid | HOLES | !in_flit | src != SRC_NEW) &
    gain <= far_ahead() &
    (header = HDR_TIMEOUT -> outstanding() != 0) &
    (pck_valid -> pck_matters()) &
    (calm -> pck_valid = (in_flit & src = SRC_NEW) & header = calm_header() &
             (header = HDR_ACK -> gain = far_ahead()))
  ==>
  var
    first_open: Seq;
    open_count: Seq;
    room: boolean;
    ack_progress: boolean;
    acked_next: Seq;
    replay_seq: Seq;
    replay_done: boolean;
    replay_go: boolean;
    replay_cut: boolean;
    can_start: boolean;
    start_nak: boolean;
    start_replay: boolean;
    new_open: boolean;
    start_new: boolean;
    start_ctrl: boolean;
    start: boolean;
    pck_ready: boolean;
    pck_take: boolean;
    pck_hole: boolean;
    issue_src: Source;
    issue_kind: Kind;
    issue_seq: Seq;
    issue_beat: Beat;
    issue: boolean;
    issue_live: boolean;
    trigger: boolean;
    nak_sent: boolean;
    write_slot: 0..WINDOW-1;
    old_row: Payload;
    issued: Stage;
  begin
    -- Window and ACK
    first_open := seq_add(acked, 1);
    open_count := outstanding();
    room := open_count < WINDOW;
    ack_progress := (header = HDR_ACK | header = HDR_NAK) & gain != 0 & gain <= open_count;
    if ack_progress then
      acked_next := seq_add(acked, gain);
    else
      acked_next := acked;
    endif;

    -- Replay pointer, never behind the oldest open flit
    if seq_dist(replay_ptr, first_open) > open_count then
      replay_seq := first_open;
    else
      replay_seq := replay_ptr;
    endif;
    replay_done := replay_seq = next_seq;
    replay_go := replay_active & !replay_done;
    replay_cut := replay_go & seq_dist(replay_ptr, first_open) > open_count;

    -- Flit choice at a flit boundary
    can_start := ready & !in_flit;
    start_nak := can_start & nak_owed;
    start_replay := can_start & !nak_owed & replay_go &
                    (!(replay_gap | replay_cut) | gap_count >= GAP);
    new_open := can_start & !nak_owed & !replay_go & room;
    start_new := new_open & pck_valid;
    start_ctrl := can_start & !nak_owed & !replay_go & !start_new & local = LOCAL_CTRL;
    start := start_nak | start_replay | start_new | start_ctrl;

    -- cd_pck handshake
    pck_ready := new_open | (ready & in_flit & src = SRC_NEW);
    pck_take := pck_ready & pck_valid;
    pck_hole := ready & in_flit & src = SRC_NEW & !pck_valid;

    -- Beat issued into stage 1
    if start_nak | start_ctrl then
      issue_src := SRC_CTRL;
    elsif start_replay then
      issue_src := SRC_REPLAY;
    elsif start_new then
      issue_src := SRC_NEW;
    else
      issue_src := src;
    endif;
    if start_nak then
      issue_kind := NAK;
    elsif start_ctrl then
      issue_kind := CTRL;
    elsif start_replay | start_new then
      issue_kind := DATA;
    else
      issue_kind := kind;
    endif;
    if start_replay then
      issue_seq := replay_seq;
    elsif start_new then
      issue_seq := next_seq;
    elsif start_ctrl | start_nak then
      issue_seq := 0;
    else
      issue_seq := seq;
    endif;
    if start then
      issue_beat := 0;
    else
      issue_beat := beat;
    endif;
    issue := start | (ready & in_flit & !pck_hole);
    issue_live := issue & !(in_flit & squash);

    -- A data flit follows the last one, or goes back to the oldest open
    -- flit, skipping only acknowledged ones
    if start_replay | start_new then
      assert issue_seq = issue_next | issue_seq = first_open "data flit out of order";
      issue_next := seq_add(issue_seq, 1);
    endif;
    if start_replay & (replay_gap | replay_cut) then
      assert replay_seq = first_open "replay does not start at the oldest open flit";
    endif;

    -- Stage 1 contents, the replay read sees the buffer before this write
    undefine issued;
    issued.valid := issue_live;
    issued.beat := issue_beat;
    issued.kind := issue_kind;
    issued.seq := issue_seq;
    if issue_src = SRC_NEW then
      issued.data.id := pck_id;
      issued.data.beat := pck_beat;
    elsif issue_src = SRC_REPLAY then
      assert !isundefined(ram[issue_seq % WINDOW][issue_beat].id) "replay of an empty row";
      issued.data := ram[issue_seq % WINDOW][issue_beat];
    endif;
    if !issue_live then
      clear_stage(issued);
    endif;

    -- Replay buffer write, and the identity checks of a new flit
    if start_new then
      assert pck_beat = 0 "new flit starts inside a cd_pck flit";
      assert pck_id = next_id "new flit out of order";
      assert id_dist(next_id, acked_id) = open_count "sequence numbers alias";
      next_id := id_add(next_id, 1);
    endif;
    if pck_take then
      if start_new then
        write_slot := next_seq % WINDOW;
      else
        write_slot := seq % WINDOW;
      endif;
      old_row := ram[write_slot][pck_beat];
      if !isundefined(old_row.id) & old_row.id != pck_id then
        assert id_dist(old_row.id, acked_id) >= id_dist(next_id, acked_id)
          "replay entry overwritten before its ACK";
      endif;
      ram[write_slot][pck_beat].id := pck_id;
      ram[write_slot][pck_beat].beat := pck_beat;
      if pck_beat = BEATS - 1 then
        pck_beat := 0;
        pck_id := id_add(pck_id, 1);
      else
        pck_beat := pck_beat + 1;
      endif;
    endif;

    -- Header sent from stage 1 clears an owed NAK
    nak_sent := ready & s1.valid & s1.beat = 0 & s1.kind = NAK;

    -- Wire beat to the far receiver
    if ready then
      far_receive(s3, wire_error);
    endif;

    -- Pipeline
    if ready then
      s3 := s2;
      s2 := s1;
      s1 := issued;
    endif;

    -- Sequence numbers and replay
    if ack_progress then
      acked_id := id_add(acked_id, gain);
    endif;
    acked := acked_next;
    if start_new then
      next_seq := seq_add(next_seq, 1);
    endif;
    trigger := header = HDR_NAK | header = HDR_TIMEOUT | pck_hole;
    if trigger then
      replay_active := true;
      replay_ptr := seq_add(acked_next, 1);
      replay_gap := true;
    elsif start_replay then
      replay_ptr := seq_add(replay_seq, 1);
      replay_gap := false;
    elsif replay_cut then
      replay_ptr := first_open;
      replay_gap := true;
    elsif replay_active & replay_done then
      replay_active := false;
      replay_gap := false;
    endif;

    -- Idle beats since the last flit beat
    if ready then
      if issue_live then
        gap_count := 0;
      elsif gap_count < GAP then
        gap_count := gap_count + 1;
      endif;
    endif;

    -- Owed NAK
    if local = LOCAL_NAK then
      nak_owed := true;
    elsif nak_sent then
      nak_owed := false;
    endif;

    -- Sequencer
    if start then
      in_flit := BEATS > 1;
      beat := 1 % BEATS;
      src := issue_src;
      kind := issue_kind;
      seq := issue_seq;
      squash := false;
    elsif issue then
      if beat = BEATS - 1 then
        -- the RTL keeps the last flit's fields, which nothing reads
        in_flit := false;
        beat := 0;
        src := SRC_NEW;
        kind := CTRL;
        seq := 0;
      else
        beat := beat + 1;
      endif;
    endif;
    if in_flit & pck_hole then
      squash := true;
    endif;

    if calm & calm_cycles < DRAIN_BOUND then
      calm_cycles := calm_cycles + 1;
    endif;
  end;
  endalias;
endruleset;

rule "link turns calm"
  !calm
==>
begin
  calm := true;
end;

-- Properties

invariant "open flits within the window"
  outstanding() <= WINDOW;

invariant "checker identities agree with the sequence numbers"
  id_dist(next_id, acked_id) = outstanding() &
  next_id % SEQ_MOD = next_seq &
  acked_id % SEQ_MOD = seq_add(acked, 1);

invariant "ACK never ahead of the far receiver"
  id_dist(far_id, acked_id) <= id_dist(next_id, acked_id);

invariant "a calm link drains within the bound"
  calm_cycles = DRAIN_BOUND -> outstanding() = 0 & pipeline_empty();
