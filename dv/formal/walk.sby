# Walker: covered walks neither fill nor answer fillable before a re-read,
# and A/D update faults sit only on kinds that left the walk. One walker with
# the abort inputs of two cores, by k-induction of depth 1 with the
# invariants of walk_prop.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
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
