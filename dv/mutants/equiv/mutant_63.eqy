# ============================================================================
# mutant_63.eqy : last flag of a bitmap token without a read
# ============================================================================

# Only the token FIFO array differs, in the last flag of entries whose kind
# is TOK_HEAD, and the generator reads that flag only on other kinds. The
# array is left unmatched, so that each partition holds both copies with
# their kinds. The relation between the copies is not k-inductive, because
# an entry can hold a differing flag for any number of cycles, so the
# partitions are proved by PDR, which finds it.

# The array has no reset, so an entry read before its first write holds an
# unknown value on the gold side, which constrains nothing.

[options]
splitnets off

[gold]
read_slang --ignore-assertions -F gold/pen_top.f -F gold/models.f --top pen_sched
prep -top pen_sched
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -F gate/pen_top.f -F gate/models.f --top pen_sched
prep -top pen_sched
flatten
memory_map
opt_clean

[match *]
nodefault
gold-nomatch u_tok_fifo.mem_r
gate-nomatch u_tok_fifo.mem_r
gold-match *_r
gold-match i_*
gold-match o_*

[strategy sby]
use sby
engine abc pdr
