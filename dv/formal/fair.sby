# Token exclusivity, the token unit and two controllers

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I include skh_rr_arb.v skh_fair.v skh_txctl.v fair_prop.sv --top fair_prop
prep -top fair_prop

[files]
include ../../rtl/include
../../rtl/skh_rr_arb.v
../../rtl/skh_fair.v
../../rtl/skh_txctl.v
fair_prop.sv
