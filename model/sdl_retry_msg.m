const
  SEQ_MOD: 8;        -- sequence numbers modulo 8
  WINDOW: 3;         -- unacknowledged D frames at the transmitter
  DUP_RANGE: 4;      -- numbers before the expected one that are dropped as duplicates
  FRAMES: 10;        -- frames offered by the source, enough to wrap the numbers once
  AB_SLOTS: 3;       -- words in flight from A to B
  BA_SLOTS: 2;       -- words in flight from B to A
  FAULTS: 3;         -- lost or corrupted words, mask changes and outages in one run
  QUIET_BOUND: 40;   -- steps without a delivery or release once the channel stops failing

type
  seq_t: 0..SEQ_MOD-1;
  pol_t: 0..1;
  count_t: 0..FRAMES;
  tag_t: 0..FRAMES-1;
  quiet_t: 0..QUIET_BOUND;
  fault_count_t: 0..FAULTS;

  -- words on the A to B stream; a data frame is its start word and its END word
  ab_kind_t: enum { AB_START, AB_END, AB_SIF, AB_ABORT, AB_FULL, AB_ERR };
  ab_word_t: record
    kind: ab_kind_t;
    pol: pol_t;      -- AB_START and AB_SIF
    seq: seq_t;      -- AB_START sequence number, AB_SIF last sent number
    tag: tag_t;      -- AB_START and AB_END, the source index of the frame; on AB_END it
                     -- stands for the CRC, which fails when start and END do not match
  end;

  ba_kind_t: enum { BA_ACK, BA_NACK };
  ba_word_t: record
    kind: ba_kind_t;
    pol: pol_t;      -- BA_NACK only
    seq: seq_t;      -- last accepted number
  end;

var
  -- CHANNEL
  ab: array [0..AB_SLOTS-1] of ab_word_t;
  ab_count: 0..AB_SLOTS;
  ba: array [0..BA_SLOTS-1] of ba_word_t;
  ba_count: 0..BA_SLOTS;

  -- TRANSMITTER AT A
  tx_pol: pol_t;
  tx_acked: count_t;      -- frames released by ACK or NACK
  tx_next: count_t;       -- next first transmission
  tx_resend: count_t;     -- next frame to resend, equal to tx_next when no resend is due
  tx_open: boolean;       -- start word sent, END not yet
  tx_open_tag: tag_t;
  tx_open_first: boolean;
  tx_full_sent: boolean;  -- alternates FULL and SIF while waiting for ACKs

  -- RECEIVER AT B
  rx_pol: pol_t;
  rx_waiting: boolean;    -- retry episode under way, waiting for the new polarity
  rx_delivered: count_t;  -- frames accepted in order
  rx_open: boolean;
  rx_open_pol: pol_t;
  rx_open_seq: seq_t;
  rx_open_tag: tag_t;
  rx_ack_due: boolean;
  rx_nack_due: boolean;

  -- CHECKER STATE
  fault_since_episode: boolean;
  faults_left: fault_count_t;
  quiet: boolean;         -- no more faults from here on
  quiet_steps: quiet_t;   -- steps since the last delivery or release while quiet
  quiet_acked: count_t;

-- HELPERS
function seq_of(n: count_t): seq_t;
begin
  return n % SEQ_MOD;
end;

function last_seq(n: count_t): seq_t;
begin
  return (n + SEQ_MOD - 1) % SEQ_MOD;
end;

function ab_has_room(): boolean;
begin
  return ab_count < AB_SLOTS;
end;

procedure ab_push(kind: ab_kind_t; pol: pol_t; seq: seq_t; tag: tag_t; use_pol: boolean;
                  use_seq: boolean; use_tag: boolean);
begin
  assert ab_count < AB_SLOTS "A to B stream overrun";
  undefine ab[ab_count];
  ab[ab_count].kind := kind;
  if use_pol then ab[ab_count].pol := pol; end;
  if use_seq then ab[ab_count].seq := seq; end;
  if use_tag then ab[ab_count].tag := tag; end;
  ab_count := ab_count + 1;
end;

