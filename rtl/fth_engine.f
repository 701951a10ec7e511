rtl/pkg/fth_pkg.sv
rtl/pkg/fth_tables_pkg.sv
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
