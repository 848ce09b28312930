+incdir+rtl
rtl/dl_defs.vh
rtl/ram/dl_ram_1r1w.v
rtl/ram/dl_ram_sp.v
rtl/dl_chan.v
rtl/dl_chan_ainv.v
rtl/dl_chan_anorm.v
rtl/dl_chan_array.v
rtl/dl_chan_cmac.v
rtl/dl_chan_coef.v
rtl/dl_chan_dotsum.v
rtl/dl_chan_factor.v
rtl/dl_chan_front.v
rtl/dl_chan_gentry.v
rtl/dl_chan_gram.v
rtl/dl_chan_hscale.v
rtl/dl_chan_lambda.v
rtl/dl_chan_layer.v
rtl/dl_chan_ldl.v
rtl/dl_chan_log2.v
rtl/dl_chan_lscale.v
rtl/dl_chan_post.v
rtl/dl_chan_result.v
rtl/dl_chan_scaler.v
rtl/dl_chan_slots.v
rtl/dl_chan_wstore.v
rtl/dl_cmpl.v
rtl/dl_dma.v
rtl/dl_dma_cut.v
rtl/dl_dma_pick.v
rtl/dl_dma_rd.v
rtl/dl_dma_wr.v
rtl/dl_jobq.v
rtl/dl_jobq_admit.v
rtl/dl_jobq_arb.v
rtl/dl_jobq_cell.v
rtl/dl_jobq_check.v
rtl/dl_jobq_ring.v
rtl/dl_jobq_sched.v
rtl/dl_jobq_slot.v
rtl/dl_jobq_seq.v
rtl/dl_las.v
rtl/dl_las_engine.v
rtl/dl_las_lane.v
rtl/dl_las_pool.v
rtl/dl_las_queue.v
rtl/dl_las_tree.v
rtl/dl_mf.v
rtl/dl_mf_array.v
rtl/dl_mf_coef.v
rtl/dl_mf_gd.v
rtl/dl_mf_gd_row.v
rtl/dl_mf_mac.v
rtl/dl_mf_result_layer.v
rtl/dl_mf_row.v
rtl/dl_mf_z0.v
rtl/dl_sum_tree.v
rtl/dl_recip.v
rtl/dl_regs.v
rtl/dl_soft.v
rtl/dl_soft_coord.v
rtl/dl_soft_fifo.v
rtl/dl_tile.v
rtl/dl_tile_drain.v
rtl/dl_tile_iq.v
rtl/dl_tile_pack.v
rtl/dl_tile_turns.v
rtl/dl_top.v
rtl/dl_top_reduced.v
