// Shared configuration, word formats and unit interface types.
package sdl_pkg;

  // CONTROL WORD TYPES
  `include "sdl_ctrl_table.svh"

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_lanes;     // 1 to 4
    int unsigned dp_words;      // words per core cycle, 1 or 2
    int unsigned num_vcs;       // 1 to 8
    int unsigned retry_words;   // data retry buffer
    int unsigned rx_vc_words;   // receive buffer per VC
    int unsigned tx_vc_words;   // transmit buffer per VC
    int unsigned seq_w;         // sequence number bits, at most SEQ_W
    int unsigned d_window;      // unacknowledged D frames
    int unsigned desc_entries;  // D frame descriptors, a power of two above d_window
    int unsigned b_window;      // unacknowledged B frames and broadcast retry entries
  } sdl_cfg_t;

  localparam sdl_cfg_t SDL_CFG_LARGE = '{
      num_lanes: 4,
      dp_words: 2,
      num_vcs: 8,
      retry_words: 1024,
      rx_vc_words: 512,
      tx_vc_words: 256,
      seq_w: 7,
      d_window: 63,
      desc_entries: 64,
      b_window: 4
  };

  localparam sdl_cfg_t SDL_CFG_SMALL = '{
      num_lanes: 1,
      dp_words: 1,
      num_vcs: 2,
      retry_words: 256,
      rx_vc_words: 256,
      tx_vc_words: 128,
      seq_w: 7,
      d_window: 63,
      desc_entries: 64,
      b_window: 4
  };

  // LIMITS
  localparam int unsigned MAX_LANES = 4;
  localparam int unsigned MAX_VCS = 8;
  localparam int unsigned MAX_DP = 2;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned VC_W = 3;
  localparam int unsigned SEQ_W = 7;  // number fields of the words and unit interfaces
  localparam int unsigned EV_COUNT_W = 3;  // events of one kind in one cycle
  localparam int unsigned CHANNEL_W = 7;
  localparam int unsigned MULT_W = 5;
  localparam int unsigned PRIO_W = 3;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned SLOTS = 64;
  localparam int unsigned MAX_FRAME_WORDS = 64;
  localparam int unsigned LEN_W = 7;  // 0 to 64 words
  // Both builds use these figures of the specification. The units take theirs from the
  // configuration, which the proofs shrink.
  localparam int unsigned D_WINDOW = 63;  // unacknowledged D frames
  localparam int unsigned B_WINDOW = 4;  // unacknowledged B frames
  localparam int unsigned DUP_RANGE = 64;  // numbers before the expected one
  localparam int unsigned ACK_SPACING = 16;  // words between ACK words
  localparam int unsigned NACK_SPACING = 16;  // words between NACK repeats
  localparam int unsigned FULL_REPEAT = 64;  // words between FULL words
  localparam int unsigned FCT_UNIT_WORDS = 16;  // credit per multiplier step
  localparam int unsigned FCT_MAX_MULT = 31;
  localparam int unsigned CC_INTERVAL = 500;  // columns, must stay under 512
  localparam int unsigned ALIGN_INTERVAL = 256;  // columns
  localparam int unsigned EB_WORDS = 8;  // elastic buffer
  localparam int unsigned DESKEW_WORDS = 16;  // deskew FIFO per lane
  localparam int unsigned BC_BYTES = 8;
  localparam int unsigned BC_FIFO_DEPTH = 4;
  localparam int unsigned CREDIT_W = 12;  // words of credit per VC
  localparam int unsigned SYMBOL_W = 10;
  localparam int unsigned PHY_W = 20;  // two symbols per cycle

  // CHARACTERS
  localparam logic [7:0] K28_7 = 8'hFC;  // comma, first character of a control word
  localparam logic [7:0] K_EOP = 8'hFD;  // K29.7, end of packet
  localparam logic [7:0] K_EEP = 8'hFE;  // K30.7, errored end of packet
  localparam logic [7:0] K_FILL = 8'hFB;  // K27.7, pads a word after EOP or EEP

  // WORDS
  // Character i is data[8*i +: 8] with K flag k[i]; character 0 goes first on the line.
  typedef struct packed {
    logic [3:0]  k;
    logic [31:0] data;
  } sdl_word_t;

  localparam int unsigned WORD_W = $bits(sdl_word_t);

  // Control word: K28.7, type character, then a 16-bit parameter field in characters 2 and 3.
  function automatic sdl_word_t cw_word(input sdl_cw_e cw, input logic [15:0] param);
    sdl_word_t w;
    w.k = 4'b0001;
    w.data = {param, cw_char(cw), K28_7};
    return w;
  endfunction

  function automatic logic is_cw(input sdl_word_t w);
    return w.k == 4'b0001 && w.data[7:0] == K28_7 && cw_known(w.data[15:8]);
  endfunction

  function automatic sdl_cw_e cw_of(input logic [31:0] data);
    return cw_type(data[15:8]);
  endfunction

  function automatic logic [15:0] cw_param(input logic [31:0] data);
    return data[31:16];
  endfunction

  // PARAMETER FIELDS
  typedef struct packed {
    logic [4:0] zero;
    logic [VC_W-1:0] vc;
    logic pol;
    logic [SEQ_W-1:0] seq;
  } sdl_sdf_param_t;

  typedef struct packed {
    logic delayed;
    logic [CHANNEL_W-1:0] channel;
    logic pol;
    logic [SEQ_W-1:0] seq;
  } sdl_sbf_param_t;

  typedef struct packed {
    logic [MULT_W-1:0] mult;
    logic [VC_W-1:0] vc;
    logic pol;
    logic [SEQ_W-1:0] seq;
  } sdl_sfct_param_t;

  typedef struct packed {
    logic zero;
    logic [SEQ_W-1:0] last_b;
    logic pol;
    logic [SEQ_W-1:0] last_d;
  } sdl_sif_param_t;

  typedef struct packed {
    logic [7:0] crc;
    logic space;  // 0 for D, 1 for B
    logic [SEQ_W-1:0] seq;
  } sdl_ack_param_t;

  typedef struct packed {
    logic [7:0] crc;
    logic pol;
    logic [SEQ_W-1:0] last_d;
  } sdl_nack_param_t;

  typedef struct packed {
    logic [7:0] crc;
    logic [7:0] zero;
  } sdl_full_param_t;

  typedef struct packed {
    logic [7:0] crc;
    logic [2:0] zero;
    logic abort_frame;  // receiver discards an open data frame
    logic [MAX_LANES-1:0] mask;
  } sdl_align_param_t;

  typedef struct packed {
    logic [12:0] zero;
    logic dll_fresh;  // INIT3 only
    logic [LANE_W-1:0] lane;
  } sdl_init_param_t;

  // CRC
  // CRC-16 is x^16 + x^12 + x^5 + 1 from all ones, fed most significant bit first, over the
  // start word parameter field and then each payload word as {k, data}. END carries the result.
  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [15:0] CRC16_INIT = 16'hFFFF;
  // CRC-8 is x^8 + x^2 + x + 1 from all ones over characters 2 and 1, {data[23:16], data[15:8]},
  // and is carried in character 3.
  localparam logic [7:0] CRC8_POLY = 8'h07;
  localparam logic [7:0] CRC8_INIT = 8'hFF;

  function automatic logic [15:0] crc16_bits16(input logic [15:0] crc, input logic [15:0] value);
    logic [15:0] c;
    c = crc;
    for (int i = 15; i >= 0; i--) begin
      c = {c[14:0], 1'b0} ^ ((c[15] ^ value[i]) ? CRC16_POLY : 16'h0000);
    end
    return c;
  endfunction

  function automatic logic [15:0] crc16_word(input logic [15:0] crc, input sdl_word_t w);
    logic [15:0] c;
    logic [WORD_W-1:0] value;
    c = crc;
    value = w;
    for (int i = WORD_W - 1; i >= 0; i--) begin
      c = {c[14:0], 1'b0} ^ ((c[15] ^ value[i]) ? CRC16_POLY : 16'h0000);
    end
    return c;
  endfunction

  function automatic logic [7:0] crc8_of(input logic [15:0] value);
    logic [7:0] c;
    c = CRC8_INIT;
    for (int i = 15; i >= 0; i--) begin
      c = {c[6:0], 1'b0} ^ ((c[7] ^ value[i]) ? CRC8_POLY : 8'h00);
    end
    return c;
  endfunction

  // control word with CRC-8 in character 3, for ACK, NACK, FULL and ALIGN
  function automatic sdl_word_t cw_word_crc8(input sdl_cw_e cw, input logic [7:0] param_low);
    return cw_word(cw, {crc8_of({param_low, cw_char(cw)}), param_low});
  endfunction

  function automatic logic cw_crc8_ok(input logic [31:0] data);
    return crc8_of(data[23:8]) == data[31:24];
  endfunction

  // LANE
  typedef enum logic [3:0] {
    LS_COLD_RESET = 4'd0,
    LS_CLEAR_LINE = 4'd1,
    LS_DISABLED = 4'd2,
    LS_WAIT = 4'd3,
    LS_STARTED = 4'd4,
    LS_INVERT_RX_POLARITY = 4'd5,
    LS_CONNECTING = 4'd6,
    LS_CONNECTED = 4'd7,
    LS_ACTIVE = 4'd8,
    LS_PREPARE_STANDBY = 4'd9,
    LS_LOSS_OF_SIGNAL = 4'd10
  } sdl_lane_state_e;

  typedef struct packed {
    logic lane_start;
    logic auto_start;
    logic [3:0] bucket_inc;  // added per new receive error
    logic [11:0] bucket_leak;  // good words per leak of one
    logic [7:0] bucket_limit;  // overflow above this level
    logic [15:0] init_timeout;  // cycles in Started to Connected
  } sdl_lane_ctrl_t;

  typedef struct packed {
    sdl_lane_state_e state;
    logic rx_inverted;
    logic far_active;  // Active and a non-INIT word received
    logic far_dll_fresh;  // flag of the last INIT3 received
    logic [7:0] bucket;
    logic ev_code_err;  // pulses
    logic ev_disp_err;
    logic ev_bucket_overflow;
    logic ev_los;
  } sdl_lane_stat_t;

  // LINK
  typedef struct packed {
    logic link_up;
    logic dll_fresh;
    logic [MAX_LANES-1:0] tx_mask;
    logic [MAX_LANES-1:0] rx_mask;
    logic ev_peer_reset;  // pulses
    logic ev_stripe_err;
    logic ev_align_err;
  } sdl_link_stat_t;

  // DATA LINK, TRANSMIT SIDE
  typedef struct packed {
    logic ev_nack_rx;  // pulses
    logic ev_episode;  // resend started
    logic [EV_COUNT_W-1:0] ev_frame_resent;  // resent frames whose END reached the lanes
    logic ev_full_tx;
    logic ev_lost_valid;  // frames flushed by a peer reset
    logic [SEQ_W-1:0] lost_frames;
  } sdl_rtx_ev_t;

  // DATA LINK, RECEIVE SIDE
  typedef struct packed {
    logic [EV_COUNT_W-1:0] ev_crc_err;  // counts in the beat
    logic [EV_COUNT_W-1:0] ev_seq_err;
    logic [EV_COUNT_W-1:0] ev_frame_err;
    logic [EV_COUNT_W-1:0] ev_code_err;  // error words from the lanes, stripe errors included
    logic ev_nack_tx;  // pulses
    logic [EV_COUNT_W-1:0] ev_episode;  // receiver started a retry episode
    logic ev_full_rx;
    logic [EV_COUNT_W-1:0] ev_frame_ok;
  } sdl_rrx_ev_t;

  // receive side to transmit side
  typedef struct packed {
    logic valid;
    logic space;
    logic [SEQ_W-1:0] seq;
  } sdl_ack_t;

  typedef struct packed {
    logic valid;
    logic pol;
    logic [SEQ_W-1:0] last_d;
  } sdl_nack_t;

  typedef struct packed {
    logic d_pending;  // send ACK for D up to d_seq
    logic [SEQ_W-1:0] d_seq;
    logic b_pending;
    logic [SEQ_W-1:0] b_seq;
    logic nack_pending;  // send NACK
    logic nack_pol;
    logic [SEQ_W-1:0] nack_last_d;
  } sdl_ack_req_t;

  typedef struct packed {
    logic ack_d;  // pulses, word handed to the multi-lane layer
    logic ack_b;
    logic nack;
  } sdl_ack_sent_t;

  // FLOW CONTROL AND SCHEDULING
  typedef struct packed {
    logic valid;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
  } sdl_fct_t;

  typedef struct packed {
    logic valid;
    logic [VC_W-1:0] vc;
    logic [LEN_W-1:0] len;  // payload words, 1 to 64
  } sdl_grant_t;

  typedef struct packed {
    logic valid;
    logic [VC_W-1:0] vc;
    logic [LEN_W-1:0] words;
  } sdl_vc_words_t;

  typedef struct packed {
    logic [MAX_VCS-1:0][PRIO_W-1:0] priority_level;  // 7 is highest
    logic [MAX_VCS-1:0][7:0] reservation;  // 1/256 of the link
    logic [MAX_VCS-1:0][15:0] bw_max;  // signed counter limits
    logic [MAX_VCS-1:0][15:0] bw_min;
    logic [MAX_VCS-1:0][15:0] under_time;  // cycles at the maximum before under-use
    logic slot_external;  // advance on slot_tick
    logic [19:0] slot_period;  // cycles per slot on the internal timer
  } sdl_mac_ctrl_t;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] index;
    logic [MAX_VCS-1:0] mask;
  } sdl_slot_wr_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [MAX_VCS-1:0] ev_overuse;   // pulses
    logic [MAX_VCS-1:0] ev_underuse;
  } sdl_mac_stat_t;

  typedef struct packed {
    logic [MAX_VCS-1:0] ev_rx_overflow;  // pulses, credit violation seen
    logic ev_bc_lost_valid;  // broadcasts discarded by a peer reset
    logic [2:0] bc_lost;
  } sdl_vcb_ev_t;

  // PORT STRUCTS
  typedef struct packed {
    logic tvalid;
    logic [63:0] tdata;
    logic [7:0] tkeep;
    logic tlast;
    logic tuser;
  } sdl_axis64_req_t;

  typedef struct packed {
    logic tvalid;
    logic [31:0] tdata;
    logic [3:0] tkeep;
    logic tlast;
    logic tuser;
  } sdl_axis32_req_t;

  typedef struct packed {logic tready;} sdl_axis_rsp_t;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } sdl_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
  } sdl_apb_rsp_t;

  typedef struct packed {
    logic valid;
    logic delayed;  // receive only
    logic [CHANNEL_W-1:0] channel;
    logic [8*BC_BYTES-1:0] data;
  } sdl_bc_req_t;

  typedef struct packed {logic ready;} sdl_bc_rsp_t;

endpackage
