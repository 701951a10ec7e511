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
