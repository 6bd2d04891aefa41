// Proof harness for the data retry buffer: held frames survive and resends keep their order.
module sdl_fv_retry
  import sdl_pkg::*;
  import sdl_rtx_pkg::*;
#(
    parameter int unsigned RETRY_WORDS = 4,
    parameter int unsigned LENGTH_W = 1,  // frames of 1 to 2 ** LENGTH_W payload words
    parameter int unsigned DATA_BITS = 1,  // free low bits of each payload word
    parameter int unsigned OFFSET_W = 2,  // ACK and NACK numbers lie just past the acknowledged one
    localparam sdl_cfg_t CFG = '{
        num_lanes: 1,
        dp_words: 1,
        num_vcs: 2,
        retry_words: RETRY_WORDS,
        rx_vc_words: 256,
        tx_vc_words: 128
    },
    localparam int unsigned ENTRIES = RETRY_WORDS,
    localparam int unsigned PTR_W = $clog2(ENTRIES) + 1,
    localparam int unsigned RQ_PTR_W = $clog2(4) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,              // data link reset
    input logic                 rewind,             // NACK of the other polarity or mask change
    input logic                 nack_request,       // the rewind comes from a NACK
    input logic [ OFFSET_W-1:0] nack_offset,        // last_d is acked plus this
    input logic                 ack_valid,
    input logic                 ack_space,
    input logic [ OFFSET_W-1:0] ack_offset,         // ACK number is acked plus this
    input logic                 alloc_request,      // start a new frame
    input logic                 alloc_fct,
    input logic [ LENGTH_W-1:0] alloc_length,       // payload words less one
    input logic                 word_request,       // load a payload word or the END
    input logic [DATA_BITS-1:0] word_data,
    input logic                 cut_request,        // end the frame early, as a slot cut does
    input logic                 frame_pop_request,
    input logic                 word_pop_request,
    input logic                 mark_word
);

  // FRAME BUILDER
  // Plays the part of the frame builder by its documented rules: a data frame is given
  // its whole length from the allocation pointer when the space is free, its payload
  // follows one word per cycle and its END comes in a later cycle. New frames wait until
  // the last resent frame has started. An abort rolls back a frame whose END is still to
  // come, reclaiming its number and space.
  typedef struct packed {
    logic             open;
    logic [SEQ_W-1:0] seq;
    logic [PTR_W-1:0] base;
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] sent;
  } frame_t;

  logic            [   SEQ_W-1:0] d_next_q;
  logic            [   PTR_W-1:0] head_q;
  frame_t                         frame_q;
  logic            [   SEQ_W-1:0] acked;
  logic            [   PTR_W-1:0] tail;
  logic                           rs_active;
  sdl_rtx_resend_t                rs_frame;
  sdl_word_t       [         0:0] rs_words;
  logic            [RQ_PTR_W-1:0] rs_count;

  logic            [   SEQ_W-1:0] outstanding;
  logic            [   PTR_W-1:0] free_entries;
  logic            [   LEN_W-1:0] length;
  logic                           payload_word;
  logic                           end_load;
  logic                           rollback;
  logic                           start;
  sdl_word_t                      word;

  assign outstanding = d_next_q - acked - SEQ_W'(1);
  assign free_entries = PTR_W'(ENTRIES) - (head_q - tail);
  assign length = LEN_W'(alloc_length) + LEN_W'(1);
  assign word = '{k: '0, data: 32'(word_data)};

  assign rollback = rewind && !flush && frame_q.open;
  assign payload_word = !flush && !rewind && frame_q.open && word_request
      && frame_q.sent != frame_q.len && !(cut_request && frame_q.sent != '0);
  assign end_load = !flush && !rewind && frame_q.open && word_request && !payload_word;
  assign start = !flush && !rewind && alloc_request && !rs_active && (!frame_q.open || end_load)
      && outstanding != SEQ_W'(D_WINDOW)
      && (alloc_fct || PTR_W'(length) <= free_entries);

  sdl_rtx_alloc_t alloc;
  sdl_rtx_write_t wr;

  always_comb begin
    alloc       = '0;
    alloc.valid = start;
    alloc.fct   = alloc_fct;
    alloc.seq   = d_next_q;

    wr          = '0;
    wr.count    = 2'(payload_word);
    wr.last     = end_load;
    wr.rollback = rollback;
    wr.seq      = frame_q.seq;
    wr.len      = frame_q.sent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_next_q <= '0;
      head_q   <= '0;
      frame_q  <= '0;
    end else if (flush) begin
      d_next_q <= '0;
      head_q   <= '0;
      frame_q  <= '0;
    end else if (rollback) begin
      d_next_q <= frame_q.seq;
      head_q   <= frame_q.base;
      frame_q  <= '0;
    end else begin
      if (payload_word) begin
        frame_q.sent <= frame_q.sent + LEN_W'(1);
      end
      if (end_load) begin
        frame_q.open <= 1'b0;
      end
      if (start) begin
        d_next_q <= d_next_q + SEQ_W'(1);
        if (!alloc_fct) begin
          head_q  <= head_q + PTR_W'(length);
          frame_q <= '{open: 1'b1, seq: d_next_q, base: head_q, len: length, sent: '0};
        end
      end
    end
  end

  // RESEND CONSUMER
  // A resent frame is popped when its start word would be loaded, and its words follow one
  // per cycle.
  logic             resend_open_q;
  logic [SEQ_W-1:0] resend_seq_q;
  logic [LEN_W-1:0] resend_left_q;
  logic [LEN_W-1:0] resend_position_q;
  logic             frame_pop;
  logic [      1:0] word_pop;

  assign frame_pop = !flush && !rewind && frame_pop_request && rs_frame.valid
      && (!resend_open_q || resend_left_q == '0);
  assign word_pop = 2'(!flush && !rewind && word_pop_request && resend_open_q
      && resend_left_q != '0 && rs_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_open_q     <= 1'b0;
      resend_seq_q      <= '0;
      resend_left_q     <= '0;
      resend_position_q <= '0;
    end else if (flush || rewind) begin
      resend_open_q <= 1'b0;
      resend_left_q <= '0;
    end else if (frame_pop) begin
      resend_open_q     <= 1'b1;
      resend_seq_q      <= rs_frame.seq;
      resend_left_q     <= rs_frame.len;
      resend_position_q <= '0;
    end else if (word_pop != '0) begin
      resend_left_q     <= resend_left_q - LEN_W'(1);
      resend_position_q <= resend_position_q + LEN_W'(1);
    end
  end

  // FAR END
  // The far end acknowledges only frames whose END it has received, so numbers from the
  // open frame onwards are not passed on. Numbers outside the window are passed on, since
  // the buffer must ignore them.
  logic     [SEQ_W-1:0] ended_limit;
  logic                 ack_early;
  logic                 nack_early;
  sdl_ack_t             ack;
  logic                 nack_valid;

  sdl_ack_t             ack_rx;
  logic     [SEQ_W-1:0] nack_last_d;

  assign ack_rx = '{valid: ack_valid, space: ack_space, seq: acked + SEQ_W'(ack_offset)};
  assign nack_last_d = acked + SEQ_W'(nack_offset);
  assign ended_limit = frame_q.open ? frame_q.seq : d_next_q;
  assign ack_early = (ack_rx.seq - acked - SEQ_W'(1)) < outstanding
      && (ack_rx.seq - acked - SEQ_W'(1)) >= (ended_limit - acked - SEQ_W'(1));
  assign nack_early = (nack_last_d - acked - SEQ_W'(1)) < outstanding
      && (nack_last_d - acked - SEQ_W'(1)) >= (ended_limit - acked - SEQ_W'(1));
  assign ack = '{
          valid: ack_rx.valid && !(ack_early && !ack_rx.space),
          space: ack_rx.space,
          seq: ack_rx.seq
      };
  assign nack_valid = rewind && !flush && nack_request && !nack_early;

  sdl_rtx_retry #(
      .CFG(CFG)
  ) u_retry (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .rewind      (rewind && !flush),
      .nack_valid  (nack_valid),
      .nack_last_d (nack_last_d),
      .ack_rx      (ack),
      .d_next      (d_next_q),
      .head        (head_q),
      .acked       (acked),
      .tail        (tail),
      .alloc       (alloc),
      .wr          (wr),
      .wr_words    (word),
      .rs_active   (rs_active),
      .rs_frame    (rs_frame),
      .rs_frame_pop(frame_pop),
      .rs_words    (rs_words),
      .rs_count    (rs_count),
      .rs_pop      (word_pop)
  );

  // TRACKED WORD
  // One payload word is marked with its frame number, position and value. Until its frame
  // is acknowledged, rolled back or flushed, a resend of that frame must return it. Only
  // the driven bits are compared, which keeps the constant bits of the RAM out of the proof.
  typedef struct packed {
    logic                 armed;
    logic                 ended;
    logic [SEQ_W-1:0]     seq;
    logic [LEN_W-1:0]     position;
    logic [LEN_W-1:0]     len;
    logic [DATA_BITS-1:0] data;      // the other bits of the word are zero
  } track_t;

  track_t track_q;
  logic   track_held;
  logic   word_check;
  logic   length_check;

  assign track_held = (track_q.seq - acked - SEQ_W'(1)) < outstanding;
  assign word_check = word_pop != '0 && track_q.armed && resend_seq_q == track_q.seq
      && resend_position_q == track_q.position;
  assign length_check = frame_pop && track_q.armed && track_q.ended && rs_frame.seq == track_q.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
    end else if (flush || (track_q.armed && (!track_held
        || (rollback && frame_q.seq == track_q.seq)))) begin
      track_q <= '0;
    end else if (payload_word && mark_word && !track_q.armed) begin
      track_q <= '{
          armed: 1'b1,
          ended: 1'b0,
          seq: frame_q.seq,
          position: frame_q.sent,
          len: '0,
          data: word_data
      };
    end else if (end_load && track_q.armed && frame_q.seq == track_q.seq) begin
      track_q.ended <= 1'b1;
      track_q.len   <= frame_q.sent;
    end
  end

  // RESEND ORDER
  // After a rewind the first frame resent is the oldest one not acknowledged, and each
  // later one is the next number. Frames acknowledged meanwhile may be skipped.
  logic             rewind_q;
  logic             resending_q;
  logic [SEQ_W-1:0] expected_q;
  logic [SEQ_W-1:0] expected;
  logic             expected_acked;
  logic             order_ok;

  assign expected = rewind_q ? acked + SEQ_W'(1) : expected_q;
  assign expected_acked = (expected - acked - SEQ_W'(1)) > outstanding;
  assign order_ok = expected_acked ? (rs_frame.seq - expected) <= (acked + SEQ_W'(1) - expected)
      : rs_frame.seq == expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_q    <= 1'b0;
      resending_q <= 1'b0;
      expected_q  <= '0;
    end else if (flush) begin
      rewind_q    <= 1'b0;
      resending_q <= 1'b0;
    end else begin
      rewind_q <= rewind;
      if (rewind) begin
        resending_q <= 1'b1;
      end
      if (frame_pop) begin
        expected_q <= rs_frame.seq + SEQ_W'(1);
      end else begin
        expected_q <= expected;
      end
    end
  end

`ifdef FORMAL
  // PROPERTIES FOR THE PROOF
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_resent_word : assert (!word_check || rs_words[0].data[DATA_BITS-1:0] == track_q.data);
      p_resent_length : assert (!length_check || rs_frame.len == track_q.len);
      p_resend_order : assert (!frame_pop || order_ok);
      p_resend_after_rewind : assert (!rs_frame.valid || resending_q);
    end
  end

  // A resend of a word after the buffer has been reused from its start.
  logic reused_q = 1'b0;

  always_ff @(posedge clk) begin
    if (start && !alloc_fct && head_q[PTR_W-1]) begin
      reused_q <= 1'b1;
    end
    c_word_resent : cover (rst_n && word_check && track_q.position != '0);
    c_word_resent_after_reuse : cover (rst_n && word_check && reused_q);
  end
`else
  // SIMULATION TWINS
  a_resent_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_check |-> rs_words[0].data[DATA_BITS-1:0] == track_q.data);

  a_resent_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      length_check |-> rs_frame.len == track_q.len);

  a_resend_order :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pop |-> order_ok);

  a_resend_after_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rs_frame.valid |-> resending_q);
`endif

endmodule
