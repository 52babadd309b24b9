# Skomer-HTM

Skomer-HTM is the address translation and best-effort hardware transactional
memory subsystem of an eight-core RV64 cluster, written in Verilog-2005. Each
core gets an L1 data TLB and instruction TLB, the cores share a four-bank L2 TLB
and a pool of page walkers, and the block reaches the cluster's coherent home
through one credited memory port. The ports and registers are specified in
[doc/interface.rst](doc/interface.rst).

```
  core c lookups (ITLB, DTLB x2)        core c BEGIN/END/ABORT/TEST, tx loads and stores
        |                                       |
  +-----v------+   marks, aborts    +-----------v----+   +------------------+
  | skh_l1tlb  |<------------------>|   skh_txctl    |-->|    skh_txset     |
  | DTLB 48    |                    | nesting, abort,|   | read set 16x8,   |
  | ITLB 32    |                    | commit         |   | write set 32     |
  +-----+------+  x CORES           +----------------+   +---+----------+---+
        | miss / refill                                      |          ^
  +-----v---------------------------+            ReadUnique, |          | snoop fan-out,
  | skh_l2tlb  4 banks x 8 ways,    |            WriteBack   |          | verdict merge
  | superpage array, context table, |                        |          |
  | 16-entry miss queue             |                        |          |
  +-----+---------------------------+                        |          |
        | walk start / done                                  |          |
  +-----v------+                                             |          |
  | skh_walk   | WALKERS walkers, Sv39/Sv48 and x4 nested    |          |
  +-----+------+                                             |          |
        | PTE reads (ReadOnce)                               v          |
  +-----v-----------------------------------------------------------+--+---+
  | skh_mport  REQ and WDAT credits, weighted arbitration, RSP routing    |
  +-----+------------------------------------------------------------------+
        | REQ WDAT RSP SNP SRSP, link_active
     cluster home (coherent L2 and memory)
```

## Features in this build

These parts are built and run at the top level for every core, with
``CORES`` from 2 to 8, ``L2TLB_ENTRIES`` from 512 to 2,048 and ``WALKERS`` from
2 to 8:

* Per-core L1 TLBs: a 48-entry DTLB with two lookups a cycle and a 32-entry
  ITLB, hits in two cycles, permission and fault checks of the privileged
  architecture, Bare and M-mode bypass, four and two miss buffers,
  transactional-use marks and the TLB-capacity abort.
* The shared L2 TLB: four banks of 8-way RAM with read-modify-write fills, a
  32-entry superpage array, the 64-entry context table with one-cycle
  retirement and a background scrubber, the 16-entry miss queue with merging
  and per-core caps, and partition way and group masks.
* The walker pool: round-robin allocation over partitions and cores, core and
  partition quotas with cancellation, single-stage Sv39 and Sv48 walks and
  nested walks over Sv39x4 and Sv48x4, every fault, every PTE read a coherent
  ReadOnce, and stale walks that re-read their PTEs instead of restarting.
* The walk caches: a 64-entry stage-1 non-leaf cache and a 64-entry G-stage
  cache shared by the walkers, with partition group masks and shootdown
  clears. A repeated walk in one address space reads one PTE in Sv39 and Sv48
  and two over Sv48x4.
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
* Shootdowns: one command outstanding a core, round-robin service of one new
  command a cycle onto the invalidation broadcast, answers from every L1, the
  L2 and the walker pool, shootdown aborts of marked transactions taken before
  the ack, and error acks for reserved types.
* The register block: APB4 with one wait state, byte strobes and PSLVERR,
  the token, partition, quota and weight registers that drive the
  configuration, sixteen saturating counters a core, and the error log with
  its interrupt.

## Building and testing

