// Cycle model of the medium access controller, written from its chapter of the specification.
package tb_mac_model_pkg;
  import sdl_pkg::*;

  localparam int unsigned CREDIT_MAX = 4095;
  localparam int unsigned LEN_MAX = 64;

  // inputs of one cycle
  typedef struct {
    bit fct_valid;
    int unsigned fct_vc;
    int unsigned fct_mult;
    int unsigned words_ready[MAX_VCS];
    int unsigned retry_free;
    bit grant_take;
    int unsigned take_words;  // txb_take
    int unsigned take_vc;  // txb_vc
    bit refund_valid;
    int unsigned refund_vc;
    int unsigned refund_words;
    bit done_valid;
    int unsigned done_vc;
    int unsigned done_words;
    bit dll_reset;
    bit link_up;
    bit slot_tick;
    bit slot_external;
    int unsigned slot_period;
    int unsigned priority_level[MAX_VCS];
    int unsigned reservation[MAX_VCS];
    int bw_max[MAX_VCS];
    int bw_min[MAX_VCS];
    int unsigned under_time[MAX_VCS];
    bit slot_wr_valid;
    int unsigned slot_wr_index;
    bit [MAX_VCS-1:0] slot_wr_mask;
  } mac_in_t;

  // outputs of one cycle
  typedef struct {
    bit grant_valid;
    int unsigned grant_vc;
    int unsigned grant_len;
    int unsigned credit[MAX_VCS];
    bit slot_cut;
    int unsigned slot;
    bit [MAX_VCS-1:0] slot_mask;
    bit [MAX_VCS-1:0] overuse;
    bit [MAX_VCS-1:0] underuse;
  } mac_out_t;

  // result of the eligibility and precedence step for one cycle
  typedef struct {
    bit found;
    int unsigned vc;
    int unsigned len;
  } choice_t;

  class mac_model;
    int unsigned nv;

    // far-end credit and the two word counts
    int unsigned credit[MAX_VCS];
    int unsigned untaken[MAX_VCS];
    int unsigned taken[MAX_VCS];
    bit refund_late_valid;  // refund of the cycle before, still to be credited
    int unsigned refund_late_vc;
    int unsigned refund_late_words;
    int unsigned took_words[MAX_VCS];  // txb_take words of the cycle before, per VC
    int unsigned reported[MAX_VCS];  // frame_done and refund words of the cycle before

    // retry room
    int unsigned room;
    int unsigned take_len[3];  // takes of this cycle and the two before, 0 for none

    // slots
    bit [MAX_VCS-1:0] slot_table[SLOTS];
    int unsigned slot;
    bit [MAX_VCS-1:0] mask;
    bit cut;
    bit advance;  // the slot moves at the end of this cycle
    int unsigned timer;
    bit tick_1;  // slot_tick one and two cycles ago
    bit tick_2;

    // bandwidth credit
    int bw[MAX_VCS];
    bit bw_pending;
    int bw_delta[MAX_VCS];
    bit [MAX_VCS-1:0] overuse;
    bit [MAX_VCS-1:0] underuse;
    int unsigned at_max_run[MAX_VCS];
    bit underuse_done[MAX_VCS];

    // grant pipeline
    choice_t choice_1;  // computed one and two cycles ago
    choice_t choice_2;
    bit stale_1;  // an event one and two cycles ago
    bit stale_2;

    function new(int unsigned vcs);
      nv = vcs;
      reset();
    endfunction

    function bit [MAX_VCS-1:0] all_vcs();
      return MAX_VCS'((1 << nv) - 1);
    endfunction

    function void reset();
      foreach (credit[v]) begin
        credit[v] = 0;
        untaken[v] = 0;
        taken[v] = 0;
        took_words[v] = 0;
        reported[v] = 0;
        bw[v] = 0;
        bw_delta[v] = 0;
        at_max_run[v] = 0;
        underuse_done[v] = 0;
      end
      refund_late_valid = 0;
      room = 0;
      foreach (take_len[i]) take_len[i] = 0;
      foreach (slot_table[s]) slot_table[s] = all_vcs();
      slot = 0;
      mask = all_vcs();
      cut = 0;
      advance = 0;
      timer = 0;
      tick_1 = 0;
      tick_2 = 0;
      bw_pending = 0;
      overuse = '0;
      underuse = '0;
      choice_1 = '{found: 0, vc: 0, len: 0};
      choice_2 = '{found: 0, vc: 0, len: 0};
      stale_1 = 1;
      stale_2 = 1;
    endfunction

    static function int unsigned min3(int unsigned a, int unsigned b, int unsigned c);
      int unsigned m;
      m = a < b ? a : b;
      return m < c ? m : c;
    endfunction

    // outputs of the current cycle
    function mac_out_t outputs();
      mac_out_t o;
      o.grant_valid = choice_2.found && !stale_1 && !stale_2;
      o.grant_vc = choice_2.vc;
      o.grant_len = choice_2.len;
      foreach (o.credit[v]) o.credit[v] = v < nv ? credit[v] : 0;
      o.slot_cut = cut;
      o.slot = slot;
      o.slot_mask = mask;
      o.overuse = overuse;
      o.underuse = underuse;
      return o;
    endfunction

    // untaken count less the words taken in the cycle before
    function int unsigned held(int unsigned v);
      return untaken[v] > took_words[v] ? untaken[v] - took_words[v] : 0;
    endfunction

    // eligibility, length and precedence from the state of this cycle
    function choice_t choose(const ref mac_in_t in);
      choice_t c;
      int unsigned best_prio;
      int best_bw;
      c = '{found: 0, vc: 0, len: 0};
      best_prio = 0;
      best_bw = 0;
      for (int unsigned v = 0; v < nv; v++) begin
        int unsigned ready_len;
        int unsigned len;
        bit wins;
        ready_len = in.words_ready[v] > held(v) ? in.words_ready[v] - held(v) : 0;
        len = min3(ready_len, credit[v], room);
        len = len < LEN_MAX ? len : LEN_MAX;
        if (!mask[v] || len == 0) continue;
        if (!c.found) wins = 1;
        else if (in.priority_level[v] != best_prio) wins = in.priority_level[v] > best_prio;
        else wins = bw[v] > best_bw;
        if (wins) begin
          c = '{found: 1, vc: v, len: len};
          best_prio = in.priority_level[v];
          best_bw = bw[v];
        end
      end
      return c;
    endfunction

    // advance by one cycle with the inputs of this cycle
    function void step(const ref mac_in_t in);
      mac_out_t o;
      bit take;
      int unsigned take_vc;
      int unsigned take_words;
      bit expire;
      bit next_advance;
      int unsigned next_slot;
      bit [MAX_VCS-1:0] next_mask;
      bit mask_event;
      int unsigned recent;
      choice_t c;

      o = outputs();
      take = in.grant_take && o.grant_valid && !in.dll_reset;
      take_vc = o.grant_vc;
      take_words = o.grant_len;
      c = choose(in);

      // slot of the next cycle
      next_slot = advance ? (slot + 1) % SLOTS : slot;
      next_mask = slot_table[next_slot];
      mask_event = advance || next_mask != mask;

      // credit and word counts
      begin
        int unsigned next_credit [MAX_VCS];
        int unsigned next_untaken[MAX_VCS];
        int unsigned next_taken  [MAX_VCS];
        for (int unsigned v = 0; v < nv; v++) begin
          int gained;
          int spent;
          int open_words;
          int left;
          gained = credit[v];
          if (in.fct_valid && in.fct_vc == v) gained += 16 * in.fct_mult;
          if (refund_late_valid && refund_late_vc == v) begin
            open_words = untaken[v] + taken[v];
            gained += refund_late_words < open_words ? refund_late_words : open_words;
          end
          spent = (take && take_vc == v) ? take_words : 0;
          if (spent >= gained) next_credit[v] = 0;
          else if (gained - spent > CREDIT_MAX) next_credit[v] = CREDIT_MAX;
          else next_credit[v] = gained - spent;

          // a report takes from the taken count first and the rest from the untaken count
          left = int'(untaken[v]) + spent - int'(took_words[v]);
          if (reported[v] > taken[v]) begin
            left -= int'(reported[v] - taken[v]);
            next_taken[v] = took_words[v];
          end else begin
            next_taken[v] = taken[v] - reported[v] + took_words[v];
          end
          next_untaken[v] = left > 0 ? left : 0;
        end
        for (int unsigned v = 0; v < nv; v++) begin
          credit[v]  = in.dll_reset ? 0 : next_credit[v];
          untaken[v] = in.dll_reset ? 0 : next_untaken[v];
          taken[v]   = in.dll_reset ? 0 : next_taken[v];
        end
      end

      // takes and reports reach the word counts one cycle late, and a peer reset drops them
      foreach (took_words[v]) begin
        took_words[v] = 0;
        reported[v]   = 0;
      end
      if (!in.dll_reset) begin
        if (in.take_words != 0) took_words[in.take_vc] = in.take_words;
        if (in.done_valid) reported[in.done_vc] += in.done_words;
        if (in.refund_valid) reported[in.refund_vc] += in.refund_words;
      end
      refund_late_valid = in.refund_valid && !in.dll_reset;
      refund_late_vc = in.refund_vc;
      refund_late_words = in.refund_words;

      // retry room: free space less the latest take of this cycle or the two before
      take_len[2] = take_len[1];
      take_len[1] = take_len[0];
      take_len[0] = take ? take_words : 0;
      recent = take_len[0] != 0 ? take_len[0] : take_len[1] != 0 ? take_len[1] : take_len[2];
      if (in.retry_free <= recent) room = 0;
      else room = (in.retry_free - recent) < LEN_MAX ? in.retry_free - recent : LEN_MAX;

      // grant pipeline
      choice_2 = choice_1;
      choice_1 = c;
      stale_2  = stale_1;
      stale_1  = take || mask_event || in.dll_reset || !in.link_up;

      // under-use: pulse after under_time + 1 cycles in a row at the maximum
      underuse = '0;
      for (int unsigned v = 0; v < nv; v++) begin
        if (bw[v] >= in.bw_max[v]) begin
          at_max_run[v]++;
          if (in.under_time[v] != 0 && at_max_run[v] == in.under_time[v] + 1
              && !underuse_done[v]) begin
            underuse[v] = 1;
            underuse_done[v] = 1;
          end
        end else begin
          at_max_run[v] = 0;
          underuse_done[v] = 0;
        end
      end

      // bandwidth credit: second stage applies the change of the frame before
      overuse = '0;
      if (bw_pending) begin
        for (int unsigned v = 0; v < nv; v++) begin
          int sum;
          sum = bw[v] + bw_delta[v];
          if (sum >= in.bw_max[v]) begin
            bw[v] = in.bw_max[v];
          end else if (sum <= in.bw_min[v]) begin
            overuse[v] = bw[v] > in.bw_min[v];
            bw[v] = in.bw_min[v];
          end else begin
            bw[v] = sum;
          end
        end
      end
      bw_pending = in.done_valid;
      if (in.done_valid) begin
        for (int unsigned v = 0; v < nv; v++) begin
          bw_delta[v] = int'(in.reservation[v] * in.done_words);
          if (v == in.done_vc) bw_delta[v] -= int'(256 * in.done_words);
        end
      end

      // slot timer and tick
      expire = in.slot_period != 0 && timer + 1 >= in.slot_period;
      if (in.slot_external) next_advance = tick_1 && !tick_2;
      else next_advance = expire;
      if (in.slot_external || expire) timer = 0;
      else if (in.slot_period != 0) timer++;
      tick_2 = tick_1;
      tick_1 = in.slot_tick;

      // slot registers
      cut = advance;
      slot = next_slot;
      mask = next_mask;
      advance = next_advance;
      if (in.slot_wr_valid) slot_table[in.slot_wr_index] = in.slot_wr_mask & all_vcs();
    endfunction

  endclass

endpackage
