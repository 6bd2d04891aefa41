// Lane initialization state machine with its timers and the receive word classifier.
module sdl_lane_fsm
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  sdl_lane_ctrl_t           ctrl,
    input  logic                     los,                 // synchronized rx_los
    input  logic                     word_seen,           // an entry left the elastic buffer
    input  logic                     word_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  sdl_lane_rx_entry_t       word_entry,          // cc never reaches here
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     tx_load,             // transmitter took a word
    output sdl_lane_state_e          state,
    output logic                     rx_enable,
    output logic                     rx_inverted,
    output logic                     active_next,         // state is Active in the next cycle
    output logic                     far_active,
    output logic                     far_dll_fresh,
    output logic               [7:0] bucket,
    output logic                     ev_code_err,
    output logic                     ev_disp_err,
    output logic                     ev_bucket_overflow,
    output logic                     ev_los
);

  localparam int unsigned TIMER_W = 16;

  sdl_lane_state_e state_q;
  sdl_lane_state_e state_next;

  function automatic logic rx_on(input sdl_lane_state_e s);
    return !(s inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED});
  endfunction

  function automatic logic in_handshake(input sdl_lane_state_e s);
    return s inside {LS_STARTED, LS_INVERT_RX_POLARITY, LS_CONNECTING, LS_CONNECTED};
  endfunction

  // WORD CLASS
  // A word with every bit complemented can decode as a good word of another type, so
  // the inverted flag wins over any class but the lane words themselves.
  sdl_lane_rx_class_e word_class;
  logic word_good;

  assign word_good = !word_entry.code_err && !word_entry.disp_err;

  sdl_cw_e word_type;

  assign word_type = cw_of(word_entry.word.data);

  always_comb begin
    word_class = RC_OTHER;
    if (word_good && is_cw(word_entry.word)) begin
      case (word_type)
        CW_INIT1: word_class = RC_INIT1;
        CW_INIT2: word_class = RC_INIT2;
        CW_INIT3: word_class = RC_INIT3;
        CW_STANDBY: word_class = RC_STANDBY;
        CW_LOS: word_class = RC_LOS;
        default: word_class = RC_OTHER;
      endcase
    end
    if (word_class == RC_OTHER && word_entry.inv_init) begin
      word_class = RC_INVERTED;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  sdl_init_param_t init_param;  // only the DLL-fresh flag is kept
  // verilator lint_on UNUSEDSIGNAL

  assign init_param = sdl_init_param_t'(cw_param(word_entry.word.data));

  // WORD RUNS
  // Words count toward the state they are seen in, and a state change starts a new run.
  sdl_lane_rx_class_e run_class_q;
  logic [RUN_W-1:0] run_count_q;
  logic counting;

  assign counting = word_valid && rx_on(state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_class_q <= RC_OTHER;
      run_count_q <= '0;
    end else if (state_next != state_q) begin
      run_class_q <= RC_OTHER;
      run_count_q <= '0;
    end else if (counting) begin
      if (word_class == run_class_q && run_count_q != '0) begin
        if (run_count_q != RUN_W'(STOP_RUN)) begin
          run_count_q <= run_count_q + 1'b1;
        end
      end else begin
        run_class_q <= word_class;
        run_count_q <= RUN_W'(1);
      end
    end
  end

  logic run_init;
  logic run_stop;
  logic seen_init1;
  logic seen_init2;
  logic seen_init3;
  logic seen_inverted;
  logic seen_stop;

  assign run_init = 32'(run_count_q) >= INIT_RUN;
  assign run_stop = 32'(run_count_q) >= STOP_RUN;
  assign seen_init1 = run_init && run_class_q == RC_INIT1;
  assign seen_init2 = run_init && run_class_q == RC_INIT2;
  assign seen_init3 = run_init && run_class_q == RC_INIT3;
  assign seen_inverted = run_init && run_class_q == RC_INVERTED;
  assign seen_stop = run_stop && (run_class_q == RC_LOS || run_class_q == RC_STANDBY);

  // SIGNAL DETECT
  logic [QUIET_W-1:0] quiet_q;
  logic no_signal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= QUIET_W'(NO_SIGNAL_CYCLES);
    end else if (!rx_on(state_q)) begin
      quiet_q <= QUIET_W'(NO_SIGNAL_CYCLES);
    end else if (word_seen) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(NO_SIGNAL_CYCLES)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign no_signal = los || (quiet_q == QUIET_W'(NO_SIGNAL_CYCLES));

  // TIMERS
  logic [TIMER_W-1:0] init_timer_q;
  logic [CLEAR_W-1:0] clear_timer_q;
  logic [BURST_W-1:0] burst_q;
  logic timeout;
  logic clear_done;
  logic burst_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_timer_q  <= '0;
      clear_timer_q <= '0;
      burst_q       <= '0;
    end else begin
      if (!in_handshake(state_q)) begin
        init_timer_q <= '0;
      end else if (init_timer_q != '1) begin
        init_timer_q <= init_timer_q + 1'b1;
      end

      if (state_q != LS_CLEAR_LINE) begin
        clear_timer_q <= '0;
      end else begin
        clear_timer_q <= clear_timer_q + 1'b1;
      end

      if (state_next != state_q) begin
        burst_q <= '0;
      end else if (tx_load) begin
        burst_q <= burst_q + 1'b1;
      end
    end
  end

  assign timeout = init_timer_q >= ctrl.init_timeout;
  assign clear_done = clear_timer_q == CLEAR_W'(CLEAR_LINE_CYCLES - 1);
  assign burst_done = tx_load && (burst_q == BURST_W'(BURST_WORDS - 1));

  // ERROR BUCKET
  logic bucket_overflow;

  sdl_lane_bucket u_bucket (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (state_q == LS_ACTIVE),
      .word_valid(word_valid),
      .word_err  (!word_good),
      .inc       (ctrl.bucket_inc),
      .leak      (ctrl.bucket_leak),
      .limit     (ctrl.bucket_limit),
      .level     (bucket),
      .overflow  (bucket_overflow)
  );

  // NEXT STATE
  logic start_allowed;
  logic lost;

  assign start_allowed = ctrl.lane_start || ctrl.auto_start;
  assign lost = no_signal && state_q inside {LS_INVERT_RX_POLARITY, LS_CONNECTING,
      LS_CONNECTED, LS_ACTIVE};

  always_comb begin
    state_next = state_q;
    case (state_q)
      LS_COLD_RESET: state_next = LS_CLEAR_LINE;
      LS_CLEAR_LINE: if (clear_done) state_next = LS_DISABLED;
      LS_DISABLED: if (start_allowed) state_next = LS_WAIT;
      LS_WAIT: begin
        if (!start_allowed) begin
          state_next = LS_DISABLED;
        end else if (ctrl.lane_start || !no_signal) begin
          state_next = LS_STARTED;
        end
      end
      LS_STARTED: begin
        if (timeout || seen_stop) begin
          state_next = LS_CLEAR_LINE;
        end else if (seen_init1 || seen_init2) begin
          state_next = LS_CONNECTING;
        end else if (seen_inverted) begin
          state_next = LS_INVERT_RX_POLARITY;
        end
      end
      LS_INVERT_RX_POLARITY: begin
        if (timeout || lost || seen_stop) begin
          state_next = LS_CLEAR_LINE;
        end else if (seen_init1 || seen_init2) begin
          state_next = LS_CONNECTING;
        end
      end
      LS_CONNECTING: begin
        if (timeout || lost || seen_stop) begin
          state_next = LS_CLEAR_LINE;
        end else if (seen_init2 || seen_init3) begin
          state_next = LS_CONNECTED;
        end
      end
      LS_CONNECTED: begin
        if (timeout || lost || seen_stop) begin
          state_next = LS_CLEAR_LINE;
        end else if (seen_init3) begin
          state_next = LS_ACTIVE;
        end
      end
      LS_ACTIVE: begin
        if (lost || bucket_overflow) begin
          state_next = LS_LOSS_OF_SIGNAL;
        end else if (seen_stop || seen_init1 || seen_init2) begin
          state_next = LS_CLEAR_LINE;
        end else if (!start_allowed) begin
          state_next = LS_PREPARE_STANDBY;
        end
      end
      LS_PREPARE_STANDBY: if (burst_done) state_next = LS_DISABLED;
      LS_LOSS_OF_SIGNAL: if (burst_done) state_next = LS_CLEAR_LINE;
      default: state_next = LS_COLD_RESET;
    endcase
  end

  // STATE AND STATUS
  logic word_init;

  assign word_init = word_class inside {RC_INIT1, RC_INIT2, RC_INIT3};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= LS_COLD_RESET;
      rx_enable          <= 1'b0;
      rx_inverted        <= 1'b0;
      far_active         <= 1'b0;
      far_dll_fresh      <= 1'b0;
      ev_code_err        <= 1'b0;
      ev_disp_err        <= 1'b0;
      ev_bucket_overflow <= 1'b0;
      ev_los             <= 1'b0;
    end else begin
      state_q   <= state_next;
      rx_enable <= rx_on(state_next);

      if (state_q == LS_COLD_RESET) begin
        rx_inverted <= 1'b0;
      end else if (state_q != LS_INVERT_RX_POLARITY && state_next == LS_INVERT_RX_POLARITY) begin
        rx_inverted <= !rx_inverted;
      end

      if (state_q != LS_ACTIVE || state_next != LS_ACTIVE) begin
        far_active <= 1'b0;
      end else if (word_valid && word_good && !word_init) begin
        far_active <= 1'b1;
      end

      if (counting && word_class == RC_INIT3) begin
        far_dll_fresh <= init_param.dll_fresh;
      end

      ev_code_err <= word_valid && state_q == LS_ACTIVE && word_entry.code_err;
      ev_disp_err <= word_valid && state_q == LS_ACTIVE && word_entry.disp_err;
      ev_bucket_overflow <= state_q == LS_ACTIVE && !lost && bucket_overflow;
      ev_los <= lost && state_next != state_q;
    end
  end

  assign state = state_q;
  assign active_next = state_next == LS_ACTIVE;

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED, LS_WAIT, LS_STARTED,
      LS_INVERT_RX_POLARITY, LS_CONNECTING, LS_CONNECTED, LS_ACTIVE, LS_PREPARE_STANDBY,
      LS_LOSS_OF_SIGNAL})
  else $error("sdl_lane_fsm: illegal state");

  a_active_from_connected :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != LS_ACTIVE && state_next == LS_ACTIVE |-> state_q == LS_CONNECTED && seen_init3)
  else $error("sdl_lane_fsm: Active entered without three INIT3 words");

  a_rx_enable_state :
  assert property (@(posedge clk) disable iff (!rst_n) rx_enable == rx_on(state_q))
  else $error("sdl_lane_fsm: receiver enable does not follow the state");

  a_far_active_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) far_active |-> state_q == LS_ACTIVE)
  else $error("sdl_lane_fsm: far_active outside Active");

  a_clear_line_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == LS_CLEAR_LINE && state_next != LS_CLEAR_LINE |->
      clear_timer_q == CLEAR_W'(CLEAR_LINE_CYCLES - 1))
  else $error("sdl_lane_fsm: ClearLine left early");
`endif
`endif

endmodule
