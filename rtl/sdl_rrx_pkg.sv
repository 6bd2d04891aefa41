// Types and sizes shared by the receive data link layer submodules.
package sdl_rrx_pkg;

  import sdl_pkg::*;

  // SIZES
  localparam int unsigned BC_WORDS = BC_BYTES / 4;  // payload words of a broadcast frame
  localparam int unsigned HOLD_SLACK_ROWS = 8;  // rows beyond one maximum frame
  localparam int unsigned BC_HOLD_ENTRIES = 4;  // two broadcast frames plus slack

  // FIELD POSITIONS
  localparam int unsigned ABORT_BIT = MAX_LANES;  // abort_frame in the ALIGN parameter field

  // OUTER FRAME KINDS
  typedef enum logic [1:0] {
    FRAME_NONE = 2'd0,
    FRAME_DATA = 2'd1,
    FRAME_FCT  = 2'd2,
    FRAME_IDLE = 2'd3
  } sdl_rrx_frame_e;

  // SEQUENCE CHECK RESULT
  typedef enum logic [1:0] {
    SEQ_ACCEPT    = 2'd0,
    SEQ_DUPLICATE = 2'd1,
    SEQ_ERROR     = 2'd2
  } sdl_rrx_seq_e;

  // ACTIONS OF ONE IDENTIFIED WORD
  typedef struct packed {
    logic valid;
    sdl_word_t word;
    logic [15:0] crc_part;  // start word CRC, or the payload word's own CRC term
    logic err_code;  // code, disparity or stripe error
    logic err_frame;  // framing error
    logic err_crc8;  // ACK, NACK or FULL with a bad CRC-8
    logic out_open;  // SDF, SFCT or SIF
    sdl_rrx_frame_e out_kind;
    logic out_pay;
    logic out_end;
    logic out_orphan;  // END with no frame open
    logic out_bad;  // error inside the open outer frame
    logic bc_open;
    logic bc_pay;
    logic bc_index;  // payload word 0 or 1 of the broadcast
    logic bc_end;
    logic bc_bad;
  } sdl_rrx_act_t;

  // END CHECK RESULT
  typedef struct packed {
    logic valid;
    logic bad;  // frame held an error that was reported when it was seen
    logic crc_ok;
    sdl_rrx_frame_e kind;
    logic [15:0] param;  // start word parameter field
  } sdl_rrx_end_t;

endpackage
