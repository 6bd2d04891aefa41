const
  SRC_WORDS: 6;     -- payload words offered by one TX VC
  MAX_LEN: 2;       -- payload words per frame
  RB_WORDS: 4;      -- data retry buffer
  DESCS: 4;         -- descriptor table entries
  WINDOW: 3;        -- unacknowledged D frames
  SEQ_MOD: 8;
  DUP_RANGE: 4;
  OUT_SLOTS: 2;     -- rtx output skid, covers the retry buffer read latency
  HB_WORDS: 4;      -- holding buffer, one maximum frame plus slack
  HOLD_LATENCY: 3;  -- cycles from a good END to the first word read from the holding buffer
  REV_STAGES: 2;    -- ACK and NACK path back to the transmitter
  FAULTS: 3;        -- corrupted or lost words and mask changes in one run
  QUIET_BOUND: 40;  -- cycles without a delivered word or a release once faults stop

type
  src_t: 0..SRC_WORDS-1;
  src_count_t: 0..SRC_WORDS;
  len_t: 1..MAX_LEN;
  idx_t: 0..MAX_LEN;
  rb_addr_t: 0..RB_WORDS-1;
  rb_count_t: 0..RB_WORDS;
  desc_t: 0..DESCS-1;
  desc_count_t: 0..DESCS;
  seq_t: 0..SEQ_MOD-1;
  pol_t: 0..1;
  hb_addr_t: 0..HB_WORDS-1;
  hb_count_t: 0..HB_WORDS;
  frame_count_t: 0..SRC_WORDS;

  kind_t: enum { W_START, W_DATA, W_END, W_ABORT, W_SIF, W_FULL, W_ERR };
  word_t: record
    kind: kind_t;
    pol: pol_t;       -- W_START, W_SIF
    seq: seq_t;       -- W_START, W_SIF (last sent)
    first: src_t;     -- W_START, W_END: first payload word, stands for the CRC with len
    len: len_t;       -- W_END
    val: src_t;       -- W_DATA
  end;

  desc_rec_t: record
    addr: rb_addr_t;
    len: len_t;
    seq: seq_t;
    first: src_t;
  end;

  rev_kind_t: enum { R_ACK, R_NACK };
  rev_t: record
    kind: rev_kind_t;
    pol: pol_t;
    seq: seq_t;
  end;

  tx_state_t: enum { T_IDLE, T_PAYLOAD, T_END };

  state_t: record
    -- TX VC BUFFER AND MAC
    txb_head: src_count_t;       -- next word to take for a first transmission
    txb_commit: src_count_t;     -- words freed by a first transmission END
    grant_valid: boolean;
    grant_len: len_t;
    free_reg: rb_count_t;        -- retry_free_words as registered for the MAC

    -- RTX
    pol: pol_t;
    frames_new: frame_count_t;   -- frames numbered so far
    ram: array [rb_addr_t] of src_t;
    owned: array [rb_addr_t] of boolean;
    desc: array [desc_t] of desc_rec_t;
    d_rel: desc_t;
    d_used: desc_count_t;
    d_res: desc_count_t;         -- descriptors from d_rel already resent in this episode
    resending: boolean;
    w_wr: rb_addr_t;
    w_used: rb_count_t;          -- words held, including the frame being written
    tx: tx_state_t;
    first_tx: boolean;
    cur: desc_t;                 -- descriptor of the frame in progress
    cur_addr: rb_addr_t;         -- its fields, latched at the start word
    cur_len: len_t;
    cur_first: src_t;
    cur_idx: idx_t;              -- payload words issued
    cut_due: boolean;            -- slot cut waiting for the first payload word
    rd_valid: boolean;           -- retry buffer read issued last cycle
    rd_addr: rb_addr_t;
    rd_expect: src_t;
    out: array [0..OUT_SLOTS-1] of word_t;
    out_n: 0..OUT_SLOTS;
    full_sent: boolean;

    -- LINE
    line_valid: boolean;
    line: word_t;
    rev: array [0..REV_STAGES-1] of rev_t;
    rev_valid: array [0..REV_STAGES-1] of boolean;

    -- RRX
    r_pol: pol_t;
    r_waiting: boolean;
    r_frames: frame_count_t;     -- frames accepted
    r_open: boolean;
    r_open_pol: pol_t;
    r_open_seq: seq_t;
    r_open_first: src_t;
    r_open_count: idx_t;
    hb: array [hb_addr_t] of src_t;
    hw: hb_addr_t;
    hc: hb_addr_t;
    hr: hb_addr_t;
    h_used: hb_count_t;          -- words between read and write pointers
    h_committed: hb_count_t;     -- words between read and commit pointers
    h_visible: hb_count_t;       -- committed words the read side sees
    commit_pipe: array [0..HOLD_LATENCY-2] of 0..MAX_LEN;
    ack_due: boolean;
    nack_due: boolean;
    delivered: src_count_t;      -- words handed to the RX VC buffer

    -- CHECKER
    fault_since_episode: boolean;
    faults_left: 0..FAULTS;
    quiet_cycles: 0..QUIET_BOUND;
  end;

