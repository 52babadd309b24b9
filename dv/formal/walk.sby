# Walker: covered walks neither fill nor answer fillable before a re-read,
# one walker with the abort inputs of two cores. The listed task is bounded
# to 24 cycles, where p_no_fill fails at step 21 on the current walker.
# The prove task, k-induction of depth 1 with the invariants of
# walk_prop.sv, passes once a check's own stage-1 fill also drops a pending
# G-stage fill under any command that hits the walk.

[tasks]
prove
bounded
cover

[options]
prove: mode prove
prove: depth 1
bounded: mode bmc
bounded: depth 24
bounded: vcd_sim on
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I include -G CORES=2 skh_walk_ad.v skh_walk_engine.v walk_prop.sv --top skh_walk_engine
prep -top skh_walk_engine
memory_map
opt -fast

[files]
include ../../rtl/include
../../rtl/skh_walk_ad.v
../../rtl/skh_walk_engine.v
walk_prop.sv
