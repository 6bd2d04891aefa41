package tb_dll_pkg;
  import sdl_pkg::*;

  localparam int unsigned MAX_FAULTS = 4;
  localparam logic [7:0] POS_END = 8'd255;
  localparam int unsigned STALL_LIMIT = 32;  // empty beats inside a data frame

  // ERRORS
  int unsigned errors = 0;
  string case_name = "setup";

  function automatic void tb_error(input string what);
    errors++;
    if (errors <= 30) $display("ERROR [%s] %0t: %s", case_name, $time, what);
  endfunction

  // RANDOM NUMBERS
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  // CRC
  // Written out bit by bit here, apart from the package functions of the design.
  function automatic logic [15:0] ref_crc16(input logic [15:0] crc, input logic [35:0] value,
                                            input int unsigned bits);
    logic [15:0] c;
    logic feedback;
    c = crc;
    for (int i = int'(bits) - 1; i >= 0; i--) begin
      feedback = c[15] ^ value[i];
      c = c << 1;
      if (feedback) c = c ^ 16'h1021;
    end
    return c;
  endfunction

  function automatic logic [7:0] ref_crc8(input logic [15:0] value);
    logic [7:0] c;
    logic feedback;
    c = 8'hFF;
    for (int i = 15; i >= 0; i--) begin
      feedback = c[7] ^ value[i];
      c = c << 1;
      if (feedback) c = c ^ 8'h07;
    end
    return c;
  endfunction

  // SOURCE CONTENT
  // Payload word index of a VC stream, with an end word (bytes, EOP or EEP, FILL) now and then.
  function automatic sdl_word_t payload_word(input int unsigned end_id, input int unsigned vc,
                                             input int unsigned index);
    logic [63:0] h;
    sdl_word_t w;
    int unsigned bytes;
    h = mix64({8'(end_id), 8'(vc), 16'h5d1c, 32'(index)});
    w.data = h[31:0];
    w.k = 4'b0000;
    if (h[34:32] == 3'd0) begin
      bytes = int'(h[37:36]);
      for (int c = 0; c < 4; c++) begin
        if (c == int'(bytes)) begin
          w.k[c] = 1'b1;
          w.data[8*c+:8] = h[38] ? K_EEP : K_EOP;
        end else if (c > int'(bytes)) begin
          w.k[c] = 1'b1;
          w.data[8*c+:8] = K_FILL;
        end
      end
    end
    return w;
  endfunction

  // Broadcast number index of one end; the low half of the data carries the index.
  function automatic sdl_bc_req_t bc_item(input int unsigned end_id, input int unsigned index);
    logic [63:0] h;
    sdl_bc_req_t b;
    h = mix64({8'(end_id), 24'hbc0bc0, 32'(index)});
    b.valid = 1'b1;
    b.delayed = 1'b0;
    b.channel = h[CHANNEL_W-1:0];
    b.data = {h[63:32], 8'(end_id), 24'(index)};
    return b;
  endfunction

  // FAULTS
  typedef enum logic [3:0] {
    FK_NONE,
    FK_DATA,
    FK_BC,
    FK_FCT,
    FK_IDLE,
    FK_ACK,
    FK_NACK,
    FK_FULL,
    FK_ALIGN,
    FK_START,  // start word of any frame
    FK_ANY     // any word of a frame, or ACK, NACK, FULL or ALIGN
  } frame_kind_e;

  typedef enum logic [2:0] {
    FA_FLIP,  // one bit of the data, or of the parameter field of a control word
    FA_ERR,   // error word, as after a code or disparity error
    FA_DROP,  // word lost
    FA_NEST_BC,  // a broadcast frame built here follows the start word, see tb_dll_channel
    FA_UNKNOWN_CW,  // K28.7 and a type character outside the table in place of the word
    FA_K_IN_CW  // an ACK type character and K27.7 in character 3 in place of the word
  } fault_action_e;

  typedef struct packed {
    logic          valid;
    frame_kind_e   kind;
    logic [7:0]    position;      // 0 start word, 1 to 64 payload word, POS_END
    fault_action_e action;
    logic [7:0]    skip;          // matches let through first
    logic [7:0]    length;        // words hit from the match on, 1 for a single word
    logic [7:0]    hits;          // matches hit, 0 for all until to_cycle
    logic          after_resend;  // only after an ALIGN and then an END
    logic [31:0]   from_cycle;
    logic [31:0]   to_cycle;      // 0 for no limit
  } fault_t;

  function automatic fault_t fault_at(input frame_kind_e kind, input int unsigned position,
                                      input fault_action_e action, input int unsigned from_cycle);
    fault_t f;
    f = '0;
    f.valid = 1'b1;
    f.kind = kind;
    f.position = 8'(position);
    f.action = action;
    f.length = 8'd1;
    f.hits = 8'd1;
    f.from_cycle = 32'(from_cycle);
    return f;
  endfunction

  // KNOBS
  typedef struct packed {
    logic [31:0]              seed;
    logic [MAX_VCS-1:0][15:0] words;          // words each VC sends in the case
    logic [15:0]              bc_count;       // broadcasts sent
    logic [7:0]               source_pct;     // chance per cycle that a VC source writes words
    logic [7:0]               chunk;          // source pauses after 1 to chunk words, 0 for none
    logic [7:0]               bc_pct;         // chance per cycle of a new broadcast offer
    logic [7:0]               bc_sink_pct;    // chance per cycle that the broadcast sink takes one
    logic                     bc_sink_stall;
    logic [7:0]               fct_pct;        // chance per cycle that a due FCT is offered
    logic [7:0]               grant_pct;      // chance per cycle that a grant is offered
    logic [6:0]               len_cap;        // longest grant
    logic                     len_random;     // cap of each grant drawn from 1 to len_cap
    logic [7:0][6:0]          len_pattern;    // caps in turn, used when pattern_len is not zero
    logic [3:0]               pattern_len;
    logic                     undelayed;      // every broadcast must arrive with delayed clear
  } end_knobs_t;

  typedef struct packed {
    logic [31:0] seed;
    logic [15:0] delay;             // cycles from tx_words to rx_words
    logic [7:0]  ready_pct;         // chance per cycle of tx_ready
    logic [7:0]  throttle_pct;      // chance per cycle of no words out
    logic [7:0]  idle_pct;          // chance per beat of an IDLE word in front
    logic [1:0]  mask_drop_cycles;  // beats dropped at a mask change
  } chan_knobs_t;

endpackage
