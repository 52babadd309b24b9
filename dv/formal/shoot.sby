# Shootdown acknowledge after every answer, at two cores

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I include skh_rr_arb.v skh_shoot.v shoot_prop.sv --top shoot_prop
prep -top shoot_prop

[files]
include ../../rtl/include
../../rtl/skh_rr_arb.v
../../rtl/skh_shoot.v
shoot_prop.sv
