// Broadcast window, broadcast retry buffer and broadcast frame builder.
module sdl_rtx_bcast
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned SEQ_W = CFG.seq_w,
    localparam int unsigned B_WINDOW = CFG.b_window,
    localparam int unsigned BF_WORDS = 4,  // SBF, two payload words, END
    localparam int unsigned BQ_WORDS = 2 * BF_WORDS,
    localparam int unsigned BQ_PTR_W = $clog2(BQ_WORDS) + 1
) (
    input logic clk,
    input logic rst_n,

    // broadcast port
    input  sdl_bc_req_t bc_req,
    output logic        bc_take,
    output logic        room_next,    // the window has room in the next cycle
    input  logic        port_waiting, // a broadcast was refused at the port

    // link state
    input logic enable,  // link up and no abort in this cycle
    input logic pol,
    input logic episode,

    // retry control
    input logic     rewind,         // refetch every unacknowledged frame
    input logic     episode_start,  // with rewind: NACK of the other polarity
    input logic     drop_open,      // with rewind: also drop a frame already started
    input logic     flush,          // data link reset
    input sdl_ack_t ack_rx,

    // SBF taken by the multi-lane layer
    input logic             sent_valid,
    input logic [SEQ_W-1:0] sent_seq,

    // word stream to the scheduler
    output sdl_word_t [      DP-1:0] bw_words,
    output logic      [BQ_PTR_W-1:0] bw_count,
    output logic      [         1:0] bw_phase,
    input  logic      [         1:0] bw_pop,

    // status
    output logic [SEQ_W-1:0] last_taken,
    output logic             busy,
    output logic             wait_full,   // a broadcast waits for the window
    output logic [SEQ_W-1:0] outstanding
);

  localparam int unsigned IDX_W = $clog2(B_WINDOW);
  localparam int unsigned ENTRY_W = CHANNEL_W + 8 * BC_BYTES;
  localparam logic [SEQ_W-1:0] SEQ_LAST_INIT = '1;

  // WINDOW
  logic [SEQ_W-1:0] next_seq;  // number of the next broadcast taken
  logic [SEQ_W-1:0] acked;
  logic [SEQ_W-1:0] fetch_seq;  // next number to build
  logic [SEQ_W-1:0] acked_next;
  logic             window_full;
  logic             ack_ok;
  logic [SEQ_W-1:0] ack_dist;

  assign outstanding = next_seq - acked - SEQ_W'(1);
  assign last_taken = next_seq - SEQ_W'(1);
  assign window_full = outstanding >= SEQ_W'(B_WINDOW);
  assign wait_full = window_full && (bc_req.valid || port_waiting);
  assign bc_take = bc_req.valid && enable && !window_full;

  // The delayed flag of the port is a receive-side field.
  logic unused_delayed;
  assign unused_delayed = bc_req.delayed;

  // cumulative ACK for space B
  assign ack_dist = SEQ_W'(ack_rx.seq) - acked;
  assign ack_ok = ack_rx.valid && ack_rx.space && ack_dist != '0 && ack_dist <= outstanding;
  assign acked_next = ack_ok ? SEQ_W'(ack_rx.seq) : acked;

  // The port's ready register is loaded from this value, which includes the take and the
  // ACK of this cycle.
  logic [SEQ_W-1:0] outstanding_next;

  assign outstanding_next = next_seq + SEQ_W'(bc_take) - acked_next - SEQ_W'(1);
  assign room_next = flush || outstanding_next < SEQ_W'(B_WINDOW);

  // RETRY BUFFER
  logic [B_WINDOW-1:0] waited;  // accepted during a retry episode, or sent before a rewind
  logic [B_WINDOW-1:0] sent;  // SBF has gone out at least once
  logic [B_WINDOW-1:0] sent_now;
  logic                read_en;
  logic [ ENTRY_W-1:0] read_data;
  logic                read_pending;
  logic [   SEQ_W-1:0] read_seq;

  sdl_ram_1r1w #(
      .DEPTH(B_WINDOW),
      .WIDTH(ENTRY_W)
  ) u_bc_ram (
      .clk  (clk),
      .we   (bc_take),
      .waddr(next_seq[IDX_W-1:0]),
      .wdata({bc_req.channel, bc_req.data}),
      .re   (read_en),
      .raddr(fetch_seq[IDX_W-1:0]),
      .rdata(read_data)
  );

  // FRAME QUEUE
  // Frames enter whole, so the read pointer modulo four is the position in the current frame.
  sdl_word_t [BQ_WORDS-1:0] queue;
  logic      [BQ_PTR_W-1:0] queue_wr;
  logic      [BQ_PTR_W-1:0] queue_rd;
  logic      [BQ_PTR_W-1:0] queue_count;
  logic                     queue_room;

  assign queue_count = queue_wr - queue_rd;
  assign queue_room = 32'(queue_count) + (read_pending ? BF_WORDS : 0) <= BQ_WORDS - BF_WORDS;
  assign read_en = enable && !rewind && !flush && fetch_seq != next_seq && !read_pending
      && queue_room;

  // frame build from the entry read last cycle
  sdl_sbf_param_t                sbf;
  sdl_word_t      [BF_WORDS-1:0] frame_words;
  logic           [   IDX_W-1:0] read_idx;
  logic           [        15:0] frame_crc;
  sdl_word_t                     word_low;
  sdl_word_t                     word_high;

  assign read_idx = read_seq[IDX_W-1:0];

  always_comb begin
    sbf.delayed = waited[read_idx];
    sbf.channel = read_data[ENTRY_W-1-:CHANNEL_W];
    sbf.pol = pol;
    sbf.seq = read_seq;
    word_low = '{k: 4'b0000, data: read_data[31:0]};
    word_high = '{k: 4'b0000, data: read_data[63:32]};
    frame_crc = crc16_word(crc16_word(crc16_bits16(CRC16_INIT, sbf), word_low), word_high);
    frame_words[0] = cw_word(CW_SBF, sbf);
    frame_words[1] = word_low;
    frame_words[2] = word_high;
    frame_words[3] = cw_word(CW_END, frame_crc);
  end

  // head words
  logic [BQ_PTR_W-2:0] head_index[DP];

  always_comb begin
    for (int j = 0; j < DP; j++) begin
      head_index[j] = queue_rd[BQ_PTR_W-2:0] + (BQ_PTR_W - 1)'(j);
      bw_words[j]   = queue[head_index[j]];
    end
  end

  assign bw_count = queue_count;
  assign bw_phase = queue_rd[1:0];
  // A broadcast taken in this cycle already counts, so no idle frame starts ahead of it.
  assign busy = bc_take || fetch_seq != next_seq || read_pending || queue_count != '0;

  // A copy of an acknowledged broadcast can still leave the output stage, so only numbers
  // inside the window are marked.
  always_comb begin
    sent_now = sent;
    if (sent_valid && (sent_seq - acked - SEQ_W'(1)) < outstanding) begin
      sent_now[sent_seq[IDX_W-1:0]] = 1'b1;
    end
  end

  // An ACK can overtake the refetch after a rewind. Frames it covers are not built again.
  logic fetch_behind;
  assign fetch_behind = fetch_seq - acked - SEQ_W'(1) < acked_next - acked;

  // SEQUENTIAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {next_seq, fetch_seq, read_seq} <= '0;
      acked <= SEQ_LAST_INIT;
      {waited, sent, read_pending} <= '0;
      {queue_wr, queue_rd} <= '0;
    end else if (flush) begin
      {next_seq, fetch_seq} <= '0;
      acked <= SEQ_LAST_INIT;
      {waited, sent, read_pending} <= '0;
      {queue_wr, queue_rd} <= '0;
    end else begin
      acked <= acked_next;
      sent  <= sent_now;

      // accept
      if (bc_take) begin
        next_seq <= next_seq + SEQ_W'(1);
        waited[next_seq[IDX_W-1:0]] <= episode;
        sent[next_seq[IDX_W-1:0]] <= 1'b0;
      end

      // consume
      queue_rd <= queue_rd + BQ_PTR_W'(bw_pop);

      if (rewind) begin
        // After a NACK every frame in the window is either resent or waits for the episode,
        // so all of them go out delayed. A mask change alone delays only those already sent.
        fetch_seq <= acked_next + SEQ_W'(1);
        read_pending <= 1'b0;
        waited <= episode_start ? '1 : waited | sent_now;
        if (drop_open) begin
          queue_wr <= '0;
          queue_rd <= '0;
        end else if (queue_rd[1:0] == 2'd0) begin
          queue_wr <= queue_rd;
        end else begin
          queue_wr <= {queue_rd[BQ_PTR_W-1:2] + (BQ_PTR_W - 2)'(1), 2'b00};
        end
      end else begin
        // fetch, skipping frames acknowledged meanwhile
        read_pending <= read_en;
        if (fetch_behind) begin
          fetch_seq <= acked_next + SEQ_W'(1);
        end else if (read_en) begin
          fetch_seq <= fetch_seq + SEQ_W'(1);
        end
        if (read_en) begin
          read_seq <= fetch_seq;
        end
        if (read_pending) begin
          queue_wr <= queue_wr + BQ_PTR_W'(BF_WORDS);
        end
      end
    end
  end

  // queue storage, data only
  always_ff @(posedge clk) begin
    if (read_pending && !rewind && !flush) begin
      for (int j = 0; j < BF_WORDS; j++) begin
        queue[queue_wr[BQ_PTR_W-2:0]+(BQ_PTR_W-1)'(j)] <= frame_words[j];
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SEQ_W'(B_WINDOW))
  else $error("sdl_rtx_bcast: B window exceeded");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bc_take |-> bc_req.valid)
  else $error("sdl_rtx_bcast: broadcast taken without a request");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= BQ_WORDS)
  else $error("sdl_rtx_bcast: frame queue overflow");

  a_pop_count :
  assert property (@(posedge clk) disable iff (!rst_n) BQ_PTR_W'(bw_pop) <= queue_count)
  else $error("sdl_rtx_bcast: pop beyond the queue");

  a_push_whole :
  assert property (@(posedge clk) disable iff (!rst_n) queue_wr[1:0] == 2'd0)
  else $error("sdl_rtx_bcast: frame queue write pointer off a frame boundary");

  // A broadcast that has already gone out is built again only with the delayed flag.
  a_resend_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending && !rewind && !flush && sent[read_idx] |-> sbf.delayed)
  else $error("sdl_rtx_bcast: broadcast sent again without the delayed flag");

  a_room_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (outstanding < SEQ_W'(B_WINDOW)) == $past(
      room_next
  ))
  else $error("sdl_rtx_bcast: window room predicted wrongly");

  // A frame is built only from an entry inside the window.
  a_fetch_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_en |-> (fetch_seq - acked - SEQ_W'(1)) < outstanding)
  else $error("sdl_rtx_bcast: fetch outside the window");
`endif
`endif

endmodule
