+incdir+.
sdl_pkg.sv
sdl_sync.sv
sdl_reset_sync.sv
sdl_ram_1rw.sv
sdl_ram_1r1w.sv
sdl_ram_2clk.sv
sdl_lane_pkg.sv
sdl_enc8b10b.sv
sdl_dec8b10b.sv
sdl_lane_rx.sv
sdl_lane_eb.sv
sdl_lane_bucket.sv
sdl_lane_fsm.sv
sdl_lane_tx.sv
sdl_lane.sv
sdl_mlane_deskew.sv
sdl_mlane_link.sv
sdl_mlane_tx.sv
sdl_mlane_rx.sv
sdl_mlane.sv
sdl_rtx_pkg.sv
sdl_rtx_bcast.sv
sdl_rtx_retry.sv
sdl_rtx_out.sv
sdl_rtx_beat.sv
sdl_rtx_resent.sv
sdl_rtx_frame.sv
sdl_rtx.sv
sdl_rrx_pkg.sv
sdl_rrx_ident.sv
sdl_rrx_frame.sv
sdl_rrx_seq.sv
sdl_rrx_hold.sv
sdl_rrx_bc_hold.sv
sdl_rrx.sv
sdl_vcb_store.sv
sdl_vcb_tx.sv
sdl_vcb_rx.sv
sdl_vcb_fct.sv
sdl_vcb_bc.sv
sdl_vcb.sv
sdl_mac_slot.sv
sdl_mac_bw.sv
sdl_mac.sv
sdl_mgmt_pkg.sv
sdl_mgmt_counter.sv
sdl_mgmt_events.sv
sdl_mgmt.sv
sdl_codec.sv
sdl_codec_large.sv
sdl_codec_small.sv
