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
  ITLB, hits in two cycles with the page and context compare in the first and
  the pick, permission and fault checks of the privileged architecture in the
  second, Bare and M-mode bypass, four and two miss buffers,
  transactional-use marks, the TLB-capacity abort and the invalidation port.
  The context input is registered at the block edge, and ready is computed
  from registers that already count the misses of the lookups in their second
  cycle, so the DTLB takes two lookups every cycle while two miss buffers are
  free.
* The shared L2 TLB: four banks of 8-way RAM with read-modify-write fills, a
  32-entry superpage array, the 64-entry context table with one-cycle
  retirement and a background scrubber, the 16-entry miss queue with merging
  and a two-cycle intake of each lane's miss,
  per-core caps that bound only misses needing an entry, a replay queue for
  misses that find no room, and partition way and group masks. A miss that
  cannot merge with the oldest entry of its page and context follows it
  instead: it waits until that entry has answered and then makes one L2
  lookup, so a group of cores missing on one page uses one walker.
* A/D updating as in Svadu, with Svade behaviour while the relevant ADUE bit
  is clear. Plain walks set A and D by a compare-and-set of the PTE through
  the memory port and walk again when it lost. A VS-stage update first sets
  D in the G-stage PTE of the page that holds the PTE. Transactional walks
  never write: skh_adupd logs up to eight updates a core (a restarted walk
  takes back its own entries), the translation is
  filled only into that core's L1 as deferred, and at END every update is
  applied through the write set before the commit point, so an aborted
  transaction leaves no A or D bit in memory. A compare-and-set held for one
  core waits in a place of its walker and never delays another core's.
