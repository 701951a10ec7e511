[tasks]
once
slot
log
progress
cover

[options]
~cover: mode prove
~cover: depth 4
progress: depth 24
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
once: read_slang -D FTH_JOB_ONCE -D FORMAL --top fth_job_stat_env -f files.f
slot: read_slang -D FTH_JOB_SLOT -D FORMAL --top fth_job_stat_env -f files.f
log: read_slang -D FTH_JOB_LOG -D FORMAL --top fth_job_stat_env -f files.f
progress: read_slang -D FTH_JOB_PROGRESS -D FORMAL --top fth_job_stat_env -f files.f
cover: read_slang -D FTH_JOB_COVER -D FORMAL --top fth_job_stat_env -f files.f
prep -top fth_job_stat_env

[files]
rtl/pkg/fth_pkg.sv
rtl/pkg/fth_if_pkg.sv
rtl/mem/fth_mem_pkg.sv
rtl/mem/fth_secded_enc.sv
rtl/mem/fth_secded_dec.sv
rtl/mem/fth_ram_1r1w_cell.sv
rtl/mem/fth_ram_secded.sv
rtl/mem/fth_ram_grid.sv
rtl/mem/fth_ram_1r1w.sv
rtl/top/fth_csr_log.sv
rtl/top/fth_csr.sv
rtl/top/fth_dma_stat.sv
dv/formal/fth_job_stat_check.sv
dv/formal/fth_job_log_check.sv
dv/formal/fth_job_bind.sv
dv/formal/fth_job_stat_env.sv

[file files.f]
fth_pkg.sv
fth_if_pkg.sv
fth_mem_pkg.sv
fth_secded_enc.sv
fth_secded_dec.sv
fth_ram_1r1w_cell.sv
fth_ram_secded.sv
fth_ram_grid.sv
fth_ram_1r1w.sv
fth_csr_log.sv
fth_csr.sv
fth_dma_stat.sv
fth_job_stat_check.sv
fth_job_log_check.sv
fth_job_bind.sv
fth_job_stat_env.sv
