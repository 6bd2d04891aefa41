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
    input axis_req_t [NV-1:0] s_axis_req,
    input axis_rsp_t [NV-1:0] s_axis_rsp,
    input logic slot_tick,
    input longint unsigned far_credit[sdl_pkg::MAX_VCS],  // credit of the far end's new FCTs
    input int unsigned far_delay,  // cable cycles from the far end
    input bit check_enable
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  // PIPELINE FIGURES
  // A frame start loaded by sdl_rtx in cycle x reaches the lanes in x + 2 or x + 3 (strobe
  // phase), is on the PHY two cycles later and is decoded here three cycles after that.
  // Words already loaded ahead of it (the rest of the output stage, the gearbox queue and a
  // CC or ALIGN column) can add up to LOAD_EXTRA. The grant follows the state of two cycles
  // before the load.
  localparam int unsigned PHY_TO_MODEL = 3;
  localparam int unsigned LOAD_TO_MODEL = 7;
  localparam int unsigned LOAD_EXTRA = NL > 1 ? 9 : 13;
  localparam int unsigned GRANT_STATE = 2;
  localparam int unsigned WINDOW_EARLY = LOAD_TO_MODEL + LOAD_EXTRA + GRANT_STATE + 1;
  localparam int unsigned WINDOW_LATE = LOAD_TO_MODEL + GRANT_STATE - 1;
  // An END decoded in cycle e reaches the bandwidth counters at about e - 4, and the grant
  // that follows it on the line used the counters of about two cycles before its own load.
  // Frames whose END lies in the band below may or may not have been counted.
  localparam int unsigned BW_SURE = 8;  // END at or before s - 8 is counted
  localparam int unsigned BW_NEVER = 2;  // END after s - 2 is not counted
  localparam int unsigned FAR_EXTRA = 40;  // FCT decode to credit, upper bound
  localparam int unsigned HISTORY = 512;

  // REGISTER COPIES
  int unsigned priority_level[MAX_VCS];
  int unsigned reservation[MAX_VCS];
  int bw_max[MAX_VCS];
  int bw_min[MAX_VCS];
  int unsigned under_time[MAX_VCS];
  bit slot_external = 0;
  int unsigned slot_period = 31250;
  logic [MAX_VCS-1:0] slot_table[SLOTS];
  longint unsigned holdoff_until = 0;
  int unsigned slot_tolerance = 1;

  initial begin
    for (int v = 0; v < MAX_VCS; v++) begin
      priority_level[v] = v == 0 ? 7 : 0;
      reservation[v] = 256 / NV;
      bw_max[v] = 32767;
      bw_min[v] = -32768;
      under_time[v] = 16'hFFFF;
    end
    foreach (slot_table[s]) slot_table[s] = '1;
  end

  function automatic int signed16(input logic [15:0] value);
    return int'($signed(value));
  endfunction

  // Called by a test after each APB write of this end, with the register map offsets.
  function automatic void write_register(input logic [11:0] address, input logic [31:0] value);
    int unsigned v;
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

  // CYCLES AND HISTORY
  // cycle counts clk edges, and the state "of cycle t" is what the MAC sees in that cycle
  longint unsigned cycle = 0;
  longint unsigned zero_cycle = 0;  // first cycle after reset
  bit out_of_reset = 0;
  longint unsigned accepted[MAX_VCS];  // words accepted on the port, cumulative
  longint unsigned accepted_at[HISTORY][MAX_VCS];
  longint unsigned far_at[HISTORY][MAX_VCS];
  logic [MAX_VCS-1:0] mask_at[HISTORY];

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
  counters_t bw_after[$];  // counters after each new data frame, in END order
  longint unsigned bw_end[$];
  longint unsigned overuse_events[MAX_VCS][$];
  longint unsigned underuse_events[MAX_VCS][$];
  longint unsigned at_max_since[MAX_VCS];
  bit at_max[MAX_VCS];
  bit underuse_flagged[MAX_VCS];

  initial begin
    foreach (bw[v]) begin
      bw[v] = 0;
      at_max[v] = 0;
      underuse_flagged[v] = 0;
    end
  end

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
    bw_after.push_back(counters);
    bw_end.push_back(decoded);
    while (bw_after.size() > 16) begin
      void'(bw_after.pop_front());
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
      sent[frame.vc] += open_words;
      frames_per_vc[frame.vc]++;
      bw_update(frame.vc, open_words, cycle);
    end
    if (is_new(seq)) last_d = seq;
    data_open  = 0;
    other_open = 0;
  endfunction

  function automatic void take_word(input sdl_word_t w);
    if (is_cw(w)) begin
      case (cw_of(
          w.data
      ))
        CW_SDF: begin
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
          data_open  = 0;
          other_open = 1;
          open_param = cw_param(w.data);
          open_words = 0;
          if (cw_of(w.data) == CW_SIF) open_param[SEQ_W-1:0] = last_d;
          else fct_starts.push_back(cycle);
          if (fct_starts.size() > 256) void'(fct_starts.pop_front());
        end
        CW_SBF:  bc_open = 1;
        CW_END: begin
          if (bc_open) bc_open = 0;
          else if (data_open || other_open) close_frame();
        end
        default: ;
      endcase
    end else if (!bc_open && data_open) begin
      open_words++;
    end
  endfunction

  // ARBITRATION CHECK
  // Every VC has an upper and a lower bound on its words ready less the held words and on
  // its credit. The chosen VC must have been possible (upper bounds at least 1, slot
  // allowed at some cycle near the state cycle), and no VC that was surely eligible (lower
  // bounds at least 1, slot allowed throughout) may take precedence over it.
  int unsigned checked = 0;
  int unsigned nominal_match = 0;
  int unsigned skipped = 0;
  int unsigned faults = 0;
  localparam int unsigned WINDOW = WINDOW_EARLY - WINDOW_LATE + 1;
  int eligible[WINDOW][MAX_VCS];  // 2 sure, 1 possible, 0 not, by cycle in the window
  longint held[MAX_VCS];
  bit recent_cut[MAX_VCS];

  function automatic int counter_of(input counters_t counters, input int unsigned vc);
    return int'($signed(counters[vc]));
  endfunction

  function automatic bit precedes(input int unsigned a, input int unsigned b,
                                  input counters_t counters);
    if (priority_level[a] != priority_level[b]) return priority_level[a] > priority_level[b];
    if (counters[a] != counters[b]) return counter_of(counters, a) > counter_of(counters, b);
    return a < b;
  endfunction

  function automatic longint far_words(input int unsigned vc, input longint unsigned when);
    if (when + HISTORY <= cycle || when > cycle) return 0;
    return longint'(far_at[when%HISTORY][vc]);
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

  // Words of recent frames on a VC may still be held by the MAC, and a frame that may have
  // been cut has its refund outstanding.
  function automatic void find_held();
    foreach (held[v]) begin
      held[v] = 0;
      recent_cut[v] = 0;
    end
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].finish + 24 < cycle) break;
      held[frames[i].vc] += frames[i].words;
      if (frames[i].cut_possible) recent_cut[frames[i].vc] = 1;
    end
    foreach (held[v]) if (recent_cut[v]) held[v] += MAX_FRAME_WORDS;
  endfunction

  function automatic int eligibility(input int unsigned vc, input longint unsigned t);
    longint ready_high;
    longint ready_low;
    longint credit_high;
    longint credit_low;
    ready_high  = longint'(accepted_at[t%HISTORY][vc]) - longint'(sent[vc]);
    ready_low   = ready_high - held[vc];
    credit_high = far_words(vc, t - far_delay) - longint'(sent[vc]);
    credit_low  = far_words(vc, t - far_delay - FAR_EXTRA) - longint'(sent[vc]);
    if (recent_cut[vc]) credit_low -= MAX_FRAME_WORDS;
    if (ready_high < 1 || credit_high < 1 || !slot_allows(vc, t, 0)) return 0;
    if (ready_low >= 1 && credit_low >= 1 && slot_allows(vc, t, 1)) return 2;
    return 1;
  endfunction

  function automatic bit choice_allowed(input int unsigned vc, input int unsigned index,
                                        input counters_t counters);
    if (eligible[index][vc] == 0) return 0;
    for (int w = 0; w < NV; w++) begin
      if (w == vc) continue;
      if (eligible[index][w] == 2 && precedes(w, vc, counters)) return 0;
    end
    return 1;
  endfunction

  function automatic string describe_state(input int unsigned index, input counters_t counters);
    longint unsigned t;
    string text = "";
    t = cycle - WINDOW_EARLY + index;
    for (int v = 0; v < NV; v++) begin
      text = {
        text,
        $sformatf(
            " vc%0d[p%0d bw %0d ready %0d credit %0d slot %b elig %0d]",
            v,
            priority_level[v],
            counter_of(
                counters, v
            ),
            longint'(accepted_at[t%HISTORY][v]) - longint'(sent[v]),
            far_words(
                v, t - far_delay
            ) - longint'(sent[v]),
            mask_at[t%HISTORY][v],
            eligible[index][v]
        )
      };
    end
    return text;
  endfunction

  function automatic void check_start(input int unsigned vc);
    counters_t options[$];
    counters_t sure;
    bit allowed = 0;
    int unsigned nominal;
    if (!check_enable || cycle < holdoff_until + WINDOW_EARLY || cycle < 2 * HISTORY) begin
      skipped++;
      return;
    end
    checked++;

    // bandwidth counters with and without the frames in the band
    sure = '0;
    for (int i = 0; i < bw_end.size(); i++) if (bw_end[i] + BW_SURE <= cycle) sure = bw_after[i];
    options.push_back(sure);
    for (int i = 0; i < bw_end.size(); i++) begin
      if (bw_end[i] + BW_SURE > cycle && bw_end[i] + BW_NEVER <= cycle)
        options.push_back(bw_after[i]);
    end

    find_held();
    for (int index = 0; index < WINDOW; index++) begin
      for (int v = 0; v < NV; v++) begin
        eligible[index][v] = eligibility(v, cycle - WINDOW_EARLY + index);
      end
    end

    nominal = WINDOW / 2;
    if (choice_allowed(vc, nominal, options[0])) nominal_match++;
    for (int index = 0; index < WINDOW && !allowed; index++) begin
      foreach (options[i]) begin
        if (choice_allowed(vc, index, options[i])) begin
          allowed = 1;
          break;
        end
      end
    end
    if (!allowed) begin
      faults++;
      tb_error($sformatf(
               "%s: frame of vc%0d decoded in cycle %0d was not the arbiter's choice for any state from cycle %0d to %0d",
               NAME,
               vc,
               cycle,
               cycle - WINDOW_EARLY,
               cycle - WINDOW_LATE
               ));
      if (faults <= 5)
        tb_note($sformatf(
                "%s: state of cycle %0d:%s",
                NAME,
                cycle - WINDOW_EARLY + nominal,
                describe_state(
                    nominal, options[0]
                )
                ));
    end
  endfunction

  function automatic string summary();
    return $sformatf(
        "%s: %0d new data frames, %0d checked, %0d matched at the nominal cycle, %0d skipped, %0d faults",
        NAME,
        frames.size(),
        checked,
        nominal_match,
        skipped,
        faults
    );
  endfunction

  // MAIN
  always @(posedge clk) begin
    bit abort_seen;
    cycle++;
    if (rst_n !== 1'b1) begin
      out_of_reset = 0;
    end else if (!out_of_reset) begin
      out_of_reset = 1;
      zero_cycle = cycle + 1;
      period_base = zero_cycle + 1;
      next_cut = slot_period == 0 ? 0 : period_base + slot_period;
    end

    for (int v = 0; v < NV; v++) begin
      if (s_axis_req[v].tvalid === 1'b1 && s_axis_rsp[v].tready === 1'b1)
        accepted[v] += beat_words(s_axis_req[v]);
      accepted_at[cycle%HISTORY][v] = accepted[v];
      far_at[cycle%HISTORY][v] = far_credit[v];
    end
    if (out_of_reset) slot_step();
    else mask_at[cycle%HISTORY] = '1;
    underuse_step();

    abort_seen = 0;
    for (int l = 0; l < NL; l++) begin
      if (word_valid[l] !== 1'b1) continue;
      if (word_err[l]) begin
        data_open  = 0;
        other_open = 0;
        bc_open    = 0;
      end else if (is_cw(word[l]) && cw_of(word[l].data) == CW_ALIGN) begin
        if (word[l].data[20]) abort_seen = 1;
      end else begin
        take_word(word[l]);
      end
    end
    if (abort_seen) begin
      data_open  = 0;
      other_open = 0;
      bc_open    = 0;
    end
  end

endmodule
