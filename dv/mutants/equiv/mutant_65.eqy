# ============================================================================
# mutant_65.eqy : slot busy from every earlier job but a load
# ============================================================================

# Both sides wrap pen_jobq in pen_jobq_load_env, which passes o_slot_busy
# only while a load runs and every earlier queued or running job is a DECODE,
# ENCODE or RESUME. That job condition holds whenever a load runs, by
# p_load_earlier_coding of the job queue checker, which the formal target
# proves by induction. Every other port of the unit is compared as it is.
# The unit's own vector differs between the sides outside those cycles, so
# it is left unmatched and only the masked vector is compared. The mask and
# the loop offsets are left unmatched too, so that the partition of the
# masked vector computes them from the context registers instead of taking
# them as free inputs. As controls, the partition of the masked vector fails
# when the job condition is left out of the mask, and when the gate drops
# DECODE from the expression instead of LOAD.

[options]
splitnets off

[gold]
read_slang --ignore-assertions gold/pen_pkg.sv gold/pen_jobq_pkg.sv gold/pen_jobq_fetch.sv gold/pen_jobq_cpl.sv gold/pen_jobq_exec.sv gold/pen_jobq_keep.sv gold/pen_jobq_overlap.sv gold/pen_jobq.sv gold/pen_jobq_load_env.sv --top pen_jobq_load_env
prep -top pen_jobq_load_env
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions gate/pen_pkg.sv gate/pen_jobq_pkg.sv gate/pen_jobq_fetch.sv gate/pen_jobq_cpl.sv gate/pen_jobq_exec.sv gate/pen_jobq_keep.sv gate/pen_jobq_overlap.sv gate/pen_jobq.sv gate/pen_jobq_load_env.sv --top pen_jobq_load_env
prep -top pen_jobq_load_env
flatten
memory_map
opt_clean

[match *]
gold-nomatch *.o_slot_busy
gate-nomatch *.o_slot_busy
gold-nomatch slot_busy
gate-nomatch slot_busy
gold-nomatch earlier_coding
gate-nomatch earlier_coding
gold-nomatch load_pos
gate-nomatch load_pos
gold-nomatch *.pos
gate-nomatch *.pos
gold-nomatch *.offset
gate-nomatch *.offset

[strategy sat]
use sat
depth 5