procedure ab_remove(i: 0..AB_SLOTS-1);
begin
  for j := i to AB_SLOTS - 2 do
    if j + 1 < ab_count then
      ab[j] := ab[j + 1];
    end;
  end;
  ab_count := ab_count - 1;
  undefine ab[ab_count];
end;

procedure ba_push(kind: ba_kind_t; pol: pol_t; seq: seq_t; use_pol: boolean);
begin
  assert ba_count < BA_SLOTS "B to A stream overrun";
  undefine ba[ba_count];
  ba[ba_count].kind := kind;
  ba[ba_count].seq := seq;
  if use_pol then ba[ba_count].pol := pol; end;
  ba_count := ba_count + 1;
end;

procedure ba_remove(i: 0..BA_SLOTS-1);
begin
  for j := i to BA_SLOTS - 2 do
    if j + 1 < ba_count then
      ba[j] := ba[j + 1];
    end;
  end;
  ba_count := ba_count - 1;
  undefine ba[ba_count];
end;

-- Every rule calls this once. While quiet, it counts steps since the last delivery or
-- release.
procedure step(delivered: boolean);
begin
  if quiet then
    if delivered | tx_acked != quiet_acked then
      quiet_acked := tx_acked;
      quiet_steps := 0;
    elsif quiet_steps < QUIET_BOUND then
      quiet_steps := quiet_steps + 1;
    end;
  end;
end;

-- Once quiet, replies are not held back: A takes a waiting ACK or NACK, and B sends a due
-- one, ahead of any other step. Without this the progress bound would fail on schedules
-- that never let a reply through, which the hardware cannot take.
function reply_due(): boolean;
begin
  return quiet & ((ba_count > 0 & (ba[0].kind = BA_ACK | !tx_open | ab_has_room()))
                  | ((rx_ack_due | rx_nack_due) & ba_count < BA_SLOTS));
end;

procedure spend_fault();
begin
  faults_left := faults_left - 1;
  if faults_left = 0 then
    quiet := true;
    quiet_steps := 0;
    quiet_acked := tx_acked;
  end;
end;

procedure fault();
begin
  fault_since_episode := true;
  spend_fault();
end;

-- TRANSMITTER ACTIONS
-- A frame in progress is cut. A first transmission is rolled back and keeps its number.
procedure tx_abort_open();
begin
  if tx_open then
    if tx_open_first then
      assert tx_next = tx_open_tag + 1 "rolled back frame is not the newest";
      tx_next := tx_open_tag;
    end;
    tx_open := false;
    undefine tx_open_tag;
    undefine tx_open_first;
  end;
end;

-- Release the frames up to and including number n. A number outside the sent range is
-- a word that no state of the transmitter expects.
procedure tx_release(n: seq_t);
var k: 0..SEQ_MOD-1;
begin
  k := (n + SEQ_MOD + 1 - seq_of(tx_acked)) % SEQ_MOD;
  if k > tx_next - tx_acked then
    error "acknowledgment names a frame that was never sent";
  end;
  tx_acked := tx_acked + k;
  if tx_resend < tx_acked then
    tx_resend := tx_acked;
  end;
end;

-- RECEIVER ACTIONS
procedure rx_error();
begin
  if !rx_waiting then
    if !fault_since_episode then
      error "retry episode started without a new fault";
    end;
    fault_since_episode := false;
    rx_pol := 1 - rx_pol;
    rx_waiting := true;
    rx_nack_due := true;
  end;
end;

procedure rx_close();
begin
  rx_open := false;
  undefine rx_open_pol;
  undefine rx_open_seq;
  undefine rx_open_tag;
end;

-- Returns true when the frame was delivered.
function rx_frame(pol: pol_t; seq: seq_t; tag: tag_t): boolean;
var back: 0..SEQ_MOD-1;
begin
  if rx_waiting then
    if pol = rx_pol then
      rx_waiting := false;
    else
      rx_nack_due := true;
      return false;
    end;
  end;

  if pol != rx_pol then
    rx_error();
    return false;
  end;

  back := (seq_of(rx_delivered) + SEQ_MOD - seq) % SEQ_MOD;
  if back = 0 then
    if tag != rx_delivered then
      error "frame accepted out of order or twice";
    end;
    rx_delivered := rx_delivered + 1;
    rx_ack_due := true;
    return true;
  elsif back <= DUP_RANGE then
    if tag >= rx_delivered then
      error "frame not yet delivered was dropped as a duplicate";
    end;
    return false;
  else
    rx_error();
    return false;
  end;
