// Word store of one VC buffer: staging ring, RAM and prefetch ring.
module sdl_vcb_store
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter int unsigned DEPTH_WORDS = 256,
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned STAGE_WORDS = 4 * CFG.dp_words,
    parameter int unsigned PREFETCH_WORDS = 4 * CFG.dp_words,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned PTR_W = $clog2(DEPTH_WORDS) + 1,
    localparam int unsigned STAGE_CNT_W = $clog2(STAGE_WORDS + 1),
    localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_WORDS + 1),
    localparam int unsigned APPEND_W = $clog2(DP + 2),
    localparam int unsigned POP_W = $clog2(DP + 1)
) (
    input logic clk,
    input logic rst_n,

    // append side
    input  sdl_word_t [           DP:0] append_words,
    input  logic      [   APPEND_W-1:0] append_count,
    output logic      [      PTR_W-1:0] write_ptr,
    output logic      [STAGE_CNT_W-1:0] stage_count_next,

    // fetch control
    input  logic             restart,
    input  logic [PTR_W-1:0] restart_ptr,
    output logic [PTR_W-1:0] fetch_ptr,

    // prefetch head
    output sdl_word_t [            DP-1:0] head_words,
    output logic      [PREFETCH_CNT_W-1:0] head_count,
    input  logic      [         POP_W-1:0] pop
);

  localparam int unsigned ENTRY_WORDS = TWO_PORT ? DP : 2 * DP;
  localparam int unsigned ENTRY_LG = $clog2(ENTRY_WORDS);
  localparam int unsigned ENTRIES = DEPTH_WORDS / ENTRY_WORDS;
  localparam int unsigned ENTRY_ADDR_W = PTR_W - 1 - ENTRY_LG;
  localparam int unsigned FETCH_W = $clog2(ENTRY_WORDS + 1);
  localparam int unsigned FETCH_ROOM = PREFETCH_WORDS - ENTRY_WORDS;
  localparam int unsigned STAGE_LG = $clog2(STAGE_WORDS);
  localparam int unsigned STAGE_ENTRIES = STAGE_WORDS / ENTRY_WORDS;
  localparam int unsigned RING_W = $clog2(PREFETCH_WORDS);

  if (DEPTH_WORDS != 2 ** (PTR_W - 1) || ENTRIES < 2) begin : g_depth_check
    $error("sdl_vcb_store: DEPTH_WORDS must be a power of two of at least two entries");
  end

  // Both rings are indexed by the low bits of the word pointers, and a word keeps its slot
  // number from the staging ring to the prefetch ring.
  if (STAGE_WORDS != 2 ** STAGE_LG || STAGE_ENTRIES < 2 || STAGE_WORDS > DEPTH_WORDS)
  begin : g_stage_check
    $error("sdl_vcb_store: STAGE_WORDS must be a power of two of at least two entries");
  end

  if (PREFETCH_WORDS != 2 ** RING_W || PREFETCH_WORDS < STAGE_WORDS) begin : g_prefetch_check
    $error("sdl_vcb_store: PREFETCH_WORDS must be a power of two of at least STAGE_WORDS");
  end

  // STATE
  sdl_word_t [STAGE_WORDS-1:0] stage_q;
  sdl_word_t [PREFETCH_WORDS-1:0] prefetch_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] ram_ptr_q;  // words written to the RAM, entry aligned
  logic [PTR_W-1:0] fetch_ptr_q;
  logic [PREFETCH_CNT_W-1:0] prefetch_count_q;
  logic [RING_W-1:0] prefetch_head_q;  // slot of the head word
  logic flight_valid_q;  // RAM read of the previous cycle
  logic [RING_W-1:0] flight_slot_q;
  logic [FETCH_W-1:0] flight_count_q;

  // FETCH DECISION
  logic [PTR_W-1:0] stage_fill;
  logic [PTR_W-1:0] unread;
  logic [ENTRY_LG-1:0] offset;
  logic [FETCH_W-1:0] entry_room;
  logic [FETCH_W-1:0] fetch_count;
  logic [PREFETCH_CNT_W:0] pending;
  logic from_stage;
  logic fetch_want;
  logic read_req;
  logic write_req;
  logic write_urgent;
  logic grant_write;
  logic grant_read;
  logic fetch_go;
  logic stage_go;

  assign stage_fill = write_ptr_q - ram_ptr_q;
  assign unread = write_ptr_q - fetch_ptr_q;
  assign offset = fetch_ptr_q[ENTRY_LG-1:0];
  assign entry_room = FETCH_W'(ENTRY_WORDS) - FETCH_W'(offset);
  assign fetch_count = (unread < PTR_W'(entry_room)) ? FETCH_W'(unread) : entry_room;
  assign from_stage = unread <= stage_fill;
  assign pending = (PREFETCH_CNT_W + 1)'(prefetch_count_q)
                 + (flight_valid_q ? (PREFETCH_CNT_W + 1)'(flight_count_q) : '0);
  assign fetch_want = !restart && unread != '0 && pending <= (PREFETCH_CNT_W + 1)'(FETCH_ROOM);
  assign read_req = fetch_want && !from_stage;
  assign write_req = stage_fill >= PTR_W'(ENTRY_WORDS);

  // On a single port the prefetch reads first, because it asks only when it has room for a
  // whole entry. A write goes first once the staging could not take another cycle of input.
  assign write_urgent = stage_fill > PTR_W'(STAGE_WORDS - DP - 1);
  assign grant_write = write_req && (TWO_PORT || write_urgent || !read_req);
  assign grant_read = read_req && (TWO_PORT || !grant_write);
  assign fetch_go = fetch_want && (from_stage || grant_read);
  assign stage_go = fetch_want && from_stage;

  // RAM
  sdl_word_t [STAGE_ENTRIES-1:0][ENTRY_WORDS-1:0] stage_entries;
  logic [ENTRY_ADDR_W-1:0] write_addr;
  logic [ENTRY_ADDR_W-1:0] read_addr;
  logic [ENTRY_WORDS*WORD_W-1:0] ram_wdata;
  logic [ENTRY_WORDS*WORD_W-1:0] ram_rdata;
  sdl_word_t [ENTRY_WORDS-1:0] ram_words;

  assign stage_entries = stage_q;
  assign write_addr = ram_ptr_q[PTR_W-2:ENTRY_LG];
  assign read_addr = fetch_ptr_q[PTR_W-2:ENTRY_LG];
  always_comb begin
    ram_wdata = '0;
    for (int e = 0; e < STAGE_ENTRIES; e++) begin
      if (ram_ptr_q[STAGE_LG-1:ENTRY_LG] == (STAGE_LG - ENTRY_LG)'(e)) begin
        ram_wdata = stage_entries[e];
      end
    end
  end

  assign ram_words = ram_rdata;

  if (TWO_PORT) begin : g_two_port
    sdl_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(ENTRY_WORDS * WORD_W)
    ) u_ram (
        .clk  (clk),
        .we   (grant_write),
        .waddr(write_addr),
        .wdata(ram_wdata),
        .re   (grant_read),
        .raddr(read_addr),
        .rdata(ram_rdata)
    );
  end else begin : g_one_port
    sdl_ram_1rw #(
        .DEPTH(ENTRIES),
        .WIDTH(ENTRY_WORDS * WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (grant_write || grant_read),
        .we   (grant_write),
        .addr (grant_write ? write_addr : read_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );
  end

  // PREFETCH RING
  // A word fetched from the staging ring is copied slot for slot at the end of the cycle of
  // the fetch. A RAM read lands one cycle later, and the pending count keeps the two apart.
  logic [PREFETCH_CNT_W-1:0] keep_count;
  logic [PREFETCH_CNT_W-1:0] arrive_count;
  logic [RING_W-1:0] fetch_slot;
  logic [PREFETCH_WORDS-1:0] from_ram;
  logic [PREFETCH_WORDS-1:0] from_staging;
  sdl_word_t [PREFETCH_WORDS-1:0] prefetch_d;

  assign keep_count = prefetch_count_q - PREFETCH_CNT_W'(pop);
  assign fetch_slot = fetch_ptr_q[RING_W-1:0];
  assign arrive_count = (flight_valid_q ? PREFETCH_CNT_W'(flight_count_q) : '0)
                      + (stage_go ? PREFETCH_CNT_W'(fetch_count) : '0);

  always_comb begin
    for (int i = 0; i < PREFETCH_WORDS; i++) begin
      logic [RING_W-1:0] flight_distance;
      logic [RING_W-1:0] fetch_distance;
      flight_distance = RING_W'(i) - flight_slot_q;
      fetch_distance = RING_W'(i) - fetch_slot;
      from_ram[i] = flight_valid_q && 32'(flight_distance) < 32'(flight_count_q);
      from_staging[i] = stage_go && 32'(fetch_distance) < 32'(fetch_count);
    end
  end

  always_comb begin
    for (int i = 0; i < PREFETCH_WORDS; i++) begin
      prefetch_d[i] = prefetch_q[i];
      if (from_ram[i]) begin
        prefetch_d[i] = ram_words[i%ENTRY_WORDS];
      end else if (from_staging[i]) begin
        prefetch_d[i] = stage_q[i%STAGE_WORDS];
      end
    end
  end

  // STAGING RING
  logic [STAGE_CNT_W-1:0] stage_count;
  logic [STAGE_CNT_W-1:0] stage_keep;
  sdl_word_t [STAGE_WORDS-1:0] stage_d;

  assign stage_count = STAGE_CNT_W'(stage_fill);
  assign stage_keep = grant_write ? stage_count - STAGE_CNT_W'(ENTRY_WORDS) : stage_count;
  assign stage_count_next = stage_keep + STAGE_CNT_W'(append_count);

  always_comb begin
    logic [STAGE_LG-1:0] append_offset;
    for (int i = 0; i < STAGE_WORDS; i++) begin
      stage_d[i] = stage_q[i];
      append_offset = STAGE_LG'(i) - write_ptr_q[STAGE_LG-1:0];
      for (int k = 0; k <= DP; k++) begin
        if (append_offset == STAGE_LG'(k) && APPEND_W'(k) < append_count) begin
          stage_d[i] = append_words[k];
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      ram_ptr_q <= '0;
      fetch_ptr_q <= '0;
      prefetch_count_q <= '0;
      prefetch_head_q <= '0;
      flight_valid_q <= 1'b0;
      flight_slot_q <= '0;
      flight_count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(append_count);
      if (grant_write) begin
        ram_ptr_q <= ram_ptr_q + PTR_W'(ENTRY_WORDS);
      end
      if (restart) begin
        fetch_ptr_q <= restart_ptr;
        prefetch_count_q <= '0;
        prefetch_head_q <= restart_ptr[RING_W-1:0];
      end else begin
        if (fetch_go) begin
          fetch_ptr_q <= fetch_ptr_q + PTR_W'(fetch_count);
        end
        prefetch_count_q <= keep_count + arrive_count;
        prefetch_head_q  <= prefetch_head_q + RING_W'(pop);
      end
      flight_valid_q <= grant_read;
      flight_slot_q  <= fetch_slot;
      flight_count_q <= fetch_count;
    end
  end

  // Data registers carry no reset: the counts above say which words are valid.
  always_ff @(posedge clk) begin
    stage_q <= stage_d;
    prefetch_q <= prefetch_d;
  end

  // OUTPUTS
  always_comb begin
    for (int j = 0; j < DP; j++) begin
      head_words[j] = prefetch_q[prefetch_head_q+RING_W'(j)];
    end
  end

  assign write_ptr  = write_ptr_q;
  assign fetch_ptr  = fetch_ptr_q;
  assign head_count = prefetch_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  logic [RING_W-1:0] head_expected;

  assign head_expected = RING_W'(fetch_ptr_q) - RING_W'(pending);

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stage_fill <= PTR_W'(STAGE_WORDS))
  else $error("sdl_vcb_store: staging overrun");

  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stage_keep) + 32'(append_count) <= STAGE_WORDS)
  else $error("sdl_vcb_store: append beyond staging");

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(keep_count) + 32'(arrive_count) <= PREFETCH_WORDS)
  else $error("sdl_vcb_store: prefetch overrun");

  a_pop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) PREFETCH_CNT_W'(pop) <= prefetch_count_q)
  else $error("sdl_vcb_store: pop beyond prefetch");

  a_prefetch_slots :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_head_q == head_expected)
  else $error("sdl_vcb_store: prefetch head slot disagrees with the fetch pointer");

  a_fetch_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) unread <= PTR_W'(DEPTH_WORDS))
  else $error("sdl_vcb_store: fetch pointer outside the buffer");

  a_restart_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |-> write_ptr_q - restart_ptr <= PTR_W'(DEPTH_WORDS))
  else $error("sdl_vcb_store: restart outside the buffer");

  a_ram_fetch_written :
  assert property (@(posedge clk) disable iff (!rst_n) grant_read |-> stage_fill < unread)
  else $error("sdl_vcb_store: RAM read of an unwritten entry");
`endif
`endif

endmodule