var
  s: state_t;

-- HELPERS
function rb_next(a: rb_addr_t; k: rb_count_t): rb_addr_t;
begin
  return (a + k) % RB_WORDS;
end;

function d_next(d: desc_t; k: desc_count_t): desc_t;
begin
  return (d + k) % DESCS;
end;

function hb_next(a: hb_addr_t): hb_addr_t;
begin
  return (a + 1) % HB_WORDS;
end;

function last_seq(n: frame_count_t): seq_t;
begin
  return (n + SEQ_MOD - 1) % SEQ_MOD;
end;

procedure out_push(var n: state_t; w: word_t);
begin
  assert n.out_n < OUT_SLOTS "rtx output skid overrun";
  n.out[n.out_n] := w;
  n.out_n := n.out_n + 1;
end;

procedure out_flush(var n: state_t);
begin
  undefine n.out;
  n.out_n := 0;
  n.rd_valid := false;
  undefine n.rd_addr;
  undefine n.rd_expect;
end;

-- Release the frames up to and including number seq. Slots keep their data, as the RAM
-- does, and become free for writing.
procedure release(var n: state_t; seq: seq_t);
var k: 0..SEQ_MOD-1;
var d: desc_t;
begin
  if n.d_used = 0 then
    k := 0;
  else
    k := (seq + SEQ_MOD + 1 - n.desc[n.d_rel].seq) % SEQ_MOD;
  end;
  if k > n.d_used then
    -- the frame in progress may already be counted in d_used, but its END is not sent
    error "acknowledgment names a frame that was never sent";
  end;
  for i := 1 to DESCS do
    if i <= k then
      d := n.d_rel;
      if n.tx != T_IDLE & n.first_tx & d = n.cur then
        error "acknowledgment names the frame still being sent";
      end;
      for j := 0 to MAX_LEN - 1 do
        if j < n.desc[d].len then
          n.owned[rb_next(n.desc[d].addr, j)] := false;
        end;
      end;
      n.w_used := n.w_used - n.desc[d].len;
      undefine n.desc[d];
      n.d_rel := d_next(d, 1);
      n.d_used := n.d_used - 1;
      if n.d_res > 0 then
        n.d_res := n.d_res - 1;
      end;
    end;
  end;
end;

-- The frame in progress is cut off. A first transmission gives back its number, its
-- retry buffer space and its source words.
procedure abort_frame(var n: state_t);
begin
  out_flush(n);
  if n.tx != T_IDLE then
    if n.first_tx then
      for j := 0 to MAX_LEN - 1 do
        if j < n.cur_idx then
          n.owned[rb_next(n.cur_addr, j)] := false;
        end;
      end;
      n.w_used := n.w_used - n.desc[n.cur].len;
      n.w_wr := n.cur_addr;
      n.txb_head := n.cur_first;
      n.frames_new := n.frames_new - 1;
      undefine n.desc[n.cur];
      n.d_used := n.d_used - 1;
    end;
    undefine n.cur;
    undefine n.cur_addr;
    undefine n.cur_len;
    undefine n.cur_first;
    n.cur_idx := 0;
    n.tx := T_IDLE;
    n.cut_due := false;
    undefine n.first_tx;
  end;
  n.out[0].kind := W_ABORT;
  n.out_n := 1;
