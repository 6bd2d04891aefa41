// Transmit striping over the lane mask with CC and ALIGN column insertion.
module sdl_mlane_tx
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  sdl_word_t [        DP-1:0] tx_words,
    input  logic      [        DP-1:0] tx_valid,
    input  logic      [        DP-1:0] tx_frame_end,
    output logic                       tx_ready,
    input  logic      [        NL-1:0] lane_active,
    input  logic      [        NL-1:0] tx_mask,
    input  logic      [        NL-1:0] tx_mask_next,
    input  logic                       mask_update,
    output logic                       tx_strobe,
    output sdl_word_t [        NL-1:0] lane_tx_word,
    output logic      [EV_COUNT_W-1:0] frame_end_sent
);

  // PARAMETERS
  localparam int unsigned QUEUE_WORDS = NL + 2 * DP;
  localparam int unsigned COUNT_W = $clog2(QUEUE_WORDS + 1);
  localparam int unsigned CC_COUNT_W = $clog2(CC_INTERVAL);
  localparam int unsigned ALIGN_COUNT_W = $clog2(ALIGN_INTERVAL);
  localparam logic [CC_COUNT_W-1:0] CC_DUE = CC_COUNT_W'(CC_INTERVAL - 1);
  localparam logic [ALIGN_COUNT_W-1:0] ALIGN_DUE = ALIGN_COUNT_W'(ALIGN_INTERVAL - 1);
  localparam sdl_word_t IDLE_WORD = cw_word(CW_IDLE, 16'h0000);
  localparam sdl_word_t CC_WORD = cw_word(CW_CC, 16'h0000);

  typedef enum logic [2:0] {
    COL_DATA,
    COL_IDLE,
    COL_CC,
    COL_ALIGN_ABORT,
    COL_ALIGN_PERIODIC,
    COL_ALIGN_STREAM
  } column_e;

  // GEARBOX QUEUE
  sdl_word_t [QUEUE_WORDS-1:0] queue;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] in_count;
  logic [COUNT_W-1:0] take;
  logic [COUNT_W-1:0] count_next;
  sdl_word_t [QUEUE_WORDS-1:0] queue_next;

  always_comb begin
    in_count = '0;
    if (tx_ready) begin
      for (int j = 0; j < DP; j++) begin
        in_count = in_count + COUNT_W'(tx_valid[j]);
      end
    end
  end

  // CANDIDATE WORDS
  // The next column is drawn from the queue and, behind it, the beat offered in this cycle.
  // Both are seen as one merged sequence, built and later consumed by barrel shifts.
  localparam int unsigned MERGED_WORDS = QUEUE_WORDS + DP;
  localparam int unsigned MERGED_W = MERGED_WORDS * WORD_W;
  sdl_word_t [MERGED_WORDS-1:0] merged;
  logic [MERGED_WORDS-1:0] merged_valid;
  logic [MERGED_W-1:0] beat_placed;
  sdl_word_t [NL-1:0] cand_word;
  logic [NL-1:0] cand_valid;
  logic [NL-1:0] cand_align;

  always_comb begin
    beat_placed = MERGED_W'(tx_words) << (int'(count) * WORD_W);
    for (int j = 0; j < MERGED_WORDS; j++) begin
      merged[j] = beat_placed[j*WORD_W+:WORD_W];
      if (j < QUEUE_WORDS && j < int'(count)) begin
        merged[j] = queue[j];
      end
      merged_valid[j] = j < int'(count) + int'(in_count);
    end
    for (int i = 0; i < NL; i++) begin
      cand_word[i]  = merged[i];
      cand_valid[i] = merged_valid[i];
      cand_align[i] = cand_valid[i] && is_cw(cand_word[i]) && cw_of(cand_word[i].data) == CW_ALIGN;
    end
  end

  // LANE SLOTS
  logic [NL-1:0][COUNT_W-1:0] slot;
  logic [COUNT_W-1:0] lanes_used;
  logic [COUNT_W-1:0] data_take;

  always_comb begin
    lanes_used = '0;
    for (int l = 0; l < NL; l++) begin
      slot[l] = lanes_used;
      lanes_used = lanes_used + COUNT_W'(tx_mask[l]);
    end
  end

  // A data column stops in front of a CW_ALIGN word, so the ALIGN column follows in order.
  always_comb begin
    logic stop;
    stop = 1'b0;
    data_take = '0;
    for (int i = 0; i < NL; i++) begin
      if (!stop && i < int'(lanes_used) && cand_valid[i] && !cand_align[i]) begin
        data_take = data_take + 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  // COLUMN CHOICE
  logic build;
  logic abort_pending;
  logic [CC_COUNT_W-1:0] cc_count;
  logic [ALIGN_COUNT_W-1:0] align_count;
  logic cc_due;
  logic align_due;
  logic [NL-1:0] column_mask;
  logic mask_empty;
  column_e column;
  // Only some parameter fields are read; cw_word_crc8 fills in the CRC.
  /* verilator lint_off UNUSEDSIGNAL */
  sdl_align_param_t align_param;
  sdl_align_param_t stream_param;
  /* verilator lint_on UNUSEDSIGNAL */
  sdl_word_t align_word;
  sdl_word_t [NL-1:0] column_word;

  assign build        = !tx_strobe;
  assign cc_due       = cc_count >= CC_DUE;
  assign align_due    = align_count >= ALIGN_DUE;
  assign stream_param = sdl_align_param_t'(cw_param(cand_word[0].data));
  assign column_mask  = mask_update ? tx_mask_next : tx_mask;
  assign mask_empty   = column_mask == '0;

  // The CC column goes ahead of a pending abort ALIGN, so CC spacing stays under the 512
  // columns the far elastic buffer allows. The far end rejects an ALIGN with an empty
  // mask, so an empty mask sends IDLE columns and the next link-up sends the abort ALIGN.
  always_comb begin
    if (mask_update) begin
      column = mask_empty ? COL_IDLE : COL_ALIGN_ABORT;
    end else if (cc_due) begin
      column = COL_CC;
    end else if (mask_empty) begin
      column = COL_IDLE;
    end else if (abort_pending) begin
      column = COL_ALIGN_ABORT;
    end else if (align_due) begin
      column = COL_ALIGN_PERIODIC;
    end else if (cand_align[0]) begin
      column = COL_ALIGN_STREAM;
    end else begin
      column = COL_DATA;
    end
  end

  always_comb begin
    align_param      = '0;
    align_param.mask = MAX_LANES'(column_mask);
    case (column)
      COL_ALIGN_ABORT:  align_param.abort_frame = 1'b1;
      COL_ALIGN_STREAM: align_param.abort_frame = stream_param.abort_frame;
      default:          align_param.abort_frame = 1'b0;
    endcase
    align_word = cw_word_crc8(CW_ALIGN, align_param[7:0]);
  end

  always_comb begin
    take = '0;
    if (build && !mask_update) begin
      if (column == COL_ALIGN_STREAM) begin
        take = COUNT_W'(1);
      end else if (column == COL_DATA) begin
        take = data_take;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      case (column)
        COL_IDLE: column_word[l] = IDLE_WORD;
        COL_CC:   column_word[l] = CC_WORD;
        COL_DATA: begin
          column_word[l] = IDLE_WORD;
          if (tx_mask[l] && slot[l] < data_take) begin
            column_word[l] = cand_word[slot[l]];
          end
        end
        default:  column_word[l] = align_word;
      endcase
    end
  end

  // RECALL
  // A lane that leaves Active sends its own words from the next strobe, so a column chosen
  // before it left would reach the far end without that lane's word. The column still
  // waiting for its strobe is replaced by the abort ALIGN of the new mask instead (IDLE if
  // the mask is now empty). Its words are dropped with the queue. A CC column is kept,
  // because it is no part of the stripe.
  logic [NL-1:0] leaving;
  logic flight_cc;
  logic recall;
  sdl_word_t recall_word;
  sdl_word_t [NL-1:0] column_q;

  assign leaving     = tx_mask & ~lane_active;
  assign recall      = tx_strobe && mask_update && leaving != '0 && !flight_cc;
  assign recall_word = mask_empty ? IDLE_WORD : align_word;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      lane_tx_word[l] = recall ? recall_word : column_q[l];
    end
  end

  // QUEUE UPDATE
  // Words taken into the column leave from the front; unused words of the beat follow.
  always_comb begin
    queue_next = (QUEUE_WORDS * WORD_W)'(merged >> (int'(take) * WORD_W));
    count_next = count + in_count - take;
    if (mask_update) begin
      count_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue    <= '0;
      count    <= '0;
      tx_ready <= 1'b0;
    end else begin
      queue    <= queue_next;
      count    <= count_next;
      tx_ready <= !mask_update && (QUEUE_WORDS - int'(count_next) >= DP);
    end
  end

  // FRAME END MARKS
  // Marks travel with their words through the queue and the column, so an END dropped at a
  // mask change or by a recall is not counted as sent.
  logic [ QUEUE_WORDS-1:0] queue_mark;
  logic [MERGED_WORDS-1:0] merged_mark;
  logic [MERGED_WORDS-1:0] beat_mark_placed;
  logic [  EV_COUNT_W-1:0] column_marks;
  logic [  EV_COUNT_W-1:0] column_marks_q;
  logic [          DP-1:0] beat_mark;

  always_comb begin
    beat_mark = tx_ready ? tx_frame_end & tx_valid : '0;
    beat_mark_placed = MERGED_WORDS'(beat_mark) << count;
    for (int j = 0; j < MERGED_WORDS; j++) begin
      merged_mark[j] = beat_mark_placed[j];
      if (j < QUEUE_WORDS && j < int'(count)) begin
        merged_mark[j] = queue_mark[j];
      end
    end
    column_marks = '0;
    for (int i = 0; i < NL; i++) begin
      if (column == COL_DATA && i < int'(take)) begin
        column_marks = column_marks + EV_COUNT_W'(merged_mark[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_mark     <= '0;
      column_marks_q <= '0;
    end else begin
      queue_mark <= QUEUE_WORDS'(merged_mark >> take);
      if (build) begin
        column_marks_q <= column_marks;
      end
    end
  end

  assign frame_end_sent = tx_strobe && !recall ? column_marks_q : '0;

  // COLUMN OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_strobe     <= 1'b0;
      column_q      <= {NL{IDLE_WORD}};
      flight_cc     <= 1'b0;
      abort_pending <= 1'b0;
      cc_count      <= '0;
      align_count   <= '0;
    end else begin
      tx_strobe <= !tx_strobe;
      if (build) begin
        column_q  <= column_word;
        flight_cc <= column == COL_CC;
        // Both counters stop at their due value, because a column that is due can be
        // held back one column by a higher priority one.
        if (column == COL_CC) begin
          cc_count <= '0;
        end else if (!cc_due) begin
          cc_count <= cc_count + 1'b1;
        end
        if (column inside {COL_CC, COL_DATA, COL_IDLE}) begin
          if (!align_due) begin
            align_count <= align_count + 1'b1;
          end
        end else begin
          align_count <= '0;
        end
      end else if (recall && !mask_empty) begin
        align_count <= '0;
      end

      if (mask_update && !build) begin
        abort_pending <= !mask_empty && !recall;
      end else if (build && (mask_update || column == COL_ALIGN_ABORT)) begin
        abort_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= QUEUE_WORDS)
  else $error("sdl_mlane_tx: gearbox queue overflow");

  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(take) <= int'(count) + int'(in_count))
  else $error("sdl_mlane_tx: column takes words that are not there");

  a_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ((tx_valid + 1'b1) & tx_valid) == '0)
  else $error("sdl_mlane_tx: tx_valid not contiguous from word 0");

  a_strobe_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> tx_strobe != $past(
      tx_strobe
  ))
  else $error("sdl_mlane_tx: tx_strobe must alternate");

  a_no_ready_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) mask_update |=> !tx_ready)
  else $error("sdl_mlane_tx: tx_ready high in the mask change cycle");

  a_no_empty_align :
  assert property (@(posedge clk) disable iff (!rst_n) tx_strobe && is_cw(
      lane_tx_word[0]
  ) && cw_of(
      lane_tx_word[0].data
  ) == CW_ALIGN |-> lane_tx_word[0].data[16+:NL] != '0)
  else $error("sdl_mlane_tx: ALIGN column with an empty mask");

  // Every lane of the mask a data column was built for takes its word at the strobe.
  logic [NL-1:0] flight_mask;
  logic flight_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_mask <= '0;
      flight_data <= 1'b0;
    end else if (build) begin
      flight_mask <= tx_mask;
      flight_data <= column == COL_DATA && data_take != '0;
    end
  end

  a_stripe_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_strobe && flight_data && !recall |-> (flight_mask & ~lane_active) == '0)
  else $error("sdl_mlane_tx: data column sent while a lane of its mask left Active");

  a_end_mark_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_frame_end & ~tx_valid) == '0)
  else $error("sdl_mlane_tx: END mark on an empty word slot");

  // Every END of a D or FCT frame follows its own start word, so a column holds at most one
  // in two.
  a_end_marks_per_column :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(column_marks) <= (NL + 1) / 2)
  else $error("sdl_mlane_tx: more marked ENDs than a column can hold");

  a_end_sent_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_end_sent != '0 |-> tx_strobe && flight_data && !recall)
  else $error("sdl_mlane_tx: marked END counted outside a data column");

  a_cc_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    build && cc_due && !mask_update |-> column == COL_CC)
  else $error("sdl_mlane_tx: CC column held back");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