end;

procedure rx_idle_frame(pol: pol_t; last: seq_t);
begin
  if rx_waiting then
    if pol = rx_pol then
      rx_waiting := false;
    else
      rx_nack_due := true;
      return;
    end;
  end;

  if pol != rx_pol | last != last_seq(rx_delivered) then
    rx_error();
  end;
end;

startstate "link up, nothing sent"
begin
  undefine ab;
  ab_count := 0;
  undefine ba;
  ba_count := 0;

  tx_pol := 0;
  tx_acked := 0;
  tx_next := 0;
  tx_resend := 0;
  tx_open := false;
  undefine tx_open_tag;
  undefine tx_open_first;
  tx_full_sent := false;

  rx_pol := 0;
  rx_waiting := false;
  rx_delivered := 0;
  rx_open := false;
  undefine rx_open_pol;
  undefine rx_open_seq;
  undefine rx_open_tag;
  rx_ack_due := false;
  rx_nack_due := false;

  fault_since_episode := false;
  faults_left := FAULTS;
  quiet := false;
  quiet_steps := 0;
  undefine quiet_acked;
end;

-- TRANSMITTER RULES
rule "A starts a new frame"
  !tx_open & tx_resend = tx_next & tx_next < FRAMES & tx_next - tx_acked < WINDOW & ab_has_room()
  & !reply_due()
==>
begin
  ab_push(AB_START, tx_pol, seq_of(tx_next), tx_next, true, true, true);
  tx_open := true;
  tx_open_tag := tx_next;
  tx_open_first := true;
  tx_next := tx_next + 1;
  step(false);
end;

rule "A starts a resend"
  !tx_open & tx_resend < tx_next & ab_has_room() & !reply_due()
==>
begin
  ab_push(AB_START, tx_pol, seq_of(tx_resend), tx_resend, true, true, true);
  tx_open := true;
  tx_open_tag := tx_resend;
  tx_open_first := false;
  tx_resend := tx_resend + 1;
  step(false);
end;

rule "A ends its frame"
  tx_open & ab_has_room() & !reply_due()
==>
begin
  ab_push(AB_END, 0, 0, tx_open_tag, false, false, true);
  tx_open := false;
  undefine tx_open_tag;
  undefine tx_open_first;
  step(false);
end;

-- Idle frames and FULL are sent only into an empty stream. They carry no new
-- information while one of the same kind is still in flight. FULL alternates with SIF
-- whenever frames wait for acknowledgment, not only when the window is full, because a
-- lost last ACK would otherwise hold them forever.
rule "A is idle"
  !tx_open & tx_resend = tx_next & (tx_next = FRAMES | tx_next - tx_acked = WINDOW) & ab_count = 0
  & !reply_due()
==>
begin
  if tx_acked < tx_next & !tx_full_sent then
    ab_push(AB_FULL, 0, 0, 0, false, false, false);
    tx_full_sent := true;
  else
    ab_push(AB_SIF, tx_pol, last_seq(tx_next), 0, true, true, false);
    tx_full_sent := false;
  end;
  step(false);
end;

rule "A receives a word"
  ba_count > 0 & (ba[0].kind = BA_ACK | !tx_open | ab_has_room())
==>
var w: ba_word_t;
begin
  w := ba[0];
  ba_remove(0);
  if w.kind = BA_ACK then
    tx_release(w.seq);
  elsif w.pol != tx_pol then
    tx_release(w.seq);
    tx_pol := w.pol;
    if tx_open then
      ab_push(AB_ABORT, 0, 0, 0, false, false, false);
    end;
    tx_abort_open();
    tx_resend := tx_acked;
  end;
  step(false);
end;

-- RECEIVER RULES
rule "B receives a word"
  ab_count > 0 & !reply_due()