end;

procedure rx_error(var n: state_t);
begin
  if !n.r_waiting then
    if !n.fault_since_episode then
      error "retry episode started without a new fault";
    end;
    n.fault_since_episode := false;
    n.r_pol := 1 - n.r_pol;
    n.r_waiting := true;
    n.nack_due := true;
  end;
end;

procedure rx_drop_open(var n: state_t);
begin
  n.hw := n.hc;
  n.h_used := n.h_committed;
  n.r_open := false;
  undefine n.r_open_pol;
  undefine n.r_open_seq;
  undefine n.r_open_first;
  n.r_open_count := 0;
end;

-- sequence check of a frame whose END was good; returns true when it is accepted
function rx_judge(var n: state_t; pol: pol_t; seq: seq_t; first: src_t): boolean;
var back: 0..SEQ_MOD-1;
begin
  if n.r_waiting then
    if pol = n.r_pol then
      n.r_waiting := false;
    else
      n.nack_due := true;
      return false;
    end;
  end;
  if pol != n.r_pol then
    rx_error(n);
    return false;
  end;
  back := ((n.r_frames % SEQ_MOD) + SEQ_MOD - seq) % SEQ_MOD;
  if back = 0 then
    if first != n.delivered + n.h_committed then
      error "frame accepted out of order or twice";
    end;
    return true;
  elsif back <= DUP_RANGE then
    if first >= n.delivered + n.h_committed then
      error "frame not yet delivered was dropped as a duplicate";
    end;
    return false;
  else
    rx_error(n);
    return false;
  end;
end;

procedure rx_word(var n: state_t; w: word_t);
begin
  switch w.kind
  case W_START:
    if n.r_open then
      rx_error(n);
      rx_drop_open(n);
    end;
    n.r_open := true;
    n.r_open_pol := w.pol;
    n.r_open_seq := w.seq;
    n.r_open_first := w.first;
    n.r_open_count := 0;
  case W_DATA:
    if !n.r_open | n.r_open_count = MAX_LEN then
      rx_error(n);
      if n.r_open then
        rx_drop_open(n);
      end;
    else
      if n.h_used = HB_WORDS then
        error "holding buffer overrun";
      end;
      n.hb[n.hw] := w.val;
      n.hw := hb_next(n.hw);
      n.h_used := n.h_used + 1;
      n.r_open_count := n.r_open_count + 1;
      if w.val != n.r_open_first + n.r_open_count - 1 then
        error "payload word does not belong to its frame";
      end;
    end;
  case W_END:
    if !n.r_open then
      rx_error(n);
    elsif w.first != n.r_open_first | w.len != n.r_open_count then
      rx_error(n);
      rx_drop_open(n);
    elsif rx_judge(n, n.r_open_pol, n.r_open_seq, n.r_open_first) then
      n.hc := n.hw;
      n.h_committed := n.h_used;
      n.r_frames := n.r_frames + 1;
      n.ack_due := true;
      n.r_open := false;
      undefine n.r_open_pol;
      undefine n.r_open_seq;
      undefine n.r_open_first;
      n.r_open_count := 0;
    else
      rx_drop_open(n);
    end;
  case W_ABORT:
    if n.r_open then
      rx_drop_open(n);
    end;
  case W_SIF:
    if n.r_open then
      rx_error(n);
      rx_drop_open(n);
    end;
    if n.r_waiting & w.pol != n.r_pol then
      n.nack_due := true;
    else
      n.r_waiting := false;
      if w.pol != n.r_pol | w.seq != last_seq(n.r_frames) then
        rx_error(n);
      end;
    end;
  case W_FULL:
    n.ack_due := true;
  case W_ERR:
    rx_error(n);
    if n.r_open then
      rx_drop_open(n);
    end;
  endswitch;
end;

procedure step_quiet(var n: state_t; delivered: boolean);
begin
  if n.faults_left = 0 then
    if delivered then
      n.quiet_cycles := 0;
    elsif n.quiet_cycles < QUIET_BOUND then
      n.quiet_cycles := n.quiet_cycles + 1;
    end;
  end;
end;

