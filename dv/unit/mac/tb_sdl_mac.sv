// Unit testbench of sdl_mac against its cycle model, with models of the frame builder,
// the TX buffers, the retry buffer and the far end around it.
module tb_sdl_mac;
  import sdl_pkg::*;
  import tb_mac_model_pkg::*;

  parameter bit LARGE = 1'b1;

  localparam sdl_cfg_t CFG = LARGE ? SDL_CFG_LARGE : SDL_CFG_SMALL;
  localparam int unsigned NV = CFG.num_vcs;
  localparam int unsigned DP = CFG.dp_words;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned SHARE_FRAMES = 10_000;
  localparam real SHARE_TOLERANCE = 0.02;  // of the reservation
  localparam int unsigned TOP_WARMUP = 4;  // frames before the top VC's buffer is full
  localparam int unsigned TOP_FRAMES = 200;
  localparam int unsigned FAR_LARGE_WORDS = 512;  // receive buffer per VC of a large far end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.6 clk = ~clk;

  // DUT
  sdl_fct_t fct_rx;
  logic [NV-1:0][CREDIT_W-1:0] txb_words_ready;
  logic [1:0] txb_take;
  logic [VC_W-1:0] txb_vc;
  logic [LEN_W+4:0] retry_free_words;
  sdl_grant_t grant;
  logic grant_take;
  sdl_vc_words_t refund;
  sdl_vc_words_t frame_done;
  logic dll_reset;
  logic link_up;
  logic slot_tick;
  logic slot_cut;
  logic [MAX_VCS-1:0] slot_mask;
  sdl_mac_ctrl_t ctrl;
  sdl_slot_wr_t slot_wr;
  logic slot_read;
  logic [SLOT_W-1:0] slot_read_index;
  logic [MAX_VCS-1:0] slot_read_mask;
  logic [NV-1:0][CREDIT_W-1:0] credit;
  sdl_mac_stat_t stat;

  sdl_mac #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fct_rx          (fct_rx),
      .txb_words_ready (txb_words_ready),
      .txb_take        (txb_take),
      .txb_vc          (txb_vc),
      .retry_free_words(retry_free_words),
      .grant           (grant),
      .grant_take      (grant_take),
      .refund          (refund),
      .frame_done      (frame_done),
      .dll_reset       (dll_reset),
      .link_up         (link_up),
      .slot_tick       (slot_tick),
      .slot_cut        (slot_cut),
      .slot_mask       (slot_mask),
      .ctrl            (ctrl),
      .slot_wr         (slot_wr),
      .slot_read       (slot_read),
      .slot_read_index (slot_read_index),
      .slot_read_mask  (slot_read_mask),
      .credit          (credit),
      .stat            (stat)
  );

  // KNOBS
  typedef struct {
    int unsigned cycles;
    int unsigned source_rate;  // percent per cycle and VC
    bit saturated;
    int unsigned take_rate;  // percent of offered grants taken
    int unsigned fct_rate;
    int unsigned stall_rate;  // percent of frame cycles without words
    int unsigned abort_rate;  // per mille per frame cycle
    int unsigned dll_rate;  // per 10,000 cycles
    int unsigned link_down_rate;  // per 10,000 cycles
    int unsigned slot_write_rate;  // per 10,000 cycles
    bit random_table;
    bit vc0_everywhere;  // random table keeps VC0 in every slot
    bit slot_external;
    int unsigned slot_period;
    int unsigned tick_period;
    bit random_priority;
    bit equal_priority;
    bit tight_limits;
    int unsigned under_time;
    int unsigned ack_delay_max;
    bit measure_share;
    int unsigned far_words;  // receive buffer per VC of the far end
    int unsigned far_vcs;  // RX VCs of the far end, FCTs for those we lack are ignored
    bit top_wins;  // one VC above the rest, checked to win every frame in full
  } knobs_t;

  knobs_t knobs;
  string test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic tb_error(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic int unsigned rand_below(input int unsigned n);
    return n == 0 ? 0 : $urandom % n;
  endfunction

  // NEIGHBOUR STATE
  int unsigned source_words[MAX_VCS];  // in the TX buffer, not taken
  int unsigned shown_words[MAX_VCS];  // registered copy shown on txb_words_ready
  int unsigned far_outstanding[MAX_VCS];  // credit announced by the far end, not yet used
  bit frame_active = 0;
  bit read_pending = 0;  // table read port driven in the last cycle
  bit [MAX_VCS-1:0] read_expected = '0;
  int unsigned frame_vc;
  int unsigned frame_len;
  int unsigned frame_sent;
  int unsigned retry_total;
  int unsigned retry_held = 0;  // words reserved in the retry buffer
  int unsigned retry_shown = 0;  // reservation as shown on retry_free_words
  int unsigned ack_at[$];  // cycles at which reserved words are acknowledged
  int unsigned ack_words[$];
  int unsigned link_down_until = 0;
  int unsigned tick_count = 0;

  // measurement
  longint unsigned share_words[MAX_VCS];
  int unsigned frames_done = 0;
  int unsigned takes = 0;
  int unsigned cuts = 0;
  int unsigned aborts = 0;
  int unsigned overuse_seen = 0;
  int unsigned underuse_seen = 0;
  int unsigned resets_seen = 0;
  int unsigned top_vc = 0;  // highest priority VC of the top_wins test
  int unsigned top_frames = 0;
  int unsigned unbuilt_fcts = 0;

  mac_model model;
  mac_in_t in;

  // CONFIGURATION
  // VC0 above the rest, bandwidth limits open, reservations left to the caller
  function automatic void ctrl_defaults(input int unsigned vcs, input int unsigned under_time);
    ctrl = '0;
    for (int v = 0; v < vcs; v++) begin
      ctrl.priority_level[v] = (v == 0) ? 3'd7 : 3'd0;
      ctrl.bw_max[v] = 16'h7FFF;
      ctrl.bw_min[v] = 16'h8000;
      ctrl.under_time[v] = 16'(under_time);
    end
  endfunction

  task automatic configure();
    int unsigned left;
    ctrl_defaults(NV, knobs.under_time);
    if (knobs.random_priority) begin
      for (int v = 0; v < NV; v++) ctrl.priority_level[v] = 3'(rand_below(8));
    end
    if (knobs.equal_priority) begin
      for (int v = 0; v < NV; v++) ctrl.priority_level[v] = 3'd2;
    end
    // VC3 at 5 and VC2 at 2 over the rest at 0 to 2 in the large build, VC1 at 7 over VC0
    // at 5 in the small build
    if (knobs.top_wins) begin
      top_vc = NV > 3 ? 3 : NV - 1;
      for (int v = 0; v < NV; v++) ctrl.priority_level[v] = 3'(rand_below(3));
      if (NV > 3) begin
        ctrl.priority_level[2] = 3'd2;
        ctrl.priority_level[3] = 3'd5;
      end else begin
        ctrl.priority_level[0] = 3'd5;
        ctrl.priority_level[NV-1] = 3'd7;
      end
    end
    // reservations that add up to 256, each at least 8
    left = 256;
    for (int v = 0; v < NV; v++) begin
      int unsigned share;
      if (v == NV - 1) share = left;
      else share = 8 + rand_below(left - 8 * (NV - v) + 1);
      if (share > 255) share = 255;
      ctrl.reservation[v] = 8'(share);
      left -= share;
    end
    if (knobs.tight_limits) begin
      for (int v = 0; v < NV; v++) begin
        ctrl.bw_max[v] = 16'(200 + rand_below(3000));
        ctrl.bw_min[v] = 16'(-int'(200 + rand_below(6000)));
      end
    end
    ctrl.slot_external = knobs.slot_external;
    ctrl.slot_period   = 20'(knobs.slot_period);
  endtask

  function automatic void fill_inputs_from_ctrl();
    in.slot_external = ctrl.slot_external;
    in.slot_period   = ctrl.slot_period;
    for (int v = 0; v < MAX_VCS; v++) begin
      in.priority_level[v] = ctrl.priority_level[v];
      in.reservation[v] = ctrl.reservation[v];
      in.bw_max[v] = int'($signed(ctrl.bw_max[v]));
      in.bw_min[v] = int'($signed(ctrl.bw_min[v]));
      in.under_time[v] = ctrl.under_time[v];
    end
  endfunction

  // every model input idle
  function automatic void idle_inputs();
    fill_inputs_from_ctrl();
    in.fct_valid = 0;
    in.fct_vc = 0;
    in.fct_mult = 0;
    in.grant_take = 0;
    in.refund_valid = 0;
    in.refund_vc = 0;
    in.refund_words = 0;
    in.done_valid = 0;
    in.done_vc = 0;
    in.done_words = 0;
    in.dll_reset = 0;
    in.link_up = 1;
    in.slot_tick = 0;
    in.slot_wr_valid = 0;
    in.slot_wr_index = 0;
    in.slot_wr_mask = '0;
    in.take_words = 0;
    in.take_vc = 0;
    for (int v = 0; v < MAX_VCS; v++) in.words_ready[v] = 0;
    in.retry_free = retry_total;
  endfunction

  // every DUT input idle
  function automatic void idle_ports(input int unsigned retry_free);
    fct_rx = '0;
    txb_words_ready = '0;
    retry_free_words = (LEN_W + 5)'(retry_free);
    grant_take = 0;
    txb_take = '0;
    txb_vc = '0;
    refund = '0;
    frame_done = '0;
    dll_reset = 0;
    link_up = 1;
    slot_tick = 0;
    slot_wr = '0;
    slot_read = 0;
    slot_read_index = '0;
  endfunction

  // CHECK OUTPUTS AGAINST THE MODEL
  task automatic compare();
    mac_out_t e;
    e = model.outputs();
    if (grant.valid != e.grant_valid) begin
      tb_error($sformatf(
               "grant.valid %0d, model %0d (vc %0d len %0d)",
               grant.valid,
               e.grant_valid,
               e.grant_vc,
               e.grant_len
               ));
    end else if (e.grant_valid && (grant.vc != e.grant_vc || grant.len != e.grant_len)) begin
      tb_error(
          $sformatf(
          "grant vc %0d len %0d, model vc %0d len %0d", grant.vc, grant.len, e.grant_vc, e.grant_len
          ));
    end
    for (int v = 0; v < NV; v++) begin
      if (credit[v] != e.credit[v]) begin
        tb_error($sformatf("credit of VC %0d is %0d, model %0d", v, credit[v], e.credit[v]));
      end
    end
    if (slot_cut != e.slot_cut || stat.slot != e.slot || slot_mask != e.slot_mask) begin
      tb_error($sformatf(
               "slot cut %0d slot %0d mask %b, model cut %0d slot %0d mask %b",
               slot_cut,
               stat.slot,
               slot_mask,
               e.slot_cut,
               e.slot,
               e.slot_mask
               ));
    end
    if (slot_read_mask != (read_pending ? read_expected : '0)) begin
      tb_error($sformatf(
               "table read %b, model %b (read %0d)", slot_read_mask, read_expected, read_pending));
    end
    if (stat.ev_overuse != e.overuse || stat.ev_underuse != e.underuse) begin
      tb_error($sformatf(
               "over-use %b under-use %b, model %b %b",
               stat.ev_overuse,
               stat.ev_underuse,
               e.overuse,
               e.underuse
               ));
    end
  endtask

  // ONE CYCLE OF THE NEIGHBOURS
  // frame_done for the frame in progress, acknowledged after a random delay
  function automatic void report_done(input int unsigned words);
    in.done_valid = 1;
    in.done_vc = frame_vc;
    in.done_words = words;
    ack_at.push_back(cycle + 1 + rand_below(knobs.ack_delay_max));
    ack_words.push_back(words);
    frame_active = 0;
  endfunction

  // one FCT for a random part of the room that the far end has on a VC, in words
  function automatic int unsigned send_fct(input int unsigned vc, input int unsigned room);
    int unsigned mult;
    if (room < FCT_UNIT_WORDS) return 0;
    mult = room / FCT_UNIT_WORDS;
    if (mult > FCT_MAX_MULT) mult = FCT_MAX_MULT;
    mult = 1 + rand_below(mult);
    in.fct_valid = 1;
    in.fct_vc = vc;
    in.fct_mult = mult;
    if (vc >= NV) unbuilt_fcts++;
    return mult * FCT_UNIT_WORDS;
  endfunction

  task automatic drive_cycle();
    bit take;
    bit abort_frame;
    int unsigned room_now;

    idle_inputs();
    in.take_vc = rand_below(MAX_VCS);  // ignored without words

    // peer reset and link state
    if (rand_below(10_000) < knobs.dll_rate) begin
      in.dll_reset = 1;
      resets_seen++;
    end
    if (rand_below(10_000) < knobs.link_down_rate) begin
      link_down_until = cycle + 5 + rand_below(60);
    end
    in.link_up = cycle >= link_down_until;

    // frame in progress: words, slot cut, abort and report
    if (frame_active && !in.dll_reset) begin
      abort_frame = frame_sent < frame_len && rand_below(1000) < knobs.abort_rate;
      if (abort_frame) begin
        in.refund_valid = 1;
        in.refund_vc = frame_vc;
        in.refund_words = frame_len;
        source_words[frame_vc] += frame_sent;
        retry_held -= frame_len;
        frame_active = 0;
        aborts++;
      end else if (slot_cut && !slot_mask[frame_vc] && frame_sent != 0 && frame_sent < frame_len)
          begin
        in.refund_valid = 1;
        in.refund_vc = frame_vc;
        in.refund_words = frame_len - frame_sent;
        retry_held -= frame_len - frame_sent;
        report_done(frame_sent);
        cuts++;
      end else if (frame_sent == frame_len) begin
        report_done(frame_len);
      end else if (rand_below(100) >= knobs.stall_rate) begin
        int unsigned count;
        count = frame_len - frame_sent < DP ? frame_len - frame_sent : DP;
        if (source_words[frame_vc] < count) begin
          tb_error($sformatf("VC %0d was granted words that its TX buffer does not hold", frame_vc
                   ));
          count = source_words[frame_vc];
        end
        source_words[frame_vc] -= count;
        frame_sent += count;
        in.take_words = count;
        in.take_vc = frame_vc;
      end
    end
    if (in.done_valid) begin
      if (far_outstanding[in.done_vc] < in.done_words) begin
        tb_error($sformatf(
                 "VC %0d sent %0d words with %0d words of far-end credit",
                 in.done_vc,
                 in.done_words,
                 far_outstanding[in.done_vc]
                 ));
        far_outstanding[in.done_vc] = 0;
      end else begin
        far_outstanding[in.done_vc] -= in.done_words;
      end
      frames_done++;
      if (knobs.measure_share) share_words[in.done_vc] += in.done_words;
    end

    // take the grant when the frame builder is free
    take = 0;
    if (grant.valid && !frame_active && !in.dll_reset && rand_below(100) < knobs.take_rate) begin
      take = 1;
      in.grant_take = 1;
      frame_active = 1;
      frame_vc = grant.vc;
      frame_len = grant.len;
      frame_sent = 0;
      retry_held += grant.len;
      if (retry_held > retry_total) begin
        tb_error($sformatf("granted %0d words with the retry buffer full", grant.len));
      end
      takes++;
      // With two words per beat the frame builder takes the first payload word beside the
      // SDF.
      if (DP > 1 && rand_below(2) == 0) begin
        if (source_words[frame_vc] == 0) begin
          tb_error($sformatf("VC %0d was granted words that its TX buffer does not hold", frame_vc
                   ));
        end else begin
          source_words[frame_vc] -= 1;
          frame_sent = 1;
          in.take_words = 1;
          in.take_vc = frame_vc;
        end
      end
      if (knobs.top_wins && takes > TOP_WARMUP) begin
        if (grant.vc != top_vc || grant.len != MAX_FRAME_WORDS) begin
          tb_error($sformatf(
                   "frame of %0d words to VC %0d, expected %0d words to VC %0d",
                   grant.len,
                   grant.vc,
                   MAX_FRAME_WORDS,
                   top_vc
                   ));
        end else begin
          top_frames++;
        end
      end
    end

    // peer reset: frames in flight are dropped unreported and the far end starts over
    if (in.dll_reset) begin
      if (frame_active) source_words[frame_vc] += frame_sent;
      frame_active = 0;
      retry_held   = 0;
      ack_at.delete();
      ack_words.delete();
      foreach (far_outstanding[v]) far_outstanding[v] = 0;
    end

    // acknowledgments free the retry buffer
    while (ack_at.size() != 0 && ack_at[0] <= cycle) begin
      void'(ack_at.pop_front());
      retry_held -= ack_words.pop_front();
    end

    // far end: one FCT at a time within its own buffer
    if (!in.dll_reset && rand_below(100) < knobs.fct_rate) begin
      int unsigned v;
      v = rand_below(knobs.far_vcs);
      far_outstanding[v] += send_fct(v, knobs.far_words - far_outstanding[v]);
    end

    // sources
    for (int v = 0; v < NV; v++) begin
      int unsigned space;
      space = CFG.tx_vc_words - source_words[v] - ((frame_active && frame_vc == v) ?
          frame_sent : 0);
      if (knobs.saturated) begin
        source_words[v] += space;
      end else if (rand_below(100) < knobs.source_rate) begin
        int unsigned add;
        add = 1 + rand_below(12);
        source_words[v] += add < space ? add : space;
      end
    end

    // slot tick and table writes
    tick_count++;
    in.slot_tick = knobs.tick_period != 0 && (tick_count % knobs.tick_period) < 3;
    if (rand_below(10_000) < knobs.slot_write_rate) begin
      in.slot_wr_valid = 1;
      in.slot_wr_index = rand_below(SLOTS);
      in.slot_wr_mask  = MAX_VCS'($urandom);
      if (rand_below(4) == 0) in.slot_wr_index = model.slot;
    end

    // table reads, half of those beside a write on the written entry
    slot_read = rand_below(4) == 0;
    slot_read_index = SLOT_W'(rand_below(SLOTS));
    if (in.slot_wr_valid && rand_below(2) == 0) slot_read_index = SLOT_W'(in.slot_wr_index);

    // registered views
    for (int v = 0; v < NV; v++) in.words_ready[v] = shown_words[v];
    for (int v = NV; v < MAX_VCS; v++) in.words_ready[v] = 0;
    room_now = retry_total - retry_shown;
    in.retry_free = room_now;

    // drive the DUT
    fct_rx = '{valid: in.fct_valid, vc: VC_W'(in.fct_vc), mult: MULT_W'(in.fct_mult)};
    for (int v = 0; v < NV; v++) txb_words_ready[v] = CREDIT_W'(in.words_ready[v]);
    retry_free_words = (LEN_W + 5)'(in.retry_free);
    grant_take = in.grant_take;
    txb_take = 2'(in.take_words);
    txb_vc = VC_W'(in.take_vc);
    refund = '{valid: in.refund_valid, vc: VC_W'(in.refund_vc), words: LEN_W'(in.refund_words)};
    frame_done = '{valid: in.done_valid, vc: VC_W'(in.done_vc), words: LEN_W'(in.done_words)};
    dll_reset = in.dll_reset;
    link_up = in.link_up;
    slot_tick = in.slot_tick;
    slot_wr = '{
        valid: in.slot_wr_valid,
        index: SLOT_W'(in.slot_wr_index),
        mask: in.slot_wr_mask
    };

    // views for the next cycle: a one-cycle lag, allowed by the rules of the MAC
    for (int v = 0; v < NV; v++) shown_words[v] = source_words[v];
    retry_shown = retry_held;
  endtask

  // MAIN LOOP
  // Each step runs at the falling edge: outputs of the cycle are checked, the inputs of the
  // cycle are driven, and the model moves on to the next cycle.
  task automatic run_cycles(input int unsigned count);
    repeat (count) begin
      compare();
      if (stat.ev_overuse != '0) overuse_seen++;
      if (stat.ev_underuse != '0) underuse_seen++;
      drive_cycle();
      model.step(in);
      read_pending  = slot_read;
      read_expected = model.slot_table[slot_read_index];
      cycle++;
      @(negedge clk);
      if (knobs.measure_share && frames_done >= SHARE_FRAMES) break;
    end
  endtask

  // TEST SETTINGS
  function automatic void saturate(input int unsigned fct_rate);
    knobs.saturated = 1;
    knobs.fct_rate  = fct_rate;
  endfunction

  // every grant taken and words in every frame cycle
  function automatic void full_rate(input int unsigned ack_delay_max);
    saturate(100);
    knobs.take_rate = 100;
    knobs.stall_rate = 0;
    knobs.ack_delay_max = ack_delay_max;
  endfunction

  function automatic void slot_table(input int unsigned period, input bit vc0_everywhere);
    knobs.slot_period = period;
    knobs.random_table = 1;
    knobs.vc0_everywhere = vc0_everywhere;
  endfunction

  task automatic set_test(input string name);
    knobs = '{
        cycles: 30_000,
        source_rate: 30,
        saturated: 0,
        take_rate: 80,
        fct_rate: 30,
        stall_rate: 5,
        abort_rate: 0,
        dll_rate: 0,
        link_down_rate: 0,
        slot_write_rate: 0,
        random_table: 0,
        vc0_everywhere: 1,
        slot_external: 0,
        slot_period: 0,
        tick_period: 0,
        random_priority: 0,
        equal_priority: 0,
        tight_limits: 0,
        under_time: 0,
        ack_delay_max: 200,
        measure_share: 0,
        far_words: CFG.rx_vc_words,
        far_vcs: NV,
        top_wins: 0
    };
    case (name)
      "basic": slot_table(400, 1);
      "priority": begin
        saturate(60);
        knobs.random_priority = 1;
      end
      "share": begin
        full_rate(50);
        knobs.cycles = 2_000_000;
        knobs.equal_priority = 1;
        knobs.measure_share = 1;
      end
      "slots": begin
        saturate(60);
        slot_table(40 + rand_below(80), 0);
        knobs.slot_write_rate = 30;
      end
      "slot_tick": begin
        saturate(60);
        slot_table(50, 0);
        knobs.slot_external = 1;
        knobs.tick_period   = 30 + rand_below(60);
      end
      "dll_reset": begin
        slot_table(300, 1);
        knobs.dll_rate = 8;
        knobs.link_down_rate = 8;
      end
      "bw_flags": begin
        saturate(50);
        knobs.tight_limits = 1;
        knobs.random_priority = 1;
        knobs.under_time = 30 + rand_below(200);
      end
      "bw_limit": begin
        knobs.cycles = 0;
      end
      "far_large": begin
        knobs.far_words = FAR_LARGE_WORDS;
        knobs.far_vcs = MAX_VCS;
        knobs.fct_rate = 40;
        knobs.source_rate = 60;
      end
      "top_wins": begin
        full_rate(40);
        knobs.top_wins = 1;
      end
      "abort": begin
        slot_table(60, 1);
        knobs.abort_rate = 15;
        knobs.fct_rate = 50;
        knobs.source_rate = 60;
      end
      "random": begin
        knobs.source_rate = 10 + rand_below(80);
        knobs.saturated = rand_below(3) == 0;
        knobs.take_rate = 30 + rand_below(71);
        knobs.fct_rate = 10 + rand_below(80);
        knobs.stall_rate = rand_below(30);
        knobs.abort_rate = rand_below(20);
        knobs.dll_rate = rand_below(6);
        knobs.link_down_rate = rand_below(6);
        knobs.slot_write_rate = rand_below(40);
        knobs.slot_external = rand_below(2);
        slot_table(30 + rand_below(500), 1);
        knobs.tick_period = knobs.slot_external ? 30 + rand_below(200) : 0;
        knobs.random_priority = 1;
        knobs.tight_limits = rand_below(2);
        knobs.under_time = rand_below(300);
        knobs.ack_delay_max = 1 + rand_below(400);
      end
      default: begin
        $display("FAIL %s seed %0d: no such test", name, seed);
        $finish;
      end
    endcase
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_test(test_name);
    configure();
    retry_total = CFG.retry_words;
    model = new(NV);
    foreach (source_words[v]) begin
      source_words[v] = 0;
      shown_words[v] = 0;
      far_outstanding[v] = 0;
      share_words[v] = 0;
    end
    idle_ports(0);
    fill_inputs_from_ctrl();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // program a random slot table through slot_wr before traffic
    if (knobs.random_table) begin
      for (int s = 0; s < SLOTS; s++) begin
        compare();
        drive_idle_write(s);
        model.step(in);
        cycle++;
        @(negedge clk);
      end
    end

    if (test_name == "far_large") far_announce();
    if (test_name == "bw_limit") bw_limit_cases();
    else run_cycles(knobs.cycles);

    if (knobs.measure_share) check_share();
    if (takes == 0) tb_error("no grant was taken");
    if (test_name == "bw_flags" && overuse_seen == 0 && underuse_seen == 0) begin
      tb_error("no over-use or under-use event in the flag test");
    end
    if ((test_name == "slots" || test_name == "slot_tick") && cuts == 0) begin
      tb_error("no frame was cut at a slot boundary");
    end
    if (knobs.top_wins && top_frames < TOP_FRAMES) begin
      tb_error($sformatf("only %0d full frames of the top VC", top_frames));
    end
    if (knobs.far_vcs > NV && unbuilt_fcts == 0) tb_error("no FCT for a VC that is not built");
    $display("cycles %0d, takes %0d, frames %0d, cuts %0d, aborts %0d, peer resets %0d,", cycle,
             takes, frames_done, cuts, aborts, resets_seen);
    $display("over-use cycles %0d, under-use cycles %0d", overuse_seen, underuse_seen);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

  // every input idle for one cycle
  task automatic drive_quiet();
    idle_inputs();
    idle_ports(retry_total);
  endtask

  // A far end with FAR_LARGE_WORDS of receive buffer on every one of the eight VCs
  // announces its room, so the credit of our VCs passes our own receive buffer. The credit
  // shown must equal the words announced, counted here, in the cycle after each FCT.
  task automatic far_announce();
    int unsigned announced[MAX_VCS];
    int unsigned full;
    foreach (announced[v]) announced[v] = 0;
    full = 0;
    for (int count = 0; count < 400 && full < MAX_VCS; count++) begin
      int unsigned v;
      compare();
      drive_quiet();
      v = (count % 2 == 0) ? rand_below(NV) : rand_below(MAX_VCS);
      announced[v] += send_fct(v, FAR_LARGE_WORDS - announced[v]);
      fct_rx = '{valid: in.fct_valid, vc: VC_W'(in.fct_vc), mult: MULT_W'(in.fct_mult)};
      model.step(in);
      read_pending = 0;
      cycle++;
      @(negedge clk);
      full = 0;
      foreach (announced[u]) if (FAR_LARGE_WORDS - announced[u] < FCT_UNIT_WORDS) full++;
      for (int u = 0; u < NV; u++) begin
        if (credit[u] != CREDIT_W'(announced[u])) begin
          tb_error($sformatf("credit of VC %0d is %0d, announced %0d", u, credit[u], announced[u]));
        end
      end
    end
    if (full < MAX_VCS) tb_error("the far end did not announce its whole buffer");
    for (int u = 0; u < NV; u++) begin
      $display("VC %0d: credit %0d, announced %0d", u, credit[u], announced[u]);
    end
    foreach (announced[v]) far_outstanding[v] = announced[v];
  endtask

  // one table entry written while nothing else happens
  task automatic drive_idle_write(input int unsigned s);
    idle_inputs();
    in.slot_wr_valid = 1;
    in.slot_wr_index = s;
    in.slot_wr_mask  = MAX_VCS'($urandom) | MAX_VCS'(knobs.vc0_everywhere);
    idle_ports(retry_total);
    slot_wr = '{valid: 1'b1, index: SLOT_W'(s), mask: in.slot_wr_mask};
  endtask

  // share of each VC against its reservation
  task automatic check_share();
    longint unsigned total;
    total = 0;
    foreach (share_words[v]) total += share_words[v];
    if (frames_done < SHARE_FRAMES) begin
      tb_error($sformatf("only %0d frames in the share run", frames_done));
    end
    for (int v = 0; v < NV; v++) begin
      real share;
      real target;
      share  = real'(share_words[v]) / real'(total);
      target = real'(ctrl.reservation[v]) / 256.0;
      $display("share VC %0d: %f of the words, reservation %f", v, share, target);
      if (share < target * (1.0 - SHARE_TOLERANCE) || share > target * (1.0 + SHARE_TOLERANCE))
          begin
        tb_error($sformatf("VC %0d share %f outside 2 %% of %f", v, share, target));
      end
    end
  endtask

  // BW_LIMIT WRITE AGAINST A BANDWIDTH CREDIT UPDATE
  // The registers chapter gives the rule that an update uses the limits that hold in the
  // cycle after its frame_done, and the MAC chapter gives no cycle for the limits. We read
  // it at this port as the ctrl.bw_max and ctrl.bw_min values driven in cycle f + 1 for a
  // frame_done in cycle f. How many cycles sdl_mgmt puts between a register write and ctrl
  // is not given, so this case says nothing about the rule at the APB port. The over-use
  // rule does not say whether "above bw_min" means the old or the new minimum, so the
  // counter starts above both. The reservations stay constant because no document says in
  // which cycle they are read.
  typedef int bw_vec_t[MAX_VCS];
  typedef enum {
    MIN_RAISED,
    MIN_LOWERED,
    MAX_LOWERED,
    MAX_RAISED
  } bw_kind_e;

  localparam int unsigned BW_VC = 1;  // VC whose limits change
  localparam int unsigned BW_OTHER = 0;
  localparam int BW_NO_CHANGE = 99;  // change offset that never comes

  bw_vec_t bw_expect;  // counters by the rules of the MAC chapter
  bit bw_pending = 0;  // frame_done in the cycle before
  int unsigned bw_pending_vc;
  int unsigned bw_pending_words;
  int unsigned retry_used;

  function automatic void bw_limits(output bw_vec_t limit_max, output bw_vec_t limit_min);
    foreach (limit_max[v]) begin
      limit_max[v] = int'($signed(ctrl.bw_max[v]));
      limit_min[v] = int'($signed(ctrl.bw_min[v]));
    end
  endfunction

  // one update for a frame_done of the given words on a VC
  function automatic void bw_update(input bw_vec_t counter, input int unsigned vc,
                                    input int unsigned words, input bw_vec_t limit_max,
                                    input bw_vec_t limit_min, output bw_vec_t result,
                                    output bit [MAX_VCS-1:0] overuse);
    overuse = '0;
    foreach (result[v]) begin
      int sum;
      result[v] = counter[v];
      if (v >= NV) continue;
      sum = counter[v] + int'(ctrl.reservation[v]) * int'(words);
      if (v == vc) sum -= 256 * int'(words);
      if (sum >= limit_max[v]) begin
        result[v] = limit_max[v];
      end else if (sum <= limit_min[v]) begin
        result[v]  = limit_min[v];
        overuse[v] = counter[v] > limit_min[v];
      end else begin
        result[v] = sum;
      end
    end
  endfunction

  // one cycle: the update of the cycle before takes the limits driven now, and its
  // over-use pulses are expected in the next cycle
  task automatic bw_step();
    bw_vec_t next;
    bw_vec_t limit_max;
    bw_vec_t limit_min;
    bit [MAX_VCS-1:0] overuse;
    overuse = '0;
    if (bw_pending) begin
      bw_limits(limit_max, limit_min);
      bw_update(bw_expect, bw_pending_vc, bw_pending_words, limit_max, limit_min, next, overuse);
      bw_expect = next;
    end
    bw_pending = frame_done.valid;
    bw_pending_vc = frame_done.vc;
    bw_pending_words = frame_done.words;
    cycle++;
    @(negedge clk);

    if (stat.ev_overuse != overuse || stat.ev_underuse != '0) begin
      tb_error($sformatf(
               "over-use %b under-use %b, expected %b and none",
               stat.ev_overuse,
               stat.ev_underuse,
               overuse
               ));
    end
    if (stat.ev_overuse != '0) overuse_seen++;

    // pulses last one cycle
    fct_rx = '0;
    grant_take = 0;
    frame_done = '0;
  endtask

  task automatic bw_restart();
    rst_n = 1'b0;
    ctrl_defaults(MAX_VCS, 0);
    for (int v = 0; v < MAX_VCS; v++) ctrl.reservation[v] = (v < 2) ? 8'd128 : 8'd0;
    idle_ports(retry_total);
    foreach (bw_expect[v]) bw_expect[v] = 0;
    bw_pending = 0;
    retry_used = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) bw_step();
  endtask

  task automatic bw_credit(input int unsigned vc, input int unsigned mult);
    fct_rx = '{valid: 1'b1, vc: VC_W'(vc), mult: MULT_W'(mult)};
    bw_step();
  endtask

  // offer words on one VC and take the grant for all of them
  task automatic bw_take(input int unsigned vc, input int unsigned words);
    bit taken;
    txb_words_ready[vc] = CREDIT_W'(words);
    taken = 0;
    for (int count = 0; count < 12 && !taken; count++) begin
      if (grant.valid) begin
        if (grant.vc == vc && grant.len == words) begin
          grant_take = 1;
          taken = 1;
        end else begin
          tb_error($sformatf(
                   "grant vc %0d len %0d, expected vc %0d len %0d", grant.vc, grant.len, vc, words
                   ));
        end
      end
      bw_step();
    end
    if (!taken) tb_error($sformatf("no grant of %0d words to VC %0d", words, vc));
    txb_words_ready[vc] = '0;
    retry_used += words;
    retry_free_words = (LEN_W + 5)'(retry_total - retry_used);
    takes++;
  endtask

  // frame_done in the third cycle, with a BW_LIMIT change of BW_VC at an offset to it
  task automatic bw_done(input int unsigned vc, input int unsigned words, input int offset,
                         input int new_max, input int new_min);
    for (int cycle_offset = -2; cycle_offset <= 3; cycle_offset++) begin
      if (cycle_offset == offset) begin
        ctrl.bw_max[BW_VC] = 16'(new_max);
        ctrl.bw_min[BW_VC] = 16'(new_min);
      end
      if (cycle_offset == 0) begin
        frame_done = '{valid: 1'b1, vc: VC_W'(vc), words: LEN_W'(words)};
        frames_done++;
      end
      bw_step();
    end
  endtask

  task automatic bw_case(input bw_kind_e kind, input int offset);
    int old_max;
    int old_min;
    int new_max;
    int new_min;
    int unsigned words;
    bw_vec_t limit_max;
    bw_vec_t limit_min;
    bw_vec_t with_old;
    bw_vec_t with_new;
    bit [MAX_VCS-1:0] overuse;
    int low;

    // limits before and after the write
    old_max = 32767;
    old_min = -32768;
    new_max = 32767;
    new_min = -32768;
    case (kind)
      MIN_RAISED: begin
        old_min = -12000;
        new_min = -6000;
      end
      MIN_LOWERED: begin
        old_min = -6000;
        new_min = -12000;
      end
      MAX_LOWERED: new_max = 4000;
      MAX_RAISED: old_max = 4000;
      default: ;
    endcase
    words = (kind == MIN_RAISED || kind == MIN_LOWERED) ? 64 : 16;

    bw_restart();
    ctrl.bw_min[BW_VC] = 16'(old_min);
    bw_credit(BW_OTHER, 4);
    bw_credit(BW_VC, 5);

    // a frame of the other VC lifts the counter of BW_VC to 8192
    if (kind == MAX_LOWERED || kind == MAX_RAISED) begin
      bw_take(BW_OTHER, 64);
      bw_done(BW_OTHER, 64, BW_NO_CHANGE, 0, 0);
    end
    // MAX_RAISED lowers the maximum under a counter of 8192, which the next update clamps
    ctrl.bw_max[BW_VC] = 16'(old_max);
    repeat (2) bw_step();

    // the case must depend on which limits the update takes
    bw_limits(limit_max, limit_min);
    bw_update(bw_expect, BW_VC, words, limit_max, limit_min, with_old, overuse);
    limit_max[BW_VC] = new_max;
    limit_min[BW_VC] = new_min;
    bw_update(bw_expect, BW_VC, words, limit_max, limit_min, with_new, overuse);
    if (with_old[BW_VC] == with_new[BW_VC]) begin
      tb_error($sformatf("%s does not depend on the limits", kind.name()));
    end

    // the update under test
    bw_take(BW_VC, words);
    bw_done(BW_VC, words, offset, new_max, new_min);
    $display("%s, change in cycle f %s %0d: counter %0d (old limits %0d, new limits %0d)",
             kind.name(), offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, bw_expect[BW_VC],
             with_old[BW_VC], with_new[BW_VC]);

    // Read the counter back. A one-word frame of BW_VC moves it by 128 - 256, so with the
    // minimum 128 below the lower of the two outcomes only that outcome reaches the minimum.
    low = with_old[BW_VC] < with_new[BW_VC] ? with_old[BW_VC] : with_new[BW_VC];
    ctrl.bw_min[BW_VC] = 16'(low - 128);
    repeat (3) bw_step();
    bw_take(BW_VC, 1);
    bw_done(BW_VC, 1, BW_NO_CHANGE, 0, 0);
    repeat (2) bw_step();
  endtask

  task automatic bw_limit_cases();
    bw_kind_e kind;
    for (int k = 0; k < kind.num(); k++) begin
      for (int offset = -1; offset <= 2; offset++) bw_case(bw_kind_e'(k), offset);
    end
  endtask

  // watchdog in cycles
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("FAIL %s seed %0d: cycle watchdog", test_name, seed);
    $finish;
  end

endmodule
