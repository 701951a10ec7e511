[tasks]
owner
free
read
count
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
owner: read_slang -D FTH_PTR_OWNER -D FTH_PTR_COUNT -D FTH_PROOF_SIZE -D FORMAL --top fth_pe_frame_env -f files.f
free: read_slang -D FTH_PTR_FREE -D FTH_PTR_COUNT -D FTH_PROOF_SIZE -D FORMAL --top fth_pe_frame_env -f files.f
read: read_slang -D FTH_PTR_READ -D FTH_PTR_COUNT -D FTH_PROOF_SIZE -D FORMAL --top fth_pe_frame_env -f files.f
count: read_slang -D FTH_PTR_COUNT -D FTH_PROOF_SIZE -D FORMAL --top fth_pe_frame_env -f files.f
cover: read_slang -D FTH_PTR_COVER -D FTH_PROOF_SIZE -D FORMAL --top fth_pe_frame_env -f files.f
prep -top fth_pe_frame_env

[files]
rtl/pkg/fth_pkg.sv
rtl/engine/fth_pe_pkg.sv
rtl/engine/fth_pe_ptr.sv
rtl/engine/fth_pe_seq.sv
dv/formal/fth_pe_ptr_check.sv
dv/formal/fth_pe_ptr_bind.sv
dv/formal/fth_pe_beat_check.sv
dv/formal/fth_pe_frame_env.sv

[file files.f]
fth_pkg.sv
fth_pe_pkg.sv
fth_pe_ptr.sv
fth_pe_seq.sv
fth_pe_ptr_check.sv
fth_pe_ptr_bind.sv
fth_pe_beat_check.sv
fth_pe_frame_env.sv
