# L2 superpage array clears

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I include skh_l2tlb_sparray.v sparray_prop.sv --top skh_l2tlb_sparray
prep -top skh_l2tlb_sparray

[files]
include ../../rtl/include
../../rtl/skh_l2tlb_sparray.v
sparray_prop.sv
