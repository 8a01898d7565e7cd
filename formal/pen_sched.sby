# ============================================================================
# pen_sched.sby : block slots of a CHECK job written only by the commit
# ============================================================================

# gen proves the rule on the generator of binary operations, bmc checks it
# on the whole unit for a bounded number of cycles.

[tasks]
gen prove gen_top
gen_cover cover gen_top
bmc sched_top
cover sched_top

[options]
timeout 1800
prove: mode prove
prove: depth 2
gen: depth 9
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 16
gen_cover: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
gen_top: read_slang -f pen_sched_gen_fv.f --top pen_sched_gen_fv
gen_top: prep -top pen_sched_gen_fv
sched_top: read_slang -f pen_sched_fv.f --top pen_sched_fv
sched_top: prep -top pen_sched_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove

[files]
src/pen_pkg.sv
src/pen_sched_pkg.sv
src/pen_fifo.sv
src/pen_sched_walk.sv
src/pen_sched_gen.sv
src/pen_sched_rs.sv
src/pen_sched_resume_fetch.sv
src/pen_sched_resume.sv
src/pen_sched.sv
src/pen_sched_sva.sv
src/pen_sched_bind.sv
src/pen_sched_fv.sv
src/pen_sched_fv.f
src/pen_sched_gen_fv.sv
src/pen_sched_gen_fv.f
