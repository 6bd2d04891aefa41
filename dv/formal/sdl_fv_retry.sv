// Proof harness for the data retry path: sdl_rtx_frame and sdl_rtx_retry against a model of the stream.
module sdl_fv_retry
  import sdl_pkg::*;
  import sdl_rtx_pkg::*;
#(
    parameter int unsigned RETRY_WORDS = 4,
    parameter int unsigned SEQ_BITS = 3,
    parameter int unsigned D_WINDOW = 3,
    parameter int unsigned DESC_ENTRIES = 4,
    parameter int unsigned DATA_BITS = 2,  // free low bits of each payload word
    parameter bit CHECK_CRC = 1'b0,  // also compare the CRC of every END
    parameter bit DEEP_COVERS = 1'b0,  // cover a resent second word instead
    parameter bit WRAP_COVERS = 1'b0,  // cover a wrap of the numbers instead
    localparam sdl_cfg_t CFG = '{
        num_lanes: 1,
        dp_words: 1,
        num_vcs: 2,
        retry_words: RETRY_WORDS,
        rx_vc_words: 256,
        tx_vc_words: 128,
        seq_w: SEQ_BITS,
        d_window: D_WINDOW,
        desc_entries: DESC_ENTRIES,
        b_window: 2 ** (SEQ_BITS - 1)
    },
    localparam int unsigned ENTRIES = RETRY_WORDS,
    localparam int unsigned PTR_W = $clog2(ENTRIES) + 1,
    localparam int unsigned RQ_PTR_W = $clog2(4) + 1,
    localparam int unsigned MAX_LEN = 2,  // grants of 1 or 2 words
    localparam int unsigned MULT_BITS = 2  // free low bits of an FCT multiplier
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dll_reset,
    input logic                 mask_change_request,
    input logic                 grant_request,
    input logic                 grant_vc,
    input logic                 grant_long,           // two words, else one
    input logic                 fct_request,
    input logic                 fct_vc,
    input logic [MULT_BITS-1:0] fct_mult,
    input logic                 word_avail,
    input logic [DATA_BITS-1:0] word_data,
    input logic                 slot_cut,
    input logic [          1:0] slot_mask,
    input logic                 nack_request,
    input logic                 nack_pol,
    input logic [ SEQ_BITS-1:0] nack_offset,          // last_d is acked plus this
    input logic                 ack_request,
    input logic                 ack_space,
    input logic [ SEQ_BITS-1:0] ack_offset,           // the ACK number is acked plus this
    input logic                 load_request,
    input logic                 word_request,
    input logic                 b_busy,
    input logic [ SEQ_BITS-1:0] track_seq,            // frame number of the tracked word
    input logic                 track_position        // payload word of the tracked word
);

  typedef logic [SEQ_BITS-1:0] seq_t;

  // UNITS UNDER TEST
  sdl_grant_t                     grant;
  logic                           grant_take;
  sdl_fct_t                       fct_req;
  sdl_word_t       [         0:0] txb_words;
  logic            [         0:0] txb_avail;
  sdl_word_t       [         0:0] main_words;
  logic            [         0:0] main_valid;
  logic            [         1:0] main_count;
  logic                           load;
  logic                           mask_change;
  logic                           pol;
  logic                           abort;
  logic                           nack_act;
  seq_t                           d_next;
  logic            [   PTR_W-1:0] head;
  seq_t                           acked;
  logic            [   PTR_W-1:0] tail;
  sdl_rtx_alloc_t                 alloc;
  sdl_rtx_write_t                 wr;
  logic                           rs_active;
  sdl_rtx_resend_t                rs_frame;
  logic                           rs_frame_pop;
  sdl_word_t       [         0:0] rs_words;
  logic            [RQ_PTR_W-1:0] rs_count;
  logic            [         1:0] rs_pop;
  sdl_ack_t                       ack_rx;
  logic                           nack_valid;
  seq_t                           nack_last_d;

  // outputs that only the rest of sdl_rtx reads
  logic                           unused_outputs;
  sdl_vc_words_t                  refund;
  sdl_vc_words_t                  frame_done;
  logic            [   LEN_W+4:0] retry_free_words;
  logic            [    VC_W-1:0] txb_vc;
  logic            [         1:0] txb_take;
  sdl_vc_words_t                  txb_commit;
  logic                           txb_rollback_valid;
  logic            [    VC_W-1:0] txb_rollback_vc;
  logic                           fct_take;
  logic            [         0:0] main_frame_end;
  logic                           align_pending;
  logic                           full_cond;
  logic                           bcast_nest_ok;
  logic                           episode;
  sdl_rtx_ev_t                    ev;

  assign unused_outputs = ^{refund, frame_done, retry_free_words, txb_vc, txb_take, txb_commit,
      txb_rollback_valid, txb_rollback_vc, fct_take, align_pending, full_cond,
      bcast_nest_ok, episode, ev};

  // NEIGHBOURS
  // sdl_mac offers no grant in the cycle after a take. The beat assembly loads nothing in a
  // cycle of abort or DLL reset and takes a main word only when one is offered.
  logic grant_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_taken_q <= 1'b0;
    end else begin
      grant_taken_q <= grant_take;
    end
  end

  assign mask_change = mask_change_request && !dll_reset;
  assign grant = '{
          valid: grant_request && !grant_taken_q,
          vc: VC_W'(grant_vc),
          len: grant_long ? LEN_W'(2) : LEN_W'(1)
      };
  assign fct_req = '{valid: fct_request, vc: VC_W'(fct_vc), mult: MULT_W'(fct_mult)};
  assign txb_avail = word_avail;
  assign txb_words[0] = '{k: '0, data: 32'(word_data)};
  assign load = load_request && !abort && !dll_reset;
  assign main_count = 2'(load && word_request && main_valid[0]);

  // A marked END taken into the beat is placed on the lanes one cycle later, unless a mask
  // change or a DLL reset drops it first.
  logic [EV_COUNT_W-1:0] frame_end_sent;
  logic                  end_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_taken_q <= 1'b0;
    end else begin
      end_taken_q <= main_count != '0 && main_frame_end[0] && !mask_change && !dll_reset;
    end
  end

  assign frame_end_sent = EV_COUNT_W'(end_taken_q && !mask_change && !dll_reset);

  sdl_rtx_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .mask_change       (mask_change),
      .dll_reset         (dll_reset),
      .grant             (grant),
      .grant_take        (grant_take),
      .refund            (refund),
      .frame_done        (frame_done),
      .retry_free_words  (retry_free_words),
      .slot_cut          (slot_cut),
      .slot_mask         (MAX_VCS'(slot_mask)),
      .txb_vc            (txb_vc),
      .txb_take          (txb_take),
      .txb_words         (txb_words),
      .txb_avail         (txb_avail),
      .txb_commit        (txb_commit),
      .txb_rollback_valid(txb_rollback_valid),
      .txb_rollback_vc   (txb_rollback_vc),
      .fct_req           (fct_req),
      .fct_take          (fct_take),
      .nack_valid        (nack_valid),
      .nack_pol          (nack_pol),
      .main_words        (main_words),
      .main_valid        (main_valid),
      .main_frame_end    (main_frame_end),
      .align_pending     (align_pending),
      .full_cond         (full_cond),
      .bcast_nest_ok     (bcast_nest_ok),
      .load              (load),
      .main_count        (main_count),
      .full_sent         (1'b0),
      .pol               (pol),
      .episode           (episode),
      .abort             (abort),
      .nack_act          (nack_act),
      .d_next            (d_next),
      .head              (head),
      .acked             (acked),
      .tail              (tail),
      .alloc             (alloc),
      .wr                (wr),
      .rs_active         (rs_active),
      .rs_frame          (rs_frame),
      .rs_frame_pop      (rs_frame_pop),
      .rs_words          (rs_words),
      .rs_count          (rs_count),
      .rs_pop            (rs_pop),
      .bw_phase          (2'd0),
      .bw_pop            (2'd0),
      .b_last_taken      (seq_t'(0)),
      .b_busy            (b_busy),
      .b_wait_full       (1'b0),
      .b_outstanding     (seq_t'(0)),
      .frame_end_sent    (frame_end_sent),
      .ev                (ev)
  );

  sdl_rtx_retry #(
      .CFG(CFG)
  ) u_retry (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (dll_reset),
      .rewind      (abort && !dll_reset),
      .nack_valid  (nack_act),
      .nack_last_d (nack_last_d),
      .ack_rx      (ack_rx),
      .d_next      (d_next),
      .head        (head),
      .acked       (acked),
      .tail        (tail),
      .alloc       (alloc),
      .wr          (wr),
      .wr_words    (txb_words),
      .rs_active   (rs_active),
      .rs_frame    (rs_frame),
      .rs_frame_pop(rs_frame_pop),
      .rs_words    (rs_words),
      .rs_count    (rs_count),
      .rs_pop      (rs_pop)
  );

  // STREAM MODEL
  // The model watches the main words loaded into the beat, keeps every frame of the window
  // as first sent, and numbers, acknowledges and rewinds on its own.
  typedef enum logic [2:0] {
    OPEN_NONE,
    OPEN_DATA,    // first transmission of a data frame
    OPEN_RESEND,  // resent data frame
    OPEN_SHORT,   // FCT or idle frame, END next
    OPEN_FAULT    // a check failed, the model stops
  } open_e;

  typedef struct packed {
    logic fct;
    logic vc;
    logic [MULT_BITS-1:0] mult;
    logic [1:0] len;
    logic ended;  // END loaded at least once, so the far end may hold it
  } record_t;

  localparam int unsigned TABLE = CFG.desc_entries;
  localparam int unsigned TABLE_W = $clog2(TABLE);

  logic                    m_pol_q;
  seq_t                    m_next_q;
  seq_t                    m_acked_q;
  seq_t                    m_expected_q;  // next number the resend must show
  logic                    m_align_due_q;
  open_e                   m_open_q;
  seq_t                    m_open_seq_q;
  logic    [          1:0] m_position_q;
  logic    [         15:0] m_crc_q;
  record_t [    TABLE-1:0] m_table_q;

  // TRACKED WORD
  // The model keeps one payload word of one frame number, chosen freely at every reset and
  // DLL reset, and compares it in every resend. The solver may choose any word of any frame,
  // so every resent word is checked without keeping them all.
  seq_t                    m_track_seq_q;
  logic                    m_track_position_q;
  logic    [DATA_BITS-1:0] m_tracked_q;
  logic                    tracked_here;

  always_ff @(posedge clk) begin
    if (!rst_n || dll_reset) begin
      m_track_seq_q <= track_seq;
      m_track_position_q <= track_position;
    end
  end

  assign tracked_here = m_open_seq_q == m_track_seq_q && m_position_q == 2'(m_track_position_q);

  // window arithmetic relative to the acknowledged number
  function automatic seq_t ahead(input seq_t number, input seq_t base);
    return number - base - seq_t'(1);
  endfunction

  seq_t outstanding;
  seq_t ended_limit;
  logic expected_passed;  // an ACK has overtaken the resend
  logic resend_due;

  assign outstanding = ahead(m_next_q, m_acked_q);
  assign expected_passed = ahead(m_expected_q, m_acked_q) > outstanding;
  assign resend_due = !expected_passed && m_expected_q != m_next_q
      || expected_passed && m_acked_q + seq_t'(1) != m_next_q;

  // lowest number of the window whose END has not gone out
  always_comb begin
    ended_limit = m_next_q;
    for (int i = CFG.d_window; i >= 1; i--) begin
      if (seq_t'(i) <= outstanding && !m_table_q[TABLE_W'(m_acked_q+seq_t'(i))].ended) begin
        ended_limit = m_acked_q + seq_t'(i);
      end
    end
  end

  // FAR END
  // ACK and NACK numbers name only frames whose END has gone out, or lie outside the window,
  // where the unit must ignore them.
  seq_t ack_number;
  logic ack_early;
  logic nack_early;

  assign ack_number = m_acked_q + ack_offset;
  assign nack_last_d = m_acked_q + nack_offset;
  assign ack_early = ahead(
      ack_number, m_acked_q
  ) < outstanding && ahead(
      ack_number, m_acked_q
  ) >= ahead(
      ended_limit, m_acked_q
  );
  assign nack_early = ahead(
      nack_last_d, m_acked_q
  ) < outstanding && ahead(
      nack_last_d, m_acked_q
  ) >= ahead(
      ended_limit, m_acked_q
  );
  assign ack_rx = '{
          valid: ack_request && !(ack_early && !ack_space),
          space: ack_space,
          seq: SEQ_W'(ack_number)
      };
  assign nack_valid = nack_request && !nack_early;

  // release, the later number winning
  logic m_nack_act;
  logic m_abort;
  logic ack_in_window;
  logic nack_in_window;
  seq_t m_acked_next;

  assign m_nack_act = nack_valid && nack_pol != m_pol_q && !dll_reset;
  assign m_abort = m_nack_act || mask_change;
  assign ack_in_window = ack_rx.valid && !ack_space && ack_number != m_acked_q && ahead(
      ack_number, m_acked_q
  ) < outstanding;
  assign nack_in_window = m_nack_act && nack_last_d != m_acked_q && ahead(
      nack_last_d, m_acked_q
  ) < outstanding;

  always_comb begin
    m_acked_next = m_acked_q;
    if (ack_in_window) begin
      m_acked_next = ack_number;
    end
    if (nack_in_window && (!ack_in_window || ahead(
            nack_last_d, m_acked_q
        ) > ahead(
            ack_number, m_acked_q
        ))) begin
      m_acked_next = nack_last_d;
    end
  end

  // WORD CHECKS
  sdl_word_t       word;
  logic            word_loaded;
  logic            word_cw;
  sdl_cw_e         word_type;
  sdl_sdf_param_t  word_sdf;
  sdl_sfct_param_t word_sfct;
  sdl_sif_param_t  word_sif;
  seq_t            word_seq;
  record_t         word_record;
  record_t         open_record;
  logic            is_start;
  logic            is_numbered;
  logic            first_ok;
  logic            resend_ok;

  assign word = main_words[0];
  assign word_loaded = main_count != '0 && m_open_q != OPEN_FAULT;
  assign word_cw = is_cw(word);
  assign word_type = cw_of(word.data);
  assign word_sdf = sdl_sdf_param_t'(cw_param(word.data));
  assign word_sfct = sdl_sfct_param_t'(cw_param(word.data));
  assign word_sif = sdl_sif_param_t'(cw_param(word.data));
  assign word_seq = seq_t'(word_sdf.seq);
  assign word_record = m_table_q[TABLE_W'(word_seq)];
  assign open_record = m_table_q[TABLE_W'(m_open_seq_q)];
  assign is_start = word_cw && word_type inside {CW_SDF, CW_SFCT, CW_SIF, CW_ALIGN};
  assign is_numbered = word_cw && word_type inside {CW_SDF, CW_SFCT};

  // A new frame takes the next number once nothing is left to resend. A resent frame is the
  // one expected, or after an ACK has overtaken the resend, a frame up to the acknowledged
  // one plus one that was already on its way.
  assign first_ok = word_seq == m_next_q && !resend_due;
  assign resend_ok = expected_passed
      ? word_seq - m_expected_q <= m_acked_q + seq_t'(1) - m_expected_q && word_seq != m_next_q
      : word_seq == m_expected_q && m_expected_q != m_next_q;

  // Each check holds in every cycle. A failed one also stops the model.
  logic check_framing;  // start words between frames only, payload and END inside
  logic check_align;  // ALIGN first after a NACK of the other polarity, and only then
  logic check_number;  // numbered start words carry the polarity and the next number, or a resend
  logic check_resend_header;  // a resent start word repeats the first one
  logic check_resent_word;  // a resent payload word repeats the first one
  logic check_resent_length;  // a resent frame ends after as many words as the first
  logic check_end_crc;  // END carries the CRC of its frame
  logic check_idle;  // an idle frame names the last number and hides nothing to resend

  always_comb begin
    check_framing = 1'b1;
    check_align = 1'b1;
    check_number = 1'b1;
    check_resend_header = 1'b1;
    check_resent_word = 1'b1;
    check_resent_length = 1'b1;
    check_end_crc = 1'b1;
    check_idle = 1'b1;
    if (word_loaded) begin
      unique case (m_open_q)
        OPEN_NONE: begin
          check_framing = is_start;
          check_align   = (word_cw && word_type == CW_ALIGN) == m_align_due_q;
          if (is_numbered) begin
            check_number = word_sdf.pol == m_pol_q && (first_ok || resend_ok)
                && word_sdf.seq[SEQ_W-1:SEQ_BITS] == '0;
            if (!first_ok) begin
              check_resend_header = word_record.fct == (word_type == CW_SFCT)
                  && word_sdf.vc == VC_W'(word_record.vc)
                  && (word_type == CW_SDF || word_sfct.mult == MULT_W'(word_record.mult));
            end
          end
          if (word_cw && word_type == CW_SIF) begin
            check_idle = word_sif.pol == m_pol_q && seq_t'(word_sif.last_d) == m_next_q - seq_t'(1)
                && !resend_due;
          end
        end
        OPEN_DATA, OPEN_RESEND: begin
          check_framing = !is_start && (!word_cw || word_type == CW_END)
              && (word_cw || m_position_q != 2'(MAX_LEN));
          if (m_open_q == OPEN_RESEND) begin
            check_resent_word = word_cw || word.k == '0 && word.data[15:DATA_BITS] == '0
                && (!tracked_here || word.data[DATA_BITS-1:0] == m_tracked_q);
            check_resent_length = word_cw == (m_position_q == open_record.len);
          end
          if (word_cw && word_type == CW_END) begin
            check_end_crc = (!CHECK_CRC || cw_param(word.data) == m_crc_q) && m_position_q != '0;
          end
        end
        default: begin
          check_framing = word_cw && word_type == CW_END;
          check_end_crc = !CHECK_CRC || cw_param(word.data) == m_crc_q;
        end
      endcase
    end
  end

  logic checks_ok;
  assign checks_ok = check_framing && check_align && check_number && check_resend_header
      && check_resent_word && check_resent_length && check_end_crc && check_idle;

  // MODEL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_pol_q <= 1'b0;
      m_next_q <= '0;
      m_acked_q <= '1;
      m_expected_q <= '0;
      m_align_due_q <= 1'b0;
      m_open_q <= OPEN_NONE;
      m_open_seq_q <= '0;
      m_position_q <= '0;
      m_crc_q <= '0;
      m_table_q <= '0;
      m_tracked_q <= '0;
    end else if (dll_reset) begin
      m_pol_q <= 1'b0;
      m_next_q <= '0;
      m_acked_q <= '1;
      m_expected_q <= '0;
      m_align_due_q <= 1'b0;
      if (m_open_q != OPEN_FAULT) begin
        m_open_q <= OPEN_NONE;
      end
    end else if (m_open_q != OPEN_FAULT) begin
      m_acked_q <= m_acked_next;

      if (m_abort) begin
        // A first transmission in progress is rolled back. FCT and idle frames keep their
        // END after a NACK, and a mask change drops them.
        if (m_open_q == OPEN_DATA) begin
          m_next_q <= m_open_seq_q;
        end
        if (m_open_q != OPEN_SHORT || mask_change) begin
          m_open_q <= OPEN_NONE;
        end
        m_expected_q <= m_acked_next + seq_t'(1);
        if (m_nack_act) begin
          m_pol_q <= nack_pol;
          m_align_due_q <= 1'b1;
        end
      end else if (word_loaded && !checks_ok) begin
        m_open_q <= OPEN_FAULT;
      end else if (word_loaded) begin
        m_crc_q <= crc16_word(m_crc_q, word);
        unique case (m_open_q)
          OPEN_NONE: begin
            m_crc_q <= crc16_bits16(CRC16_INIT, cw_param(word.data));
            m_open_seq_q <= word_seq;
            m_position_q <= '0;
            if (word_type == CW_ALIGN) begin
              m_align_due_q <= 1'b0;
            end else if (word_type == CW_SIF) begin
              m_open_q <= OPEN_SHORT;
            end else if (first_ok) begin
              m_next_q <= m_next_q + seq_t'(1);
              m_expected_q <= m_next_q + seq_t'(1);
              m_open_q <= word_type == CW_SDF ? OPEN_DATA : OPEN_SHORT;
              m_table_q[TABLE_W'(word_seq)] <= '{
                  fct: word_type == CW_SFCT,
                  vc: word_sdf.vc[0],
                  mult: word_sfct.mult[MULT_BITS-1:0],
                  len: '0,
                  ended: 1'b0
              };
            end else begin
              m_expected_q <= word_seq + seq_t'(1);
              m_open_q <= word_type == CW_SDF ? OPEN_RESEND : OPEN_SHORT;
            end
          end
          OPEN_DATA, OPEN_RESEND: begin
            if (word_cw) begin
              m_open_q <= OPEN_NONE;
              m_table_q[TABLE_W'(m_open_seq_q)].ended <= 1'b1;
              if (m_open_q == OPEN_DATA) begin
                m_table_q[TABLE_W'(m_open_seq_q)].len <= m_position_q;
              end
            end else begin
              m_position_q <= m_position_q + 2'd1;
              if (m_open_q == OPEN_DATA && tracked_here) begin
                m_tracked_q <= word.data[DATA_BITS-1:0];
              end
            end
          end
          default: begin
            m_open_q <= OPEN_NONE;
            m_table_q[TABLE_W'(m_open_seq_q)].ended <= 1'b1;
          end
        endcase
      end
    end
  end

  // CASES REACHED
  // A resend after the numbers have wrapped, and a second NACK while a resend is under way.
  // The simulation twin counts both. Number 0 taken again by a new frame marks the wrap.
  logic wrapped_q;
  logic reused_q;
  logic resending_q;
  logic second_nack_q;
  logic first_zero;

  assign first_zero = word_loaded && is_numbered && first_ok && checks_ok && word_seq == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= 1'b0;
      reused_q <= 1'b0;
      resending_q <= 1'b0;
      second_nack_q <= 1'b0;
    end else if (dll_reset) begin
      wrapped_q <= 1'b0;
      reused_q <= 1'b0;
      resending_q <= 1'b0;
      second_nack_q <= 1'b0;
    end else begin
      if (word_loaded && is_numbered && first_ok && word_seq == '1) begin
        wrapped_q <= 1'b1;
      end
      if (first_zero && wrapped_q) begin
        reused_q <= 1'b1;
      end
      if (m_nack_act) begin
        resending_q <= 1'b1;
        if (resending_q && resend_due) begin
          second_nack_q <= 1'b1;
        end
      end
    end
  end

  logic resent_start;
  logic resent_payload;
  logic resent_tracked;  // a resent word compared with the tracked word
  logic nack_in_resend;  // a NACK of the other polarity while frames are left to resend
  assign nack_in_resend = m_nack_act && resending_q && resend_due && wrapped_q;
  assign resent_start   = word_loaded && is_numbered && !first_ok && checks_ok;
  assign resent_payload = word_loaded && m_open_q == OPEN_RESEND && !word_cw;
  assign resent_tracked = resent_payload && tracked_here && checks_ok;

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
      p_framing : assert (check_framing);
      p_align : assert (check_align);
      p_number : assert (check_number);
      p_resend_header : assert (check_resend_header);
      p_resent_word : assert (check_resent_word);
      p_resent_length : assert (check_resent_length);
      p_end_crc : assert (check_end_crc);
      p_idle : assert (check_idle);
    end
  end

  if (DEEP_COVERS) begin : g_deep_covers
    always_ff @(posedge clk) begin
      c_second_word : cover (rst_n && resent_tracked && m_position_q == 2'd1);
    end
  end else if (WRAP_COVERS) begin : g_wrap_covers
    always_ff @(posedge clk) begin
      c_wrap : cover (rst_n && first_zero && wrapped_q);
    end
  end else begin : g_covers
    always_ff @(posedge clk) begin
      c_resent_word : cover (rst_n && resent_tracked);
      c_resend_after_ack : cover (rst_n && resent_start && expected_passed);
      c_second_nack : cover (rst_n && resent_start && second_nack_q);
    end
  end
`else
  // SIMULATION TWINS
  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_framing);

  a_align :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_align);

  a_number :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded && is_numbered |-> check_number);

  a_resend_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_loaded && is_numbered && !first_ok |-> check_resend_header);

  a_resent_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_resent_word);

  a_resent_length :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_resent_length);

  a_end_crc :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_end_crc);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> check_idle);
`endif

endmodule
