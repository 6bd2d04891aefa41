// Data retry buffer, D frame descriptors, cumulative release and resend fetch.
module sdl_rtx_retry
  import sdl_pkg::*;
  import sdl_rtx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned SEQ_W = CFG.seq_w,
    localparam int unsigned ENTRIES = CFG.retry_words / CFG.dp_words,
    localparam int unsigned ADDR_W = $clog2(ENTRIES),
    localparam int unsigned PTR_W = ADDR_W + 1,
    localparam int unsigned RQ_WORDS = 4 * DP,
    localparam int unsigned RQ_PTR_W = $clog2(RQ_WORDS) + 1
) (
    input logic clk,
    input logic rst_n,

    // control from the scheduler
    input logic                 flush,        // data link reset
    input logic                 rewind,       // resend from the oldest unacknowledged frame
    input logic                 nack_valid,   // with rewind: NACK of the other polarity
    input logic     [SEQ_W-1:0] nack_last_d,
    input sdl_ack_t             ack_rx,
    input logic     [SEQ_W-1:0] d_next,       // number of the next new D frame
    input logic     [PTR_W-1:0] head,         // allocation pointer, base of a new frame

    output logic [SEQ_W-1:0] acked,
    output logic [PTR_W-1:0] tail,

    // allocation at the start word of a new frame
    input sdl_rtx_alloc_t alloc,

    // payload of a first transmission
    input sdl_rtx_write_t          wr,
    input sdl_word_t      [DP-1:0] wr_words,

    // resend stream
    output logic                           rs_active,
    output sdl_rtx_resend_t                rs_frame,
    input  logic                           rs_frame_pop,
    output sdl_word_t       [      DP-1:0] rs_words,
    output logic            [RQ_PTR_W-1:0] rs_count,
    input  logic            [         1:0] rs_pop
);

  localparam int unsigned DESC_DEPTH = CFG.desc_entries;
  localparam int unsigned DESC_IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned FQ_DEPTH = 4;
  localparam int unsigned FQ_PTR_W = $clog2(FQ_DEPTH) + 1;
  localparam int unsigned ENTRY_W = DP * WORD_W;
  localparam logic [SEQ_W-1:0] SEQ_LAST_INIT = '1;

  typedef struct packed {
    logic fct;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
    logic [PTR_W-1:0] base;
  } desc_t;

  typedef struct packed {
    logic fct;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
    logic [LEN_W-1:0] len;
    logic [SEQ_W-1:0] seq;
    logic [PTR_W-1:0] base;
  } record_t;

  // DESCRIPTOR TABLES
  // The base table is a second copy read only by the release path, so release and resend
  // fetch never compete for a read port.
  logic                   desc_re;
  logic  [DESC_IDX_W-1:0] desc_raddr;
  desc_t                  desc_rdata;
  logic  [     LEN_W-1:0] len_rdata;
  logic                   base_re;
  logic  [DESC_IDX_W-1:0] base_raddr;
  logic  [     PTR_W-1:0] base_rdata;

  sdl_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk  (clk),
      .we   (alloc.valid),
      .waddr(alloc.seq[DESC_IDX_W-1:0]),
      .wdata({alloc.fct, alloc.vc, alloc.mult, head}),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(desc_rdata)
  );

  sdl_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(LEN_W)
  ) u_len_ram (
      .clk  (clk),
      .we   (wr.last),
      .waddr(wr.seq[DESC_IDX_W-1:0]),
      .wdata(wr.len),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(len_rdata)
  );

  sdl_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(PTR_W)
  ) u_base_ram (
      .clk  (clk),
      .we   (alloc.valid),
      .waddr(alloc.seq[DESC_IDX_W-1:0]),
      .wdata(head),
      .re   (base_re),
      .raddr(base_raddr),
      .rdata(base_rdata)
  );

  // RELEASE
  // The acknowledged number moves at once. The tail follows one cycle later, once the base
  // of the first frame still held has been read.
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] ack_dist;
  logic [SEQ_W-1:0] nack_dist;
  logic             ack_ok;
  logic             nack_ok;
  logic             release_valid;
  logic [SEQ_W-1:0] release_seq;
  logic [SEQ_W-1:0] release_next;
  logic [SEQ_W-1:0] acked_next;
  logic             tail_pending;
  logic             tail_from_ram;
  logic [PTR_W-1:0] tail_hold;

  assign outstanding = d_next - acked - SEQ_W'(1);
  assign ack_dist = SEQ_W'(ack_rx.seq) - acked;
  assign nack_dist = nack_last_d - acked;
  assign ack_ok = ack_rx.valid && !ack_rx.space && ack_dist != '0 && ack_dist <= outstanding;
  assign nack_ok = nack_valid && nack_dist != '0 && nack_dist <= outstanding;

  always_comb begin
    release_valid = ack_ok || nack_ok;
    if (ack_ok && (!nack_ok || ack_dist >= nack_dist)) begin
      release_seq = SEQ_W'(ack_rx.seq);
    end else begin
      release_seq = nack_last_d;
    end
    acked_next = release_valid ? release_seq : acked;
    release_next = release_seq + SEQ_W'(1);
    base_re = release_valid && release_next != d_next;
    base_raddr = release_next[DESC_IDX_W-1:0];
  end

  // RETRY RAM PORT
  // Writes are registered and win the port. The fetch issues reads only in cycles without
  // a write.
  logic               ram_we;
  logic [ ADDR_W-1:0] ram_waddr;
  logic [ENTRY_W-1:0] ram_wdata;
  logic               ram_re;
  logic [ ADDR_W-1:0] ram_raddr;
  logic [ENTRY_W-1:0] ram_rdata;

  sdl_ram_1rw #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_retry_ram (
      .clk  (clk),
      .en   (ram_we || ram_re),
      .we   (ram_we),
      .addr (ram_we ? ram_waddr : ram_raddr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ENTRY ASSEMBLY
  // A frame starts on an entry boundary. Words are gathered until an entry is full, and the
  // last entry of a frame is written when END goes out, with stale words in its unused part.
  sdl_word_t [DP-1:0] hold_words;
  logic [1:0] hold_fill;
  logic [ADDR_W-1:0] write_addr;
  sdl_word_t [2*DP-1:0] gather;
  logic [2:0] gather_count;
  logic write_now;
  sdl_word_t [DP-1:0] write_words;
  logic [1:0] hold_fill_next;
  sdl_word_t [DP-1:0] hold_words_next;
  logic [ADDR_W-1:0] write_addr_base;

  logic alloc_data;
  logic [ADDR_W-1:0] write_addr_next;

  // The payload enters through a register stage, which keeps the write path off the
  // scheduler's long path. A rollback clears the gathered words one cycle later, in step.
  logic in_alloc_data;
  logic [ADDR_W-1:0] in_base;
  logic in_count_valid;
  logic [1:0] in_count;
  sdl_word_t [DP-1:0] in_words;
  logic in_end;
  logic in_abort;

  assign alloc_data = alloc.valid && !alloc.fct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_alloc_data <= 1'b0;
      in_base <= '0;
      in_count_valid <= 1'b0;
      in_count <= '0;
      in_end <= 1'b0;
      in_abort <= 1'b0;
    end else begin
      in_alloc_data <= alloc_data && !flush;
      in_base <= head[ADDR_W-1:0];
      in_count_valid <= wr.count != '0 && !flush;
      in_count <= wr.count;
      in_end <= wr.last && !flush;
      in_abort <= wr.rollback;
    end
  end

  always_ff @(posedge clk) begin
    in_words <= wr_words;
  end

  always_comb begin
    gather = '0;
    for (int j = 0; j < DP; j++) begin
      if (j < int'(hold_fill)) begin
        gather[j] = hold_words[j];
      end
    end
    for (int j = 0; j < DP; j++) begin
      if (in_count_valid && j < int'(in_count)) begin
        gather[32'(hold_fill)+j] = in_words[j];
      end
    end
    gather_count = 3'(hold_fill) + (in_count_valid ? 3'(in_count) : 3'd0);
    write_now = (32'(gather_count) >= DP) || (in_end && gather_count != '0);

    // Words of a frame that starts in this cycle go to its base. The END of the previous
    // frame can share the cycle, and its last entry still goes to the old address.
    write_addr_base = in_alloc_data && !in_end ? in_base : write_addr;
    if (in_alloc_data) begin
      write_addr_next = write_now && !in_end ? in_base + ADDR_W'(1) : in_base;
    end else begin
      write_addr_next = write_now ? write_addr + ADDR_W'(1) : write_addr;
    end

    for (int j = 0; j < DP; j++) begin
      write_words[j] = gather[j];
      hold_words_next[j] = 32'(gather_count) >= DP ? gather[j+DP] : gather[j];
    end
    if (32'(gather_count) >= DP) begin
      hold_fill_next = 2'(32'(gather_count) - DP);
    end else begin
      hold_fill_next = in_end ? 2'd0 : gather_count[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_fill <= '0;
      write_addr <= '0;
      ram_we <= 1'b0;
      ram_waddr <= '0;
    end else if (flush || in_abort) begin
      hold_fill <= '0;
      ram_we <= 1'b0;
    end else begin
      ram_we <= write_now;
      hold_fill <= hold_fill_next;
      write_addr <= write_addr_next;
      if (write_now) begin
        ram_waddr <= write_addr_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_words <= hold_words_next;
    if (write_now) begin
      ram_wdata <= write_words;
    end
  end

  // RESEND FETCH, DESCRIPTORS
  logic    [   SEQ_W-1:0] read_seq;  // next descriptor to read
  logic                   desc_pending;
  logic    [   SEQ_W-1:0] desc_seq;
  record_t                records                                          [FQ_DEPTH];
  logic    [FQ_PTR_W-1:0] fq_wr;
  logic    [FQ_PTR_W-1:0] fq_rd;
  logic    [FQ_PTR_W-1:0] fq_fetch;  // record whose words are fetched next
  logic    [FQ_PTR_W-1:0] fq_count;

  // An ACK during a resend moves the descriptor cursor past the frames it releases. Frames
  // already queued are still sent and dropped at the far end as duplicates.
  logic                   desc_behind;
  assign desc_behind = read_seq - acked - SEQ_W'(1) < acked_next - acked;

  assign fq_count = fq_wr - fq_rd;
  assign desc_re = !flush && !rewind && read_seq != d_next
      && 32'(fq_count) + (desc_pending ? 1 : 0) < FQ_DEPTH;
  assign desc_raddr = read_seq[DESC_IDX_W-1:0];

  // RESEND FETCH, WORDS
  // The record being fetched is copied into the cursor, so the scheduler may pop it as soon
  // as its fetch has begun.
  sdl_word_t [RQ_WORDS-1:0] rq;
  logic      [RQ_PTR_W-1:0] rq_wr;
  logic      [RQ_PTR_W-1:0] rq_rd;
  logic      [RQ_PTR_W-1:0] rq_count;
  logic                     cursor_active;
  logic      [  ADDR_W-1:0] cursor_addr;
  logic      [   LEN_W-1:0] cursor_left;
  logic                     fetch_has;
  record_t                  fetch_rec;
  logic      [  ADDR_W-1:0] fetch_addr;
  logic      [   LEN_W-1:0] fetch_left;
  logic                     fetch_skip;
  logic      [   LEN_W-1:0] fetch_words;
  logic                     read_pending;
  logic      [         1:0] read_words;

  assign rq_count = rq_wr - rq_rd;
  assign fetch_has = fq_fetch != fq_wr;
  assign fetch_rec = records[fq_fetch[FQ_PTR_W-2:0]];
  assign fetch_addr = cursor_active ? cursor_addr : fetch_rec.base[ADDR_W-1:0];
  assign fetch_left = cursor_active ? cursor_left : fetch_rec.len;
  assign fetch_skip = !cursor_active && fetch_has && (fetch_rec.fct || fetch_rec.len == '0);
  assign fetch_words = fetch_left < LEN_W'(DP) ? fetch_left : LEN_W'(DP);
  assign ram_re = !flush && !rewind && !ram_we && (cursor_active || (fetch_has && !fetch_skip))
      && 32'(rq_count) + (read_pending ? DP : 0) + DP <= RQ_WORDS;
  assign ram_raddr = fetch_addr;

  // head of the frame queue, offered once its fetch has begun
  record_t head_rec;
  assign head_rec = records[fq_rd[FQ_PTR_W-2:0]];
  assign rs_frame = '{
          valid: fq_rd != fq_wr && (fq_rd != fq_fetch || cursor_active),
          fct: head_rec.fct,
          vc: head_rec.vc,
          mult: head_rec.mult,
          len: head_rec.len,
          seq: head_rec.seq
      };
  assign rs_active = read_seq != d_next || desc_pending || fq_wr != fq_rd;

  always_comb begin
    for (int j = 0; j < DP; j++) begin
      rs_words[j] = rq[rq_rd[RQ_PTR_W-2:0]+(RQ_PTR_W-1)'(j)];
    end
  end

  // fields of the queue records that only one side reads
  logic unused_record_fields;
  assign unused_record_fields = ^{fetch_rec.vc, fetch_rec.mult, fetch_rec.seq, head_rec.base};
  assign rs_count = rq_count;

  // RELEASE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked <= SEQ_LAST_INIT;
      tail <= '0;
      tail_pending <= 1'b0;
      tail_from_ram <= 1'b0;
      tail_hold <= '0;
    end else if (flush) begin
      acked <= SEQ_LAST_INIT;
      tail <= '0;
      tail_pending <= 1'b0;
    end else begin
      acked <= acked_next;
      tail_pending <= release_valid;
      tail_from_ram <= base_re;
      tail_hold <= head;
      if (tail_pending) begin
        tail <= tail_from_ram ? base_rdata : tail_hold;
      end
    end
  end

  // FETCH STATE
  // A flush and every rewind empty the queues and restart the descriptor cursor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seq <= '0;
      desc_seq <= '0;
      {desc_pending, cursor_active, read_pending} <= '0;
      {fq_wr, fq_rd, fq_fetch, rq_wr, rq_rd} <= '0;
      cursor_addr <= '0;
      cursor_left <= '0;
      read_words <= '0;
    end else if (flush || rewind) begin
      read_seq <= flush ? '0 : acked_next + SEQ_W'(1);
      {desc_pending, cursor_active, read_pending} <= '0;
      {fq_wr, fq_rd, fq_fetch, rq_wr, rq_rd} <= '0;
    end else begin
      // descriptors
      // Outside a resend the read pointer follows the allocation, so nothing is fetched.
      desc_pending <= desc_re;
      if (alloc.valid) begin
        read_seq <= SEQ_W'(alloc.seq) + SEQ_W'(1);
      end else if (desc_behind) begin
        read_seq <= acked_next + SEQ_W'(1);
      end else if (desc_re) begin
        read_seq <= read_seq + SEQ_W'(1);
      end
      if (desc_re) begin
        desc_seq <= read_seq;
      end
      if (desc_pending) begin
        fq_wr <= fq_wr + FQ_PTR_W'(1);
      end
      if (rs_frame_pop) begin
        fq_rd <= fq_rd + FQ_PTR_W'(1);
      end

      // words
      if (fetch_skip) begin
        fq_fetch <= fq_fetch + FQ_PTR_W'(1);
      end else if (ram_re) begin
        if (fetch_left == fetch_words) begin
          cursor_active <= 1'b0;
          fq_fetch <= fq_fetch + FQ_PTR_W'(1);
        end else begin
          cursor_active <= 1'b1;
        end
        cursor_addr <= fetch_addr + ADDR_W'(1);
        cursor_left <= fetch_left - fetch_words;
      end
      read_pending <= ram_re;
      read_words <= 2'(fetch_words);
      rq_wr <= rq_wr + (read_pending ? RQ_PTR_W'(read_words) : '0);
      rq_rd <= rq_rd + RQ_PTR_W'(rs_pop);
    end
  end

  // record and word storage, data only
  always_ff @(posedge clk) begin
    if (desc_pending && !rewind && !flush) begin
      records[fq_wr[FQ_PTR_W-2:0]] <= '{
          fct: desc_rdata.fct,
          vc: desc_rdata.vc,
          mult: desc_rdata.mult,
          len: desc_rdata.fct ? '0 : len_rdata,
          seq: desc_seq,
          base: desc_rdata.base
      };
    end
    if (read_pending && !rewind && !flush) begin
      for (int j = 0; j < DP; j++) begin
        rq[rq_wr[RQ_PTR_W-2:0]+(RQ_PTR_W-1)'(j)] <= ram_rdata[j*WORD_W+:WORD_W];
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SEQ_W'(CFG.d_window))
  else $error("sdl_rtx_retry: D window exceeded");

  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_we && ram_re))
  else $error("sdl_rtx_retry: retry RAM read and written in one cycle");

  // Writes land only in the allocated part of the buffer, between tail and head.
  logic [ADDR_W-1:0] write_offset;
  logic [ PTR_W-1:0] held_entries;
  assign write_offset = ram_waddr - tail[ADDR_W-1:0];
  assign held_entries = head - tail;

  // A write of a frame rolled back just before can still land above the rolled-back head.
  // Nothing reads that space before a new frame rewrites it.
  logic abort_seen;
  logic abort_seen_late;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen <= 1'b0;
      abort_seen_late <= 1'b0;
    end else begin
      abort_seen <= wr.rollback;
      abort_seen_late <= abort_seen;
    end
  end

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we && !abort_seen && !abort_seen_late |-> PTR_W'(write_offset) < held_entries
      || 32'(held_entries) == ENTRIES)
  else $error("sdl_rtx_retry: write outside the allocated space");

  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_entries) <= ENTRIES)
  else $error("sdl_rtx_retry: retry buffer overrun");

  a_frame_queue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fq_count) <= FQ_DEPTH)
  else $error("sdl_rtx_retry: frame queue overflow");

  a_word_queue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rq_count) <= RQ_WORDS)
  else $error("sdl_rtx_retry: word queue overflow");

  a_pop_words :
  assert property (@(posedge clk) disable iff (!rst_n) RQ_PTR_W'(rs_pop) <= rq_count)
  else $error("sdl_rtx_retry: resend pop beyond the queue");

  a_pop_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rs_frame_pop |-> rs_frame.valid)
  else $error("sdl_rtx_retry: resend frame popped while none offered");

  // A descriptor is read only for a frame still held.
  a_desc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_re |-> (read_seq - acked - SEQ_W'(1)) < outstanding)
  else $error("sdl_rtx_retry: descriptor fetch outside the window");

  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc.valid |-> SEQ_W'(alloc.seq) == d_next)
  else $error("sdl_rtx_retry: frame allocated out of order");

  a_end_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr.last |-> SEQ_W'(wr.seq - acked) != '0 && SEQ_W'(wr.seq - acked) <= d_next - acked - SEQ_W'(1))
  else $error("sdl_rtx_retry: END of a frame outside the window");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(gather_count) <= 2 * DP - 1 && !(32'(gather_count) > DP && in_end))
  else $error("sdl_rtx_retry: more than one entry write in a cycle");
`endif
`endif

endmodule