`make ci` is the test command. It runs `lint` (Verilator and slang on the
default build and the parameter corners), `test` (the self-checking unit and
top-level tests listed in `dv/tests/cases/regress.list`) and `elab` (the
synthesis tool's structural checks). The full `make test` then runs `make isa`,
which checks the translation reference model against Spike on the cases of
`dv/tests/cases/isa` in under a minute (see
[doc/isa_crosscheck.rst](doc/isa_crosscheck.rst)). `make mutants` applies the one-line faults
of `dv/mutants/mutants.tsv` to copies of the RTL and runs the test named for
each. It is not part of `make ci` yet, because six rows survive (see the known
issues). `make model` runs the protocol models of `dv/protocol/`, and `make synth`
synthesizes the full-size default build and times it before placement, both
outside CI.
The simulator and synthesis tool are named only in `tools/`, whose README gives
their versions. The other steps use Verilator 5.052 and slang 11.0 for lint,
rumur with the system C compiler for the protocol models, and GNU coreutils
`shuf` for drawing mutants, Yosys, SymbiYosys and Yices for the mutant proofs,
and Spike 0.0.5.dev20 from PyPI with GCC for riscv64-unknown-elf from Debian
for the cross-check. `.ci/run` installs the Debian and PyPI packages it needs
and checks that the machine's tools are on `PATH`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| L1 TLB hit | 2 cycles | 2 cycles (DTLB and ITLB) | `make test T=top_latency` |
| L2 TLB hit after an L1 miss | 6 cycles (8 from the lookup) | 8 cycles from the lookup, 4 KiB and superpage | `make test T=top_latency` |
| Lint, default build and six corners | clean | clean, Verilator and slang | `make lint` |
| Latches, loops, drivers | none | none | `make elab` |
| Regression | every test passes | 80 passed, 0 failed | `make test` |
| Cross-check with Spike | every access agrees | 96 of 96 accesses in 3 cases, 3 of 3 planted disagreements caught | `make isa` |
| Setup slack, full size, 533 MHz at the slow corner | no negative slack | worst -442 ps, 74,657 failing endpoints (1,304,608 cells, 245,839 registers, 234,344 um2), before placement | `make synth` |
| Mutants | every one killed, proved equivalent or waived (two at most) | 24 of 30 killed in the last full run; the other six run one at a time: M007, M011 and M017 proved equivalent (311 s, 193 s and 44 s for the test and proof of each), M012 waived, M026 survives, M030 killed by `top_tx_lane_same_line`; the four rows of the shootdown unit (M031 to M034) killed by `shoot` | `make mutants` |
| Protocol models | no error, under 5 minutes each | message model 23.4 M states in 149 s, walker run 2.8 M states in 241 s (with the machine shared), pipeline model 0.7 M states in 10 s, no error | `make model` |

The shootdown, fairness and isolation targets are not measured yet.

## Known issues

Features not built yet:

* A/D updating (skh_adupd). Walks never write a PTE, so the block behaves as
  Svade whatever ADUE says, the deferred A/D log and the A/D abort reasons
  never occur, and lines for deferred updates are not counted in the write
  set.
* The walk-cycle counters (COUNT index 15) count nothing until the walker
  pool reports which core each busy walker serves. The isolation target is
  not measured.
* The coverage, formal, synthesis and layout targets (`make coverage`,
  `make formal`, `make synth`, `make pnr`), and the cross-check of
  single-stage translations against an instruction-set simulator.

* The register block (skh_csr). APB answers every access with PSLVERR, the
  configuration stays at its reset values, there are no counters and the
  interrupt stays low. The isolation target is not measured.
* The coverage, formal and layout targets (`make coverage`, `make formal`,
  `make pnr`).

Known weaknesses of what is built:

* A final G-stage leaf beyond 48 bits whose G-stage permission or A/D check
  fails gives an access fault instead of a guest-page fault, because the L1
  does not yet check the G-stage bits that the walker now returns with that
  access fault.
* Address shootdowns that keep coming into a region can keep its misses from
  being answered. The L1 drops the refill of a miss that a matching command
  reached while it waited, and a walk there can take longer than the interval
  between commands, even though the walker itself finishes it.
* A store that merges into a walk started for loads only can get a
  translation with D clear. This matters once A/D updating exists.
* The token holder can retry requests for eight distinct line and agent pairs
  at once. A ninth conflicting request aborts the holder, and so does a
  request to a line that an earlier holder retried and whose request is still
  waiting. The fairness target is not measured yet.
* In a synthesis of the L1 TLB alone, the cycle-0 CAM compare met 1.875 ns
  with 60 ps to spare when the lookup ports were given 60% of the cycle as
  input delay. No make target measures timing yet.
* Six of the 30 mutant rows survive their tests, so `make mutants` fails and is
  left out of `make ci`. M007 (reset value of the L1's applied-shootdown tag),
  M017 (reset value of a walker register loaded at every walk start), M011
  and M012 (default values of L2 signals that are read only under their valid
  bits) look equivalent but are not proved. An equivalence proof of M011 with
  the scrub number masked by its valid did not finish in ten minutes. M026
  (release of the pin that keeps a write-set entry during a snoop data job)
  and M030 (the same-line test between the two access lanes) need new
  directed tests.

* The snoop-delay limit bounds each holder's transaction. A request retried by
  successive holders can wait longer in total (see the protocol document).
* The full-size build misses 1.875 ns at the slow corner before placement.
  The worst paths run from a walker's state into the L2 miss-queue entries
  (-421 ps), from `ctx_i` into the L1 CAM compare (-417 ps), from the head of
  the transaction set's request queue into the write-set and read-set updates
  (-413 ps, most of the failing endpoints), inside the walker engine
  (-229 ps), from the L2 response register into the L1 refill (-160 ps) and
  from `txop_valid_i` into the nesting depth (-138 ps). The APB placeholder
  drives `pslverr_o` straight from `penable_i` (-442 ps). These figures
  predate the L1 change that compares the context in cycle 1. Timed alone
  with the same constraints, the L1 no longer has a failing path from
  `ctx_i`, but it still fails from the transaction inputs (`tx_hold_i` into
  the lookup ready, -457 ps). Inside the full design these inputs come from
  the transaction controller rather than from ports, so only the full-size
  run can tell how late they arrive, and that run has not been repeated.
* The read-set tags of a core are 4,864 bits of flops, over the 4,096-bit
  memory limit of the layout flow. `make synth` raises its limit to 8,192 bits
  for them, because both lookup lanes and the snoop check read them in one
  cycle and the PDK macros have one port.
* One of the 34 mutant rows, M026 (release of the pin that keeps a write-set
  entry during a snoop data job), survives its test, so `make mutants` fails
  and is left out of `make ci`. Its directed test (`top_tx_snoop_data_pin`)
  fails on the clean design for now, so the row still names
  `top_tx_commit_window`. M007, M011 and M017 are proved equivalent by their
  proofs on the mutated copy, and M012 is waived with its reason in
  `dv/mutants/waivers.tsv`.
