-f rtl/fth_mem.f
rtl/pkg/fth_pkg.sv
rtl/pkg/fth_if_pkg.sv
rtl/pkg/fth_pbch_tables_pkg.sv
rtl/pbch/fth_pbch_pkg.sv
rtl/pbch/fth_pbch_scramble.sv
rtl/pbch/fth_pbch_store.sv
rtl/pbch/fth_pbch_combine.sv
rtl/pbch/fth_pbch.sv
