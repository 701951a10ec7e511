[tasks]
intake: bounded
groups: bounded
batch: bounded
cover: reach
batch_cover: reach
take: proof record_cut
take_cover: reach record_cut

[options]
bounded: mode bmc
intake: depth 12
groups: depth 16
batch: depth 26
cover: mode cover
cover: depth 16
batch_cover: mode cover
batch_cover: depth 32
take: mode prove
take: depth 2
take_cover: mode cover
take_cover: depth 14

[engines]
bounded: abc scleanup; scorr; dc2; bmc3
reach: smtbmc yices
proof: smtbmc bitwuzla

[script]
intake: read_slang -D FTH_SRCH_INTAKE -D FTH_SRCH_PROOF_SIZE -D FORMAL --top fth_srch_job_env -f files.f
groups: read_slang -D FTH_SRCH_RECORD -D FTH_SRCH_COMPLETE -D FTH_SRCH_ENGINE -D FTH_SRCH_PROOF_SIZE -D FORMAL --top fth_srch_job_env -f files.f
cover: read_slang -D FTH_SRCH_COVER -D FTH_SRCH_PROOF_SIZE -D FORMAL --top fth_srch_job_env -f files.f
batch: read_slang -D FTH_SRCH_DEEP -D FTH_SRCH_RECORD -D FTH_SRCH_COMPLETE -D FTH_SRCH_ENGINE -D FTH_SRCH_PROOF_BEAT -D FORMAL --top fth_srch_job_env -G NUM_ENGINES=1 -G TAG_W=1 -f files.f
batch_cover: read_slang -D FTH_SRCH_DEEP -D FTH_SRCH_STEER -D FTH_SRCH_COVER_BATCH -D FTH_SRCH_PROOF_BEAT -D FORMAL --top fth_srch_job_env -G NUM_ENGINES=1 -G TAG_W=1 -f files.f
take: read_slang -D FTH_SRCH_TAKE -D FORMAL --top fth_srch_job_env -G NUM_ENGINES=4 -G CMP_HOLDOFF=64 -f files.f
take_cover: read_slang -D FTH_SRCH_TAKE -D FTH_SRCH_TAKE_COVER -D FORMAL --top fth_srch_job_env -G NUM_ENGINES=4 -G CMP_HOLDOFF=64 -f files.f
prep -top fth_srch_job_env
cutpoint w:u_srch.u_rec.u_dil.o_* w:u_srch.g_slot*.u_rank.o_* w:u_srch.g_slot*.u_slot.u_prog.o_*
cutpoint w:u_srch.g_slot*.u_slot.cycles_r w:u_srch.u_accept.cycles_r
record_cut: cutpoint w:u_srch.u_rec.o_*
opt_clean

[files]
rtl/pkg/fth_pkg.sv
rtl/pkg/fth_tables_pkg.sv
rtl/pkg/fth_if_pkg.sv
rtl/llr/fth_llr_pkg.sv
rtl/srch/fth_srch_pkg.sv
rtl/top/fth_dma_fifo.sv
rtl/srch/fth_srch_accept.sv
rtl/srch/fth_srch_prog.sv
rtl/srch/fth_srch_slot.sv
rtl/srch/fth_srch_disp.sv
rtl/srch/fth_srch_dil.sv
rtl/srch/fth_srch_rank.sv
rtl/srch/fth_srch_rec.sv
rtl/srch/fth_srch_sum.sv
rtl/srch/fth_srch.sv
dv/formal/fth_srch_job_check.sv
dv/formal/fth_srch_take_check.sv
dv/formal/fth_srch_job_env.sv

[file files.f]
fth_pkg.sv
fth_tables_pkg.sv
fth_if_pkg.sv
fth_llr_pkg.sv
fth_srch_pkg.sv
fth_dma_fifo.sv
fth_srch_accept.sv
fth_srch_prog.sv
fth_srch_slot.sv
fth_srch_disp.sv
fth_srch_dil.sv
fth_srch_rank.sv
fth_srch_rec.sv
fth_srch_sum.sv
fth_srch.sv
fth_srch_job_check.sv
fth_srch_take_check.sv
fth_srch_job_env.sv
