# Skomer-HTM

Skomer-HTM is the address translation and best-effort hardware transactional
memory subsystem of an eight-core RV64 cluster, written in Verilog-2005. Each
core gets an L1 data TLB and instruction TLB, the cores share a four-bank L2 TLB,
a pool of page walkers with walk caches and a shootdown unit, and the block
reaches the cluster's coherent home through one credited memory port. The ports
and registers are specified in [doc/interface.rst](doc/interface.rst), and
software uses the register header [include/skh_regs.h](include/skh_regs.h).

```
  core c lookups (ITLB, DTLB x2)        core c BEGIN/END/ABORT/TEST, tx loads and stores
        |                                       |
  +-----v------+   marks, aborts    +-----------v----+   +------------------+
  | skh_l1tlb  |<------------------>|   skh_txctl    |-->|    skh_txset     |
  | DTLB 48    |                    | nesting, abort,|   | read set 16x8,   |
  | ITLB 32    |                    | commit         |   | write set 32     |
  +-----+------+  x CORES           +-------+--------+   +---+----------+---+
        | miss / refill      ^              | token          |          ^
  +-----v--------------------+------+  +----v-----+          |          |
  | skh_l2tlb  4 banks x 8 ways,    |  | skh_fair |   ReadUnique,       | snoop fan-out,
  | superpage array, context table, |  +----------+   WriteBack         | verdict merge
  | 16-entry miss queue, replay     |                      |            |
  +-----+---------------------------+<--+                  |            |
        | walk start / done             | invalidation     |            |
  +-----v-----------------+   +---------+-+  shootdown     |            |
  | skh_walk  + skh_wcache|<--| skh_shoot |<-- commands    |            |
  | WALKERS walkers       |   +-----------+  from cores    |            |
  +-----+-----------------+                                |            |
        | PTE reads (ReadOnce)                             v            |
  +-----v-----------------------------------------------------------+--+---+
  | skh_mport  REQ and WDAT credits, weighted arbitration, RSP routing    |
  +-----+------------------------------------------------------------------+
        | REQ WDAT RSP SNP SRSP, link_active         APB --> skh_csr --> configuration, irq
     cluster home (coherent L2 and memory)
```

## Features in this build

These parts are built and run at the top level for every core, with
``CORES`` from 2 to 8, ``L2TLB_ENTRIES`` from 512 to 2,048 and ``WALKERS`` from
2 to 8:

* Per-core L1 TLBs: a 48-entry DTLB with two lookups a cycle and a 32-entry
  ITLB, hits in two cycles, permission and fault checks of the privileged
  architecture, Bare and M-mode bypass, four and two miss buffers,
  transactional-use marks, the TLB-capacity abort and the invalidation port.
* The shared L2 TLB: four banks of 8-way RAM with read-modify-write fills, a
  32-entry superpage array, the 64-entry context table with one-cycle
  retirement and a background scrubber, the 16-entry miss queue with merging,
  per-core caps that bound only misses needing an entry, a replay queue for
  misses that find no room, and partition way and group masks.
* A/D updating as in Svadu, with Svade behaviour while the relevant ADUE bit
  is clear. Plain walks set A and D by a compare-and-set of the PTE through
  the memory port and walk again when it lost. A VS-stage update first sets
  D in the G-stage PTE of the page that holds the PTE. Transactional walks
  never write: skh_adupd logs up to eight updates a core, the translation is
  filled only into that core's L1 as deferred, and at END every update is
  applied through the write set before the commit point, so an aborted
  transaction leaves no A or D bit in memory.
* The walker pool: round-robin allocation over partitions and cores, core and
  partition quotas with cancellation, single-stage Sv39 and Sv48 walks and
  nested walks over Sv39x4 and Sv48x4, every fault in the privileged
  architecture's order, every PTE read a coherent ReadOnce, and stale walks
  that re-read their PTEs instead of restarting. A stale walk's miss is
  answered within the specified 2,000 cycles with four misses of one region
  in flight under commands into it every 100 cycles.
* The walk caches: a 64-entry stage-1 non-leaf cache and a 64-entry G-stage
  cache shared by the walkers, tagged by V, VMID and ASID, with partition
  group masks and clears in the apply cycle of every shootdown.
* Shootdowns: ADDR_ASID, ADDR, ASID, VMID, GPA and GLOBAL commands, host or
  guest, one outstanding a core, round-robin service of one new command a
  cycle onto the invalidation broadcast, aborts of exactly the transactions
  with a matching marked entry taken before the ack, and error acks for
  reserved types.
