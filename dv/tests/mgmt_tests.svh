// Register, counter, interrupt and reset tests, included in sdl_tb_top.

// REGISTER ACCESS
// Outside reset every access must complete in its first access cycle.
bit mgmt_check_waits = 1;

function automatic string end_name(input int unsigned which);
  return which == 0 ? "end a" : "end b";
endfunction

task automatic mgmt_read(input int unsigned which, input logic [11:0] address,
                         output logic [31:0] value, input bit expect_error = 0);
  int unsigned waits;
  if (which == 0) begin
    u_apb_a.read(address, value, expect_error);
    waits = u_apb_a.last_wait_cycles;
  end else begin
    u_apb_b.read(address, value, expect_error);
    waits = u_apb_b.last_wait_cycles;
  end
  if (mgmt_check_waits && waits != 0) begin
    tb_error($sformatf(
             "%s: read of %s took %0d wait states",
             end_name(
                 which
             ),
             reg_model[which].name_of(
                 address
             ),
             waits
             ));
  end
endtask

task automatic mgmt_write(input int unsigned which, input logic [11:0] address,
                          input logic [31:0] data, input logic [3:0] strobe = 4'hF,
                          input bit expect_error = 0);
  int unsigned waits;
  if (which == 0) begin
    u_apb_a.write(address, data, expect_error, strobe);
    waits = u_apb_a.last_wait_cycles;
  end else begin
    u_apb_b.write(address, data, expect_error, strobe);
    waits = u_apb_b.last_wait_cycles;
  end
  if (!expect_error) reg_model[which].write(address, data, strobe);
  if (mgmt_check_waits && waits != 0) begin
    tb_error($sformatf(
             "%s: write of %s took %0d wait states",
             end_name(
                 which
             ),
             reg_model[which].name_of(
                 address
             ),
             waits
             ));
  end
endtask

task automatic expect_register(input int unsigned which, input logic [11:0] address,
                               input logic [31:0] expected, input logic [31:0] mask = '1,
                               input string context_text = "");
  logic [31:0] value;
  mgmt_read(which, address, value);
  if ((value & mask) !== (expected & mask)) begin
    tb_error($sformatf(
             "%s: %s reads %08x, expected %08x under mask %08x%s",
             end_name(
                 which
             ),
             reg_model[which].name_of(
                 address
             ),
             value,
             expected,
             mask,
             context_text == "" ? "" : {" (", context_text, ")"}
             ));
  end
endtask

// Every defined register of the build, against its reset value. Lane states other than
// ColdReset are passed in, because the lanes leave ColdReset one cycle after release.
task automatic check_reset_values(input int unsigned which, input sdl_lane_state_e lane_state,
                                  input string context_text, input bit skip_slot = 0);
  sdl_tb_register_t entry;
  logic [31:0] expected;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (skip_slot && entry.address == SLOT_STATUS) continue;
    expected = entry.access == ACCESS_RW ? reg_model[which].expected(entry.address) :
        entry.reset_value;
    for (int l = 0; l < NL; l++) if (entry.address == lane_status(l)) expected[3:0] = lane_state;
    expect_register(which, entry.address, expected, '1, context_text);
  end
endtask

// Registers whose value the model holds (RW and CONFIG) read back as the model says.
task automatic check_model_values(input int unsigned which, input string context_text);
  sdl_tb_register_t entry;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access == ACCESS_RW || !entry.live) begin
      expect_register(which, entry.address, reg_model[which].expected(entry.address), '1,
                      context_text);
    end
  end
endtask

task automatic restore_reset_values(input int unsigned which);
  sdl_tb_register_t entry;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access == ACCESS_RW) mgmt_write(which, entry.address, entry.reset_value);
  end
endtask

