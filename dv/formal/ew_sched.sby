[tasks]
resume
passes
resume_cover
passes_cover

[options]
resume: mode bmc
resume: depth 12
passes: mode bmc
passes: depth 12
resume_cover: mode cover
resume_cover: depth 18
passes_cover: mode cover
passes_cover: depth 18
timeout 900

[engines]
resume: abc bmc3
passes: abc bmc3
resume_cover: smtbmc boolector
passes_cover: smtbmc boolector

[script]
resume: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_sched.sv ew_sched_fv.sv --top ew_sched_fv -G LEN=17 -G GROUPS=1 -G TOKENS=8 -G PART=1
resume_cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_sched.sv ew_sched_fv.sv --top ew_sched_fv -G LEN=17 -G GROUPS=1 -G TOKENS=8 -G PART=1
passes: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_sched.sv ew_sched_fv.sv --top ew_sched_fv -G LEN=17 -G GROUPS=2 -G TOKENS=8 -G PART=0
passes_cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_sched.sv ew_sched_fv.sv --top ew_sched_fv -G LEN=17 -G GROUPS=2 -G TOKENS=8 -G PART=0
prep -top ew_sched_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_sched.sv
dv/formal/ew_sched_fv.sv
