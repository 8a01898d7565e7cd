# ============================================================================
# pen_jobq.sby : job order, completion once a job, contexts and ABORT
# ============================================================================

# ctx2 and ctx4 read the package with 2 or 4 contexts, 5-bit sequence
# numbers and 3-bit tags (formal.mk), ctx8 reads it unchanged. The exec
# tasks keep the coding job unit and prove its rules, c2_exec and its cover
# without record write errors, c2_exec_halt with them. The overlap checks
# are always cut free, so a checked job may pass or fail at any time.

[tasks]
c2 prove smt ctx2 bbox
c4 prove smt ctx4 bbox
c8 prove smt ctx8 bbox
c4_cover cover ctx4 bbox
c2_exec prove smt ctx2 exec nohalt
c2_exec_halt prove smt ctx2 exec
c2_exec_cover cover ctx2 exec nohalt

[options]
timeout 1800
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smt: smtbmc bitwuzla
cover: smtbmc yices

[script]
bbox: read_slang -f pen_jobq_fv.f --top pen_jobq_fv --blackboxed-module pen_jobq_fetch --blackboxed-module pen_jobq_cpl --blackboxed-module pen_jobq_exec --blackboxed-module pen_jobq_overlap
nohalt: read_slang -G EXEC_KEPT=1 -G NO_HALT=1 -f pen_jobq_fv.f --top pen_jobq_fv --blackboxed-module pen_jobq_fetch --blackboxed-module pen_jobq_cpl --blackboxed-module pen_jobq_overlap
c2_exec_halt: read_slang -G EXEC_KEPT=1 -f pen_jobq_fv.f --top pen_jobq_fv --blackboxed-module pen_jobq_fetch --blackboxed-module pen_jobq_cpl --blackboxed-module pen_jobq_overlap
cutpoint -blackbox
prep -top pen_jobq_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove

[files]
ctx2: pen_pkg.sv src/pen_pkg_ctx2.sv
ctx4: pen_pkg.sv src/pen_pkg_ctx4.sv
ctx8: src/pen_pkg.sv
src/pen_jobq_pkg.sv
src/pen_jobq_fetch.sv
src/pen_jobq_cpl.sv
src/pen_jobq_keep.sv
src/pen_jobq_exec.sv
src/pen_jobq_overlap.sv
src/pen_jobq.sv
src/pen_jobq_sva.sv
src/pen_jobq_bind.sv
src/pen_jobq_load_sva.sv
src/pen_jobq_fv.sv
src/pen_jobq_fv.f
