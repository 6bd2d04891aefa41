// Types passed between the transmit data link layer submodules.
package sdl_rtx_pkg;

  import sdl_pkg::*;

  // NEW D FRAME
  typedef struct packed {
    logic valid;
    logic fct;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
    logic [SEQ_W-1:0] seq;
  } sdl_rtx_alloc_t;

  // PAYLOAD OF A FIRST TRANSMISSION
  typedef struct packed {
    logic [1:0] count;  // words taken from the VC buffer in the beat
    logic last;  // END loaded, write the last partial entry
    logic rollback;  // first transmission dropped, clear its gathered words
    logic [SEQ_W-1:0] seq;  // frame of the END
    logic [LEN_W-1:0] len;
  } sdl_rtx_write_t;

  // RESENT FRAME OFFERED
  typedef struct packed {
    logic valid;
    logic fct;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
    logic [LEN_W-1:0] len;
    logic [SEQ_W-1:0] seq;
  } sdl_rtx_resend_t;

endpackage
