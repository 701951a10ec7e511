rtl/pkg/fth_pkg.sv
rtl/pkg/fth_tables_pkg.sv
rtl/pkg/fth_if_pkg.sv
rtl/mem/fth_mem_pkg.sv
rtl/mem/fth_secded_enc.sv
rtl/mem/fth_secded_dec.sv
rtl/mem/fth_ram_sp_cell.sv
rtl/mem/fth_ram_1r1w_cell.sv
rtl/mem/fth_ram_secded.sv
rtl/mem/fth_ram_grid.sv
rtl/mem/fth_ram_sp.sv
rtl/mem/fth_ram_1r1w.sv
rtl/mem/fth_flop_par.sv
rtl/top/fth_csr_log.sv
rtl/top/fth_csr.sv
rtl/top/fth_dma_fifo.sv
rtl/top/fth_dma_rd.sv
rtl/top/fth_dma_wr.sv
rtl/top/fth_dma_fetch.sv
rtl/top/fth_dma_stat.sv
rtl/top/fth_dma.sv
rtl/llr/fth_llr_pkg.sv
rtl/llr/fth_llr_skid.sv
rtl/llr/fth_llr_ingest.sv
rtl/llr/fth_llr_stage.sv
rtl/llr/fth_llr_load.sv
rtl/llr/fth_llr.sv
rtl/frz/fth_frz_mask.sv
rtl/frz/fth_frz_crc.sv
rtl/frz/fth_frz_walk.sv
rtl/frz/fth_frz_store.sv
rtl/frz/fth_frz.sv
rtl/engine/fth_path.sv
rtl/engine/fth_crc_buf.sv
rtl/engine/fth_crc.sv
rtl/engine/fth_pe_pkg.sv
rtl/engine/fth_pe_fifo.sv
rtl/engine/fth_pe_array.sv
rtl/engine/fth_pe_llr_mem.sv
rtl/engine/fth_pe_wide_mem.sv
rtl/engine/fth_pe_ptr.sv
rtl/engine/fth_pe_psum_stage.sv
rtl/engine/fth_pe_psum.sv
rtl/engine/fth_pe_leaf_path.sv
rtl/engine/fth_pe_leaf_frame.sv
rtl/engine/fth_pe_leaf.sv
rtl/engine/fth_pe_decide.sv
rtl/engine/fth_pe_bits.sv
rtl/engine/fth_pe_prog.sv
rtl/engine/fth_pe_seq.sv
rtl/engine/fth_pe_frame.sv
rtl/engine/fth_pe_core.sv
rtl/engine/fth_pe_ports.sv
rtl/engine/fth_pe_restart.sv
rtl/engine/fth_pe.sv
rtl/srch/fth_srch_pkg.sv
rtl/srch/fth_srch_accept.sv
rtl/srch/fth_srch_prog.sv
rtl/srch/fth_srch_slot.sv
rtl/srch/fth_srch_disp.sv
rtl/srch/fth_srch_dil.sv
rtl/srch/fth_srch_rank.sv
rtl/srch/fth_srch_rec.sv
rtl/srch/fth_srch_sum.sv
rtl/srch/fth_srch.sv
rtl/enc/fth_enc_pkg.sv
rtl/enc/fth_enc_crc.sv
rtl/enc/fth_enc_ins.sv
rtl/enc/fth_enc_xform.sv
rtl/enc/fth_enc.sv
rtl/enc/fth_rm_pkg.sv
rtl/enc/fth_rm_fifo.sv
rtl/enc/fth_rm_prep.sv
rtl/enc/fth_rm_cw_store.sv
rtl/enc/fth_rm_walk.sv
rtl/enc/fth_rm_select.sv
rtl/enc/fth_rm_pack.sv
rtl/enc/fth_rm_fbuf.sv
rtl/enc/fth_rm_drain.sv
rtl/enc/fth_rm.sv
rtl/ras/fth_ras.sv
rtl/top/fth_top_cnt.sv
rtl/top/fth_top.sv
