// Medium access controller model for one codec, checking the VC of each new data frame.
module sdl_tb_arbiter_model #(
    parameter int unsigned NL = 1,
    parameter int unsigned NV = 2,
    parameter int unsigned DP = 1,
    parameter type axis_req_t = sdl_pkg::sdl_axis32_req_t,
    parameter type axis_rsp_t = sdl_pkg::sdl_axis_rsp_t,
    parameter string NAME = "arbiter"
) (
    input logic clk,
    input logic rst_n,
    input logic [NL-1:0] word_valid,  // transmit words of this end, from the lane monitors
    input sdl_pkg::sdl_word_t [NL-1:0] word,
    input logic [NL-1:0] word_err,
    input logic [NL-1:0] tx_en,
    input axis_req_t [NV-1:0] s_axis_req,
    input axis_rsp_t [NV-1:0] s_axis_rsp,
    input sdl_pkg::sdl_apb_req_t apb_req,
    input sdl_pkg::sdl_apb_rsp_t apb_rsp,
    input logic slot_tick,
    input longint unsigned far_credit[sdl_pkg::MAX_VCS],  // credit of the far end's new FCTs
    input longint unsigned far_credit_at_d[1<<sdl_pkg::SEQ_W][sdl_pkg::MAX_VCS],  // by D number
    input int unsigned far_restarts,  // sequence restarts of the far wire monitor
    input bit far_restart_pending,
    input bit restart_pending,  // this end's wire monitor waits for a sequence restart
    input int unsigned far_delay,  // cable cycles from the far end
    input bit check_enable
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  // PIPELINE FIGURES
  // A column chosen by sdl_mlane in cycle c is on the lanes in c + 1, on the PHY in c + 3
  // and decoded here in c + 6. A start word loaded by sdl_rtx in cycle x is on tx_words in
  // x + 1, so its column is chosen in x + 1 at the earliest. At most PIPE_WORDS words (the
  // two-beat output stage and the gearbox queue) wait between the load and a column, so
  // the word PIPE_WORDS places ahead of the start word was in a column chosen by x.
  localparam int unsigned PHY_TO_MODEL = 3;
  localparam int unsigned COLUMN_TO_MODEL = 6;
  localparam int unsigned LOAD_TO_MODEL = COLUMN_TO_MODEL + 1;
  localparam int unsigned GRANT_STATE = 2;
  localparam int unsigned PIPE_WORDS = NL + 4 * DP;
  localparam int unsigned STATE_LATE = LOAD_TO_MODEL + GRANT_STATE - 1;  // one cycle of margin
  localparam int unsigned STATE_FAR = 64;  // earliest state while too few words are known
  // The window used before the decision time was pinned, kept for comparison only.
  localparam int unsigned OLD_EARLY = LOAD_TO_MODEL + (NL > 1 ? 9 : 13) + GRANT_STATE + 1;
  localparam int unsigned OLD_LATE = LOAD_TO_MODEL + GRANT_STATE - 1;
  // frame_done is registered one cycle after its END is loaded and reaches the counters
  // two cycles later, and the END is decoded here seven cycles after its load at the
  // earliest, so an END decoded in cycle e is in the counters from e - 4 at the latest. One
  // cycle of margin is added.
  localparam int unsigned BW_LEAD = 3;
  localparam int unsigned HISTORY = 512;
  localparam int unsigned RESTART_HOLDOFF = 128;

  // REGISTER COPIES
  int unsigned priority_level[MAX_VCS];
  int unsigned reservation[MAX_VCS];
  int bw_max[MAX_VCS];
  int bw_min[MAX_VCS];
  int unsigned under_time[MAX_VCS];
  bit slot_external = 0;
  int unsigned slot_period = 31250;
  logic [MAX_VCS-1:0] slot_table[SLOTS];
  logic [31:0] shadow[1024];  // raw register words, for byte strobes
  longint unsigned holdoff_until = 0;
  int unsigned slot_tolerance = 1;
  int unsigned register_writes = 0;

  function automatic logic [31:0] reset_value(input logic [11:0] address);
    if (address == 12'h01C) return 32'd31250;
    if (address >= 12'h300 && address < 12'h380) begin
      case (address[3:0])
        4'h0: return {16'd0, 8'(256 / NV), 5'd0, address[7:4] == 0 ? 3'd7 : 3'd0};
        4'h4: return 32'h8000_7FFF;
        4'h8: return 32'h0000_FFFF;
        default: return '0;
      endcase
    end
    if (address >= 12'h400 && address < 12'h500) return '1;
    return '0;
  endfunction

  function automatic void reset_registers();
    for (int v = 0; v < MAX_VCS; v++) begin
      priority_level[v] = v == 0 ? 7 : 0;
      reservation[v] = 256 / NV;
      bw_max[v] = 32767;
      bw_min[v] = -32768;
      under_time[v] = 16'hFFFF;
    end
    foreach (slot_table[s]) slot_table[s] = '1;
    foreach (shadow[i]) shadow[i] = reset_value(12'(4 * i));
    slot_external = 0;
    slot_period   = 31250;
  endfunction

  initial reset_registers();

  function automatic int signed16(input logic [15:0] value);
    return int'($signed(value));
  endfunction

  // Full register words, at the end of the access phase of each APB write of this end.
  function automatic void write_register(input logic [11:0] address, input logic [31:0] value);
    int unsigned v;
    register_writes++;
    // A period write moves only future boundaries, which the slot tolerance covers.
    if (address != 12'h01C) holdoff_until = cycle + 40;
    if (address == 12'h018) slot_external = value[0];
    else if (address == 12'h01C) set_period(value[19:0]);
    else if (address >= 12'h300 && address < 12'h300 + 12'(16 * NV)) begin
      v = (address - 12'h300) / 16;
      case (address[3:0])
        4'h0: begin
          priority_level[v] = value[2:0];
          reservation[v] = value[15:8];
        end
        4'h4: begin
          bw_max[v] = signed16(value[15:0]);
          bw_min[v] = signed16(value[31:16]);
        end
        4'h8: under_time[v] = value[15:0];
        default: ;
      endcase
    end else if (address >= 12'h400 && address < 12'h500) begin
      slot_table[(address-12'h400)/4] = value[MAX_VCS-1:0];
    end
  endfunction

  function automatic void apb_step();
    logic [31:0] merged;
    int unsigned index;
    if (apb_req.psel !== 1'b1 || apb_req.penable !== 1'b1 || apb_req.pwrite !== 1'b1) return;
    if (apb_rsp.pready !== 1'b1 || apb_rsp.pslverr !== 1'b0) return;
    if (apb_req.paddr[1:0] != 0) return;
    index  = apb_req.paddr[11:2];
    merged = shadow[index];
    for (int b = 0; b < 4; b++) if (apb_req.pstrb[b]) merged[8*b+:8] = apb_req.pwdata[8*b+:8];
    shadow[index] = merged;
    write_register(apb_req.paddr, merged);
  endfunction

  // CYCLES AND HISTORY
  // cycle counts clk edges, and the state "of cycle t" is what the MAC sees in that cycle
  longint unsigned cycle = 0;
  longint unsigned zero_cycle = 0;  // first cycle after reset
  bit out_of_reset = 0;
  longint unsigned accepted[MAX_VCS];  // words accepted on the port since reset
  longint unsigned accepted_at[HISTORY][MAX_VCS];
  longint unsigned far_at[HISTORY][MAX_VCS];
  longint unsigned acked_at[HISTORY][MAX_VCS];
  logic [MAX_VCS-1:0] mask_at[HISTORY];
  longint unsigned packet_ends[MAX_VCS][$];  // accepted count after each tlast beat

  initial foreach (accepted[v]) accepted[v] = 0;

  function automatic int unsigned beat_words(input axis_req_t beat);
    int unsigned bytes = 0;
    if (!beat.tlast) return DP;
    for (int i = 0; i < 4 * DP; i++) if (beat.tkeep[i]) bytes++;
    return bytes / 4 + 1;
  endfunction

  // SLOTS
  // The internal timer gives slot_cut in cycles P + 1, 2P + 1 and so on after cycle 0. A
  // tick sampled high after a low sample was high in the cycle before, so its cut is two
  // cycles after the sample.
  int unsigned slot = 0;
  longint unsigned period_base = 0;
  longint unsigned next_cut = 0;
  longint unsigned tick_cut = 0;
  bit tick_pending = 0;
  logic tick_sampled = 1'b0;
  longint unsigned boundaries[$];  // cycles of slot_cut
  int unsigned boundary_slot[$];

  function automatic void set_period(input int unsigned period);
    slot_period = period;
    if (period == 0) next_cut = 0;
    else if (cycle + 1 >= period_base + period) next_cut = cycle + 2;
    else next_cut = period_base + period;
  endfunction

  function automatic void slot_step();
    bit cut = 0;
    if (slot_external) begin
      if (slot_tick === 1'b1 && tick_sampled === 1'b0) begin
        tick_cut = cycle + 2;
        tick_pending = 1;
      end
      if (tick_pending && cycle == tick_cut) begin
        cut = 1;
        tick_pending = 0;
      end
      period_base = cycle;
      next_cut = slot_period == 0 ? 0 : cycle + slot_period;
    end else if (slot_period != 0 && next_cut != 0 && cycle == next_cut) begin
      cut = 1;
      period_base = cycle;
      next_cut = cycle + slot_period;
    end
    tick_sampled = slot_tick;
    if (cut) begin
      slot = (slot + 1) % SLOTS;
      boundaries.push_back(cycle);
      boundary_slot.push_back(slot);
    end
    mask_at[cycle%HISTORY] = slot_table[slot] & MAX_VCS'((1 << NV) - 1);
  endfunction

  // The slot expected in a cycle, for the SLOT_STATUS check; -1 near a boundary.
  function automatic int slot_of(input longint unsigned when);
    int found;
    found = 0;
    foreach (boundaries[i]) begin
      if (boundaries[i] + slot_tolerance >= when && boundaries[i] <= when + slot_tolerance)
        return -1;
      if (boundaries[i] <= when) found = boundary_slot[i];
    end
    return found;
  endfunction

  // BANDWIDTH CREDIT
  typedef logic [MAX_VCS-1:0][31:0] counters_t;
  int bw[MAX_VCS];
  bit bw_known = 1;  // cleared by a peer reset, whose lost frames were counted unseen
  counters_t bw_after[$];  // counters after each new data frame, in END order
  longint unsigned bw_end[$];
  counters_t bw_before;  // counters before the oldest entry of bw_after
  longint unsigned overuse_events[MAX_VCS][$];
  longint unsigned underuse_events[MAX_VCS][$];
  longint unsigned at_max_since[MAX_VCS];
  bit at_max[MAX_VCS];
  bit underuse_flagged[MAX_VCS];

  function automatic void reset_bandwidth();
    foreach (bw[v]) begin
      bw[v] = 0;
      at_max[v] = 0;
      underuse_flagged[v] = 0;
      overuse_events[v].delete();
      underuse_events[v].delete();
    end
    bw_after.delete();
    bw_end.delete();
    bw_before = '0;
    bw_known  = 1;
  endfunction

  initial reset_bandwidth();

  // The MAC sees the update of an END decoded in cycle e at about e - 4.
  function automatic void bw_update(input int unsigned vc, input int unsigned words,
                                    input longint unsigned decoded);
    int next;
    longint unsigned when;
    counters_t counters;
    when = decoded > 4 ? decoded - 4 : 0;
    for (int v = 0; v < NV; v++) begin
      next = bw[v] + int'(reservation[v] * words);
      if (v == vc) next -= 256 * int'(words);
      if (next >= bw_max[v]) next = bw_max[v];
      if (next <= bw_min[v]) next = bw_min[v];
      if (bw[v] > bw_min[v] && next == bw_min[v]) overuse_events[v].push_back(when);
      if (next >= bw_max[v]) begin
        if (!at_max[v]) begin
          at_max[v] = 1;
          at_max_since[v] = when;
        end
      end else begin
        at_max[v] = 0;
        underuse_flagged[v] = 0;
      end
      bw[v] = next;
    end
    for (int v = 0; v < MAX_VCS; v++) counters[v] = bw[v];
    if (trace)
      tb_note($sformatf("%s: END of vc%0d, %0d words, decoded in %0d", NAME, vc, words, decoded));
    bw_after.push_back(counters);
    bw_end.push_back(decoded);
    while (bw_after.size() > 16) begin
      bw_before = bw_after.pop_front();
      void'(bw_end.pop_front());
    end
  endfunction

  function automatic void underuse_step();
    for (int v = 0; v < NV; v++) begin
      if (at_max[v] && !underuse_flagged[v] && under_time[v] != 0 &&
          cycle > at_max_since[v] + under_time[v]) begin
        underuse_flagged[v] = 1;
        underuse_events[v].push_back(at_max_since[v] + under_time[v] + 1);
      end
    end
  endfunction

  // Flag expectation at a cycle: 1 set for sure, 0 clear for sure, 2 either. Events count
  // from the cycle after the last clear of the bit.
  function automatic int flag_expected(input bit underuse, input int unsigned vc,
                                       input longint unsigned cleared, input longint unsigned when);
    int result = 0;
    longint unsigned events[$];
    events = underuse ? underuse_events[vc] : overuse_events[vc];
    foreach (events[i]) begin
      if (events[i] + 12 <= cleared) continue;
      if (events[i] <= cleared + 12) result = 2;
      else if (events[i] + 30 <= when) return 1;
      else if (events[i] <= when + 12) result = 2;
    end
    return result;
  endfunction

  // FRAMES ON THE LINE
  typedef struct {
    longint unsigned start;  // cycle the SDF was decoded
    longint unsigned finish;  // cycle the END was decoded
    int unsigned vc;
    int unsigned words;
    bit cut_possible;
  } frame_t;

  frame_t frames[$];  // new data frames, in order
  int unsigned epoch_frame = 0;  // first frame since the last reset of the data link layer
  longint unsigned sent[MAX_VCS];  // payload words of new data frames, cumulative
  longint unsigned frames_per_vc[MAX_VCS];
  bit data_open = 0;
  bit other_open = 0;
  bit bc_open = 0;
  logic [15:0] open_param = '0;
  int unsigned open_words = 0;
  longint unsigned open_start = 0;
  logic [SEQ_W-1:0] last_d = '1;
  longint unsigned last_start = 0;  // cycle of the latest new SDF
  int unsigned last_start_vc = 0;
  longint unsigned fct_starts[$];  // cycles of SFCT words
  longint unsigned word_cycles[$];  // decode cycles of the latest words of sdl_rtx

  initial begin
    foreach (sent[v]) begin
      sent[v] = 0;
      frames_per_vc[v] = 0;
    end
  end

  function automatic bit is_new(input logic [SEQ_W-1:0] seq);
    return seq == SEQ_W'(last_d + 1);
  endfunction

  // A frame that ends shortly after a boundary that excludes its VC may have been cut, and
  // its refund reaches the MAC a few cycles after its END.
  function automatic bit cut_possible(input int unsigned vc, input longint unsigned finish);
    for (int i = boundaries.size() - 1; i >= 0; i--) begin
      if (boundaries[i] + 40 < finish) break;
      if (boundaries[i] < finish && !slot_table[boundary_slot[i]][vc]) return 1;
    end
    return 0;
  endfunction

  // WORDS TAKEN FROM THE VC BUFFERS
  // Since the last reset of the data link layer, a VC has given sent_epoch words to new
  // frames after a start point in its port stream. A peer reset moves the start point to
  // the commit point, and past the rest of a packet cut there, which the model knows only
  // to within the words that were still between sdl_rtx and the lanes. The two bounds
  // follow both ends of that range, and a bound waits for the packet end that it needs.
  longint unsigned sent_epoch[MAX_VCS];
  longint unsigned base_low[MAX_VCS];
  longint unsigned base_high[MAX_VCS];
  bit base_low_waits[MAX_VCS];
  bit base_high_waits[MAX_VCS];

  initial begin
    foreach (sent_epoch[v]) begin
      sent_epoch[v] = 0;
      base_low[v] = 0;
      base_high[v] = 0;
      base_low_waits[v] = 0;
      base_high_waits[v] = 0;
    end
  end

  // Packet end at or after a point, or 0 with found clear while it has not been accepted.
  function automatic longint unsigned end_from(input int unsigned vc, input longint unsigned point,
                                               output bit found);
    found = 1;
    if (point == 0) return 0;
    for (int i = 0; i < packet_ends[vc].size(); i++)
    if (packet_ends[vc][i] >= point) return packet_ends[vc][i];
    found = 0;
    return point;
  endfunction

  function automatic void settle_bases();
    bit found;
    longint unsigned point;
    for (int v = 0; v < NV; v++) begin
      if (base_low_waits[v]) begin
        point = end_from(v, base_low[v], found);
        if (found) begin
          base_low[v] = point;
          base_low_waits[v] = 0;
        end
      end
      if (base_high_waits[v]) begin
        point = end_from(v, base_high[v], found);
        if (found) begin
          base_high[v] = point;
          base_high_waits[v] = 0;
        end
      end
    end
  endfunction

  // RESYNCHRONIZATION
  // A new data frame that is cut on the line (by an abort, a lane error or the link going
  // down) may have had its END loaded, and so been committed, with only part of its words
  // seen here. It is sent again whole ahead of any new frame, unless a peer reset comes
  // first, so its words count as possibly committed until the next new frame closes.
  localparam int unsigned LANE_WORDS = 3 * NL;  // recalled column and the lane stages
  longint unsigned cut_words[MAX_VCS];

  initial foreach (cut_words[v]) cut_words[v] = 0;

  function automatic void note_cut();
    int unsigned vc;
    if (!data_open || !is_new(open_param[SEQ_W-1:0])) return;
    vc = open_param[10:8];
    if (open_words > cut_words[vc]) cut_words[vc] = open_words;
  endfunction

  // After an abort the frames whose END had been loaded but never reached the lanes are
  // sent again with numbers the model has not seen, ahead of any new decision. Their words
  // fit in the transmit pipeline, so new frames are not checked until that many words of
  // them have passed.
  int unsigned unchecked_words = 0;
  longint unsigned acked_credit[MAX_VCS];  // far credit up to the D number of our last ACK

  initial foreach (acked_credit[v]) acked_credit[v] = 0;
  longint unsigned far_epoch = 0;  // first cycle of the far end's current credit
  int unsigned far_restarts_seen = 0;
  logic [NL-1:0] lane_down = '0;
  bit restart_armed = 0;
  bit restart_done = 0;
  int unsigned dll_restarts = 0;
  int unsigned aborts = 0;
  int unsigned nacks_sent = 0;

  function automatic void restart_epoch();
    longint unsigned low;
    longint unsigned high;
    dll_restarts++;
    if (trace) tb_note($sformatf("%s: sequence restart in %0d", NAME, cycle));
    note_cut();
    data_open = 0;
    last_d = '1;
    for (int v = 0; v < NV; v++) begin
      low = base_low[v] + sent_epoch[v];
      high = base_high[v] + sent_epoch[v] + PIPE_WORDS + LANE_WORDS + cut_words[v];
      cut_words[v] = 0;
      if (high > accepted[v]) high = accepted[v];
      if (low > high) low = high;
      base_low[v] = low;
      base_high[v] = high;
      base_low_waits[v] = 1;
      base_high_waits[v] = 1;
      sent_epoch[v] = 0;
    end
    settle_bases();
    epoch_frame = frames.size();
    bw_known = 0;
    unchecked_words = 0;
    holdoff_until = cycle + RESTART_HOLDOFF;
  endfunction

  function automatic void core_reset();
    foreach (accepted[v]) begin
      accepted[v] = 0;
      cut_words[v] = 0;
      sent_epoch[v] = 0;
      base_low[v] = 0;
      base_high[v] = 0;
      base_low_waits[v] = 0;
      base_high_waits[v] = 0;
      packet_ends[v].delete();
    end
    reset_registers();
    reset_bandwidth();
    last_d = '1;
    data_open = 0;
    other_open = 0;
    bc_open = 0;
    word_cycles.delete();
    epoch_frame = frames.size();
    unchecked_words = 0;
    foreach (acked_credit[v]) acked_credit[v] = 0;
    slot = 0;
    tick_pending = 0;
    restart_done = restart_pending;
    restart_armed = 0;
  endfunction

  // A sequence restart is taken at the first start word numbered 0 with polarity 0 (or an
  // idle frame naming 127 for both spaces) once every lane has stopped carrying link words.
  function automatic void restart_step(input sdl_cw_e kind, input logic [15:0] param);
    bit fresh;
    if (!restart_armed) return;
    if (kind == CW_SIF) fresh = param == 16'h7F7F;
    else fresh = param[SEQ_W-1:0] == 0 && !param[7];
    if (!fresh) return;
    restart_armed = 0;
    restart_done  = 1;
    restart_epoch();
  endfunction

  function automatic void close_frame();
    logic [SEQ_W-1:0] seq;
    frame_t frame;
    seq = open_param[SEQ_W-1:0];
    if (data_open && is_new(seq)) begin
      frame.start = open_start;
      frame.finish = cycle;
      frame.vc = open_param[10:8];
      frame.words = open_words;
      frame.cut_possible = open_words < MAX_FRAME_WORDS && cut_possible(frame.vc, cycle);
      frames.push_back(frame);
      foreach (cut_words[v]) cut_words[v] = 0;
      sent[frame.vc] += open_words;
      sent_epoch[frame.vc] += open_words;
      frames_per_vc[frame.vc]++;
      bw_update(frame.vc, open_words, cycle);
      unchecked_words = unchecked_words > open_words + 2 ? unchecked_words - open_words - 2 : 0;
    end
    if (is_new(seq)) last_d = seq;
    data_open  = 0;
    other_open = 0;
  endfunction

  function automatic void take_word(input sdl_word_t w);
    sdl_cw_e kind;
    if (is_cw(w)) begin
      kind = cw_of(w.data);
      case (kind)
        CW_SDF: begin
          restart_step(kind, cw_param(w.data));
          data_open  = 1;
          other_open = 0;
          open_param = cw_param(w.data);
          open_words = 0;
          open_start = cycle;
          if (is_new(open_param[SEQ_W-1:0])) begin
            last_start = cycle;
            last_start_vc = open_param[10:8];
            check_start(open_param[10:8]);
          end
        end
        CW_SFCT, CW_SIF: begin
          restart_step(kind, cw_param(w.data));
          data_open  = 0;
          other_open = 1;
          open_param = cw_param(w.data);
          open_words = 0;
          if (kind == CW_SIF) open_param[SEQ_W-1:0] = last_d;
          else fct_starts.push_back(cycle);
          if (fct_starts.size() > 256) void'(fct_starts.pop_front());
        end
        CW_SBF:  bc_open = 1;
        CW_END: begin
          if (bc_open) bc_open = 0;
          else if (data_open || other_open) close_frame();
        end
        CW_ACK:  if (!cw_param(w.data) [7]) own_ack(cw_param(w.data) [SEQ_W-1:0]);
        CW_NACK: begin
          nacks_sent++;
          if (trace) tb_note($sformatf("%s: NACK %0d sent", NAME, cw_param(w.data) [SEQ_W-1:0]));
          own_ack(cw_param(w.data) [SEQ_W-1:0]);
        end
        default: ;
      endcase
    end else if (!bc_open && data_open) begin
      open_words++;
    end
    word_cycles.push_back(cycle);
    if (word_cycles.size() > 64) void'(word_cycles.pop_front());
  endfunction

  // Our ACK or NACK names the last far D frame that our receiver took, so every FCT up to
  // that frame has reached the MAC. FCTs after it may still be lost on the line.
  function automatic void own_ack(input logic [SEQ_W-1:0] number);
    if (far_restart_pending || cycle < far_epoch + RESTART_HOLDOFF) return;
    for (int v = 0; v < NV; v++)
    if (far_credit_at_d[number][v] > acked_credit[v]) acked_credit[v] = far_credit_at_d[number][v];
  endfunction

  // ARBITRATION CHECK
  // Every VC has an upper and a lower bound on its words ready less the held words and on
  // its credit. The chosen VC must have been possible (upper bounds at least 1, slot
  // allowed at some cycle near the state cycle), and no VC that was surely eligible (lower
  // bounds at least 1, slot allowed throughout) may take precedence over it. The state
  // cycle lies between the bound from the words ahead and the fixed pipeline delay.
  int unsigned checked = 0;
  int unsigned skipped = 0;
  int unsigned skipped_resend = 0;  // possibly a frame sent again after an abort
  int unsigned faults = 0;
  int unsigned old_window_passes = 0;  // faults that the former fixed window accepts
  int unsigned pinned = 0;  // frames placed by the words ahead
  int unsigned earliest_only = 0;  // frames allowed at the earliest state cycle only
  int window_sizes[$];
  int eligible[];  // 2 sure, 1 possible, 0 not, by state cycle from first_state and VC
  longint unsigned first_state = 0;
  longint held[MAX_VCS];
  bit recent_cut[MAX_VCS];
  bit trace = 0;

  initial trace = $test$plusargs("ARBITER_TRACE");

  function automatic int counter_of(input counters_t counters, input int unsigned vc);
    return int'($signed(counters[vc]));
  endfunction

  function automatic bit precedes(input int unsigned a, input int unsigned b,
                                  input counters_t counters);
    if (priority_level[a] != priority_level[b]) return priority_level[a] > priority_level[b];
    if (!bw_known) return 0;
    if (counters[a] != counters[b]) return counter_of(counters, a) > counter_of(counters, b);
    return a < b;
  endfunction

  function automatic longint far_words(input int unsigned vc, input longint unsigned when);
    if (when + HISTORY <= cycle || when > cycle || when < far_epoch) return 0;
    return longint'(far_at[when%HISTORY][vc]);
  endfunction

  function automatic longint acked_words(input int unsigned vc, input longint unsigned when);
    if (when + HISTORY <= cycle || when > cycle || when < far_epoch) return 0;
    return longint'(acked_at[when%HISTORY][vc]);
  endfunction

  function automatic bit slot_allows(input int unsigned vc, input longint unsigned when,
                                     input bit entire);
    bit any = 0;
    bit all = 1;
    for (longint unsigned t = when - slot_tolerance; t <= when + slot_tolerance; t++) begin
      if (mask_at[t%HISTORY][vc]) any = 1;
      else all = 0;
    end
    return entire ? all : any;
  endfunction

  // Every earlier frame is counted in sent_epoch, and the MAC holds only the words that it
  // granted and has not yet taken. A frame that may have been cut still has its refund
  // outstanding, so up to a frame's words of its VC stay held after its END.
  function automatic void find_held();
    foreach (held[v]) begin
      held[v] = 0;
      recent_cut[v] = 0;
    end
    for (int i = frames.size() - 1; i >= int'(epoch_frame); i--) begin
      if (frames[i].finish + 24 < cycle) break;
      if (frames[i].cut_possible) recent_cut[frames[i].vc] = 1;
    end
    foreach (held[v]) if (recent_cut[v]) held[v] += MAX_FRAME_WORDS;
  endfunction

  // TXB_WORDS_READY counts a beat from the cycle after it is accepted.
  function automatic void bounds(input int unsigned vc, input longint unsigned t,
                                 output longint ready_low, output longint ready_high,
                                 output longint credit_low, output longint credit_high);
    longint words;
    words = longint'(accepted_at[(t-1)%HISTORY][vc]);
    ready_high = base_low_waits[vc] ? 0 : words - longint'(base_low[vc] + sent_epoch[vc]);
    ready_low = base_high_waits[vc] ? 0 : words - longint'(base_high[vc] + sent_epoch[vc]);
    ready_low -= held[vc];
    credit_high = far_words(vc, t - far_delay) - longint'(sent_epoch[vc]);
    credit_low  = acked_words(vc, t);
    credit_low -= longint'(sent_epoch[vc]);
    if (recent_cut[vc]) credit_low -= MAX_FRAME_WORDS;
    if (far_restart_pending) begin
      credit_high = MAX_FRAME_WORDS;
      credit_low  = 0;
    end
  endfunction

  function automatic int eligibility(input int unsigned vc, input longint unsigned t);
    longint ready_high;
    longint ready_low;
    longint credit_high;
    longint credit_low;
    bounds(vc, t, ready_low, ready_high, credit_low, credit_high);
    if (ready_high < 1 || credit_high < 1 || !slot_allows(vc, t, 0)) return 0;
    if (ready_low >= 1 && credit_low >= 1 && slot_allows(vc, t, 1)) return 2;
    return 1;
  endfunction

  function automatic bit choice_allowed(input int unsigned vc, input longint unsigned t,
                                        input counters_t counters);
    int unsigned index;
    index = int'(t - first_state);
    if (eligible[index*MAX_VCS+vc] == 0) return 0;
    for (int w = 0; w < NV; w++) begin
      if (w == vc) continue;
      if (eligible[index*MAX_VCS+w] == 2 && precedes(w, vc, counters)) return 0;
    end
    return 1;
  endfunction

  // Counter values that the MAC may have used in state cycle t, the first of them sure. An
  // END decoded after t + BW_LEAD may have waited behind other words in the transmit
  // pipeline, so the counters with and without it are both tried, up to the SDF checked.
  function automatic void counter_options(input longint unsigned t, output counters_t options[$]);
    counters_t sure;
    options.delete();
    sure = bw_before;
    foreach (bw_end[i]) if (bw_end[i] <= t + BW_LEAD) sure = bw_after[i];
    options.push_back(sure);
    foreach (bw_end[i]) if (bw_end[i] > t + BW_LEAD) options.push_back(bw_after[i]);
  endfunction

  function automatic bit allowed_at(input int unsigned vc, input longint unsigned t);
    counters_t options[$];
    counter_options(t, options);
    foreach (options[i]) if (choice_allowed(vc, t, options[i])) return 1;
    return 0;
  endfunction

  function automatic string describe_state(input longint unsigned t, input counters_t counters);
    string text = "";
    int unsigned index;
    longint ready_low;
    longint ready_high;
    longint credit_low;
    longint credit_high;
    index = int'(t - first_state);
    for (int v = 0; v < NV; v++) begin
      bounds(v, t, ready_low, ready_high, credit_low, credit_high);
      text = {
        text,
        $sformatf(
            " vc%0d[p%0d bw %0d ready %0d..%0d credit %0d..%0d slot %b elig %0d]",
            v,
            priority_level[v],
            counter_of(
                counters, v
            ),
            ready_low,
            ready_high,
            credit_low,
            credit_high,
            mask_at[t%HISTORY][v],
            eligible[index*MAX_VCS+v]
        )
      };
    end
    return text;
  endfunction

  function automatic void check_start(input int unsigned vc);
    counters_t options[$];
    bit allowed = 0;
    bit old_allowed = 0;
    bit later_allowed = 0;
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned scan_from;
    int states;
    if (!check_enable || rst_n !== 1'b1 || cycle < holdoff_until + STATE_FAR ||
        cycle < 2 * HISTORY) begin
      skipped++;
      return;
    end
    if (unchecked_words > 0) begin
      skipped_resend++;
      return;
    end
    checked++;

    // state window
    latest = cycle - STATE_LATE;
    if (word_cycles.size() >= PIPE_WORDS) begin
      earliest = word_cycles[word_cycles.size()-PIPE_WORDS] - COLUMN_TO_MODEL - GRANT_STATE;
      pinned++;
    end else begin
      earliest = cycle - STATE_FAR;
    end
    if (earliest > latest) earliest = latest;
    window_sizes.push_back(int'(latest - earliest) + 1);
    if (window_sizes.size() > 4096) void'(window_sizes.pop_front());

    find_held();
    scan_from = earliest < cycle - OLD_EARLY ? earliest : cycle - OLD_EARLY;
    first_state = scan_from;
    states = int'(latest - scan_from) + 1;
    eligible = new[states * MAX_VCS];
    for (int index = 0; index < states; index++) begin
      for (int v = 0; v < NV; v++) eligible[index*MAX_VCS+v] = eligibility(v, scan_from + index);
    end

    for (longint unsigned t = earliest; t <= latest && !allowed; t++) begin
      if (allowed_at(vc, t)) begin
        allowed = 1;
        if (t == earliest) begin
          for (longint unsigned u = earliest + 1; u <= latest; u++)
          if (allowed_at(vc, u)) later_allowed = 1;
          if (!later_allowed) earliest_only++;
        end
      end
    end
    if (trace)
      tb_note($sformatf(
              "%s: vc%0d SDF decoded in %0d, state window %0d to %0d, %s",
              NAME,
              vc,
              cycle,
              earliest,
              latest,
              allowed ? "allowed" : "not allowed"
              ));
    if (allowed) return;

    for (longint unsigned t = cycle - OLD_EARLY; t <= cycle - OLD_LATE; t++)
    if (allowed_at(vc, t)) old_allowed = 1;
    if (old_allowed) old_window_passes++;
    faults++;
    tb_error($sformatf(
             "%s: frame of vc%0d decoded in cycle %0d was not the arbiter's choice for any state from cycle %0d to %0d%s",
             NAME,
             vc,
             cycle,
             earliest,
             latest,
             old_allowed ? " (the former window would accept it)" : ""
             ));
    if (faults <= 5) begin
      counter_options(earliest, options);
      tb_note($sformatf(
              "%s: state of cycle %0d:%s", NAME, earliest, describe_state(earliest, options[0])));
      counter_options(latest, options);
      tb_note($sformatf(
              "%s: state of cycle %0d:%s", NAME, latest, describe_state(latest, options[0])));
    end
  endfunction

  function automatic string summary();
    int widest = 0;
    longint total = 0;
    foreach (window_sizes[i]) begin
      total += window_sizes[i];
      if (window_sizes[i] > widest) widest = window_sizes[i];
    end
    return $sformatf(
        "%s: %0d new data frames, %0d checked (%0d placed by the words ahead, mean window %0.1f, widest %0d, %0d allowed at the earliest cycle only), %0d skipped, %0d skipped after aborts, %0d aborts, %0d NACKs sent, %0d restarts, %0d faults (%0d within the former window)",
        NAME,
        frames.size(),
        checked,
        pinned,
        window_sizes.size() == 0 ? 0.0 : real'(total) / real'(window_sizes.size()),
        widest,
        earliest_only,
        skipped,
        skipped_resend,
        aborts,
        nacks_sent,
        dll_restarts,
        faults,
        old_window_passes
    );
  endfunction

  // MAIN
  function automatic bit lane_layer_word(input sdl_word_t w);
    if (!is_cw(w)) return 0;
    case (cw_of(
        w.data
    ))
      CW_INIT1, CW_INIT2, CW_INIT3, CW_LOS, CW_STANDBY: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_fill(input sdl_word_t w);
    return is_cw(w) && cw_of(w.data) inside {CW_IDLE, CW_CC};
  endfunction

  always @(posedge clk) begin
    bit abort_seen;
    cycle++;
    if (rst_n !== 1'b1) begin
      out_of_reset = 0;
      core_reset();
    end else if (!out_of_reset) begin
      out_of_reset = 1;
      zero_cycle = cycle + 1;
      period_base = zero_cycle + 1;
      next_cut = slot_period == 0 ? 0 : period_base + slot_period;
      holdoff_until = cycle + RESTART_HOLDOFF;
    end
    if (!restart_pending) restart_done = 0;
    if (far_restarts != far_restarts_seen) begin
      far_restarts_seen = far_restarts;
      far_epoch = cycle;
      foreach (acked_credit[v]) acked_credit[v] = 0;
    end

    if (rst_n === 1'b1) apb_step();
    for (int v = 0; v < NV; v++) begin
      if (s_axis_req[v].tvalid === 1'b1 && s_axis_rsp[v].tready === 1'b1) begin
        accepted[v] += beat_words(s_axis_req[v]);
        if (s_axis_req[v].tlast === 1'b1) begin
          packet_ends[v].push_back(accepted[v]);
          if (packet_ends[v].size() > 256) void'(packet_ends[v].pop_front());
        end
      end
      accepted_at[cycle%HISTORY][v] = accepted[v];
      far_at[cycle%HISTORY][v] = far_credit[v];
    end
    settle_bases();
    if (out_of_reset) slot_step();
    else mask_at[cycle%HISTORY] = '1;
    underuse_step();

    abort_seen = 0;
    for (int l = 0; l < NL; l++) begin
      if (tx_en[l] !== 1'b1) lane_down[l] = 1'b1;
      if (word_valid[l] !== 1'b1) continue;
      if (word_err[l]) begin
        note_cut();
        data_open  = 0;
        other_open = 0;
        bc_open    = 0;
      end else if (is_cw(word[l]) && cw_of(word[l].data) == CW_ALIGN) begin
        if (word[l].data[20]) abort_seen = 1;
      end else if (lane_layer_word(word[l])) begin
        lane_down[l] = 1'b1;
      end else if (!is_fill(word[l])) begin
        lane_down[l] = 1'b0;
        take_word(word[l]);
      end
    end
    if (lane_down == '1 && restart_pending && !restart_done) restart_armed = 1;
    if (abort_seen) begin
      aborts++;
      if (trace) tb_note($sformatf("%s: abort in %0d", NAME, cycle));
      note_cut();
      data_open  = 0;
      other_open = 0;
      bc_open    = 0;
      unchecked_words = PIPE_WORDS + 2;
    end
    for (int v = 0; v < MAX_VCS; v++) acked_at[cycle%HISTORY][v] = acked_credit[v];
  end

endmodule
