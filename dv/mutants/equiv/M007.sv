// Reset in the first cycle for the L1 TLB proof
bind skh_l1tlb equiv_reset u_reset (.*);