startstate "reset"
begin
  undefine s;
  s.txb_head := 0;
  s.txb_commit := 0;
  s.grant_valid := false;
  s.free_reg := RB_WORDS;

  s.pol := 0;
  s.frames_new := 0;
  for a: rb_addr_t do
    s.owned[a] := false;
  end;
  s.d_rel := 0;
  s.d_used := 0;
  s.d_res := 0;
  s.resending := false;
  s.w_wr := 0;
  s.w_used := 0;
  s.tx := T_IDLE;
  s.cur_idx := 0;
  s.cut_due := false;
  s.rd_valid := false;
  s.out_n := 0;
  s.full_sent := false;

  s.line_valid := false;
  for i := 0 to REV_STAGES - 1 do
    s.rev_valid[i] := false;
  end;

  s.r_pol := 0;
  s.r_waiting := false;
  s.r_frames := 0;
  s.r_open := false;
  s.r_open_count := 0;
  s.hw := 0;
  s.hc := 0;
  s.hr := 0;
  s.h_used := 0;
  s.h_committed := 0;
  s.h_visible := 0;
  for i := 0 to HOLD_LATENCY - 2 do
    s.commit_pipe[i] := 0;
  end;
  s.ack_due := false;
  s.nack_due := false;
  s.delivered := 0;

  s.fault_since_episode := false;
  s.faults_left := FAULTS;
  s.quiet_cycles := 0;
end;

-- ONE CLOCK CYCLE
-- The inputs are the lane taking a word, the credit the MAC sees, a slot cut, and the
-- faults: a corrupted word on the line, a lost ACK or NACK, and a transmit mask change.
-- Any cycle can also end the faults, so every state can reach the quiet part.
ruleset tx_ready: boolean; credit: len_t; slot_cut: boolean; corrupt: boolean;
        rev_lost: boolean; mask_change: boolean; stop_faults: boolean do
rule "clock"
  (s.faults_left > 0 | (tx_ready & !corrupt & !rev_lost & !mask_change & !stop_faults))
  & !(corrupt & rev_lost) & !(corrupt & mask_change) & !(rev_lost & mask_change)
  & !(stop_faults & (corrupt | rev_lost | mask_change))
