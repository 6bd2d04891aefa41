// Proof harness for the lane elastic buffer across its two clocks.
module sdl_fv_eb
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
#(
    parameter int unsigned WAIT_LIMIT = 24,  // read cycles without a read while entries are held
    parameter int unsigned DATA_BITS = 1,  // free low bits of the word, the rest are zero
    localparam int unsigned COUNT_W = EB_PTR_W + 1,
    localparam int unsigned WAIT_W = 5
) (
    input logic                 wr_clk,
    input logic                 rd_clk,
    input logic                 rst_n,
    input logic                 write_request,
    input logic [          3:0] wr_flags,       // cc, inv_init, disp_err, code_err
    input logic [DATA_BITS-1:0] wr_data,
    input logic                 deliver,
    input logic                 mark_first,
    input logic                 mark_second
);

  // WRITE SIDE STIMULUS
  // The lane receiver writes at most every other rx_clk cycle. The buffer never looks at the
  // word, so a single free bit is enough for the proof to tell the two tracked words apart.
  logic               wr_valid;
  logic               wr_last_q;
  sdl_lane_rx_entry_t wr_entry;

  assign wr_entry = {wr_flags, $bits(sdl_word_t)'(wr_data)};

  assign wr_valid = write_request && !wr_last_q;

  always_ff @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_last_q <= 1'b0;
    end else begin
      wr_last_q <= wr_valid;
    end
  end

  logic               rd_seen;
  logic               rd_valid;
  logic               rd_deliver;
  logic               rd_err;
  sdl_lane_rx_entry_t rd_entry;

  sdl_lane_eb u_eb (
      .wr_clk    (wr_clk),
      .wr_rst_n  (rst_n),
      .wr_valid  (wr_valid),
      .wr_entry  (wr_entry),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rst_n),
      .deliver   (deliver),
      .rd_seen   (rd_seen),
      .rd_valid  (rd_valid),
      .rd_deliver(rd_deliver),
      .rd_err    (rd_err),
      .rd_entry  (rd_entry)
  );

  // COMPARED BITS
  // Only the bits that the stimulus drives are compared. The rest are written as zero, and
  // leaving them out keeps the unused storage bits out of the proof.
  localparam int unsigned FLAG_W = $bits(sdl_lane_rx_entry_t) - $bits(sdl_word_t);

  function automatic logic [FLAG_W+DATA_BITS-1:0] driven(input sdl_lane_rx_entry_t entry);
    logic [$bits(sdl_word_t)-1:0] word;
    word = entry.word;
    return {entry[$bits(entry)-1-:FLAG_W], word[DATA_BITS-1:0]};
  endfunction

  // TRACKED WORDS, WRITE SIDE
  // Entries are numbered as the buffer accepts them, CC words included, and two of them
  // are marked. The read side must pass each on under its own number. The numbers wrap
  // with the buffer pointers, so a mark whose entry has been read is dropped at the next
  // write, before its number can come round again.
  typedef struct packed {
    logic                        armed;
    logic [COUNT_W-1:0]          index;
    logic [FLAG_W+DATA_BITS-1:0] entry;
  } track_t;

  logic   [COUNT_W-1:0] written_q;
  logic   [COUNT_W-1:0] read_q;
  logic   [COUNT_W-1:0] held;
  track_t               first_q;
  track_t               second_q;
  logic                 first_held;
  logic                 second_held;
  logic                 accepted;

  assign accepted    = u_eb.wr_fire;
  assign held        = written_q - read_q;
  assign first_held  = first_q.armed && first_q.index - read_q < held;
  assign second_held = second_q.armed && second_q.index - read_q < held;

  always_ff @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      first_q   <= '0;
      second_q  <= '0;
    end else if (accepted) begin
      written_q <= written_q + COUNT_W'(1);
      if (!first_held) begin
        first_q <= '{armed: mark_first, index: written_q, entry: driven(wr_entry)};
      end
      if (!second_held) begin
        second_q <= '{armed: mark_second, index: written_q, entry: driven(wr_entry)};
      end
    end
  end

  // READ SIDE
  logic [FLAG_W+DATA_BITS-1:0] rd_driven;
  logic [          WAIT_W-1:0] wait_q;
  logic                        first_out;
  logic                        second_out;

  assign rd_driven  = driven(rd_entry);
  assign first_out  = rd_seen && first_held && read_q == first_q.index;
  assign second_out = rd_seen && second_held && read_q == second_q.index;

  always_ff @(posedge rd_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      wait_q <= '0;
    end else begin
      if (rd_seen) begin
        read_q <= read_q + COUNT_W'(1);
      end
      if (held != '0 && !rd_seen) begin
        wait_q <= (wait_q == '1) ? wait_q : wait_q + WAIT_W'(1);
      end else begin
        wait_q <= '0;
      end
    end
  end

  // INVARIANTS
  // Each side sees a fill from a pointer copy that lags the other side, so the write side
  // sees at least the true fill and the read side at most.
  logic [EB_PTR_W-1:0] true_fill;
  logic                first_stored;
  logic                second_stored;

  assign true_fill = u_eb.wptr_q - u_eb.rptr_q;
  assign first_stored = !first_held || read_q == first_q.index || driven(
      u_eb.u_storage.mem[first_q.index[EB_PTR_W-2:0]]
  ) == first_q.entry;
  assign second_stored = !second_held || read_q == second_q.index || driven(
      u_eb.u_storage.mem[second_q.index[EB_PTR_W-2:0]]
  ) == second_q.entry;

`ifdef FORMAL
  // CLOCKS AND RESET
  // Both clocks have the same frequency and any phase. Each clock counts its own edges,
  // and the counts never drift more than one apart, so the rising edges alternate and two
  // may fall on one step. With two clocks every proof step outside reset has a rising
  // edge, because a step without one changes no state. Reset is held until both clocks
  // have had an edge.
  logic [1:0] wr_edges_q = '0;
  logic [1:0] rd_edges_q = '0;
  logic       wr_started_q = 1'b0;
  logic       rd_started_q = 1'b0;
  logic [1:0] edge_lead;

  assign edge_lead = wr_edges_q - rd_edges_q;

  always_ff @(posedge wr_clk) begin
    wr_edges_q   <= wr_edges_q + 2'd1;
    wr_started_q <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_edges_q   <= rd_edges_q + 2'd1;
    rd_started_q <= 1'b1;
  end

`ifdef SDL_FV_TWO_CLOCKS
  logic wr_rise;
  logic rd_rise;

  sdl_fv_edges u_edges (
      .wr_clk (wr_clk),
      .rd_clk (rd_clk),
      .wr_rise(wr_rise),
      .rd_rise(rd_rise)
  );

  always_comb begin
    assume (wr_rise || rd_rise || !rst_n);
  end
`endif

  always_comb begin
    assume (edge_lead != 2'd2);
    if (!wr_started_q || !rd_started_q) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES FOR THE PROOF
  always_ff @(posedge wr_clk) begin
    if (rst_n) begin
      p_data_accepted : assert (!(wr_valid && !wr_entry.cc) || accepted);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rst_n) begin
      p_first_in_order : assert (!first_out || rd_driven == first_q.entry);
      p_second_in_order : assert (!second_out || rd_driven == second_q.entry);
      p_no_extra_word : assert (!rd_seen || held != '0);
      p_no_cc_out : assert (!rd_valid || !rd_entry.cc);
      p_read_wait : assert (wait_q <= WAIT_W'(WAIT_LIMIT));
    end
  end

  // Invariants that tie the counts to the buffer pointers, for the induction.
  always_ff @(posedge wr_clk) begin
    if (rst_n) begin
      p_write_count : assert (written_q[EB_PTR_W-1:0] == u_eb.wptr_q);
      p_write_gray : assert (u_eb.wptr_gray_q == (u_eb.wptr_q ^ (u_eb.wptr_q >> 1)));
      p_write_fill : assert (u_eb.wr_fill <= EB_PTR_W'(EB_WORDS) && u_eb.wr_fill >= true_fill);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rst_n) begin
      p_read_count : assert (read_q[EB_PTR_W-1:0] == u_eb.rptr_q - EB_PTR_W'(rd_seen));
      p_read_gray : assert (u_eb.rptr_gray_q == (u_eb.rptr_q ^ (u_eb.rptr_q >> 1)));
      p_held : assert (held <= COUNT_W'(EB_WORDS + 1));
      p_read_fill : assert (u_eb.rd_fill <= true_fill);
      p_first_stored : assert (first_stored);
      p_second_stored : assert (second_stored);
    end
  end

  always_ff @(posedge rd_clk) begin
    c_second_after_wrap :
    cover (rst_n && second_out && second_q.index > COUNT_W'(EB_WORDS + 1)
        && first_q.index == second_q.index - COUNT_W'(1));
  end
`else
  // SIMULATION TWINS
  a_first_in_order :
  assert property (@(posedge rd_clk) disable iff (!rst_n) first_out |-> rd_driven == first_q.entry);

  a_second_in_order :
  assert property (@(posedge rd_clk) disable iff (!rst_n)
      second_out |-> rd_driven == second_q.entry);

  a_data_accepted :
  assert property (@(posedge wr_clk) disable iff (!rst_n) wr_valid && !wr_entry.cc |-> accepted);

  a_no_extra_word :
  assert property (@(posedge rd_clk) disable iff (!rst_n) rd_seen |-> held != '0);

  a_read_wait :
  assert property (@(posedge rd_clk) disable iff (!rst_n) wait_q <= WAIT_W'(WAIT_LIMIT));

  a_write_count :
  assert property (@(posedge wr_clk) disable iff (!rst_n) written_q[EB_PTR_W-1:0] == u_eb.wptr_q);

  a_write_gray :
  assert property (@(posedge wr_clk) disable iff (!rst_n)
      u_eb.wptr_gray_q == (u_eb.wptr_q ^ (u_eb.wptr_q >> 1)));

  a_write_fill :
  assert property (@(posedge wr_clk) disable iff (!rst_n)
      u_eb.wr_fill <= EB_PTR_W'(EB_WORDS) && u_eb.wr_fill >= true_fill);

  a_read_count :
  assert property (@(posedge rd_clk) disable iff (!rst_n)
      read_q[EB_PTR_W-1:0] == u_eb.rptr_q - EB_PTR_W'(rd_seen));

  a_read_gray :
  assert property (@(posedge rd_clk) disable iff (!rst_n)
      u_eb.rptr_gray_q == (u_eb.rptr_q ^ (u_eb.rptr_q >> 1)));

  a_held :
  assert property (@(posedge rd_clk) disable iff (!rst_n) held <= COUNT_W'(EB_WORDS + 1));

  a_read_fill :
  assert property (@(posedge rd_clk) disable iff (!rst_n) u_eb.rd_fill <= true_fill);

  a_tracked_stored :
  assert property (@(posedge rd_clk) disable iff (!rst_n) first_stored && second_stored);
`endif

endmodule