// Write patterns into RW registers, whole and byte by byte, and read them back. Reserved
// bits must read as zero whatever was written. Each register gets its old value back.
task automatic check_read_write(input int unsigned which, input bit lane_control);
  logic [31:0] patterns[] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
  sdl_tb_register_t entry;
  logic [31:0] old_value;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access != ACCESS_RW) continue;
    if ((entry.address[11:8] == 4'h1) != lane_control) continue;
    old_value = reg_model[which].expected(entry.address);
    foreach (patterns[p]) begin
      mgmt_write(which, entry.address, patterns[p]);
      expect_register(which, entry.address, reg_model[which].expected(entry.address), '1, $sformatf(
                      "after writing %08x", patterns[p]));
    end
    for (int b = 0; b < 4; b++) begin
      mgmt_write(which, entry.address, 32'hFFFF_FFFF, 4'(1 << b));
      expect_register(which, entry.address, reg_model[which].expected(entry.address), '1, $sformatf(
                      "after writing ones with strobe %04b", 4'(1 << b)));
    end
    mgmt_write(which, entry.address, old_value);
  end
endtask

// A lane that LANE_CTRL started while the far end was off times out back to Disabled.
task automatic wait_lanes_disabled(input int unsigned which);
  logic [31:0] value;
  for (int l = 0; l < NL; l++) begin
    for (int waited = 0;; waited += 100) begin
      mgmt_read(which, lane_status(l), value);
      if (value[3:0] == LS_DISABLED) break;
      if (waited > 12_000) begin
        tb_error($sformatf(
                 "%s lane %0d: LANE_STATUS %08x, not back in Disabled", end_name(which), l, value));
        break;
      end
      cycles(100);
    end
  end
endtask

// Read-only registers ignore writes, counters clear, and nothing reports an error.
task automatic check_read_only(input int unsigned which);
  sdl_tb_register_t entry;
  logic [31:0] earlier;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access != ACCESS_RO && entry.access != ACCESS_COUNTER) continue;
    mgmt_read(which, entry.address, earlier);
    mgmt_write(which, entry.address, 32'hFFFF_FFFF);
    expect_register(which, entry.address, entry.access == ACCESS_COUNTER ? '0 : earlier, '1,
                    "after writing ones");
  end
endtask

// Every unmapped word and a few unaligned addresses answer with PSLVERR, and writes to
// them change nothing.
task automatic check_unmapped(input int unsigned which);
  logic [31:0] value;
  logic [11:0] unaligned[] = '{12'h001, 12'h00A, 12'h00B, 12'h101, 12'h102, 12'h303, 12'h405};
  // the unaligned writes carry ones, so a decoder that drops the low bits shows up below
  int unsigned count = 0;
  for (int unsigned address = 0; address < 4096; address += 4) begin
    if (reg_model[which].mapped(12'(address))) continue;
    count++;
    mgmt_read(which, 12'(address), value, 1);
    mgmt_write(which, 12'(address), 32'hFFFF_FFFF, 4'hF, 1);
  end
  foreach (unaligned[i]) begin
    mgmt_read(which, unaligned[i], value, 1);
    mgmt_write(which, unaligned[i], 32'hFFFF_FFFF, 4'hF, 1);
  end
  tb_note($sformatf(
          "%s: %0d unmapped words and %0d unaligned addresses answered",
          end_name(
              which
          ),
          count,
          unaligned.size()
          ));
  check_model_values(which, "after unmapped writes");
endtask

// SLOT STATUS
// The slot stands still with the timer stopped, moves once per slot_tick rising edge in
// external mode, and once per period on the internal timer.
task automatic pulse_slot_tick(input int unsigned which, input int unsigned count);
  repeat (count) begin
    if (which == 0) begin
      @(posedge clk_a);
      slot_tick_a <= 1'b1;
      repeat (2) @(posedge clk_a);
      slot_tick_a <= 1'b0;
      repeat (2) @(posedge clk_a);
    end else begin
      @(posedge clk_b);
      slot_tick_b <= 1'b1;
      repeat (2) @(posedge clk_b);
      slot_tick_b <= 1'b0;
      repeat (2) @(posedge clk_b);
    end
  end
endtask

task automatic check_slot_status(input int unsigned which);
  localparam int unsigned PERIOD = 40;
  localparam int unsigned TICKS = 70;
  logic [31:0] first, second;
  int unsigned moved;
  mgmt_write(which, SLOT_PERIOD, 0);
  mgmt_read(which, SLOT_STATUS, first);
  cycles(300);
  expect_register(which, SLOT_STATUS, first, '1, "timer stopped");

  mgmt_write(which, SLOT_CTRL, 1);
  pulse_slot_tick(which, TICKS);
  cycles(10);
  expect_register(which, SLOT_STATUS, (first + TICKS) % SLOTS, '1, "external slot ticks");
  mgmt_write(which, SLOT_CTRL, 0);

  mgmt_read(which, SLOT_STATUS, first);
  mgmt_write(which, SLOT_PERIOD, PERIOD);
  cycles(PERIOD * 20);
  mgmt_read(which, SLOT_STATUS, second);
  moved = (second - first) % SLOTS;
  if (moved < 19 || moved > 21) begin
    tb_error(
        $sformatf(
        "%s: slot moved %0d times in %0d periods of %0d cycles", end_name(which), moved, 20, PERIOD
        ));
  end
  mgmt_write(which, SLOT_PERIOD, reg_model[which].lookup(SLOT_PERIOD).reset_value);
endtask

// LINK COUNTERS AGAINST THE WIRE
typedef struct {
  longint unsigned nack_words;
  longint unsigned full_words;
  longint unsigned polarity_flips;
  longint unsigned resent;
  longint unsigned new_frames;
  longint unsigned new_broadcasts;
  longint unsigned aborts;
  longint unsigned sent_words[MAX_VCS];
  longint unsigned credit_words[MAX_VCS];
} wire_counts_t;

function automatic wire_counts_t wire_counts(input int unsigned which);
  wire_counts_t counts;
  if (which == 0) begin
    counts.nack_words = u_link_a.nack_words;
    counts.full_words = u_link_a.full_words;
    counts.polarity_flips = u_link_a.polarity_flips;
    counts.resent = u_link_a.data_resent + u_link_a.fct_resent;
    counts.new_frames = u_link_a.data_new + u_link_a.fct_new + u_link_a.bc_new;
    counts.new_broadcasts = u_link_a.bc_new;
    counts.aborts = u_link_a.aborts;
    counts.sent_words = u_link_a.sent_words;
    counts.credit_words = u_link_a.credit_words;
  end else begin
    counts.nack_words = u_link_b.nack_words;
    counts.full_words = u_link_b.full_words;
    counts.polarity_flips = u_link_b.polarity_flips;
    counts.resent = u_link_b.data_resent + u_link_b.fct_resent;
    counts.new_frames = u_link_b.data_new + u_link_b.fct_new + u_link_b.bc_new;
    counts.new_broadcasts = u_link_b.bc_new;
    counts.aborts = u_link_b.aborts;
    counts.sent_words = u_link_b.sent_words;
    counts.credit_words = u_link_b.credit_words;
  end
  return counts;
endfunction

function automatic bit same_counts(input wire_counts_t x, input wire_counts_t y);
  if (x.nack_words != y.nack_words || x.full_words != y.full_words) return 0;
  if (x.polarity_flips != y.polarity_flips || x.resent != y.resent) return 0;
  if (x.new_frames != y.new_frames || x.aborts != y.aborts) return 0;
  for (int v = 0; v < MAX_VCS; v++) begin
    if (x.sent_words[v] != y.sent_words[v] || x.credit_words[v] != y.credit_words[v]) return 0;
  end
  return 1;
endfunction

logic [31:0] counter_values[ENDS][1024];  // by word address

task automatic read_counters(input int unsigned which);
  sdl_tb_register_t entry;
  logic [31:0] value;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access == ACCESS_COUNTER || entry.address[11:8] == 4'h3) begin
      mgmt_read(which, entry.address, value);
      counter_values[which][entry.address[11:2]] = value;
    end
  end
endtask

function automatic longint unsigned less(input longint unsigned value,
                                         input longint unsigned amount);
  return value > amount ? value - amount : 0;
endfunction

function automatic logic [31:0] counter(input int unsigned which, input logic [11:0] address);
  return counter_values[which][address[11:2]];
endfunction

function automatic void expect_count(input int unsigned which, input string name,
                                     input longint unsigned seen, input longint unsigned low,
                                     input longint unsigned high, input string rule);
  if (seen < low || seen > high) begin
    tb_error($sformatf(
             "%s: %s is %0d, expected %0d to %0d (%s)", end_name(which), name, seen, low, high, rule
             ));
  end
endfunction

function automatic longint unsigned flips_into(input int unsigned which);
  longint unsigned total = 0;
  for (int l = 0; l < NL; l++) total += cable_flips[1-which][l];
  return total;
endfunction

// Checks the counters of both ends on a quiet link against the transmit streams of both
// ends and the flips placed by the cables. Counters and wire counts are taken from reset.
// The first link-up after power-up counts as a peer reset at both ends, because both ends
// send the DLL-fresh flag in INIT3.
task automatic check_link_counters(input int unsigned peer_resets = 1);
  wire_counts_t earlier[ENDS];
  wire_counts_t later[ENDS];
  bit settled = 0;
  for (int attempt = 0; attempt < 5 && !settled; attempt++) begin
    for (int e = 0; e < ENDS; e++) earlier[e] = wire_counts(e);
    fork
      read_counters(0);
      read_counters(1);
    join
    settled = 1;
    for (int e = 0; e < ENDS; e++) begin
      later[e] = wire_counts(e);
      if (!same_counts(earlier[e], later[e])) settled = 0;
    end
    if (!settled) cycles(2_000);
  end
  if (!settled) begin
    tb_error("the link did not go quiet, counters not compared");
    return;
  end

  for (int r = 0; r < ENDS; r++) begin
    int unsigned x = 1 - r;
    longint unsigned f_in = flips_into(r);
    longint unsigned f_out = flips_into(x);

    // receive side of end r, fed by end x
    for (int l = 0; l < NL; l++) begin
      longint unsigned lane_flips = cable_flips[x][l];
      expect_count(r, $sformatf("LANE_CODE_ERR + LANE_DISP_ERR of lane %0d", l), longint'(counter(
                   r, lane_code_err(l))) + longint'(counter(r, lane_disp_err(l))), lane_flips,
                   4 * lane_flips,
                   "each flip gives one or two error words, each counted twice at most");
      expect_count(r, $sformatf("LANE_BUCKET_OVF(%0d)", l), counter(r, lane_bucket_ovf(l)), 0, 0,
                   "bucket kept below its limit");
      expect_count(r, $sformatf("LANE_LOS(%0d)", l), counter(r, lane_los(l)), 0, 0,
                   "no loss of signal");
    end
    expect_count(r, "CODE_ERR", counter(r, CODE_ERR), f_in, 4 * f_in,
                 "every flip reaches the data link layer as an error word");
    expect_count(r, "CRC_ERR", counter(r, CRC_ERR), 0, 2 * f_in, "two frames at most per flip");
    expect_count(r, "SEQ_ERR", counter(r, SEQ_ERR), 0, f_in, "one at most per flip");
    expect_count(r, "FRAME_ERR", counter(r, FRAME_ERR), 0, (MAX_FRAME_WORDS + 2) * f_in,
                 "a lost start word makes each payload word and the END a framing error");
    expect_count(r, "STRIPE_ERR", counter(r, STRIPE_ERR), 0, 2 * f_in, "two at most per flip");
    expect_count(r, "ALIGN_ERR", counter(r, ALIGN_ERR), 0, f_in, "one at most per flip");
    expect_count(r, "RETRY_RX", counter(r, RETRY_RX), f_in, f_in, "one episode per error");
    expect_count(r, "NACK_TX", counter(r, NACK_TX), later[r].nack_words, later[r].nack_words,
                 "NACK words on our own transmit stream");
    expect_count(r, "NACK_RX", counter(r, NACK_RX), less(later[x].nack_words, f_in),
                 later[x].nack_words,
                 "NACK words of the far stream, less those a flip may have hit");
    expect_count(r, "FULL_TX", counter(r, FULL_TX), later[r].full_words, later[r].full_words,
                 "FULL words on our own transmit stream");
    expect_count(r, "FULL_RX", counter(r, FULL_RX), less(later[x].full_words, f_in),
                 later[x].full_words,
                 "FULL words of the far stream, less those a flip may have hit");
    // A broadcast END and a data or FCT END can share a beat of two words, and events of
    // one kind in one beat give one pulse.
    expect_count(r, "FRAMES_OK", counter(r, FRAMES_OK),
                 DP > 1 ? later[x].new_frames - later[x].new_broadcasts : later[x].new_frames,
                 later[x].new_frames,
                 "first transmissions of data, FCT and broadcast frames on the far stream");

    // transmit side of end r
    expect_count(r, "RETRY_TX", counter(r, RETRY_TX), f_out, f_out, "one resend per far episode");
    expect_count(r, "RETRY_TX", counter(r, RETRY_TX), later[r].polarity_flips,
                 later[r].polarity_flips, "polarity changes on our own transmit stream");
    expect_count(r, "FRAMES_RESENT", counter(r, FRAMES_RESENT), later[r].resent,
                 later[r].resent, "data and FCT frames closed again on our own stream");

    expect_count(r, "PEER_RESET", counter(r, PEER_RESET), peer_resets, peer_resets,
                 "the far end was fresh at power-up only");
    expect_count(r, "FRAMES_LOST", counter(r, FRAMES_LOST), 0, 0, "no core reset");
    expect_count(r, "BC_LOST", counter(r, BC_LOST), 0, 0, "no core reset");
    for (int v = 0; v < NV; v++) begin
      longint credit = longint'(later[x].credit_words[v]) - longint'(later[r].sent_words[v]);
      expect_count(r, $sformatf("CREDIT_VIOL(%0d)", v), counter(r, credit_viol(v)), 0, 0,
                   "the far end keeps to its credit");
      if (longint'(counter(r, vc_credit(v))) != credit) begin
        tb_error($sformatf(
                 "%s: VC_CREDIT(%0d) is %0d, the wire gives %0d of credit less %0d sent",
                 end_name(
                     r
                 ),
                 v,
                 counter(
                     r, vc_credit(v)
                 ),
                 later[x].credit_words[v],
                 later[r].sent_words[v]
                 ));
      end
    end
  end
endtask

// Counters clear on a write of any value with any strobe and stay clear on a quiet link.
task automatic check_counter_clear(input int unsigned which);
  sdl_tb_register_t entry;
  int unsigned strobe = 0;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access != ACCESS_COUNTER) continue;
    mgmt_write(which, entry.address, 32'(strobe * 32'h0101_0101), 4'(strobe));
    strobe = (strobe + 5) % 16;
  end
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access == ACCESS_COUNTER) expect_register(which, entry.address, '0, '1, "cleared");
  end
endtask

// TESTS

// Reset values, access types, reserved bits, PSLVERR and the slot status, with both ends
// held in Disabled so that nothing but the test changes a register.
task automatic test_registers();
  logic [31:0] value[ENDS];
  clocks_running = 1;
  cycles(5);
  mgmt_check_waits = 0;
  fork
    u_apb_a.read(lane_status(0), value[0]);
    u_apb_b.read(LINK_STATUS, value[1]);
    power_up(10);
  join
  mgmt_check_waits = 1;
  if (value[0] !== 32'h0)
    tb_error($sformatf("end a: LANE_STATUS(0) read in reset gave %08x", value[0]));
  if (value[1] !== 32'h2)
    tb_error($sformatf("end b: LINK_STATUS read in reset gave %08x", value[1]));

  // ClearLine lasts 1024 cycles, so the sweep must end well inside it
  fork
    begin
      check_reset_values(0, LS_CLEAR_LINE, "after power-up");
      for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 0);
    end
    begin
      check_reset_values(1, LS_CLEAR_LINE, "after power-up");
      for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 0);
    end
  join
  if (u_link_a.frames_ended != 0 || tx_en_a != '0 || tx_en_b != '0)
    tb_error("a lane left ClearLine during the reset value sweep");

  cycles(1_200);
  fork
    begin
      for (int l = 0; l < NL; l++) expect_register(0, lane_status(l), LS_DISABLED, '1, "stopped");
      check_read_only(0);
      check_read_write(0, 0);
      check_unmapped(0);
      check_slot_status(0);
    end
    begin
      for (int l = 0; l < NL; l++) expect_register(1, lane_status(l), LS_DISABLED, '1, "stopped");
      check_read_only(1);
      check_read_write(1, 0);
      check_unmapped(1);
      check_slot_status(1);
    end
  join

  // A lane started by the patterns must not meet a started far lane, so one end at a time.
  for (int e = 0; e < ENDS; e++) begin
    check_read_write(e, 1);
    wait_lanes_disabled(e);
  end
  for (int e = 0; e < ENDS; e++)
    check_reset_values(e, LS_DISABLED, "after the access checks, lanes stopped", 1);
  if (irq_a !== 1'b0 || irq_b !== 1'b0) tb_error("irq high with IRQ_ENABLE at zero");

  // start the link again and carry traffic
  fork
    for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 1);
    for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 1);
  join
  wait_link_up(50_000, "lanes started");
  for (int e = 0; e < ENDS; e++) check_link_up(e);
  cycles(2_000);
  for (int e = 0; e < ENDS; e++) begin
    expect_register(e, LINK_STATUS, {16'd0, 4'(2 ** NL - 1), 4'(2 ** NL - 1), 8'd1}, '1,
                    "link up, FCTs accepted and an ALIGN column received");
    for (int l = 0; l < NL; l++) begin
      expect_register(e, lane_status(l), 32'(LS_ACTIVE) | (1 << FAR_ACTIVE) | (1 << FAR_DLL_FRESH),
                      '1, "first link-up after reset");
    end
    expect_register(e, IRQ_STATUS, (1 << IRQ_LINK_UP) | (1 << IRQ_PEER_RESET), 32'h0000_FFFF,
                    "first link-up, the far end was fresh");
  end
  set_traffic(1, 128, 30, 80);
  cycles(5_000);
  drain(100_000);
  check_link_counters();
endtask

// Random single flips in both directions during traffic. Each counter is compared with
// the monitors of both transmit streams, exactly where the wire shows the event and
// within a bound where one flip can cause a varying number of events.
task automatic test_counters(input int unsigned count, input int unsigned spacing);
  sdl_tb_rand  rng = new(seed, 32'hC0_0E7E);
  int unsigned lane;
  power_up(20);
  wait_link_up(50_000, "reset");

  // a fast leak keeps the bucket far from its limit, so no lane drops out
  fork
    mgmt_write(0, BUCKET, {4'd0, 12'd16, 8'd31, 4'd0, 4'd4});
    mgmt_write(1, BUCKET, {4'd0, 12'd16, 8'd31, 4'd0, 4'd4});
  join
  set_traffic(1, 200, 20, 70);
  source_gap[0][0] = 80;
  source_gap[1][0] = 80;
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 96;
  bc_gap[1] = 96;
  for (int k = 0; k < count; k++) begin
    cycles(spacing);
    lane = rng.below(NL);
    cable_flip_requests[k%2][lane]++;
  end
  cycles(spacing);
  drain(200_000);
  tb_note($sformatf("flips a to b %0d, b to a %0d", flips_into(1), flips_into(0)));
  check_link_counters();
  for (int e = 0; e < ENDS; e++) begin
    logic [31:0] status;
    mgmt_read(e, IRQ_STATUS, status);
    if (status[IRQ_RETRY] !== (count != 0))
      tb_error($sformatf("%s: IRQ_STATUS %08x, RETRY should be %0d", end_name(e), status, count != 0
               ));
  end
  fork
    check_counter_clear(0);
    check_counter_clear(1);
  join
endtask

// IRQ helpers
function automatic logic irq_at(input int unsigned which, input longint unsigned cycle);
  return irq_history[which][cycle%IRQ_HISTORY];
endfunction

// Writes a register that feeds irq and checks irq before and after, cycle by cycle.
task automatic write_and_check_irq(input int unsigned which, input logic [11:0] address,
                                   input logic [31:0] data, input logic irq_before,
                                   input logic irq_after, input string what);
  longint unsigned access_cycle;
  mgmt_write(which, address, data);
  access_cycle = apb_access_cycle[which];
  cycles(4);
  if (irq_at(
          which, access_cycle + 1
      ) !== irq_before || irq_at(
          which, access_cycle + 2
      ) !== irq_after)
    tb_error($sformatf(
             "%s: %s, irq %b then %b in the two cycles after the access, expected %b then %b",
             end_name(
                 which
             ),
             what,
             irq_at(
                 which, access_cycle + 1
             ),
             irq_at(
                 which, access_cycle + 2
             ),
             irq_before,
             irq_after
             ));
endtask

// A status bit that is set: irq follows its enable, and a write of one clears it.
task automatic check_irq_source(input int unsigned which, input int unsigned bit_index,
                                input string what);
  logic [31:0] status;
  logic [31:0] others;
  mgmt_read(which, IRQ_STATUS, status);
  if (status[bit_index] !== 1'b1) begin
    tb_error(
        $sformatf(
        "%s: %s did not set IRQ_STATUS bit %0d (%08x)", end_name(which), what, bit_index, status));
    return;
  end
  if (irq_at(which, mgmt_cycle[which]) !== 1'b0)
    tb_error($sformatf("%s: irq high with IRQ_ENABLE clear", end_name(which)));
  others = status & ~(32'd1 << bit_index);

  // writing zeros leaves every bit set, and only the enabled bit drives irq
  mgmt_write(which, IRQ_STATUS, 32'h0);
  expect_register(which, IRQ_STATUS, status, 32'd1 << bit_index, "after writing zeros");
  write_and_check_irq(which, IRQ_ENABLE, 32'd1 << bit_index, 1'b0, 1'b1, $sformatf(
                      "%s enabled", what));
  write_and_check_irq(which, IRQ_ENABLE, 32'h0, 1'b1, 1'b0, $sformatf("%s masked", what));
  write_and_check_irq(which, IRQ_ENABLE, 32'd1 << bit_index, 1'b0, 1'b1, $sformatf(
                      "%s enabled again", what));
  write_and_check_irq(which, IRQ_STATUS, 32'd1 << bit_index, 1'b1, 1'b0, $sformatf(
                      "%s cleared", what));
  expect_register(which, IRQ_STATUS, 32'h0, 32'd1 << bit_index, $sformatf("%s cleared", what));
  mgmt_write(which, IRQ_ENABLE, 32'h0);

  // clearing one bit leaves the others
  mgmt_read(which, IRQ_STATUS, status);
  if ((status & others) !== others) begin
    tb_error($sformatf(
             "%s: clearing bit %0d also cleared %08x", end_name(which), bit_index, others & ~status
             ));
  end
endtask

task automatic clear_irq_status(input int unsigned which);
  mgmt_write(which, IRQ_STATUS, 32'hFFFF_FFFF);
endtask

task automatic receive_reset(input int unsigned which, input int unsigned lane,
                             input int unsigned length);
  #(CLOCK_PERIOD_PS * 0.45);
  if (which == 0) rx_rst_n_a[lane] = 1'b0;
  else rx_rst_n_b[lane] = 1'b0;
  cycles(length);
  if (which == 0) begin
    @(posedge rx_clk_a[lane]);
    rx_rst_n_a[lane] <= 1'b1;
  end else begin
    @(posedge rx_clk_b[lane]);
    rx_rst_n_b[lane] <= 1'b1;
  end
endtask

// Every lane of one end at once. Each lane is released at an edge of its own clock.
task automatic receive_reset_all(input int unsigned which, input int unsigned length);
  #(CLOCK_PERIOD_PS * 0.45);
  if (which == 0) rx_rst_n_a = '0;
  else rx_rst_n_b = '0;
  cycles(length);
  for (int l = 0; l < NL; l++) begin
    if (which == 0) begin
      @(posedge rx_clk_a[l]);
      rx_rst_n_a[l] <= 1'b1;
    end else begin
      @(posedge rx_clk_b[l]);
      rx_rst_n_b[l] <= 1'b1;
    end
  end
endtask

// Waits until every lane of both ends is in the transmit mask again.
task automatic wait_full_link(input int unsigned limit, input string what);
  logic [31:0] value[ENDS];
  for (int waited = 0; waited < limit; waited += 200) begin
    fork
      mgmt_read(0, LINK_STATUS, value[0]);
      mgmt_read(1, LINK_STATUS, value[1]);
    join
    if (value[0][8+:NL] == '1 && value[1][8+:NL] == '1 && value[0][12+:NL] == '1 &&
        value[1][12+:NL] == '1)
      return;
    cycles(200);
  end
  tb_error($sformatf("link not back on every lane %0d cycles after %s", limit, what));
endtask

// Each interrupt source that a test can provoke, with enable, mask, clear and irq.
// CREDIT_VIOLATION needs a far end that breaks the credit rule, which the codec never
// does, so it is not provoked.
task automatic test_interrupts();
  sdl_tb_rand rng = new(seed, 32'h1A0);
  logic [31:0] status;
  logic [31:0] vc_bits = (32'd1 << NV) - 1;
  power_up(20);
  wait_link_up(50_000, "reset");
  cycles(200);

  // link up
  for (int e = 0; e < ENDS; e++) begin
    check_irq_source(e, IRQ_LINK_UP, "link-up");
    clear_irq_status(e);
    expect_register(e, IRQ_STATUS, 32'h0, '1, "quiet link after clearing");
  end

  // Bandwidth credit, while every counter is still at zero. Only VC1 of end a sends, so
  // it falls to its minimum and every other VC rises to its maximum and stays there.
  for (int v = 0; v < NV; v++) begin
    mgmt_write(0, bw_limit(v), {16'hFC00, 16'h0400});
    mgmt_write(0, under_time(v), 200);
  end
  expect_register(0, IRQ_STATUS, 32'h0, '1, "limits written, no data sent yet");
  source_enable[0][1] = 1;
  source_gap[0][1] = 0;
  source_min_bytes[0][1] = 256;
  source_max_bytes[0][1] = 256;
  sink_ready[1][1] = 100;
  cycles(3_000);
  source_enable[0][1] = 0;
  cycles(1_000);
  mgmt_read(0, IRQ_STATUS, status);
  if (status[IRQ_OVERUSE+:MAX_VCS] !== 8'(2)) begin
    tb_error($sformatf("end a: OVERUSE bits %02x, expected VC1 only", status[IRQ_OVERUSE+:MAX_VCS]
             ));
  end
  if (status[IRQ_UNDERUSE+:MAX_VCS] !== 8'(vc_bits & ~32'd2)) begin
    tb_error($sformatf(
             "end a: UNDERUSE bits %02x, expected every VC but VC1", status[IRQ_UNDERUSE+:MAX_VCS]
             ));
  end
  check_irq_source(0, IRQ_OVERUSE + 1, "over-use of VC1");
  check_irq_source(0, IRQ_UNDERUSE, "under-use of VC0");
  mgmt_read(1, IRQ_STATUS, status);
  if (status != 0) tb_error($sformatf("end b: IRQ_STATUS %08x, it sent no data", status));
  drain(100_000);
  restore_reset_values(0);

  // retry at both ends, one flip from a to b
  for (int e = 0; e < ENDS; e++) clear_irq_status(e);
  set_traffic(1, 128, 30, 80);
  cycles(2_000);
  cable_flip_requests[0][rng.below(NL)]++;
  cycles(3_000);
  for (int e = 0; e < ENDS; e++) check_irq_source(e, IRQ_RETRY, "retry episode");
  drain(100_000);

  // loss of signal on every lane of end b takes the link down at both ends
  for (int e = 0; e < ENDS; e++) clear_irq_status(e);
  set_traffic(1, 128, 30, 80);
  cycles(1_000);
  receive_reset_all(1, 200);
  wait_link_up(50_000, "receive reset of every lane of end b");
  cycles(500);
  check_irq_source(1, IRQ_LANE_FAULT, "loss of signal at end b");
  for (int e = 0; e < ENDS; e++) begin
    check_irq_source(e, IRQ_LINK_DOWN, "link down");
    check_irq_source(e, IRQ_LINK_UP, "link up again");
  end
  mgmt_read(0, IRQ_STATUS, status);
  if (status[IRQ_LANE_FAULT] || status[IRQ_PEER_RESET] || status[IRQ_FRAMES_LOST])
    tb_error($sformatf("end a: IRQ_STATUS %08x after a receive reset at end b", status));
  mgmt_read(1, IRQ_STATUS, status);
  if (status[IRQ_PEER_RESET] || status[IRQ_FRAMES_LOST])
    tb_error($sformatf("end b: IRQ_STATUS %08x after its own receive reset", status));
  drain(100_000);

  // peer reset: end b is reset in traffic and end a sees it at link-up
  for (int e = 0; e < ENDS; e++) clear_irq_status(e);
  set_traffic(1, 200, 10, 50);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 80;
  bc_gap[1] = 80;
  cycles(3_000);
  reset_core(1, 40);
  reg_model[1].reset();
  wait_link_up(100_000, "core reset of end b");
  cycles(500);
  check_irq_source(0, IRQ_PEER_RESET, "peer reset");
  begin
    logic [31:0] frames_lost;
    logic [31:0] bc_lost;
    mgmt_read(0, FRAMES_LOST, frames_lost);
    mgmt_read(0, BC_LOST, bc_lost);
    mgmt_read(0, IRQ_STATUS, status);
    tb_note($sformatf(
            "end a: FRAMES_LOST %0d, BC_LOST %0d after the peer reset", frames_lost, bc_lost));
    if (frames_lost != 0) check_irq_source(0, IRQ_FRAMES_LOST, "frames flushed by the peer reset");
    else if (bc_lost == 0 && status[IRQ_FRAMES_LOST])
      tb_error("end a: FRAMES_LOST interrupt with nothing flushed");
    if (frames_lost > D_WINDOW + B_WINDOW)
      tb_error($sformatf("end a: FRAMES_LOST %0d beyond both windows", frames_lost));
  end
  mgmt_read(1, IRQ_STATUS, status);
  if (status[6:0] != 7'(1 << IRQ_LINK_UP))
    tb_error($sformatf(
             "end b: IRQ_STATUS %08x after its own core reset, expected LINK_UP only", status));
  drain(200_000);
endtask

// Each reset alone in traffic. Before it, registers are moved away from their reset
// values. The first APB access has its setup phase in the first cycle after the reset
// ends, and the sources hold beats through it.
task automatic check_ready_after_reset(input int unsigned which);
  int unsigned edge_index = 0;
  bit seen_high = 0;
  repeat (6) begin
    if (which == 0) @(posedge clk_a);
    else @(posedge clk_b);
    edge_index++;
    for (int v = 0; v < NV; v++) begin
      logic ready = which == 0 ? s_axis_rsp_a[v].tready : s_axis_rsp_b[v].tready;
      if (edge_index <= 2 && ready !== 1'b0) begin
        tb_error($sformatf(
                 "%s: vc%0d tready high %0d edges after the reset input rose",
                 end_name(
                     which
                 ),
                 v,
                 edge_index
                 ));
      end
      if (ready === 1'b1) seen_high = 1;
    end
  end
  if (!seen_high) tb_error($sformatf("%s: tready still low 6 cycles after reset", end_name(which)));
endtask

task automatic mark_registers(input int unsigned which);
  mgmt_write(which, BUCKET, {4'd0, 12'd2000, 8'd40, 4'd0, 4'd3});
  mgmt_write(which, IRQ_ENABLE, 32'h0000_0040);
  mgmt_write(which, slot_mask(5), 32'h1);
endtask

// Frames that the far end can flush at its peer reset, from the wire. The lower bound takes
// every ACK and NACK that the reset end sent. The upper bound takes only the ACKs sent
// long enough before the reset to have arrived, and adds a data frame cut in mid-flight
// and a full B window of broadcasts numbered but not yet sent.
int unsigned frames_lost_low;
int unsigned frames_lost_high;

task automatic bound_frames_lost(input int unsigned which);
  localparam int unsigned ARRIVAL_MARGIN = 100;
  longint unsigned reset_cycle;
  longint unsigned early;
  logic [SEQ_W-1:0] last_d;
  logic [SEQ_W-1:0] last_b;
  reset_cycle = which == 0 ? u_ack_a.cycle : u_ack_b.cycle;
  if (which == 0) wait (lane_active_b == '0);
  else wait (lane_active_a == '0);
  last_d = which == 0 ? u_link_b.last_d : u_link_a.last_d;
  last_b = which == 0 ? u_link_b.last_b : u_link_a.last_b;
  if (which == 0) begin
    early = reset_cycle - (cable_delay[0][0] + ARRIVAL_MARGIN);
    frames_lost_low = int'(SEQ_W'(last_d - u_ack_a.d_released_as_of(reset_cycle + 4))) +
        int'(SEQ_W'(last_b - u_ack_a.b_acked_as_of(reset_cycle + 4)));
    frames_lost_high = int'(SEQ_W'(last_d - u_ack_a.d_acked_as_of(early))) + 1 + B_WINDOW;
  end else begin
    early = reset_cycle - (cable_delay[1][0] + ARRIVAL_MARGIN);
    frames_lost_low = int'(SEQ_W'(last_d - u_ack_b.d_released_as_of(reset_cycle + 4))) +
        int'(SEQ_W'(last_b - u_ack_b.b_acked_as_of(reset_cycle + 4)));
    frames_lost_high = int'(SEQ_W'(last_d - u_ack_b.d_acked_as_of(early))) + 1 + B_WINDOW;
  end
  tb_note($sformatf(
          "%s reset: far end sent D %0d and B %0d, FRAMES_LOST bound %0d to %0d",
          end_name(
              which
          ),
          last_d,
          last_b,
          frames_lost_low,
          frames_lost_high
          ));
endtask

task automatic core_reset_with_access(input int unsigned which);
  logic [31:0] value;
  #(CLOCK_PERIOD_PS * 0.3);
  if (which == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  u_link_a.expect_restart();
  u_link_b.expect_restart();
  fork
    watch_far_end(which);
    bound_frames_lost(which);
  join_none
  cycles(40);
  mgmt_check_waits = 0;
  fork
    check_ready_after_reset(which);
    if (which == 0) begin
      @(posedge clk_a);
      rst_n_a <= 1'b1;
      u_apb_a.read(BUCKET, value);
    end else begin
      @(posedge clk_b);
      rst_n_b <= 1'b1;
      u_apb_b.read(BUCKET, value);
    end
  join
  mgmt_check_waits = 1;
  reg_model[which].reset();
  if (value !== reg_model[which].lookup(BUCKET).reset_value)
    tb_error($sformatf(
             "%s: BUCKET read in the first cycle after reset gave %08x", end_name(which), value));
  check_reset_values(which, LS_CLEAR_LINE, "after a core reset in traffic");
endtask

task automatic start_reset_traffic();
  set_traffic(1, 200, 20, 60);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 90;
  bc_gap[1] = 90;
  bc_ready[0] = 60;
  bc_ready[1] = 60;
endtask

task automatic check_peer_reset_counters(input int unsigned which, input int unsigned peer_resets);
  logic [31:0] value;
  mgmt_read(which, PEER_RESET, value);
  expect_count(which, "PEER_RESET", value, peer_resets, peer_resets,
               "one per link-up with a fresh far end, power-up included");
  mgmt_read(which, FRAMES_LOST, value);
  expect_count(which, "FRAMES_LOST", value, 0, peer_resets * (D_WINDOW + B_WINDOW),
               "both windows at most per peer reset");
  mgmt_read(which, BC_LOST, value);
  expect_count(which, "BC_LOST", value, 0, peer_resets * (BC_FIFO_DEPTH + 1),
               "the receive broadcast FIFO at most per peer reset");
endtask

task automatic test_reset_core(input int unsigned which);
  logic [31:0] value;
  int unsigned delivered_before[ENDS];
  int unsigned other = 1 - which;
  power_up(20);
  wait_link_up(50_000, "reset");
  mark_registers(which);
  start_reset_traffic();
  cycles(6_000);
  core_reset_with_access(which);
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  wait_link_up(100_000, "core reset");
  cycles(5_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the core reset");
  end
  check_peer_reset_counters(other, 2);
  check_peer_reset_counters(which, 0);
  mgmt_read(other, FRAMES_LOST, value);
  expect_count(other, "FRAMES_LOST", value, frames_lost_low, frames_lost_high,
               "frames numbered on the wire less those acknowledged");
  expect_register(other, IRQ_STATUS, 32'(1 << IRQ_PEER_RESET), 32'(1 << IRQ_PEER_RESET),
                  "far end was reset");
  expect_register(which, LINK_STATUS, 32'h0, 32'h2, "frames accepted since the reset");
endtask

// Receive reset of each lane of each end in turn, in traffic. The lane that was reset
// counts one loss of signal, and nothing may be lost.
task automatic test_reset_lanes();
  logic [31:0] value;
  int unsigned delivered_before[ENDS];
  int unsigned los_expected[ENDS][NL];
  power_up(20);
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) for (int l = 0; l < NL; l++) los_expected[e][l] = 0;
  start_reset_traffic();
  cycles(4_000);
  for (int e = 0; e < ENDS; e++) begin
    for (int l = 0; l < NL; l++) begin
      delivered_before[0] = u_score_ab.delivered();
      delivered_before[1] = u_score_ba.delivered();
      receive_reset(e, l, 200);
      los_expected[e][l]++;

      // the access is set up at the first core clock edge after the release
      mgmt_read(e, lane_status(l), value);
      if (value[3:0] != LS_LOSS_OF_SIGNAL && value[3:0] != LS_CLEAR_LINE)
        tb_error(
            $sformatf(
            "%s lane %0d: LANE_STATUS %08x right after its receive reset", end_name(e), l, value));
      if (value[15:8] != 0)
        tb_error($sformatf("%s lane %0d: bucket %0d outside Active", end_name(e), l, value[15:8]));
      wait_full_link(100_000, $sformatf("receive reset of %s lane %0d", end_name(e), l));
      cycles(3_000);
      if (u_score_ab.delivered() < delivered_before[0] + 5 ||
          u_score_ba.delivered() < delivered_before[1] + 5) begin
        tb_error($sformatf(
                 "traffic did not resume after the receive reset of %s lane %0d", end_name(e), l));
      end
      for (int ee = 0; ee < ENDS; ee++) begin
        for (int ll = 0; ll < NL; ll++) begin
          expect_register(ee, lane_los(ll), los_expected[ee][ll], '1, $sformatf(
                          "after the receive reset of %s lane %0d", end_name(e), l));
        end
      end
    end
  end
  drain(200_000);
  for (int e = 0; e < ENDS; e++) begin
    check_peer_reset_counters(e, 1);
    expect_register(e, IRQ_STATUS, 32'(1 << IRQ_LANE_FAULT), 32'(1 << IRQ_LANE_FAULT),
                    "loss of signal at each end");
  end
endtask

// Bucket level and overflow through the registers. Flips go to lane 0 from a to b.
task automatic test_bucket();
  logic [31:0] value;
  int unsigned level;
  int unsigned previous = 0;
  bit overflowed = 0;
  int unsigned flips = 0;
  power_up(20);
  wait_link_up(50_000, "reset");
  set_traffic(1, 128, 30, 80);
  cycles(1_000);

  // increment 4, limit 10 and a leak too slow to matter: the third error run overflows
  mgmt_write(1, BUCKET, {4'd0, 12'd4095, 8'd10, 4'd0, 4'd4});
  while (!overflowed && flips < 6) begin
    cable_flip_requests[0][0]++;
    flips++;
    cycles(1_500);
    mgmt_read(1, lane_bucket_ovf(0), value);
    if (value != 0) begin
      overflowed = 1;
      expect_count(1, "LANE_BUCKET_OVF(0)", value, 1, 1, "one overflow");
      if (previous + 8 <= 10)
        tb_error($sformatf("end b: bucket overflowed from level %0d with limit 10", previous));
      break;
    end
    mgmt_read(1, lane_status(0), value);
    level = value[15:8];
    tb_note($sformatf("end b lane 0: bucket %0d after %0d flips", level, flips));
    if (!(level - previous inside {3, 4, 7, 8}))
      tb_error($sformatf("end b lane 0: bucket went from %0d to %0d after one flip", previous, level
               ));
    previous = level;
  end
  if (!overflowed) tb_error($sformatf("end b: no bucket overflow after %0d flips", flips));
  wait_full_link(100_000, "bucket overflow");
  expect_register(1, lane_status(0), 32'(LS_ACTIVE), 32'h0000_FF0F, "bucket cleared after rejoin");
  expect_register(1, lane_los(0), 0, '1, "overflow is not a loss of signal");
  expect_register(1, IRQ_STATUS, 32'(1 << IRQ_LANE_FAULT), 32'(1 << IRQ_LANE_FAULT),
                  "bucket overflow");

  // a leak of one per 256 good words empties the bucket within 2,048 words of one flip
  mgmt_write(1, BUCKET, {4'd0, 12'd256, 8'd31, 4'd0, 4'd4});
  cable_flip_requests[0][0]++;
  cycles(200);
  mgmt_read(1, lane_status(0), value);
  if (value[15:8] < 3 || value[15:8] > 8)
    tb_error($sformatf("end b lane 0: bucket %0d shortly after a flip", value[15:8]));
  cycles(6_000);
  expect_register(1, lane_status(0), 32'(LS_ACTIVE), 32'h0000_FF0F, "bucket leaked empty");
  drain(100_000);
endtask

// Lane_Start, AutoStart and Standby through LANE_CTRL, seen in LANE_STATUS.
task automatic test_lane_control();
  logic [31:0] value;
  bit standby_seen;
  int unsigned delivered_before;
  power_up(20);
  cycles(5);

  // AutoStart at both ends: nobody starts, both wait silently
  fork
    for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 32'h2);
    for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 32'h2);
  join
  cycles(12_000);
  for (int e = 0; e < ENDS; e++) begin
    for (int l = 0; l < NL; l++)
    expect_register(e, lane_status(l), LS_WAIT, 32'h0000_00FF, "AutoStart at both ends");
    expect_register(e, LINK_STATUS, 32'h2, '1, "nothing started");
  end
  if (tx_en_a != '0 || tx_en_b != '0) tb_error("a transmitter is on with AutoStart at both ends");

  // Lane_Start at end a starts both
  for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 32'h1);
  wait_link_up(50_000, "Lane_Start at end a");
  for (int e = 0; e < ENDS; e++) check_link_up(e);
  set_traffic(1, 128, 30, 80);
  cycles(3_000);

  // Standby of every lane at end a in traffic
  for (int e = 0; e < ENDS; e++) clear_irq_status(e);
  for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 32'h0);
  standby_seen = 0;
  for (int poll = 0; poll < 100; poll++) begin
    mgmt_read(0, lane_status(0), value);
    if (value[3:0] == LS_PREPARE_STANDBY) standby_seen = 1;
    if (value[3:0] == LS_DISABLED) break;
  end
  if (!standby_seen) tb_error("end a lane 0 never showed PrepareStandby");
  cycles(2_000);
  for (int l = 0; l < NL; l++) begin
    expect_register(0, lane_status(l), LS_DISABLED, 32'h0000_000F, "Standby");
    mgmt_read(1, lane_status(l), value);
    if (value[3:0] == LS_ACTIVE)
      tb_error($sformatf("end b lane %0d Active with end a in Standby", l));
  end
  expect_register(0, LINK_STATUS, 32'h0, 32'h0000_0F01, "Standby");
  if (tx_en_a != '0) tb_error("end a transmits in Standby");
  for (int e = 0; e < ENDS; e++)
    expect_register(e, IRQ_STATUS, 32'(1 << IRQ_LINK_DOWN), 32'(1 << IRQ_LINK_DOWN), "Standby");

  // back to Lane_Start, and the link resumes without a peer reset
  delivered_before = u_score_ab.delivered() + u_score_ba.delivered();
  for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 32'h1);
  wait_full_link(100_000, "end a left Standby");
  cycles(3_000);
  if (u_score_ab.delivered() + u_score_ba.delivered() < delivered_before + 10)
    tb_error("traffic did not resume after Standby");
  drain(100_000);
  for (int e = 0; e < ENDS; e++) begin
    check_peer_reset_counters(e, 1);
    expect_register(e, IRQ_STATUS, 32'(1 << IRQ_LINK_UP), 32'(1 << IRQ_LINK_UP), "after Standby");
    for (int l = 0; l < NL; l++) begin
      expect_register(e, lane_status(l), 32'(LS_ACTIVE) | (1 << FAR_ACTIVE), 32'h0000_FF7F,
                      "after Standby, the far INIT3 was not fresh");
    end
  end
endtask

// PPROT
// Each protection type in turn drives every access of the register sweeps, and the block
// must answer exactly as it does with zero.
task automatic set_pprot(input logic [2:0] value);
  u_apb_a.pprot = value;
  u_apb_b.pprot = value;
endtask

task automatic test_pprot();
  logic [31:0] value[ENDS];
  clocks_running = 1;
  cycles(5);
  u_apb_a.pprot = 3'd7;
  u_apb_b.pprot = 3'd5;
  mgmt_check_waits = 0;
  fork
    u_apb_a.read(CONFIG, value[0]);
    u_apb_b.read(LINK_STATUS, value[1]);
    power_up(10);
  join
  mgmt_check_waits = 1;
  if (value[0] !== reg_model[0].lookup(CONFIG).reset_value)
    tb_error($sformatf("end a: CONFIG read in reset with PPROT 7 gave %08x", value[0]));
  if (value[1] !== 32'h2)
    tb_error($sformatf("end b: LINK_STATUS read in reset with PPROT 5 gave %08x", value[1]));
  for (int e = 0; e < ENDS; e++) for (int l = 0; l < NL; l++) mgmt_write(e, lane_ctrl(l), 0);
  cycles(1_200);

  for (int p = 1; p < 8; p++) begin
    set_pprot(3'(p));
    fork
      begin
        check_model_values(0, $sformatf("PPROT %0d", p));
        check_read_only(0);
        check_read_write(0, 0);
        check_unmapped(0);
      end
      begin
        check_model_values(1, $sformatf("PPROT %0d", p));
        check_read_only(1);
        check_read_write(1, 0);
        check_unmapped(1);
      end
    join
  end

  // lane control, W1C and counters through a live link
  set_pprot(3'd6);
  fork
    for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 1);
    for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 1);
  join
  wait_link_up(50_000, "lanes started with PPROT 6");
  for (int e = 0; e < ENDS; e++) check_link_up(e);
  cycles(500);
  set_pprot(3'd3);
  for (int e = 0; e < ENDS; e++) check_irq_source(e, IRQ_LINK_UP, "link-up, PPROT 3");
  set_traffic(1, 128, 30, 80);
  cycles(3_000);
  drain(100_000);
  set_pprot(3'd4);
  check_link_counters();
  set_pprot(3'd1);
  fork
    check_counter_clear(0);
    check_counter_clear(1);
  join
  set_pprot(3'd0);
endtask

// CREDIT VIOLATION
// End b's sink on VC1 never takes a beat, so end a fills b's RX buffer on VC1 and stops.
// Then one FCT that b sends for VC0 reaches a as an FCT of VC1 with four units, and a
// sends one more VC1 packet, which is exactly one frame beyond b's credit: 252 bytes are
// 63 data words and an end word. The forged credit keeps a within the size of b's buffer,
// which sdl_mac asserts for every far end.
task automatic test_credit_violation();
  localparam int unsigned VIOLATION_VC = 1;
  localparam int unsigned DONOR_VC = 0;
  localparam int unsigned FORGED_UNITS = 4;
  localparam int unsigned PACKET_BYTES = 252;
  localparam int unsigned PACKET_WORDS = 64;
  int unsigned buffer_words = CFG.rx_vc_words;
  int unsigned violating_packet = buffer_words / PACKET_WORDS + 1;
  longint unsigned target;
  int unsigned waited;
  int unsigned split_packets;

  // the testbench's own credit invariant would flag what this test provokes
  credit_check = 0;
  source_enable[0][VIOLATION_VC] = 1;
  source_min_bytes[0][VIOLATION_VC] = PACKET_BYTES;
  source_max_bytes[0][VIOLATION_VC] = PACKET_BYTES;
  source_gap[0][VIOLATION_VC] = 0;
  source_tuser[0][VIOLATION_VC] = 0;
  source_empty_last[0][VIOLATION_VC] = 0;
  sink_ready[1][VIOLATION_VC] = 0;

  // Other lanes are stopped so that the whole stream passes lane 0, where the rewrite is.
  power_up(20);
  for (int e = 0; e < ENDS; e++) for (int l = 1; l < NL; l++) mgmt_write(e, lane_ctrl(l), 0);
  wait_link_up(50_000, "reset");
  for (waited = 0; u_link_a.sent_words[VIOLATION_VC] < buffer_words && waited < 50_000; waited++)
    cycles(1);
  cycles(1_000);
  if (u_link_a.sent_words[VIOLATION_VC] != buffer_words ||
      u_link_b.credit_words[VIOLATION_VC] != buffer_words) begin
    tb_error($sformatf(
             "vc%0d: end a sent %0d words against %0d of credit, expected the %0d words of the RX buffer",
             VIOLATION_VC,
             u_link_a.sent_words[VIOLATION_VC],
             u_link_b.credit_words[VIOLATION_VC],
             buffer_words
             ));
  end
  expect_register(0, vc_credit(VIOLATION_VC), 0, '1, "credit used up");
  for (int v = 0; v < NV; v++) expect_register(1, credit_viol(v), 0, '1, "within credit so far");

  // VC0 traffic makes b return VC0 credit, and the next such FCT is forged. End a's arbiter
  // model stops here, because from the forged FCT on, end a holds credit on both VCs that
  // differs from what the far wire monitor decodes.
  // VC0 keeps its reset priority of 7 over VC1, so its source idles in 90 % of the cycles.
  // A busier source fills the link on its own and VC1 never wins a grant.
  arbiter_checks[0] = 0;
  arm_credit_boost(1, DONOR_VC, VIOLATION_VC, FORGED_UNITS);
  source_enable[0][DONOR_VC] = 1;
  source_min_bytes[0][DONOR_VC] = 1;
  source_max_bytes[0][DONOR_VC] = 200;
  source_gap[0][DONOR_VC] = 90;
  sink_ready[1][DONOR_VC] = 100;
  for (waited = 0; !boost_done[1] && waited < 20_000; waited++) cycles(1);
  if (!boost_done[1]) begin
    tb_error("no FCT of vc0 to rewrite on lane 0 from end b");
    return;
  end
  tb_note($sformatf(
          "FCT p %04x from end b rewritten to %04x", boost_old_param[1], boost_new_param[1]));
  target = buffer_words + FORGED_UNITS * FCT_UNIT_WORDS;
  for (waited = 0; u_link_a.sent_words[VIOLATION_VC] < target && waited < 20_000; waited++)
    cycles(1);
  cycles(2_000);
  if (u_link_a.sent_words[VIOLATION_VC] != target)
    tb_error($sformatf(
             "end a sent %0d words on vc%0d against the %0d words of credit it was given",
             u_link_a.sent_words[VIOLATION_VC],
             VIOLATION_VC,
             target
             ));

  // flag and counter of that VC at the receiving end only
  for (int v = 0; v < NV; v++) begin
    expect_register(1, credit_viol(v), v == VIOLATION_VC ? 1 : 0, '1,
                    "one frame beyond the credit");
    expect_register(0, credit_viol(v), 0, '1, "end a received nothing beyond credit");
  end
  expect_register(1, IRQ_STATUS, 32'(1 << IRQ_CREDIT_VIOLATION), 32'(1 << IRQ_CREDIT_VIOLATION),
                  "frame beyond credit received");
  expect_register(0, IRQ_STATUS, 0, 32'(1 << IRQ_CREDIT_VIOLATION), "end a kept to its rule");
  for (int e = 0; e < ENDS; e++) begin
    expect_register(e, RETRY_RX, 0, '1, "a credit violation is no retry error");
    expect_register(e, RETRY_TX, 0, '1, "a credit violation is no retry error");
  end
  credit_violation_split(VIOLATION_VC, DONOR_VC, violating_packet + 1, split_packets);

  // The packet that met the full buffer is cut with an errored end, and the rest follow.
  foreach (u_score_ab.streams[VIOLATION_VC].expected[i]) begin
    if (u_score_ab.streams[VIOLATION_VC].expected[i].id == violating_packet)
      u_score_ab.streams[VIOLATION_VC].expected[i].loss_allowed = 1;
  end
  sink_ready[1][VIOLATION_VC] = 100;
  cycles(6_000);
  drain(100_000);
  if (u_score_ab.streams[VIOLATION_VC].truncated_count != 1 ||
      u_score_ab.streams[VIOLATION_VC].lost_count != split_packets) begin
    tb_error($sformatf(
             "vc%0d: %0d packets cut and %0d lost, expected packet #%0d cut with an errored end and %0d lost",
             VIOLATION_VC,
             u_score_ab.streams[VIOLATION_VC].truncated_count,
             u_score_ab.streams[VIOLATION_VC].lost_count,
             violating_packet,
             split_packets
             ));
  end
  expect_register(1, credit_viol(VIOLATION_VC), 1 + split_packets, '1,
                  "credit back in step after the drain");
  expect_register(1, credit_viol(DONOR_VC), 0, '1, "vc0 lost credit but broke no rule");
  check_irq_source(1, IRQ_CREDIT_VIOLATION, "credit violation");
  credit_check = 1;
endtask

// SAME-CYCLE REGISTER CASES
// A loss of signal on lane 0 into end b is the event. The cable is cut at a core clock
// edge of end b, so the event reaches the register block a fixed number of cycles later.
// Each trial places one APB access at a chosen cycle after the cut and then lets the lane
// rejoin. Offsets are counted in end b's cycles from the cut to the access phase.
localparam int unsigned TRIAL_READ_COUNT = 0;
localparam int unsigned TRIAL_CLEAR_COUNT = 1;
localparam int unsigned TRIAL_READ_STATUS = 2;
localparam int unsigned TRIAL_CLEAR_STATUS = 3;

task automatic los_trial(input int unsigned kind, input int unsigned delay, output int offset,
                         output logic [31:0] seen, output logic [31:0] count_after);
  longint unsigned cut_cycle;
  logic [31:0] unused;
  @(posedge clk_b);
  cable_connected[0][0] = 0;
  cut_cycle = mgmt_cycle[1] + 1;
  repeat (delay) @(posedge clk_b);
  case (kind)
    TRIAL_READ_COUNT: u_apb_b.read(lane_los(0), seen);
    TRIAL_CLEAR_COUNT: u_apb_b.write(lane_los(0), 32'h0);
    TRIAL_READ_STATUS: u_apb_b.read(IRQ_STATUS, seen);
    default: u_apb_b.write(IRQ_STATUS, 32'(1 << IRQ_LANE_FAULT));
  endcase
  if (u_apb_b.last_wait_cycles != 0) tb_error("end b: access with wait states in a trial");
  offset = int'(apb_access_cycle[1] - cut_cycle);
  cycles(300);
  cable_connected[0][0] = 1;
  wait_full_link(30_000, "a loss-of-signal trial");
  cycles(200);
  if (kind == TRIAL_CLEAR_STATUS) mgmt_read(1, IRQ_STATUS, seen);
  mgmt_read(1, lane_los(0), count_after);
  if (kind == TRIAL_CLEAR_COUNT) seen = count_after;
endtask

// Sweeps reads over the cycles around the event. Returns the first access offset whose read
// shows the event, which the read rule puts two cycles after the event's cycle.
task automatic sweep_reads(input int unsigned kind, input int unsigned first_delay,
                           output int first_seen);
  logic [31:0] previous;
  logic [31:0] seen;
  logic [31:0] count_after;
  int offset;
  bit shown;
  int unsigned shown_in_row = 0;
  int first_offset = -1;
  first_seen = -1;
  for (
      int unsigned delay = first_delay; delay < first_delay + 40 && shown_in_row < 3; delay++
  ) begin
    if (kind == TRIAL_READ_COUNT) mgmt_read(1, lane_los(0), previous);
    else mgmt_read(1, IRQ_STATUS, previous);
    if (kind == TRIAL_READ_STATUS && !previous[IRQ_LANE_FAULT]) begin
      tb_error("end b: LANE_FAULT clear before a status read trial");
    end
    if (kind == TRIAL_READ_STATUS) mgmt_write(1, IRQ_STATUS, 32'(1 << IRQ_LANE_FAULT));
    if (kind == TRIAL_READ_STATUS) mgmt_read(1, IRQ_STATUS, previous);
    los_trial(kind, delay, offset, seen, count_after);
    if (first_offset < 0) first_offset = offset;
    shown = kind == TRIAL_READ_COUNT ? seen != previous : seen[IRQ_LANE_FAULT];
    if (kind == TRIAL_READ_COUNT && count_after != previous + 1)
      tb_error(
          $sformatf(
          "end b: LANE_LOS(0) went from %0d to %0d in one loss of signal", previous, count_after));
    tb_note($sformatf(
            "%s read at access offset %0d: %08x, event %s",
            kind == TRIAL_READ_COUNT ? "LANE_LOS(0)" : "IRQ_STATUS",
            offset,
            seen,
            shown ? "shown" : "not shown"
            ));
    if (shown) begin
      if (first_seen < 0) first_seen = offset;
      shown_in_row++;
    end else if (first_seen >= 0) begin
      tb_error($sformatf("end b: event shown at offset %0d but not at %0d", first_seen, offset));
    end
  end
  if (first_seen < 0) tb_error("end b: no read showed the loss of signal");
  else if (first_seen == first_offset)
    tb_error("end b: the sweep did not start early enough to see the read before the event");
endtask

// One trial whose access phase must land on a given offset, repeated with another delay
// when the master's timing puts it elsewhere.
task automatic trial_at(input int unsigned kind, input int target, output logic [31:0] seen);
  int offset;
  logic [31:0] count_after;
  int unsigned delay = target > 2 ? target - 2 : 0;
  for (int attempt = 0; attempt < 4; attempt++) begin
    los_trial(kind, delay, offset, seen, count_after);
    if (offset == target) return;
    if (offset < target) delay += target - offset;
    else if (delay >= offset - target) delay -= offset - target;
    else break;
  end
  tb_error($sformatf("end b: could not place an access at offset %0d", target));
endtask

task automatic test_same_cycle();
  int count_first;
  int status_first;
  logic [31:0] seen;
  logic [31:0] previous;
  power_up(20);
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) check_link_up(e);
  cycles(500);

  // reads of the counter and of IRQ_STATUS against the event
  sweep_reads(TRIAL_READ_COUNT, 0, count_first);
  sweep_reads(TRIAL_READ_STATUS, count_first > 6 ? count_first - 6 : 0, status_first);
  if (count_first < 0 || status_first < 0) return;
  tb_note($sformatf(
          "event in access offset %0d for LANE_LOS and %0d for LANE_FAULT, from the read rule",
          count_first - 2,
          status_first - 2
          ));

  // A clear in the event's cycle keeps the event, and a clear one cycle later removes it.
  mgmt_read(1, lane_los(0), previous);
  if (previous == 0) tb_error("end b: LANE_LOS(0) zero before the clear trials");
  trial_at(TRIAL_CLEAR_COUNT, count_first - 2, seen);
  expect_count(1, "LANE_LOS(0) cleared in the cycle of its event", seen, 1, 1, "the event is kept");
  trial_at(TRIAL_CLEAR_COUNT, count_first - 1, seen);
  expect_count(1, "LANE_LOS(0) cleared one cycle after its event", seen, 0, 0,
               "the event was counted before the clear");
  trial_at(TRIAL_CLEAR_COUNT, count_first - 3, seen);
  expect_count(1, "LANE_LOS(0) cleared one cycle before its event", seen, 1, 1,
               "the event follows the clear");

  // A write of one in the event's cycle leaves the bit set.
  trial_at(TRIAL_CLEAR_STATUS, status_first - 2, seen);
  if (!seen[IRQ_LANE_FAULT])
    tb_error("end b: LANE_FAULT cleared by a write of one in the cycle of its event");
  trial_at(TRIAL_CLEAR_STATUS, status_first - 1, seen);
  if (seen[IRQ_LANE_FAULT])
    tb_error("end b: LANE_FAULT still set after a write of one in the cycle after its event");
  trial_at(TRIAL_CLEAR_STATUS, status_first - 3, seen);
  if (!seen[IRQ_LANE_FAULT])
    tb_error("end b: LANE_FAULT clear after a write of one in the cycle before its event");
  set_traffic(1, 128, 30, 80);
  cycles(2_000);
  drain(100_000);
endtask

// SLOT MASK WRITE AROUND A SLOT CHANGE
// Only VC1 of end a has data, and every slot allows it. The entry of the next slot is
// rewritten to VC0 alone at a sweep of offsets around the slot_tick that moves into that
// slot. Once the new entry is in force VC1 may finish a frame but start none, so no SDF of
// VC1 may appear on the wire from a margin after the later of the slot change and the
// third cycle after the write. The margin covers the way from the grant to the lane
// monitor, so a mask that takes force a few cycles late is not caught here.
task automatic test_slot_mask_write();
  localparam int unsigned SLOT_VC = 1;
  localparam int unsigned OTHER_VC = 0;
  localparam int unsigned LEAD = 12;
  localparam int unsigned SLOT_HOLD = 1_500;
  localparam int unsigned WIRE_MARGIN = 48;
  logic [31:0] value;
  int unsigned next_slot;
  longint unsigned tick_cycle;
  longint unsigned in_force;
  longint unsigned count_before;
  power_up(20);
  wait_link_up(50_000, "reset");
  mgmt_write(0, SLOT_CTRL, 1);
  for (int s = 0; s < SLOTS; s++) mgmt_write(0, slot_mask(s), 32'(1 << SLOT_VC));
  source_enable[0][SLOT_VC] = 1;
  source_min_bytes[0][SLOT_VC] = 256;
  source_max_bytes[0][SLOT_VC] = 1024;
  source_gap[0][SLOT_VC] = 0;
  source_tuser[0][SLOT_VC] = 0;
  source_empty_last[0][SLOT_VC] = 0;
  sink_ready[1][SLOT_VC] = 100;
  cycles(2_000);

  for (int offset = -6; offset <= 6; offset++) begin
    mgmt_read(0, SLOT_STATUS, value);
    next_slot = (value[5:0] + 1) % SLOTS;
    count_before = sdf_count[0][SLOT_VC];
    cycles(400);
    if (sdf_count[0][SLOT_VC] == count_before)
      tb_error($sformatf("vc%0d started no frame in slot %0d, which allows it", SLOT_VC, value[5:0]
               ));

    fork
      begin
        repeat (LEAD) @(posedge clk_a);
        slot_tick_a <= 1'b1;
        tick_cycle = mgmt_cycle[0] + 1;
        @(posedge clk_a);
        slot_tick_a <= 1'b0;
      end
      begin
        repeat (LEAD + offset - 1) @(posedge clk_a);
        u_apb_a.write(slot_mask(next_slot), 32'(1 << OTHER_VC));
      end
    join
    if (int'(apb_access_cycle[0] - tick_cycle) != offset)
      tb_error($sformatf(
               "slot mask write at offset %0d from the tick, meant for %0d",
               int'(apb_access_cycle[0] - tick_cycle),
               offset
               ));
    in_force = apb_access_cycle[0] + 3 > tick_cycle ? apb_access_cycle[0] + 3 : tick_cycle;
    in_force += WIRE_MARGIN;
    while (mgmt_cycle[0] < tick_cycle + SLOT_HOLD) begin
      @(posedge clk_a);
      if (sdf_count[0][SLOT_VC] != count_before && sdf_cycle[0][SLOT_VC] > in_force) begin
        tb_error($sformatf(
                 "vc%0d started a frame %0d cycles after the tick into slot %0d, whose new mask leaves it out (write at offset %0d)",
                 SLOT_VC,
                 sdf_cycle[0][SLOT_VC] - tick_cycle,
                 next_slot,
                 offset
                 ));
        break;
      end
      count_before = sdf_count[0][SLOT_VC];
    end
    mgmt_read(0, SLOT_STATUS, value);
    if (value[5:0] != next_slot)
      tb_error($sformatf("SLOT_STATUS %0d after the tick, expected %0d", value[5:0], next_slot));
    pulse_slot_tick(0, 1);
    mgmt_write(0, slot_mask(next_slot), 32'(1 << SLOT_VC));
  end
  for (int s = 0; s < SLOTS; s++) mgmt_write(0, slot_mask(s), 32'((1 << NV) - 1));
  mgmt_write(0, SLOT_CTRL, 0);
  drain(100_000);
endtask

// FRAME COUNTERS
// FRAMES_OK and FRAMES_RESENT exactly against the wire, in traffic with broadcasts. Each
// episode flips one bit from a to b and then cuts one lane from b to a, so that end a
// drops that lane from its transmit mask at some point of its resend.
task automatic test_frame_counts(input int unsigned episodes);
  sdl_tb_rand rng = new(seed, 32'hF0C0);
  int unsigned flip_lane;
  int unsigned cut_lane;
  logic [31:0] frames_ok[ENDS];
  logic [31:0] frames_resent[ENDS];
  wire_counts_t counts[ENDS];
  power_up(20);
  wait_link_up(50_000, "reset");
  fork
    mgmt_write(0, BUCKET, {4'd0, 12'd16, 8'd31, 4'd0, 4'd4});
    mgmt_write(1, BUCKET, {4'd0, 12'd16, 8'd31, 4'd0, 4'd4});
  join
  set_traffic(1, 64, 10, 90);
  for (int e = 0; e < ENDS; e++) begin
    bc_enable[e] = 1;
    bc_gap[e] = 40;
    bc_ready[e] = 90;
  end
  cycles(2_000);
  for (int k = 0; k < episodes; k++) begin
    flip_lane = rng.below(NL);
    cable_flip_requests[0][flip_lane]++;
    if (NL > 1) begin
      cycles(rng.range(40, 240));
      cut_lane = rng.below(NL);
      cable_connected[1][cut_lane] = 0;
      cycles(400);
      cable_connected[1][cut_lane] = 1;
      wait_full_link(50_000, "a cut lane");
    end
    cycles(rng.range(1_000, 2_000));
  end
  drain(200_000);
  for (int e = 0; e < ENDS; e++) begin
    mgmt_read(e, FRAMES_OK, frames_ok[e]);
    mgmt_read(e, FRAMES_RESENT, frames_resent[e]);
    counts[e] = wire_counts(e);
  end
  for (int r = 0; r < ENDS; r++) begin
    int unsigned x = 1 - r;
    tb_note($sformatf(
            "%s: FRAMES_OK %0d, far new frames %0d (%0d broadcasts), FRAMES_RESENT %0d, own D resends %0d",
            end_name(
                r
            ),
            frames_ok[r],
            counts[x].new_frames,
            counts[x].new_broadcasts,
            frames_resent[r],
            counts[r].resent
            ));
    expect_count(r, "FRAMES_OK", frames_ok[r], counts[x].new_frames, counts[x].new_frames,
                 "data, FCT and broadcast frames sent for the first time on the far stream");
    expect_count(r, "FRAMES_RESENT", frames_resent[r], counts[r].resent, counts[r].resent,
                 "data and FCT frames sent again on our own stream");
  end
endtask

// BACK-TO-BACK TRANSFERS
// A batch goes out with no idle cycle between its transfers, so the setup phase of each one
// is the cycle after the last access cycle of the one before. A write takes effect at the
// end of its access phase and a read returns the register as it was in its setup phase, so
// every read of a batch sees every earlier write, the slot table included.
typedef struct {
  logic [11:0] address;
  bit write;
  bit check;  // a read whose value the register model gives
  logic [31:0] expected;
} batch_entry_t;

batch_entry_t batch[ENDS][$];
int unsigned batch_count[ENDS] = '{0, 0};
int unsigned batch_transfers[ENDS] = '{0, 0};
int unsigned batch_reads_checked[ENDS] = '{0, 0};

// Registers the model can predict while both ends are stopped: RW registers, CONFIG and
// the counters, which clear on a write and count nothing on a stopped link.
function automatic logic [31:0] quiet_value(input int unsigned which, input logic [11:0] address);
  sdl_tb_register_t entry;
  if (!reg_model[which].mapped(address)) return '0;
  entry = reg_model[which].lookup(address);
  if (entry.access == ACCESS_COUNTER) return '0;
  return reg_model[which].expected(address);
endfunction

function automatic void batch_write(input int unsigned which, input logic [11:0] address,
                                    input logic [31:0] data, input logic [3:0] strobe = 4'hF);
  bit error = !reg_model[which].mapped(address);
  // a merge of bytes could leave SLOT_PERIOD at an unsupported 1 or 2
  if (address == SLOT_PERIOD) strobe = 4'hF;
  if (which == 0) u_apb_a.queue_write(address, data, error, strobe);
  else u_apb_b.queue_write(address, data, error, strobe);
  if (!error) reg_model[which].write(address, data, strobe);
  batch[which].push_back('{address, 1'b1, 1'b0, '0});
endfunction

function automatic void batch_read(input int unsigned which, input logic [11:0] address,
                                   input bit check = 1);
  bit error = !reg_model[which].mapped(address);
  if (which == 0) u_apb_a.queue_read(address, error);
  else u_apb_b.queue_read(address, error);
  batch[which].push_back('{address, 1'b0, check, quiet_value(which, address)});
endfunction

task automatic batch_run(input int unsigned which, input string context_text);
  logic [31:0] rdata[$];
  int unsigned waits[$];
  longint unsigned idle;
  string sequence_text;
  if (which == 0) begin
    u_apb_a.run_queue();
    rdata = u_apb_a.done_rdata;
    waits = u_apb_a.done_waits;
    idle  = u_apb_a.done_idle_cycles;
  end else begin
    u_apb_b.run_queue();
    rdata = u_apb_b.done_rdata;
    waits = u_apb_b.done_waits;
    idle  = u_apb_b.done_idle_cycles;
  end
  if (idle != 0)
    tb_error(
        $sformatf(
        "%s: %0d idle cycles inside a back-to-back batch (%s)", end_name(which), idle, context_text
        ));
  if (rdata.size() != batch[which].size()) begin
    tb_error($sformatf(
             "%s: %0d results for a batch of %0d transfers (%s)",
             end_name(
                 which
             ),
             rdata.size(),
             batch[which].size(),
             context_text
             ));
    batch[which].delete();
    return;
  end
  batch_count[which]++;
  foreach (batch[which][i]) begin
    batch_entry_t entry = batch[which][i];
    batch_transfers[which]++;
    if (entry.check) batch_reads_checked[which]++;
    sequence_text = {
      sequence_text,
      i == 0 ? "" : ", ",
      entry.write ? "W " : "R ",
      reg_model[which].name_of(entry.address)
    };
    if (entry.check && rdata[i] !== entry.expected) begin
      tb_error($sformatf(
               "%s: %s reads %08x, expected %08x, transfer %0d of the back-to-back batch %s (%s)",
               end_name(
                   which
               ),
               reg_model[which].name_of(
                   entry.address
               ),
               rdata[i],
               entry.expected,
               i,
               sequence_text,
               context_text
               ));
    end
    if (mgmt_check_waits && waits[i] != 0) begin
      tb_error($sformatf(
               "%s: %s took %0d wait states in a back-to-back batch (%s)",
               end_name(
                   which
               ),
               reg_model[which].name_of(
                   entry.address
               ),
               waits[i],
               context_text
               ));
    end
  end
  batch[which].delete();
endtask

// Random data, within the writable fields half of the time and over all 32 bits otherwise.
function automatic logic [31:0] field_value(input int unsigned which, input logic [11:0] address,
                                            input sdl_tb_rand rng);
  logic [31:0] value = 32'(rng.next());
  if (rng.percent(50) && reg_model[which].mapped(address))
    value &= reg_model[which].lookup(address).writable;
  // the internal timer does not support periods of 1 and 2 cycles
  if (address == SLOT_PERIOD && value[19:0] inside {20'd1, 20'd2}) value[19:0] = 20'd3;
  return value;
endfunction

function automatic logic [3:0] random_strobe(input sdl_tb_rand rng);
  return rng.percent(50) ? 4'hF : 4'(rng.below(16));
endfunction

// Every RW register but LANE_CTRL: a read behind one write, behind two writes, and behind a
// write of other bytes.
task automatic back_to_back_registers(input int unsigned which, input sdl_tb_rand rng);
  sdl_tb_register_t entry;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access != ACCESS_RW || entry.address[11:8] == 4'h1) continue;
    if (entry.address >= slot_mask(0)) continue;
    batch_write(which, entry.address, field_value(which, entry.address, rng));
    batch_read(which, entry.address);
    batch_write(which, entry.address, field_value(which, entry.address, rng));
    batch_write(which, entry.address, field_value(which, entry.address, rng), random_strobe(rng));
    batch_read(which, entry.address);
    batch_write(which, entry.address, field_value(which, entry.address, rng), random_strobe(rng));
    batch_read(which, entry.address);
    batch_read(which, entry.address);
    batch_run(which, "RW register");
  end
endtask

// Every slot table entry, read right behind a write to it, and its neighbours read right
// behind a write to the entry and right behind a write to themselves.
task automatic back_to_back_slots(input int unsigned which, input sdl_tb_rand rng);
  int unsigned next, previous;
  for (int unsigned s = 0; s < SLOTS; s++) begin
    next = (s + 1) % SLOTS;
    previous = (s + SLOTS - 1) % SLOTS;
    batch_write(which, slot_mask(s), field_value(which, slot_mask(s), rng));
    batch_read(which, slot_mask(s));
    batch_read(which, slot_mask(next));
    batch_read(which, slot_mask(previous));
    batch_write(which, slot_mask(s), field_value(which, slot_mask(s), rng));
    batch_read(which, slot_mask(next));
    batch_read(which, slot_mask(s));
    batch_write(which, slot_mask(s), field_value(which, slot_mask(s), rng));
    batch_write(which, slot_mask(next), field_value(which, slot_mask(next), rng));
    batch_read(which, slot_mask(s));
    batch_read(which, slot_mask(next));
    batch_write(which, slot_mask(s), field_value(which, slot_mask(s), rng));
    batch_write(which, slot_mask(s), field_value(which, slot_mask(s), rng), random_strobe(rng));
    batch_read(which, slot_mask(s));
    batch_run(which, $sformatf("slot table at entry %0d", s));
  end
endtask

function automatic bit live_register(input int unsigned which, input logic [11:0] address);
  return reg_model[which].mapped(address) && reg_model[which].lookup(address).live;
endfunction

// Random batches over the slot table, CONFIG and unmapped words, with the other RW
// registers and the counters on a stopped link. With the link up the registers that the
// hardware changes are read and written as well, and only the response rules apply to them.
task automatic back_to_back_random(input int unsigned which, input sdl_tb_rand rng,
                                   input int unsigned batches, input bit quiet);
  sdl_tb_register_t entry;
  logic [11:0] others[$];
  logic [11:0] address;
  int unsigned length;
  int unsigned kind;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.address >= slot_mask(0)) continue;
    if (entry.address == CONFIG) others.push_back(entry.address);
    else if (quiet && entry.address[11:8] != 4'h1 &&
             (entry.access == ACCESS_RW || entry.access == ACCESS_COUNTER))
      others.push_back(entry.address);
    else if (!quiet && entry.live) others.push_back(entry.address);
  end
  repeat (batches) begin
    length = rng.range(2, 16);
    repeat (length) begin
      kind = rng.below(10);
      case (kind)
        0, 1, 2, 3, 4: address = slot_mask(rng.below(SLOTS));
        5, 6, 7, 8: address = others[rng.below(others.size())];
        default: begin
          do address = 12'(4 * rng.below(1024)); while (reg_model[which].mapped(address));
        end
      endcase
      if (rng.percent(50))
        batch_write(which, address, field_value(which, address, rng), random_strobe(rng));
      else batch_read(which, address, quiet || !live_register(which, address));
    end
    batch_run(which, quiet ? "random batch, link stopped" : "random batch, link up");
  end
endtask

// LANE_CTRL of one end, with the far end stopped, back to zero at the end.
task automatic back_to_back_lane_control(input int unsigned which, input sdl_tb_rand rng);
  for (int l = 0; l < NL; l++) begin
    batch_write(which, lane_ctrl(l), field_value(which, lane_ctrl(l), rng));
    batch_read(which, lane_ctrl(l));
    batch_write(which, lane_ctrl(l), field_value(which, lane_ctrl(l), rng));
    batch_write(which, lane_ctrl(l), field_value(which, lane_ctrl(l), rng), random_strobe(rng));
    batch_read(which, lane_ctrl(l));
    batch_write(which, lane_ctrl(l), 0);
    batch_read(which, lane_ctrl(l));
    batch_run(which, "LANE_CTRL");
  end
endtask

// RW registers other than LANE_CTRL back to their reset values.
task automatic restore_registers(input int unsigned which);
  sdl_tb_register_t entry;
  foreach (reg_model[which].registers[i]) begin
    entry = reg_model[which].registers[i];
    if (entry.access == ACCESS_RW && entry.address[11:8] != 4'h1)
      mgmt_write(which, entry.address, entry.reset_value);
  end
endtask

task automatic test_back_to_back();
  sdl_tb_rand rng[ENDS];
  bit ticks_done = 0;
  rng[0] = new(seed, 32'hB2B0);
  rng[1] = new(seed, 32'hB2B1);
  power_up(20);
  cycles(10);
  fork
    for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 0);
    for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 0);
  join
  cycles(1_200);
  for (int e = 0; e < ENDS; e++)
    for (int l = 0; l < NL; l++) expect_register(e, lane_status(l), LS_DISABLED, '1, "stopped");

  // both ends stopped
  fork
    begin
      back_to_back_registers(0, rng[0]);
      back_to_back_slots(0, rng[0]);
      back_to_back_random(0, rng[0], 60, 1);
      restore_registers(0);
    end
    begin
      back_to_back_registers(1, rng[1]);
      back_to_back_slots(1, rng[1]);
      back_to_back_random(1, rng[1], 60, 1);
      restore_registers(1);
    end
  join
  for (int e = 0; e < ENDS; e++) begin
    back_to_back_lane_control(e, rng[e]);
    wait_lanes_disabled(e);
  end
  for (int e = 0; e < ENDS; e++) check_model_values(e, "after the back-to-back batches");

  // link up with traffic, slots moving on slot_tick at end a and on a short timer at end b
  fork
    for (int l = 0; l < NL; l++) mgmt_write(0, lane_ctrl(l), 1);
    for (int l = 0; l < NL; l++) mgmt_write(1, lane_ctrl(l), 1);
  join
  wait_link_up(50_000, "lanes started");
  for (int e = 0; e < ENDS; e++) check_link_up(e);
  mgmt_write(0, SLOT_CTRL, 1);
  mgmt_write(1, SLOT_PERIOD, 150);
  set_traffic(1, 128, 30, 80);
  fork
    begin
      fork
        for (int k = 0; k < 10; k++) begin
          back_to_back_slots(0, rng[0]);
          back_to_back_random(0, rng[0], 20, 0);
        end
        for (int k = 0; k < 10; k++) begin
          back_to_back_slots(1, rng[1]);
          back_to_back_random(1, rng[1], 20, 0);
        end
      join
      ticks_done = 1;
    end
    while (!ticks_done) pulse_slot_tick(0, 1);
  join
  fork
    restore_registers(0);
    restore_registers(1);
  join
  drain(200_000);
  for (int e = 0; e < ENDS; e++) begin
    check_model_values(e, "after traffic");
    tb_note($sformatf(
            "%s: %0d back-to-back batches, %0d transfers, %0d reads checked",
            end_name(
                e
            ),
            batch_count[e],
            batch_transfers[e],
            batch_reads_checked[e]
            ));
  end
endtask

task automatic run_mgmt_test(output bit found);
  found = 1;
  case (test_name)
    "registers": test_registers();
    "counters": test_counters(12, 2_500);
    "interrupts": test_interrupts();
    "reset_core_a": test_reset_core(0);
    "reset_core_b": test_reset_core(1);
    "reset_lanes": test_reset_lanes();
    "bucket": test_bucket();
    "lane_control": test_lane_control();
    "pprot": test_pprot();
    "credit_violation": test_credit_violation();
    "same_cycle": test_same_cycle();
    "slot_mask_write": test_slot_mask_write();
    "frame_counts": test_frame_counts(12);
    "apb_back_to_back": test_back_to_back();
    default: found = 0;
  endcase
endtask

// CREDIT VIOLATION OVER SEVERAL FRAMES
// Continues test_credit_violation with b's VC1 buffer still full. Four forged FCTs of one
// unit each let a send four frames of 16 words on VC1, so its 64-word packets are spread
// over several frames. CREDIT_VIOL counts packets, so it must grow by the number of packets
// that had words in these frames, counted on the wire, and not by the number of frames.
task automatic credit_violation_split(input int unsigned vc, input int unsigned donor_vc,
                                      input int unsigned first_id, output int unsigned packets);
  localparam int unsigned PIECES = 4;
  longint unsigned words_before = u_link_a.sent_words[vc];
  longint unsigned ends_before = u_link_a.sent_ends[vc];
  longint unsigned frames_before = sdf_count[0][vc];
  bit open_before = u_link_a.packet_words[vc] != 0;
  longint unsigned frames;
  logic [31:0] count_before;
  int unsigned waited;

  mgmt_read(1, credit_viol(vc), count_before);
  for (int k = 0; k < PIECES; k++) begin
    arm_credit_boost(1, donor_vc, vc, 1);
    for (waited = 0; !boost_done[1] && waited < 20_000; waited++) cycles(1);
    if (!boost_done[1]) begin
      tb_error("no FCT of the donor VC to rewrite on lane 0 from end b");
      packets = 0;
      return;
    end
    for (
        waited = 0;
        u_link_a.sent_words[vc] < words_before + (k + 1) * FCT_UNIT_WORDS && waited < 20_000;
        waited++
    )
    cycles(1);
  end
  cycles(2_000);
  if (u_link_a.sent_words[vc] != words_before + PIECES * FCT_UNIT_WORDS)
    tb_error($sformatf(
             "end a sent %0d words on vc%0d against %0d of forged credit",
             u_link_a.sent_words[vc] - words_before,
             vc,
             PIECES * FCT_UNIT_WORDS
             ));

  packets = int'(u_link_a.sent_ends[vc] - ends_before) + int'(u_link_a.packet_words[vc] != 0)
      - int'(open_before);
  frames = sdf_count[0][vc] - frames_before;
  tb_note($sformatf("vc%0d: %0d packets in %0d frames beyond the credit", vc, packets, frames));
  if (frames <= longint'(packets))
    tb_error($sformatf(
             "only %0d frames for %0d packets, so frames and packets were not told apart",
             frames,
             packets
             ));
  expect_register(1, credit_viol(vc), count_before + packets, '1,
                  "packets spread over several frames beyond the credit");
  foreach (u_score_ab.streams[vc].expected[i]) begin
    if (u_score_ab.streams[vc].expected[i].id >= first_id &&
        u_score_ab.streams[vc].expected[i].id < first_id + packets)
      u_score_ab.streams[vc].expected[i].loss_allowed = 1;
  end
endtask

