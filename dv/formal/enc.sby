[tasks]
header
offer
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
header: read_slang -D FTH_ENC_HEADER -D FORMAL --top fth_enc_job_env -f files.f
offer: read_slang -D FTH_ENC_OFFER -D FTH_ENC_RM_SIDE -D FORMAL --top fth_enc_job_env -f files.f
cover: read_slang -D FTH_ENC_COVER -D FTH_ENC_RM_SIDE -D FORMAL --top fth_enc_job_env -f files.f
header: cutpoint w:u_rm.o_*
offer: cutpoint w:u_enc.o_*
cover: cutpoint w:u_enc.o_*
cutpoint w:u_enc.u_pay_even.o_* w:u_enc.u_pay_odd.o_*
cutpoint w:u_enc.u_ins.o_* w:u_enc.u_xform.o_*
cutpoint w:u_rm.u_cw_store.o_* w:u_rm.u_walk.o_* w:u_rm.u_select.o_*
cutpoint w:u_rm.u_pack.o_* w:u_rm.u_fbuf.o_*
prep -top fth_enc_job_env

[files]
rtl/pkg/fth_pkg.sv
rtl/pkg/fth_if_pkg.sv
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
dv/formal/fth_enc_macro_stub.sv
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
dv/formal/fth_enc_job_check.sv
dv/formal/fth_enc_rm_check.sv
dv/formal/fth_enc_job_env.sv

[file files.f]
fth_pkg.sv
fth_if_pkg.sv
fth_tables_pkg.sv
fth_mem_pkg.sv
fth_secded_enc.sv
fth_secded_dec.sv
fth_ram_sp_cell.sv
fth_ram_1r1w_cell.sv
fth_ram_secded.sv
fth_ram_grid.sv
fth_ram_sp.sv
fth_ram_1r1w.sv
fth_flop_par.sv
fth_enc_macro_stub.sv
fth_enc_pkg.sv
fth_enc_crc.sv
fth_enc_ins.sv
fth_enc_xform.sv
fth_enc.sv
fth_rm_pkg.sv
fth_rm_fifo.sv
fth_rm_prep.sv
fth_rm_cw_store.sv
fth_rm_walk.sv
fth_rm_select.sv
fth_rm_pack.sv
fth_rm_fbuf.sv
fth_rm_drain.sv
fth_rm.sv
fth_enc_job_check.sv
fth_enc_rm_check.sv
fth_enc_job_env.sv
