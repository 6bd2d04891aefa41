// Proof harness for the lane elastic buffer across its two clocks.
module sdl_fv_eb
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
#(
    parameter int unsigned COUNT_W = 5,  // tracked words are among the first 31 data words
    parameter int unsigned WAIT_LIMIT = 24,  // read cycles a pending data word may wait
    parameter int unsigned DATA_BITS = 1  // free low bits of the word, the rest are zero
) (
    (* gclk *)
    input logic               gclk,          // proof step, unused in simulation
    input logic               wr_clk,
    input logic               rd_clk,
    input logic               rst_n,
    input logic               write_request,
    input logic [3:0]         wr_flags,      // cc, inv_init, disp_err, code_err
    input logic [DATA_BITS-1:0] wr_data,
    input logic               deliver,
    input logic               mark_first,
    input logic               mark_second
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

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

  // TRACKED WORDS, WRITE SIDE
  // Data words are numbered as they are written. Two of them are marked, and the read
  // side must deliver each under its own number. A mark moves on once its word has been
  // read. A CC word may be dropped, so it is not numbered.
  typedef struct packed {
    logic               armed;
    logic [COUNT_W-1:0] index;
    sdl_lane_rx_entry_t entry;
  } track_t;

  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] read_q;
  track_t             first_q;
  track_t             second_q;
  logic               data_write;

  assign data_write = wr_valid && !wr_entry.cc;

  always_ff @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      first_q   <= '0;
      second_q  <= '0;
    end else if (data_write && written_q != COUNT_MAX) begin
      written_q <= written_q + COUNT_W'(1);
      if (mark_first && (!first_q.armed || read_q > first_q.index)) begin
        first_q <= '{armed: 1'b1, index: written_q, entry: wr_entry};
      end
      if (mark_second && first_q.armed && (!second_q.armed || read_q > second_q.index)) begin
        second_q <= '{armed: 1'b1, index: written_q, entry: wr_entry};
      end
    end
  end

  // READ SIDE
  logic [COUNT_W-1:0] wait_q;
  logic               first_out;
  logic               second_out;
  logic               pending;

  assign first_out  = rd_valid && first_q.armed && read_q == first_q.index;
  assign second_out = rd_valid && second_q.armed && read_q == second_q.index;
  assign pending    = written_q != read_q && written_q != COUNT_MAX;

  always_ff @(posedge rd_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      wait_q <= '0;
    end else begin
      if (rd_valid && read_q != COUNT_MAX) begin
        read_q <= read_q + COUNT_W'(1);
      end
      if (pending && !rd_valid) begin
        wait_q <= (wait_q == COUNT_MAX) ? wait_q : wait_q + COUNT_W'(1);
      end else begin
        wait_q <= '0;
      end
    end
  end

`ifdef FORMAL
  // CLOCKS AND RESET
  // Both clocks have the same frequency and any phase: their rising edges alternate, and
  // two edges may fall on one step. Reset is asserted in the first step.
  logic started_q = 1'b0;
  logic wr_clk_q = 1'b0;
  logic rd_clk_q = 1'b0;
  logic wr_ahead_q = 1'b0;
  logic rd_ahead_q = 1'b0;
  logic wr_rise;
  logic rd_rise;

  assign wr_rise = wr_clk && !wr_clk_q;
  assign rd_rise = rd_clk && !rd_clk_q;

  always_ff @(posedge gclk) begin
    started_q <= 1'b1;
    wr_clk_q  <= wr_clk;
    rd_clk_q  <= rd_clk;
    if (wr_rise && rd_rise) begin
      wr_ahead_q <= 1'b0;
      rd_ahead_q <= 1'b0;
    end else if (wr_rise) begin
      wr_ahead_q <= 1'b1;
      rd_ahead_q <= 1'b0;
    end else if (rd_rise) begin
      wr_ahead_q <= 1'b0;
      rd_ahead_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!(wr_rise && !rd_rise && wr_ahead_q));
    assume (!(rd_rise && !wr_rise && rd_ahead_q));
  end

  // PROPERTIES FOR THE PROOF
  always_ff @(posedge rd_clk) begin
    if (rst_n) begin
      p_first_in_order : assert (!first_out || rd_entry == first_q.entry);
      p_second_in_order : assert (!second_out || rd_entry == second_q.entry);
      p_no_extra_word : assert (!rd_valid || read_q != written_q || written_q == COUNT_MAX);
      p_no_cc_out : assert (!rd_valid || !rd_entry.cc);
      p_read_wait : assert (wait_q <= COUNT_W'(WAIT_LIMIT));
    end
  end
`else
  // SIMULATION TWINS
  a_first_in_order :
  assert property (@(posedge rd_clk) disable iff (!rst_n) first_out |-> rd_entry == first_q.entry);

  a_second_in_order :
  assert property (@(posedge rd_clk) disable iff (!rst_n)
      second_out |-> rd_entry == second_q.entry);

  a_no_extra_word :
  assert property (@(posedge rd_clk) disable iff (!rst_n)
      rd_valid && written_q != COUNT_MAX |-> read_q != written_q);

  a_read_wait :
  assert property (@(posedge rd_clk) disable iff (!rst_n) wait_q <= COUNT_W'(WAIT_LIMIT));
`endif

endmodule