==>
var n: state_t;
var w: word_t;
var r: rev_t;
var delivered: boolean;
var taken: boolean;
var len: len_t;
var frame_len: idx_t;
var ready: src_count_t;
var committed: hb_count_t;
begin
  n := s;
  delivered := false;

  -- RRX HOLDING BUFFER READ SIDE
  if s.h_visible > 0 then
    if s.hb[s.hr] != s.delivered then
      error "word delivered out of order";
    end;
    n.delivered := s.delivered + 1;
    undefine n.hb[s.hr];
    n.hr := hb_next(s.hr);
    n.h_used := n.h_used - 1;
    n.h_committed := n.h_committed - 1;
    n.h_visible := n.h_visible - 1;
    delivered := true;
  end;

  -- RRX WORD FROM THE LINE
  committed := n.h_committed;
  if s.line_valid then
    rx_word(n, s.line);
  end;
  n.h_visible := n.h_visible + s.commit_pipe[HOLD_LATENCY - 2];
  for i := HOLD_LATENCY - 2 to 1 by -1 do
    n.commit_pipe[i] := s.commit_pipe[i - 1];
  end;
  n.commit_pipe[0] := n.h_committed - committed;

  -- ACK AND NACK PATH
  -- The transmitter acts on the word leaving the last stage.
  for i := REV_STAGES - 1 to 1 by -1 do
    n.rev_valid[i] := s.rev_valid[i - 1];
    if s.rev_valid[i - 1] then
      n.rev[i] := s.rev[i - 1];
    else
      undefine n.rev[i];
    end;
  end;
  n.rev_valid[0] := false;
  undefine n.rev[0];
  if n.nack_due | n.ack_due then
    undefine r;
    if n.nack_due then
      r.kind := R_NACK;
      r.pol := n.r_pol;
      n.nack_due := false;
    else
      r.kind := R_ACK;
      n.ack_due := false;
    end;
    r.seq := last_seq(n.r_frames);
    if rev_lost then
      n.fault_since_episode := true;
      n.faults_left := n.faults_left - 1;
    else
      n.rev[0] := r;
      n.rev_valid[0] := true;
    end;
  end;

  -- LANE TAKES A WORD
  taken := false;
  n.line_valid := false;
  undefine n.line;
  if tx_ready & s.out_n > 0 then
    w := s.out[0];
    for i := 0 to OUT_SLOTS - 2 do
      if i + 1 < s.out_n then
        n.out[i] := s.out[i + 1];
      else
        undefine n.out[i];
      end;
    end;
    undefine n.out[OUT_SLOTS - 1];
    n.out_n := s.out_n - 1;
    if corrupt then
      undefine w;
      w.kind := W_ERR;
      n.fault_since_episode := true;
      n.faults_left := n.faults_left - 1;
    end;
    n.line := w;
    n.line_valid := true;
    taken := true;
  end;

  -- RETRY BUFFER READ DATA
  if s.rd_valid then
    if !s.owned[s.rd_addr] & s.ram[s.rd_addr] != s.rd_expect then
      error "resend read a retry buffer slot that was released and written again";
    end;
    if s.ram[s.rd_addr] != s.rd_expect then
      error "resend read wrong data";
    end;
    undefine w;
    w.kind := W_DATA;
    w.val := s.ram[s.rd_addr];
    out_push(n, w);
    n.rd_valid := false;
    undefine n.rd_addr;
    undefine n.rd_expect;
  end;

  -- RTX ACTS ON ACK OR NACK
  if s.rev_valid[REV_STAGES - 1] then
    r := s.rev[REV_STAGES - 1];
    if r.kind = R_ACK then
      release(n, r.seq);
    elsif r.pol != n.pol then
      release(n, r.seq);
      n.pol := r.pol;
      abort_frame(n);
      n.resending := n.d_used > 0;
      n.d_res := 0;
    end;
  end;

  -- MASK CHANGE
  if mask_change then
    n.faults_left := n.faults_left - 1;
    abort_frame(n);
    n.resending := n.d_used > 0;
    n.d_res := 0;
  end;

  -- RTX FRAME ENGINE
  -- Words are issued only when the skid has room for them and for a read in flight.
  if n.out_n + (n.rd_valid ? 1 : 0) < OUT_SLOTS then
    switch n.tx
    case T_IDLE:
      if n.resending & n.d_res < n.d_used then
        n.cur := d_next(n.d_rel, n.d_res);
        n.cur_addr := n.desc[n.cur].addr;
        n.cur_len := n.desc[n.cur].len;
        n.cur_first := n.desc[n.cur].first;
        n.d_res := n.d_res + 1;
        n.first_tx := false;
        n.tx := T_PAYLOAD;
        n.cur_idx := 0;
        undefine w;
        w.kind := W_START;
        w.pol := n.pol;
        w.seq := n.desc[n.cur].seq;
        w.first := n.desc[n.cur].first;
        out_push(n, w);
      elsif n.resending then
        n.resending := false;
        n.d_res := 0;
      elsif s.grant_valid & n.d_used < WINDOW & s.grant_len <= RB_WORDS - n.w_used then
        n.cur := d_next(n.d_rel, n.d_used);
        undefine n.desc[n.cur];
        n.desc[n.cur].addr := n.w_wr;
        n.desc[n.cur].len := s.grant_len;
        n.desc[n.cur].seq := n.frames_new % SEQ_MOD;
        n.desc[n.cur].first := n.txb_head;
        n.cur_addr := n.w_wr;
        n.cur_len := s.grant_len;
        n.cur_first := n.txb_head;
        n.d_used := n.d_used + 1;
        n.w_used := n.w_used + s.grant_len;
        n.frames_new := n.frames_new + 1;
        n.first_tx := true;
        n.tx := T_PAYLOAD;
        n.cur_idx := 0;
        n.grant_valid := false;
        undefine n.grant_len;
        undefine w;
        w.kind := W_START;
        w.pol := n.pol;
        w.seq := n.desc[n.cur].seq;
        w.first := n.txb_head;
        out_push(n, w);
      elsif s.grant_valid & s.grant_len > RB_WORDS - n.w_used then
        error "grant longer than the free retry buffer space";
      elsif n.out_n = 0 & !s.line_valid then
        undefine w;
        if n.d_used > 0 & !n.full_sent then
          w.kind := W_FULL;
          n.full_sent := true;
        else
          w.kind := W_SIF;
          w.pol := n.pol;
          w.seq := last_seq(n.frames_new);
          n.full_sent := false;
        end;
        out_push(n, w);
      end;
    case T_PAYLOAD:
      if n.first_tx then
        if n.txb_head >= SRC_WORDS then
          error "first transmission takes a word the TX buffer does not hold";
        end;
        if n.owned[n.w_wr] then
          error "first transmission overwrites a slot that is not released";
        end;
        n.ram[n.w_wr] := n.txb_head;
        n.owned[n.w_wr] := true;
        undefine w;
        w.kind := W_DATA;
        w.val := n.txb_head;
        out_push(n, w);
        n.txb_head := n.txb_head + 1;
        n.w_wr := rb_next(n.w_wr, 1);
      else
        n.rd_valid := true;
        n.rd_addr := rb_next(n.cur_addr, n.cur_idx);
        n.rd_expect := n.cur_first + n.cur_idx;
      end;
      n.cur_idx := n.cur_idx + 1;
      if n.cur_idx = n.cur_len | (n.first_tx & (slot_cut | n.cut_due)) then
        n.tx := T_END;
      end;
    case T_END:
      undefine w;
      w.kind := W_END;
      w.first := n.cur_first;
      w.len := n.cur_idx;
      if n.first_tx then
        -- a cut frame keeps only the words it sent, in the descriptor and the buffer
        frame_len := n.cur_idx;
        n.w_used := n.w_used - (n.desc[n.cur].len - frame_len);
        n.desc[n.cur].len := frame_len;
        n.txb_commit := n.txb_head;
      end;
      out_push(n, w);
      n.tx := T_IDLE;
      undefine n.cur;
      undefine n.cur_addr;
      undefine n.cur_len;
      undefine n.cur_first;
      undefine n.first_tx;
      n.cur_idx := 0;
      n.cut_due := false;
    endswitch;
  elsif n.tx = T_PAYLOAD & n.first_tx & slot_cut then
    -- a frame carries at least one payload word, so a cut before the first waits for it
    if n.cur_idx > 0 then
      n.tx := T_END;
    else
      n.cut_due := true;
    end;
  end;

  -- MAC GRANT
  -- The grant is registered from counts that rtx registered a cycle earlier. Words that
  -- the frame in progress has yet to take are not ready for the next frame.
  n.free_reg := RB_WORDS - n.w_used;
  ready := SRC_WORDS - s.txb_head;
  if s.tx = T_PAYLOAD & s.first_tx then
    ready := ready - (s.cut_due ? 1 : s.cur_len - s.cur_idx);
  end;
  if !n.grant_valid & ready > 0 & s.free_reg > 0 & !(s.grant_valid & !n.grant_valid) then
    len := credit;
    if len > ready then
      len := ready;
    end;
    if len > s.free_reg then
      len := s.free_reg;
    end;
    n.grant_valid := true;
    n.grant_len := len;
  end;

  if stop_faults then
    n.faults_left := 0;
  end;
  step_quiet(n, delivered | n.d_used < s.d_used & n.d_rel != s.d_rel);
  s := n;
end;
end;

-- PROPERTIES
function committing(): hb_count_t;
var total: 0..HB_WORDS;
begin
  total := 0;
  for i := 0 to HOLD_LATENCY - 2 do
    total := total + s.commit_pipe[i];
  end;
  return total;
end;

invariant "retry buffer words held match the descriptors"
  s.w_used <= RB_WORDS & s.d_used <= WINDOW;

invariant "TX buffer frees only words that were sent"
  s.txb_commit <= s.txb_head;

invariant "holding buffer pointers agree"
  s.h_committed <= s.h_used
  & s.h_committed = s.h_visible + committing();

invariant "bounded progress once faults have stopped"
  s.faults_left > 0 | (s.delivered = SRC_WORDS & s.d_used = 0) | s.quiet_cycles < QUIET_BOUND;
