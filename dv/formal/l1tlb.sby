# L1 TLB shootdown apply, abort and answer. The entry array is proved at four
# entries with two lookup lanes. The answer timing is proved on the whole TLB
# with both entry arrays cut out, so their outputs are free.

[tasks]
cam
answer
cover

[options]
cam: mode prove
cam: depth 2
answer: mode prove
cover: mode cover
cover: depth 10

[engines]
cam: smtbmc yices
answer: abc pdr
cover: smtbmc yices

[script]
cam: read_slang -I include -G ENTRIES=4 -G LANES=2 skh_l1tlb_perm.v skh_l1tlb_cam.v l1tlb_cam_prop.sv --top skh_l1tlb_cam
cam: prep -top skh_l1tlb_cam
cover: read_slang -I include -G ENTRIES=4 -G LANES=2 skh_l1tlb_perm.v skh_l1tlb_cam.v l1tlb_cam_prop.sv --top skh_l1tlb_cam
cover: prep -top skh_l1tlb_cam
answer: read_slang -I include --blackboxed-module skh_l1tlb_tlb skh_rr_arb.v skh_l1tlb_cam.v skh_l1tlb_perm.v skh_l1tlb_miss.v skh_l1tlb_tlb.v skh_l1tlb.v l1tlb_prop.sv --top skh_l1tlb
answer: hierarchy -top skh_l1tlb
answer: cutpoint -blackbox
answer: prep -top skh_l1tlb
answer: setundef -anyseq

[files]
include ../../rtl/include
../../rtl/skh_rr_arb.v
../../rtl/skh_l1tlb_cam.v
../../rtl/skh_l1tlb_perm.v
../../rtl/skh_l1tlb_miss.v
../../rtl/skh_l1tlb_tlb.v
../../rtl/skh_l1tlb.v
l1tlb_cam_prop.sv
l1tlb_prop.sv
