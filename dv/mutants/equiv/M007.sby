# M007: the reset value of inv_app_tag_q in skh_l1tlb, against the L1 TLB with
# its CAMs, miss buffers and permission checks. No output is masked. The tag
# register is read only when inv_app_valid_q is set (rtl/skh_l1tlb.v:336),
# and that happens only in the cycle after inv_valid_i wrote it, so its reset
# value never reaches inv_done_tag_o.

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_verilog -formal equiv/equiv_assert.v
proc
design -stash equivmap

read_slang -I gold/include gold/skh_rr_arb.v gold/skh_l1tlb_cam.v gold/skh_l1tlb_perm.v gold/skh_l1tlb_miss.v gold/skh_l1tlb_tlb.v gold/skh_l1tlb.v equiv/equiv_reset.sv equiv/M007.sv --top skh_l1tlb
hierarchy -top skh_l1tlb
proc
flatten
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename skh_l1tlb gold
design -stash gold

read_slang -I gate/include gate/skh_rr_arb.v gate/skh_l1tlb_cam.v gate/skh_l1tlb_perm.v gate/skh_l1tlb_miss.v gate/skh_l1tlb_tlb.v gate/skh_l1tlb.v equiv/equiv_reset.sv equiv/M007.sv --top skh_l1tlb
hierarchy -top skh_l1tlb
proc
flatten
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename skh_l1tlb gate
design -stash gate

# Signals matched by name, identical logic shared
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist equiv/M007.names gold gate equiv
hierarchy -top equiv
opt -keepdc -nodffe -nosdff
equiv_simple -seq 1
design -save matched

# Induction step
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert

# Base case from reset, checked by the bounded run on the signals that need
# more than one cycle of history. The others hold from the first cycle after
# reset because their logic one register back is the same on both sides.
design -load matched
equiv_remove
techmap -map %equivmap t:$equiv
chformal -assert -skip 1

[files]
gold gold/rtl
gate gate/rtl
equiv gold/dv/mutants/equiv