* The walker pool: allocation in two cycles (eligibility and each miss's
  walker registered in the first, a round-robin pick over partitions and cores
  in the second), core and partition quotas with cancellation and swaps inside
  a partition that cannot grow, a walker maximum per partition, per-walker
  charges that keep the walker counts right across partition-table rewrites,
  no cancellation of a walk that a transactional follower of another core
  waits on, single-stage Sv39 and Sv48 walks and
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
`elab` (the synthesis tool's structural checks), `formal` and `mutants`.

* The test runner builds each testbench configuration (file list, top and
  defines of a list line) once and runs all of its tests from that build, so
  the tests of one configuration start the design from the same random
  state. Tests listed in `dv/tests/cases/known_fail.list` are reported as
  known failures and do not fail `make test`.
* `make isa` checks the translation reference model against Spike on the
  cases of `dv/tests/cases/isa` (see
  [doc/isa_crosscheck.rst](doc/isa_crosscheck.rst)).
* `make formal` runs the proofs of `dv/formal/proofs.list` with SymbiYosys
  and fails on any proof that fails, is undecided or times out, unless
  `dv/formal/known_open.list` gives its reason. The interface specification
  (Shootdowns, How the acknowledge is proved) says how the unit properties
  give the shootdown invariant.
* `make mutants` applies the one-line faults of `dv/mutants/mutants.tsv` to
  copies of the RTL and runs the test named for each. A survivor counts as
  equivalent only when its proof in `dv/mutants/equiv` passes on the same
  mutated copy, and `dv/mutants/waivers.tsv` gives the reason for each
  waived row.

Outside CI, `make coverage` builds each configuration once in Verilator with
line, branch and user coverage and runs every listed test from its build. The
builds and runs are targets of one generated makefile, so the C++ compiles of
all builds and the runs of finished builds share the jobs (`TEST_JOBS`,
every CPU by default). It reports the RTL's coverage by unit and in total,
with the exclusions and their reasons in `dv/coverage/exclusions.tsv`, and
the hits of the test plan's cover points. It fails when a build, a run or the
merge fails, when a report section is missing or a line of the data cannot be
read, or when a figure is below its target, unless
`dv/coverage/known_short.list` gives the reason. Tests whose arguments the
coverage run changes are listed in `dv/coverage/sizes.tsv`.

`make model` runs the protocol models of `dv/protocol/`. `make synth`
synthesizes the full-size default build and times it before placement, with
figures for each unit. `make pnr` lays out
the units of `PNR_UNITS` (see [syn/pnr/README.rst](syn/pnr/README.rst)), and
`make gates` synthesizes the top at two cores, 512 L2 TLB entries and two
walkers and runs `top_random` and a reset check on that netlist.

The simulator, synthesis tool, router and equivalence checker are named only
in `tools/`, whose README gives their versions and which tool runs each step.
The other steps use Verilator 5.052 and slang 11.0 for lint and coverage,
rumur with the system C compiler for the protocol models, GNU coreutils
`shuf` for drawing mutants, Yosys with its slang front end, SymbiYosys, Yices,
Bitwuzla and ABC's PDR for the proofs, and Spike 0.0.5.dev20 from PyPI with
GCC for riscv64-unknown-elf from Debian for the cross-check. `.ci/run` installs the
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
| Stale-walk progress, four misses of one 1 GiB region, ADDR_ASID into it every 100 cycles | every miss within 2,000 cycles | slowest 687 cycles | `make test T=top_sd_stale_walk_progress_4` |
| Fairness, 8 cores on 16 lines, 200,000 cycles, token on | every core at least 60% of its equal share | lowest core at 80.6% | `make test T=top_fair_target` |
| Isolation, VM B's p99 translation latency with VM A flooding, maxima equal to quotas | rise of at most 25%, no VM B abort from VM A | rise of 2.9% (679 to 699 cycles), no VM B abort; host partition quota 0 and maximum 1, VM A quota and maximum 2, VM B 4 | `make test T=top_iso_target` |
| Isolation on five more seeds | rise of at most 25%, no VM B abort from VM A | +1.3%, +5.7%, 0.0%, +1.4%, +4.9%, no VM B abort | `make test T=top_iso_target` with the test's line given seeds 1 to 5 in a test list of its own |
| Same workload with the maxima at reset (walkers shared) | reported only | rise of 0.8% (679 to 685 cycles), no VM B abort | `make test T=top_iso_shared` |
| Group of cores missing on one page | one walk | one walk (3 reads) for every group | `make test T=top_follow_plain`, `T=top_follow_tx` |
| Core 1's plain walk beside a CAS held for core 0 | its latency alone | 310 cycles, 310 alone | `make test T=top_ad_cas_per_core` |
| Other contexts' p99 under ASID and VMID commands for one context that makes no lookups | rise of at most 25% | other VMID +24.4%, other ASID of the VMID +14.0% | `make test T=top_sd_flood_other_ctx` |
| Same, while the flooded context walks | rise of at most 25% | other VMID +12.4%, other ASID of the VMID +52.9% (791 to 1,210 cycles, known failure) | `make test T=top_sd_flood_walking` |
| Cross-check with Spike | every access agrees | 96 of 96 accesses in 3 cases, 3 of 3 planted disagreements caught | `make isa` |
| Lint, default build and six corners | clean | clean, Verilator and slang | `make lint` |
| Latches, loops, drivers | none | none | `make elab` |
| Regression | every test passes | 228 passed, 0 failed, 2 known failures (listed below) | `make test` |
| Proofs | every listed proof passes | 15 passed, none open: token unit, shootdown unit, L1 entry array at 4 entries on the split compare, L1 answer, superpage array and context table at 8 entries, walk caches at 8 entries, walker stale-walk property bounded to depth 20, each with its covers; the proofs take 573 s in all, two at a time, inside `make ci` | `make formal` |
| Mutants | every one killed, proved equivalent or waived (two at most) | 56 rows: 51 killed, 3 proved equivalent (M007, M011, M017), 2 waived (M012, M038), none survive | `make mutants` |
| Line and branch coverage of the RTL | 90% of lines and of branches, every cover point hit | not measured over the whole regression; the leaf and unit tests with 20 tests of the default top-level build give 93.2% of lines and 94.1% of branches (skh_csr 78.0% of lines, skh_walk 87.6%, skh_txctl 89.2%), 5 of 11 cover points hit, on the RTL before the two-cycle allocator | `make coverage` |
| make ci on a clone | 30 minutes on eight cores, 100 minutes on two | 12 min 47 s for `.ci/run` with its package installs on eight cores of an otherwise idle machine; 24 min 40 s on two cores (`taskset -c 0,1`, packages already installed) | `make ci` |
| Setup slack of units alone, unit constraints, before placement | no negative slack | skh_l1tlb +12.9 ps, skh_txset +3.9, skh_adupd +149.3, skh_wcache +146.1, walker allocator +35.7 (skh_walk -167.5 in its walk cache), skh_l2tlb -230.4, skh_mport -2.6 | `make synth SYN_TOP=unit SYN_PARAMS=... SYN_SDC="syn/pnr/skh_unit.sdc syn/skh_top_synth.sdc"` |
| Setup slack, full size, 533 MHz at the slow corner, before placement | no negative slack | worst -371.3 ps, 21,410 failing endpoints, no path from an input to an output; 1,827,504 cells, 339,030 registers, 307,575.3 um2 | `make synth` |
| Layout of units, 533 MHz, ASAP7, slow and fast corners | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to RTL | met for skh_adupd (at four cores), skh_mport, skh_fair, skh_shoot, skh_txctl and the L2 TLB bank with its four RAM macros; other units not laid out | `make pnr` |
| Reduced top netlist (2 cores, 512 entries, 2 walkers) | passes a top-level test, every control output known after reset from X | `top_random` passes and matches the RTL run, 208 of 208 reset checks | `make gates` |
| Protocol models, with the registered snoop path, the late RETRY report, the retry table and the A/D step at END | no error, under 5 minutes each | pipeline model 747,196 states in 202 s, walker run 2,028,756 states in 79 s, cut-down three-core message model 4,494,160 states in 211 s, no error; on a machine loaded 35 to 50 on eight threads | `make model` |

Layout per unit (`make pnr`, slack in ps):

| unit | parameters | cells | area um2 | DRC | setup WC / BC | hold WC / BC | equivalence |
|---|---|---|---|---|---|---|---|
| skh_adupd | CORES=4 WALKERS=6 | 33,909 | 4,657.6 | 0 | 187.3 / 573.5 | 74.3 / 29.5 | equal |
| skh_mport | CORES=8 | 35,453 | 4,522.1 | 0 | 145.2 / 458.9 | 74.4 / 33.8 | equal |
| skh_fair | CORES=8 | 3,367 | 457.5 | 0 | 84.9 / 430.6 | 84.6 / 39.5 | equal |
| skh_shoot | CORES=8 | 4,680 | 621.3 | 0 | 460.5 / 606.2 | 81.7 / 35.3 | equal |
| skh_txctl | CORE_ID=0 | 335 | 40.6 | 0 | 622.3 / 688.6 | 95.8 / 45.1 | equal |
| skh_l2tlb_bank | CORES=8 SETS=64 | 37,588 | 11,204.1 | 0 | 181.4 / 484.1 | 44.9 / 19.9 | equal |

The units were laid out on an earlier build, before the timing changes of
skh_adupd, skh_mport, skh_shoot and skh_txctl in this one, and have not been
laid out again. Ports between units carry 30% of the cycle on each side
in the unit constraints, which is the layout's own budget, and ports of the
top carry the top's 20% and 60%.

## Known issues

Features and checks not complete:

* Coverage is not part of `make ci`, because it does not fit CI's time.
  `make coverage` builds and runs the top-level testbench in Verilator, but
  each of the eight top-level configurations needs about 8 CPU-minutes in
  Verilator and 15 in the C++ compile, some 180 CPU-minutes before any test
  runs, and the design runs at about 100 cycles a CPU-second. The figures
  above come from the leaf and unit tests with 20 top-level tests, measured
  before the two-cycle allocator landed, and no run over the whole
  regression has been made. `csr_c8` and `txset_ad_unit` pass in the
  simulator and fail in Verilator (a counter read one higher, 17 transfers
  for 16), which looks like an ordering race between bench and clock edge
  and is not yet explained. `cover_swap_at_maximum` is listed in
  `dv/coverage/known_short.list`.
* The walker's stale-walk property is proved only for traces of up to 20
  cycles from reset (a bounded proof of depth 20). An unbounded proof by ABC's
  PDR had not finished after 30 minutes and is not in the list. The L2
  pipeline's watch of offered results, which the L1's proof assumes, the
  banks' probe and scrub and the fill engine are checked in simulation only.
* The three-core message model is cut down to finish within five minutes
  (the protocol models document says what it leaves out). On a machine loaded
  35 to 50 on eight threads its check takes 211 s and the pipeline model's
  202 s of the 300 s that `make model` allows, so a busier machine can fail
  them for time.
* Layout. The units laid out below were laid out before this build's timing
  changes of skh_adupd, skh_mport, skh_shoot and skh_txctl and have not been
  laid out again. skh_l1tlb, skh_txset, the whole skh_l2tlb, skh_walk and
  skh_csr are not laid out.

Targets missed and tests that fail (listed in `dv/tests/cases/known_fail.list`):

* Timing, after two attempts. The full-size build misses 1.875 ns at the slow
  corner before placement by 371.3 ps, with 21,410 failing endpoints (the
  first attempt ended at -712.5 ps with 41,443, and this build started from
  -637.8 ps with 42,655). Walker allocation now takes two cycles, the miss
  queue takes a lane's miss in two, the L1 compare is split across its two
  cycles with `ctx_i` registered, and no path runs from an input of the top
  to an output. The remaining paths, worst first, by unit: the L1 (-371.3 ps,
  from the transaction controller's abort register into the registered hit
  vector of the compare cycle, because the abort kills the lookups of its
  cycle, and -236.5 ps elsewhere), the L2 TLB (-319.0 ps in the context
  table's scrub number, and the fill engine into the superpage array), the
  walker pool (-243.8 ps, in the walk cache and the walk engines fed from the
  shootdown broadcast) and skh_adupd (-6.0 ps). skh_txset, skh_txctl,
  skh_csr, skh_fair, skh_mport and skh_shoot end no failing path in this run.
* `top_sd_flood_walking`. Under ASID commands for one context that also
  walks, another ASID of the same VMID sees its p99 rise 52.9%, because the
  flooded context's stale walks hold walkers. Without lookups of the flooded
  context (`top_sd_flood_other_ctx`) the rises are 14.0% and 24.4%, within
  the target but close to it for the other VMID.
* `top_alloc_victim_race`. Its quota and maximum watch counts walker reads
  out at the home, which include the reads of cancelled walks that are left
  to complete, so it reports a partition over its maximum after swaps that
  the rules allow. The test is at fault and is to be rewritten to count
  walkers held through the walk-cycle counters. Its swap probes, which do
  count walkers held, pass.
* Lookups under the shootdown latency test's command rate: with ASID and
  VMID commands every few cycles each walk is made stale many times, and the
  slowest lookup took 7,233 cycles. The commands themselves meet their
  targets.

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
  ReadUnique of one line apart, but it holds them per core, not per line.
* A speculative write-set line whose ReadUnique has not left the block is not
  a conflict for a snoop, but one whose ReadUnique has left and is not yet
  answered still is.
* With ADUE set, misses of different privilege, SUM or MXR never share a
  walk. They follow it instead, and a follower whose lookup misses walks on
  its own. A transactional leader on a clean page under ADUE logs its update
  and fills no L2 entry, so each follower of it walks.
* A miss never merges into, or follows, the entry whose result is at the head
  of the done path, which can cost an extra walk.
* The rule that two entries of one page, context and walk key never both wait
  or walk unless one follows the other holds where entries are made, and the
  checker asserts it there. An entry that goes back to waiting (a stale
  result at the head of the done path, a following entry whose lookup
  misses, or a store follower released with its load leader) can still wait
  beside such an entry made meanwhile, and both are walked.
* A host whose partition quota is 0 beside tenants flooding at their quotas
  waits for the flood (about 11,000 cycles in `top_walk_max_host`). A
  PART_QUOTA write that gives only the quota sets the maximum to 1.
* Core quotas hold while another core waits, so two cores at their quotas
  that both wait leave free walkers idle, and two waiting cores with quota 0
  are never walked. Partitions at their quotas share free walkers.
* A walk that leads a transactional following entry of another core is never
  cancelled, so its core can hold it beyond its core quota until it ends. The
  allocator flags leaders from the miss queue's registers, so a follower that
  attaches in the pick cycle is not seen until the next judge cycle.
* The walk caches take a fill's mode bit (Sv39 or Sv48 of its stage) from the
  walker's lookup port, so a G-stage fill made while its walker is not in a
  G-stage lookup is tagged with the stage-1 mode, and the reverse. Such
  entries seldom hit, which costs reads, and a wrong hit would need a mode
  change without a flush.
* A G-stage walk-cache leaf hit whose A, or D for a store, is clear is walked
  again from the G-stage root, without the G-stage table hits.
* A transactional walk that logged and restarted answers as deferred even if
  its restart logged nothing.
* `top_pc_own_walker_cas` covers one plain load at one timing, with no store
  and no guest. `top_pc_retry_with_committed_data` covers a committed line
  that waits for WDAT credits, not one whose WriteBack the home has accepted.
