// Gossan-SGM sources, one a line, paths from this folder
+incdir+.
gsn_ram_sp.v
gsn_ram_1r1w.v
gsn_ram_rowpick.v
gsn_regs.v
gsn_dma.v
gsn_dma_read.v
gsn_rect.v
gsn_rect_coord.v
gsn_rect_sampler.v
gsn_rect_writer.v
gsn_rect_grid.v
gsn_rect_reach.v
gsn_rect_bound.v
gsn_rect_span.v
gsn_census.v
gsn_census_ring.v
gsn_census_window.v
gsn_cost.v
gsn_cost_prefetch.v
gsn_agg.v
gsn_agg_path.v
gsn_agg_sum.v
gsn_select.v
gsn_select_merge.v
gsn_lrc.v
gsn_refine.v
gsn_refine_hvote.v
gsn_refine_mode.v
gsn_refine_rlc.v
gsn_refine_ring.v
gsn_refine_vote.v
gsn_top.v
gsn_top_accept.v
gsn_top_events.v
gsn_top_framer.v
gsn_top_glue.v
gsn_top_pacer.v
gsn_top_pairs.v
gsn_top_queue.v
gsn_top_seq.v
gsn_top_target.v
