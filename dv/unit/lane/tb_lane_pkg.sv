// Reference code, far-end models and bucket model of the lane testbench.
package tb_lane_pkg;

  `include "tb_lane_code.svh"
  `include "tb_lane_far_tx.svh"
  `include "tb_lane_far_rx.svh"
  `include "tb_lane_bucket.svh"

endpackage