==>
var w: ab_word_t;
var delivered: boolean;
begin
  w := ab[0];
  ab_remove(0);
  delivered := false;
  switch w.kind
  case AB_START:
    if rx_open then
      rx_error();
    end;
    rx_open := true;
    rx_open_pol := w.pol;
    rx_open_seq := w.seq;
    rx_open_tag := w.tag;
  case AB_END:
    if rx_open & w.tag != rx_open_tag then
      rx_error();
      rx_close();
    elsif rx_open then
      delivered := rx_frame(rx_open_pol, rx_open_seq, rx_open_tag);
      rx_close();
    else
      rx_error();
    end;
  case AB_SIF:
    if rx_open then
      rx_error();
      rx_close();
    end;
    rx_idle_frame(w.pol, w.seq);
  case AB_ABORT:
    if rx_open then
      rx_close();
    end;
  case AB_FULL:
    rx_ack_due := true;
  case AB_ERR:
    rx_error();
    if rx_open then
      rx_close();
    end;
  endswitch;
  step(delivered);
end;

rule "B sends ACK"
  rx_ack_due & ba_count < BA_SLOTS
==>
begin
  ba_push(BA_ACK, 0, last_seq(rx_delivered), false);
  rx_ack_due := false;
  step(false);
end;

rule "B sends NACK"
  rx_nack_due & ba_count < BA_SLOTS
==>
begin
  ba_push(BA_NACK, rx_pol, last_seq(rx_delivered), true);
  rx_nack_due := false;
  step(false);
end;

-- CHANNEL FAULTS
ruleset i: 0..AB_SLOTS-1 do
  rule "A to B word lost"
    !quiet & i < ab_count
  ==>
  begin
    ab_remove(i);
    fault();
  end;

  rule "A to B word corrupted"
    !quiet & i < ab_count & ab[i].kind != AB_ERR
  ==>
  begin
    undefine ab[i];
    ab[i].kind := AB_ERR;
    fault();
  end;
end;

ruleset i: 0..BA_SLOTS-1 do
  rule "B to A word lost or corrupted"
    !quiet & i < ba_count
  ==>
  begin
    ba_remove(i);
    fault();
  end;
end;

-- LINK EVENTS
-- The transmit mask changes without an outage. The frame in progress is aborted with
-- an abort marker and the transmitter rewinds, keeping its polarity.
rule "A changes its transmit mask"
  !quiet & (!tx_open | ab_has_room())
==>
begin
  if tx_open then
    ab_push(AB_ABORT, 0, 0, 0, false, false, false);
  end;
  tx_abort_open();
  tx_resend := tx_acked;
  spend_fault();
end;

-- The link goes down and comes up again without a peer reset. Every word in flight is
-- lost, the transmitter rewinds on the new mask, and the receiver counts the outage as
-- one error and sends NACK.
rule "link outage and reconnect"
  !quiet
==>
begin
  undefine ab;
  ab_count := 0;
  undefine ba;
  ba_count := 0;
  fault();

  tx_abort_open();
  tx_resend := tx_acked;

  if rx_open then
    rx_close();
  end;
  rx_error();
  rx_nack_due := true;
end;

rule "channel stops failing"
  !quiet
==>
begin
  faults_left := 0;
  quiet := true;
  quiet_steps := 0;
  quiet_acked := tx_acked;
end;

-- PROPERTIES
invariant "window never exceeded"
  tx_next - tx_acked <= WINDOW;

invariant "transmitter never releases an undelivered frame"
  tx_acked <= rx_delivered;

invariant "resend pointer inside the retry buffer"
  tx_acked <= tx_resend & tx_resend <= tx_next;

invariant "words in flight stay inside the duplicate range"
  forall i: 0..AB_SLOTS-1 do
    i < ab_count & ab[i].kind = AB_START
    -> ab[i].tag + DUP_RANGE >= rx_delivered & ab[i].tag < rx_delivered + WINDOW
  end;

-- Every state can stop the faults, so this also shows that every frame can always
-- still be delivered and released.
invariant "bounded progress once the channel stops failing"
  !quiet | tx_acked = FRAMES | quiet_steps < QUIET_BOUND;