* Transactions: BEGIN, END, ABORT and TEST with nesting to depth seven, abort
  reasons, codes and retry hints, the commit sequence with its registered
  decision, the 128-line read set, the 32-line write set in two RAMs per core,
  ReadUnique at store time, forwarding, orphaned entries after an abort, snoop
  checks with the merged verdict, and drains by WriteBack.
* The serialization token: requests after consecutive conflict aborts,
  round-robin grants, the grant timeout, and the holder's RETRY answers
  bounded by the snoop-delay limit and a retry table.
* The memory port: credited REQ and WDAT, SNP credits returned by the block,
  the link-active output and the link reset rule, weighted round-robin over
  cores, response routing, the snoop fan-out with the verdict merge, and
  error reports with the address of the failed request.
* The register block: APB4 with one wait state, byte strobes and PSLVERR,
  the token, partition, quota and weight registers that drive the
  configuration, sixteen saturating counters a core, and the error log with
  its interrupt.

## Building and testing

`make ci` is the test command. It runs `lint` (Verilator and slang on the
default build and the parameter corners), `test` (the self-checking unit and
top-level tests listed in `dv/tests/cases/regress.list`, then `make isa`),
`elab` (the synthesis tool's structural checks), `mutants` and `coverage`.
The test runner builds each testbench configuration (file list, top and
defines of a list line) once and runs all of its tests from that build, so
the tests of one configuration start the design from the same random state.
`make isa`
checks the translation reference model against Spike on the cases of
`elab` (the synthesis tool's structural checks), `formal` and `mutants`.
`make formal` runs the unit proofs of `dv/formal/proofs.list` with
SymbiYosys, two at a time, and fails on any proof that fails, is undecided or
times out, unless `dv/formal/known_open.list` gives its reason. The interface
specification (Shootdowns, How the acknowledge is proved) says how the unit
properties give the shootdown invariant. `make isa` checks the translation
reference model against Spike on the cases of
`dv/tests/cases/isa` (see [doc/isa_crosscheck.rst](doc/isa_crosscheck.rst)).
`make coverage` builds each configuration once in Verilator with line, branch
and user coverage, runs every listed test from it and reports the RTL's line
and branch coverage by unit and in total from the passing runs. It fails
below 90% of lines or branches, on a user cover point never hit, and on a
test that fails under Verilator and is not a known failure. The checkers and
every other exclusion are listed with their reasons in
`dv/coverage/exclusions.tsv`, and `build/coverage/missed.txt` lists the missed
lines and branches by unit.
`make mutants` applies the one-line faults of `dv/mutants/mutants.tsv` to
copies of the RTL and runs the test named for each. A survivor counts as
equivalent only when its proof in `dv/mutants/equiv` passes on the same
mutated copy, and `dv/mutants/waivers.tsv` gives the reason for each waived
row. `make model` runs the protocol models of `dv/protocol/`, and `make synth`
synthesizes the full-size default build and times it before placement, both
outside CI. Tests listed in `dv/tests/cases/known_fail.list` are reported as
known failures and do not fail `make test`. `make ci` on a clone took 23
minutes on an eight-core machine before coverage joined it. That is past the
aim of ten minutes for lint, test and elab, and within the half hour aimed at
once mutants join. With coverage it must stay within 30 minutes on eight cores
and 100 minutes on two, which has not been measured yet.

The simulator and synthesis tool are named only in `tools/`, whose README gives
their versions and which tool runs each step. The other steps use Verilator
5.052 and slang 11.0 for lint, rumur with the system C compiler for the
protocol models, GNU coreutils `shuf` for drawing mutants, Yosys with its
slang front end, SymbiYosys, Yices and ABC's PDR for the mutant proofs and
`make formal`, and Spike 0.0.5.dev20 from PyPI with GCC for riscv64-unknown-elf
from Debian for the cross-check. `.ci/run` installs the
Debian and PyPI packages it needs and checks that the machine's tools are on
`PATH`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| L1 TLB hit | 2 cycles | 2 cycles (DTLB and ITLB) | `make test T=top_latency` |
| L2 TLB hit after an L1 miss | 6 cycles (8 from the lookup) | 8 cycles from the lookup, 4 KiB and superpage | `make test T=top_latency` |
| L2 hits from all six miss buffers of one core, eight cores | 8 cycles from the lookup | 24 of 24 at 8 cycles | `make test T=top_l2_hit_burst` |
| ADDR_ASID and ADDR shootdown, all cores translating, 60-cycle memory | 48 cycles | 7 and 8 cycles at most | `make test T=top_sd_latency` |
| ASID and VMID shootdown, same load | 120 cycles | 7 and 6 cycles at most | `make test T=top_sd_latency` |
| Reads per repeated walk in one address space, walk caches on | (none) | Sv39 1 (3 uncached), Sv48 1 (4), Sv48 over Sv48x4 2 (24) | `make test T=top_sd_wcache_reads` |
| Stale-walk progress, four misses of one 1 GiB region, ADDR_ASID into it every 100 cycles | every miss within 2,000 cycles | 300 misses, slowest 445 cycles | `make test T=top_sd_stale_walk_progress_4` |
| Fairness, 8 cores on 16 lines, 200,000 cycles, token on | every core at least 60% of its equal share | lowest core at 77.8% | `make test T=top_fair_target` |
| Same workload with the token off (threshold 0) | reported only | 6 sections in all, lowest core at 0% | `make test T=top_fair_token_off` |
| Isolation, VM B's p99 translation latency with VM A flooding | rise of at most 25%, no VM B abort from VM A | rise of 42.5% (810 to 1,155 cycles), no VM B abort | `make test T=top_iso_target` |
| Cross-check with Spike | every access agrees | 96 of 96 accesses in 3 cases, 3 of 3 planted disagreements caught | `make isa` |
| Lint, default build and six corners | clean | clean, Verilator and slang | `make lint` |
| Latches, loops, drivers | none | none | `make elab` |
| Regression | every test passes | 201 passed, 0 failed, 1 known failure (listed below) | `make test` |
| Line and branch coverage of the RTL, every unit | 90% of lines and of branches, every cover point hit | not measured: the full run has not been made (see known issues) | `make coverage` |
| Mutants | every one killed, proved equivalent or waived (two at most) | 50 rows: 45 killed, 3 proved equivalent (M007, M011, M017), 2 waived (M012, M038), none survive | `make mutants` |
| Setup slack, full size, 533 MHz at the slow corner, before placement | no negative slack | worst -459.5 ps, 99,305 failing endpoints; 1,777,781 cells, 323,016 registers, 300,121 um2 | `make synth` |
| Protocol models | no error, under 5 minutes each | message model 23.4 M states in 149 s, walker run 2.8 M states in 241 s, pipeline model 0.7 M states in 10 s, no error (not rerun with the token unit's retry table) | `make model` |
| Token exclusivity and the holder keeping it until its release, token unit with two transaction controllers | proved | proved, unbounded (PDR) | `make formal` |
| Shootdown ack only after every target's answer, two cores | proved | proved, unbounded (PDR) | `make formal` |
| L1 entry array cleared in the apply cycle, marked entries reported, at 4 entries and 2 lanes | proved | proved, unbounded (k-induction, depth 2) | `make formal` |
| L1 answer 3 cycles after the broadcast, shootdown abort the cycle before | proved | proved, unbounded (PDR) | `make formal` |
| Context table retirement, lookups and fills to live numbers only, at 8 entries, 16 numbers and 2 ports | proved | proved once, unbounded (k-induction, depth 1), in 422 s wall and 251 s of processor time, so left out of the list | `sby -f ctxtab.sby prove` in `dv/formal` |
| Walk-cache clears, superpage array clears, stale walks | proved | not proved (see Known issues) | `make formal` |
| make formal, every listed proof | about 5 minutes on two cores | 7 passed, 2 open (superpage array); 49 s wall and 34 s of processor time, and 5 min 3 s wall while the machine was loaded about 14 times over | `make formal` |
| Protocol models, with the token unit's retry table and the A/D step at END | no error, under 5 minutes each | walker run 6.0 M states in 401 s and pipeline model 1.05 M states in 104 s, no error; three-core message model stopped unfinished after 40 minutes at 24.0 M states, no error in those; all on a machine loaded about 14 times over, where `make model` stopped the pipeline model at its 300 s limit | the checkers of `make model`, run by hand without its limit |

The synthesis figure was measured before the last two fixes, the A/D unit's
handling of requests that wait across an abort and the miss queue's dead flag
to the walker pool, which add a few flops and gates.

## Known issues

Features not built yet:

* The formal and layout targets (`make formal`, `make pnr`). The token's
  exclusivity is written as a clocked assertion for a proof at two cores but
  has not been proved.
* The coverage figures. `make coverage` has run end to end only on the leaf
  tests of the FIFO and arbiter. Its first full run, and the time that it adds
  to `make ci`, are still to be measured, and the figures may fall short of
  the 90% target. The top-level testbench passes Verilator's lint but has not
  yet been built and run in Verilator. The test plan names no cover points,
  and the testbench has no covergroups, so the user coverage check has
  nothing to check yet.
* The coverage and layout targets (`make coverage`, `make pnr`).
* Proofs of the shootdown invariant for the context table, the walk caches,
  the superpage array and the walker pool. The first two have harnesses in
  `dv/formal` at cut-down sizes (8 entries, 16 context numbers), and the
  context table's cover passes. The context table's k-induction passed once,
  in 7 minutes at a lighter load, after an earlier run had not finished in
  20, so it is left out of `proofs.list` for its time. The walk caches'
  k-induction did not finish in 15 minutes at full size nor in 12 at eight
  entries, and bounded runs of both had not passed step 4 after about 4
  minutes. The machine was loaded about 14 times over
  while they ran. The superpage array's
  proof is listed as open, because the slang front end of Yosys reads
  `skh_l2tlb_sparray` with conflicting drivers. The walker pool has neither a
  proof nor an assertion of its stale-walk property. The banks' probe and
  scrub and the L2 pipeline's stale marks have no proof either. Every one of
  these properties except the walker pool's is asserted in simulation.

Targets missed and tests that fail (listed in `dv/tests/cases/known_fail.list`):

* The isolation target. VM B's p99 translation latency rises 42.5% when VM A
  walks and shoots down its own entries every 100 cycles, against a target of
  25%. Partition masks and quotas are in place and no VM B transaction aborts.
  The breakdown that the test prints with `+ISO_TRACE` (in a build with
  `+define+ISO_TRACE`) shows that VM A does not
  slow VM B's walks or reads. Instead, VM B's slowest lookups wait one whole
  walk (about 570 cycles) for a walker. VM B's four walkers are taken partly by
  transactional misses of its four cores to one page, which cannot join each
  other's miss-queue entries and are walked four times. Serving the oldest
  miss of a partition first did not help (36.2%). Holding a miss back while an
  older entry of its page walks brought the rise to 29.5% on the test's seed,
  and to between -1.3% and 25.6% on five other seeds, in a trial build. That
  change needs the miss queue to mark such entries and is not in this build.
* Timing. The full-size build misses 1.875 ns at the slow corner before
  placement by 459.5 ps. The first synthesis, of the design before the
  shootdown, walk-cache, token and register units were added, missed by
  442 ps, and the build before A/D updating by 478.8 ps. The worst paths run
  from one walker's state into another walker's address register (-460 ps),
  from `sd_req_valid_i` into the register block's counters (-417 ps), from
  the memory port's snoop slot into a write set's request line (-393 ps),
  through the L1 CAM's registered context compare into its hit register
  (-383 ps), and from the miss queue's core field into its context register
  (-349 ps). skh_adupd and the memory port end no failing path.
* Lookups under the shootdown latency test's command rate. With ASID and VMID
  commands every few cycles, each walk is made stale about nine times, and
  of 225 lookups answered 153 take more than 40 cycles (slowest 7,425).
  The commands themselves meet their targets.

Known weaknesses of what is built:

* The token holder can retry requests for eight distinct line and agent pairs
  at once. A ninth conflicting request aborts the holder, and so does a
  request to a line that an earlier holder retried and whose request is still
  waiting.
* A transaction whose commit decision was taken by the L1's apply cycle of a
  matching shootdown commits, because its commit point comes before the ack.
* The read-set tags of a core are 4,864 bits of flops, over the 4,096-bit
  memory limit of the layout flow. `make synth` raises its limit to 8,192 bits
  for them, because both lookup lanes and the snoop check read them in one
  cycle and the PDK macros have one port.
* A compare-and-set of a core waits while that core's transaction set has a
  request shown or ReadUnique data to come, and the set's requests wait while
  a compare-and-set of the core is out. This keeps a CAS and a write-set
  ReadUnique of one line apart, but it holds them per core, not per line. A
  held CAS waits in a place of its walker, so it delays no other core.
* With ADUE set, misses of different privilege, SUM or MXR never share a walk,
  and no miss joins a started walk that lacks its access kind, so more walks
  are made than with ADUE clear.
* A G-stage walk-cache leaf hit whose A, or D for a store, is clear is walked
  again from the G-stage root, without the G-stage table hits.
* `top_pc_own_walker_cas` covers one plain load at one timing, with no store
  and no guest. `top_pc_retry_with_committed_data` covers a committed line
  that waits for WDAT credits, not one whose WriteBack the home has accepted.
