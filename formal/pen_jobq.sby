# ============================================================================
# pen_jobq.sby : job order, completion once a job, contexts and ABORT
# ============================================================================

# ctx2 and ctx4 read the package with 2 or 4 contexts, 5-bit sequence
# numbers and 3-bit tags (formal.mk), ctx8 reads it unchanged.

[tasks]
c2 prove ctx2
c4 prove ctx4
c8 prove ctx8
c4_cover cover ctx4

[options]
timeout 480
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -f pen_jobq_fv.f --top pen_jobq_fv --blackboxed-module pen_jobq_fetch --blackboxed-module pen_jobq_cpl --blackboxed-module pen_jobq_exec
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
src/pen_jobq_exec.sv
src/pen_jobq.sv
src/pen_jobq_sva.sv
src/pen_jobq_bind.sv
src/pen_jobq_fv.sv
src/pen_jobq_fv.f
