# M017: the reset value of s1_on_q in skh_walk_engine, against one walker. The
# register is loaded in ST_LOAD before any state that reads it, so the proof
# holds it equal in every state but ST_IDLE and ST_LOAD. The result entry and
# address are compared only under done_valid_o. The pool reads them only for
# the walker it presents in its done mux (rtl/skh_walk.v), which is one in
# ST_DONE, and forwards them under walk_done_valid_o. The L2 takes them only
# on an accepted result from its done queue (rtl/skh_l2tlb.v), into the
# refills with dn_answer and into the fill engine with fl_start. Every other
# output and register is compared unmasked.

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_verilog -formal equiv/equiv_assert.v
proc
design -stash equivmap

read_slang -I gold/include gold/skh_walk_ad.v gold/skh_walk_engine.v equiv/equiv_reset.sv equiv/M017.sv --top skh_walk_engine
hierarchy -top skh_walk_engine
proc
flatten
expose w:u_equiv.*_live
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename skh_walk_engine gold
design -stash gold

read_slang -I gate/include gate/skh_walk_ad.v gate/skh_walk_engine.v equiv/equiv_reset.sv equiv/M017.sv --top skh_walk_engine
hierarchy -top skh_walk_engine
proc
flatten
expose w:u_equiv.*_live
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename skh_walk_engine gate
design -stash gate

# Signals matched by name, identical logic shared
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist equiv/M017.names gold gate equiv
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
