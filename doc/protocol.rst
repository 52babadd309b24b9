Protocol models
===============

The conflict, commit and token protocol of the transaction units was
model-checked with two Murphi models before the transactional RTL was written.
``dv/protocol/skh_msg.m`` models the messages on the cluster channels between
the home and the agents of three cores. ``dv/protocol/skh_pipe.m`` models one
core's snoop check and commit path cycle by cycle, with the home and the other
cores around it reduced to what that core can observe. A third model,
``dv/protocol/skh_walk.m``, covers the walker pool: walker allocation with its
quotas, shootdowns as the L2 and the walker pool apply them, stale walks and
the release of a stale walk's walker when its core or partition is beyond its
quota. All three are
checked with rumur, which turns a model into a C program that explores every
reachable state.

Each model keeps the rules we decided as boolean constants near its top, all
``true``. Setting one to ``false`` puts the plan back as it was first written
for that point, and the checker then finds the counterexample listed under
`Counterexamples`_. This is how each case below was found and how it can be
seen again.

Running the models
------------------

``make model`` runs the eight checks below. By hand, from a scratch folder:

.. code-block:: sh

   rumur --pack-state off --output skh_pipe.c dv/protocol/skh_pipe.m
   cc -O2 -mcx16 -o skh_pipe skh_pipe.c -lpthread
   ./skh_pipe

The generated program uses every hardware thread unless rumur is given
``--threads`` (``MODEL_THREADS`` in ``make model``), and exits non-zero when it
finds an error, printing the trace that leads to it. The walker run is the
message model with ``CORES`` set to 2 and ``WALKER``, ``PROGRESS`` and
``RETRIER_CHECK`` set to ``true``. Keeping the retrier of every request adds to
the states of the three-core run, so that run leaves the one-retrier check
out. The suspend run is the message model with ``CORES`` set to 2 and
``SUSPEND`` set to ``true``. The leader, partition and allocation runs are the
walker pool model with the constants that the Makefile sets, as the table
gives.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - states
     - time
     - result
   * - message model
     - three cores, one line, no walker, retry table of one entry
     - 4,494,160
     - 80 s
     - no error
   * - message model, walker run
     - two cores and a walker, one line, A/D step, one-retrier and progress checks on
     - 2,028,756
     - 47 s
     - no error
   * - message model, suspend run
     - two cores, one line, no walker, SUSPEND and RESUME of one core
     - 1,672,436
     - 54 s
     - no error
   * - pipeline model
     - one core, one line, progress checks on, retry table
     - 747,196
     - 16 s
     - no error
   * - walker pool model
     - three cores of one entry, two walkers, one partition, two contexts, two-PTE walks, followers and A/D updates, progress check on
     - 326,451
     - 19 s
     - no error
   * - walker pool model, leader run
     - two cores of two entries, one walker, one partition, otherwise as the main run
     - 145,770
     - 6 s
     - no error
   * - walker pool model, partition run
     - three cores at CORE_QUOTA 1, two walkers, two partitions, one-PTE walks, no followers or A/D updates, progress check on
     - 186,382
     - 11 s
     - no error
   * - walker pool model, allocation run
     - two cores of two entries at CORE_QUOTA 0 to 2, two walkers, two partitions, one context, one-PTE walks, no followers, A/D updates or PTE changes, progress check on
     - 577,512
     - 35 s
     - no error

The times are those of the checker alone, under ``make model`` with its limit
of 300 s, with two checker threads for each model (``MODEL_THREADS=2``), one
model at a time, on a machine shared with other jobs (load average 13 to 20).
Earlier runs of the first three at a load of 35 to 50 on eight threads took
211 s, 79 s and 202 s, and the allocation run took 89 s at a load of about 45.
A whole ``make model MODEL_THREADS=2`` at a load of about 30 took 369 s with
translating and compiling, its longest check being the message model's 116 s. Translating and compiling
each model takes another one to two minutes on a loaded machine. A version of the pipeline model with the broadcast
register one cycle shorter took 58 s for 688,216 states at a load of about
35, so the times move a great deal with the load, and a busier machine can push a
run over the limit, which ``make model`` reports as a failure. The three-core
run with the grant withdrawal still in took 271 s for 5,054,618 states at a
load of about 35, and did not finish in 300 s at a load of 50.
These runs have the registered snoop fan-out and merged result, the late
RETRY report, the retry table and the A/D step. The three-core run of the
earlier model, with every plain read and a two-tick delay limit, did not
finish in 40 minutes.

Message model
-------------

The agents are the home, and for each core the block's side of that core
(skh_txset with its walker), the core's L1 data cache and the core itself.
The home serializes requests per line. It holds at most one request in
service and one waiting for each line, and a request keeps its place until it
completes, which stands in for the REQ credits. skh_mport's merge and skh_fair
sit between the home and the cores.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - messages
   * - core
     - its block side
     - BEGIN, transactional load and store, END, token request
   * - block side, data cache
     - home (REQ)
     - ReadOnce, ReadShared, ReadUnique, WriteBack, CAS
   * - home
     - data caches
     - SnpUnique, answered by the cache dropping its copy
   * - home
     - every core's block side (SNP)
     - SnpOnce, SnpShared, SnpUnique, naming the requesting agent
   * - block side
     - merge
     - verdict: none, conflict, RETRY, data
   * - merge
     - home (SRSP), every core
     - ACK, ACK_DATA, RETRY to the home, and the merged result to each core
   * - home
     - requester (RSP)
     - data, WriteBack done, CAS result
   * - skh_fair
     - core
     - grant, grant timeout, release at commit or abort

Each core holds a read-set bit and a write-set entry per line. The entry is
free, pending (ReadUnique outstanding), speculative, committed, draining
(WriteBack sent) or orphaned. Each core also holds the value its transaction
read, its consecutive conflict-abort count, the token and the holder's delay
timer.

The token unit keeps its retry table as in the RTL. The holder answers RETRY
only when no entry of an earlier holder names the line and the request has an
entry of its own or a free one. An entry is taken when the holder's set
reports the RETRY, a step after the check and always before the merge, freed
by a merged result other than RETRY for its line and agent, and becomes an
earlier holder's entry when the token is released. A holder that releases the
token between its check and the report takes the entry as an earlier holder's,
and no grant is made while a report waits, because in the RTL the next grant
comes two cycles after a release and the report one cycle after the check. The
RTL's table has eight entries, which one line with two queued requests never
fills, so the model has one entry to reach the full table.

In the walker run a transaction's walk may log an A/D update instead of
sending a CAS. The log holds the value the walk read. At END the transaction
goes through an apply step before it may commit: the update takes the PTE's
line into the write set by a ReadUnique, like a store, and once the line is
owned compares it with the logged value, seen through the transaction's own
store if it has one. A match writes the new value into the entry, and a
mismatch aborts with the A/D-conflict reason, which does not count toward the
token. A data cache line is invalid or shared, and only a walker's CAS writes
outside a transaction. Data is one bit, and every store writes the value that
is not the committed one, so a lost or stale value always shows. Time is a
``tick`` rule that advances the holder's delay timer and the grant timeout.
The sizes are three cores, one line, a snoop-delay limit of 1 tick, a grant
timeout of 1 tick and a token threshold of one conflict abort. Every core
judges a snoop in one step, as every core does in the cycle after the
broadcast, and every core acts on the merged result in one step, as in the
cycle it arrives. A core that holds its check for its commit is the case in
which its commit step comes first. A message that a state does not expect
fails an assertion. Idle fields are undefined, and the cores are a scalarset,
so states that differ only by a renaming of cores are explored once.

Pipeline model
--------------

The pipeline model is one core, clocked by a ``clock`` rule that also takes
the core's request for that cycle. The core's tables are the read-set bit, the
write-set entry with its data and its transaction id, the load stage, the
memory port's broadcast register, the snoop input register (S0), the verdict
register (S1), the RETRY waiting to be reported to the token unit and the
holder's delay timer. Everything else is written as other rules that may act
between clocks within stated bounds:

.. list-table::
   :header-rows: 1

   * - part
     - behaviour
     - bound
   * - home
     - serializes requests, restarts the head request, invalidates the data cache, snoops the block, completes
     - each step within 2 cycles of being possible
   * - data cache
     - answers an invalidation
     - within 4 cycles
   * - merge
     - returns the merged result, and may turn it into RETRY for another core holding the token
     - 2 or 3 cycles after the verdict
   * - other agent
     - sends ReadUnique or ReadShared for the line, one at a time
     - none

The core's cycle follows the RTL. A transactional load inserts into the read
set in its first cycle, answers in the second and reads the data cache in the
third. The commit decision is registered from the state at the start of the
cycle, the next cycle is the commit cycle, and the read-set clear lands one
cycle later, when END is answered. A snoop sent by the home is loaded into the
broadcast register at the next clock and reaches S0 at the clock after. A
snoop in S0 is checked against the tables as they stood at the start of the
cycle, and its verdict goes to the merge from S1. A RETRY takes its
retry-table entry one cycle after the check, when the set reports it, and the merge
never comes before that report. The merged result leaves the memory port from
a register, so it comes two cycles after the verdict at the earliest, and one
cycle later when another core holds its check. The core acts on the merged
result at the clock after it arrives, so a snoop sent by the home in cycle 0
is acted on in cycle 5 at the earliest. The delay limit is 3 cycles.

Walker pool model
-----------------

The walker pool model has the miss-queue entries of three cores, two walkers,
the allocator with the partition table, and the shootdown path through the L2
and the walker pool. Each core has one entry. An entry waits for a walker,
walks, or, for a transactional miss, follows a waiting or walking entry of
another core that is not yet offering its result. Each of the two contexts has
its own page tables, and a shootdown command for a context is issued either
after one of its PTEs changed or on its own, one command at a time. As in the
message model, every step is a rule that can fire whenever it is enabled:

.. list-table::
   :header-rows: 1

   * - part
     - steps
   * - core
     - misses in either context, or follows another core's walk as a transactional miss
   * - allocator
     - judge cycle: chooses an eligible waiting entry and the walker it takes (a free walker, a victim or a swap, by the eligibility table of the interface specification); pick cycle: starts the walk, cancelling a victim only if it still reads and is not stale
   * - walker
     - reads its two PTEs one at a time, re-reads a stale walk's PTEs together with its next read as one step and restarts if one changed, may set A and D by a compare-and-set and wait for it, then offers its result to the L2
   * - shootdown
     - issue, the L2's apply cycle (retire the context, watch every offered result), the walker pool's apply cycle (stale marks, fill cleared on an offered result, releases of flagged walks), acknowledge

The allocator's release flags are registers, so each step acts on the flags
computed from the state before the previous step,
which stands for the one-cycle lag of the registers. A walk that has read nothing is
not covered by a command. A walk waiting on its compare-and-set is marked
stale and keeps its walker, and so does a walk offering its result.

A walk that leads a transactional following entry of another core is
cancelled and given up like any other walk. Its followers keep following
while the leader waits again, and only the leader's answer lets them go: they
are answered after a fill and wait for a walker otherwise. An entry keeps the
link to its leader until that leader is answered, whatever the entry does in
between, so a check can tell when an entry walks while its leader still waits.

The partition table and the quotas are chosen by rules before the first miss,
so one check covers every configuration up to a renaming of cores and
partitions. A core's CORE_QUOTA runs from 0 to its number of entries, because
a core never holds more walkers than it has entries. A partition's maximum is
1 or 2 and its quota runs from 1 to the maximum, because a written 0 is
stored as 1. With one partition the quota has no effect and is 1.

The model checks these properties:

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - shootdown: once the L2 has applied the command that follows a PTE change, no walk result and no following entry is answered with a translation built from the old value
     - assertion at every answer
   * - no lost miss: an entry walks exactly when one walker serves it, and every miss, a released or cancelled one included, can always be walked again and answered
     - invariant, liveness
   * - walker counts: the per-core and per-partition counts equal the walkers charged to them, and no walker is released twice
     - invariant, assertion
   * - a partition never holds more walkers than its maximum
     - assertion at every start, invariant
   * - no idle walker: while a walker is free and a miss waits that no quota holds back, some waiting entry is eligible for a free walker
     - invariant
   * - empty partition: while a walker is free, a waiting miss of a core below its CORE_QUOTA, in a partition that holds no walker, is eligible for it
     - invariant
   * - no core keeps every walker: while one core holds every walker beyond its CORE_QUOTA, one of those walks can still be cancelled, and another core waits below its own CORE_QUOTA, that core has an eligible entry
     - invariant
   * - no lone follower: a transactional following entry of another core never walks while its leader waits or walks
     - invariant
   * - deadlock freedom
     - no stuck state, and every miss can always be answered

A miss is held back by no quota when its partition is below its maximum and
its core is below its CORE_QUOTA, or is at CORE_QUOTA 0 with no walker while
no other waiting core at quota 0 holds one. Cores at quota 0 take turns, so
the last condition leaves out the walker that the specification keeps idle
until the holder's walk ends.

The allocation checks look at one state. The judge cycle acts on the state it
sees, and the interface specification bounds the time from an eligible entry
with a free walker to a start (Walker allocation, asserted by the allocator's
checker), so each check asks only that some entry be eligible. A rule that
leaves a free walker idle shows up as a state in which no entry is eligible,
and a rule that holds a miss off shows up as a state in which that miss is not.
The liveness check asks that from every reachable state some order of steps
answers every miss. The shootdown issue is always enabled, so a stuck walker
pool shows up there rather than as a state with no enabled rule.

Each rule under check is a constant, and setting it to ``false`` puts back the
rule as it stood before. The constants ``NO_FIRST_OFFER_IN_APPLY``,
``REREAD_BEFORE_FILL`` and ``L2_WATCH`` are the shootdown rules of the
interface specification (Service and acknowledge): no result is offered for
the first time in the walker pool's apply cycle, a stale walk re-reads before
its result is filled, and the L2 sends an offered result that a command
reaches back to waiting. Setting any of them to ``false`` makes the checker
find a stale answer within a second. The allocation rules of the design
review's cases AR-1 to AR-4 are caught as follows, each within a few seconds:

.. list-table::
   :header-rows: 1

   * - constant
     - rule put back by ``false``
     - run
     - check that fails
   * - ``ZERO_QUOTA_TAKES_FREE`` (AR-1)
     - a core at CORE_QUOTA 0 takes a free walker only while every waiting core is at quota 0 and holds none
     - allocation
     - no idle walker
   * - ``PART_QUOTA_AT_LEAST_ONE`` (AR-2)
     - a partition quota of 0 is kept as 0
     - partition, allocation
     - empty partition
   * - ``LEADERS_NOT_EXEMPT`` (AR-3)
     - a walk that leads a transactional following entry of another core is never a victim, and the pick cycle looks at the leader flags again
     - leader
     - no core keeps every walker
   * - ``FOLLOWERS_STAY`` (AR-3)
     - the transactional followers of a cancelled, given-up or returned leader wait for a walker of their own
     - main, leader
     - no lone follower
   * - ``WAIT_BELOW_BY_CORE_QUOTA`` (AR-4)
     - a partition waits below its quota through any waiting miss
     - allocation
     - no idle walker

The model runs four times. The main run is as above. A leader, a waiting
miss and a full walker pool need four entries, so the main run never has a
transactional leader while no walker is free. The leader run has that case
with two cores, one walker and two entries a core. The partition run has two
partitions, every CORE_QUOTA at 1, walks of one PTE and no following entries
or A/D updates. The allocation run has two cores of two entries, two walkers
and two partitions, with CORE_QUOTA from 0 to 2, one context, walks of one
PTE and no following entries, A/D updates or PTE changes, so its commands
only mark walks stale and release flagged walks.

Each review case is held by a run at the model's size:

.. list-table::
   :header-rows: 1

   * - case
     - run
     - configuration
   * - AR-1
     - allocation
     - Core 0 (CORE_QUOTA 1) walks one miss and has another waiting, and core 1 (CORE_QUOTA 0) waits with no walker. The second walker is free.
   * - AR-2
     - partition, allocation
     - Core 1 waits in a partition that holds no walker, while the other partition waits below its quota. Under the old rule a quota of 0 holds core 1 off for as long as the other partition does.
   * - AR-3
     - leader
     - Core 1 (CORE_QUOTA 0) holds the only walker for a walk that core 0's transactional miss follows, and core 0's second miss waits below its quota.
   * - AR-4
     - allocation
     - Core 0 (CORE_QUOTA 2) holds one walker in partition 0 (quota 1, maximum 2) and has a second miss waiting, and core 1 (CORE_QUOTA 0) waits in partition 1 (quota 1), which holds none. The second walker is free.

The main run also holds the second half of AR-3, where a leader at quota 0
that is flagged for release gives up its walker at a stale mark.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - message model
     - pipeline model
   * - one writer: a committed line is held by one agent, which the home knows as owner
     - invariant
     - invariant
   * - a committed value is never lost, and a quiet line holds the last committed value in its committed entry or in memory
     - invariant
     - invariant
   * - every read sees the last committed value: every ReadShared, ReadUnique and CAS returns it, and a shared data cache copy without a pending invalidation holds it
     - assertions, invariant
     - assertions, invariant
   * - a committed transaction read only values still current at its commit point (commit-point serializability)
     - assertion at commit
     - assertion at commit
   * - order: one snoop per line at a time, verdicts and results in order, no transaction id reused while in flight, no conflict judged or abort ordered after the commit point
     - assertions
     - assertions
   * - token exclusivity: at most one holder, and the holder is the granted core
     - invariant
     - not modelled
   * - one retrier: a request is retried by one holder transaction only
     - assertion at the RETRY (walker run)
     - assertion at the merge
   * - bounded delay: a retried request is answered within the limit plus two home round trips of its first RETRY
     - not timed
     - invariant
   * - A/D at END: an update commits only over the PTE value the walk read, or over the transaction's own store to it
     - assertion at commit (walker run)
     - not modelled
   * - deadlock freedom
     - no stuck state, and in the walker run every request and transaction can always complete
     - no stuck state, transactions and home can always complete
   * - the token holder is never starved behind the request it delays
     - assertion
     - assertion

The table above is for the message and pipeline models. The walker pool
model's properties are listed in its own section.

The bounded-delay invariant in the pipeline model allows 3 + 2 x 16 cycles
from a request's first RETRY, whichever holder gave it.
The last RETRY can be given just before the limit, and the request then needs
one round trip to come back and one to be answered, each of up to 16 cycles
(restart 2, invalidation 2 + 4, broadcast 2, held check 2, check 1, merge 3). Time spent
behind other requests for the line is not counted, because the home serves
those in order whether or not a token exists.

Suspended transactions
----------------------

The suspend run lets one core, the first to suspend, take its running
transaction through SUSPEND and RESUME any number of times. While it is
suspended its read and write sets stay as they are and every snoop is judged
against them, requests it sent before SUSPEND are still answered into its
write set, and its data cache reads any line for the hypervisor, its own
write-set lines among them. The suspended transaction can resume, be aborted
by ABORT, by a RESUME in another context or by a refused transactional
request, or be aborted by a conflict. A holder that suspends releases the
token as at a commit, so its retry-table entries turn old. Two invariants
are added: a suspended transaction holds no token, no request for it and no
grant, and the suspended-abort flag is set only for the core that suspended
and never while it is still suspended. The serializability checks at commit
cover a transaction that resumes and commits. With the token release at
SUSPEND taken out, the first invariant fails, and with snoops not judged
against a suspended transaction, a committed transaction reads a stale value
(both were tried on scratch copies of the model).

What the models leave out
-------------------------

Both runs of the message model are cut down to finish within five minutes
on a loaded machine. A data cache fetches the line only for a transactional
load of its core that waits for it (``PLAIN_READS``), so no plain load
outside a transaction races the protocol. The snoop-delay limit is one tick,
which still lets a holder answer RETRY and then be aborted by its limit. The
snoop checks of all cores are one step and their acts on the merged result
another, so no other event falls between the checks of two cores. The
three-core run also leaves out the withdrawal of a grant that no BEGIN takes
(``GRANT_WITHDRAW``), which the walker run keeps for its progress checks. A case
under `Counterexamples`_ that needs a plain load now has to start that load
inside a transaction. Of the rules set to ``false`` on the cut runs we have
replayed ``CACHES_BEFORE_BLOCK`` and ``COMMITTED_ANSWERS_OWN`` in the walker
run and ``RETRY_TABLE`` in the pipeline model, and each still finds its case.

The suspend run has two cores, because with three it passed 9 million
states in 300 s on two threads without finishing. Only one core suspends, the
hypervisor's own transaction begun while the flag is set is never suspended,
and the data cache's plain stores are left out with the rest of the plain
stores, so the hypervisor's store to a read-set line is covered only in
simulation. The flag's set and clear rules are in the model, but the
operations' answers (SUSPENDED, aborted, not in a transaction) are checked
only in simulation.

Both models have one line. A two-line message model ran past 55 million
states in ten minutes without finishing, so it was cut. Serializability is
still checked for every line at its commit point, which is where a stale read
of one line beside a fresh read of another (second review case 2) shows.
The message model at three cores leaves out the walker and the progress
checks, each of which multiplies the states several times over. The walker
run covers ReadOnce, CAS and progress with two cores, where the walker is the
third requester. The message model has no cycle timing, so the delay bound is
checked only in the pipeline model.

The A/D step of the walker run has one log entry and one walk for the whole
run, and the walk reads the committed value of the PTE at once instead of
sending a ReadOnce, because the walker's ReadOnce is checked on its own. The
log's capacity and merge aborts are left out.

Neither the message model nor the pipeline model covers walker allocation,
capacity aborts, nesting, explicit ABORT, shootdowns and TLB marks, error
responses, the link reset, byte masks
and partial lines, the two data beats and the two write-set macros, or plain
stores through a data cache (data caches only hold shared copies). The
pipeline model has one write-set entry and one read-set line, so it cannot
show a wrong match among several entries, and other cores' snoop checks are
abstracted to the RETRY they may add to the merged result.

The walker pool model has no cycle timing. The events of one cycle are
separate steps, so it cannot show a walk whose end, stale mark and
cancellation fall in one cycle, and its flags lag by one step rather than by
one cycle. The allocator's copy cycle is left out, so the judge cycle sees the
entries as they stand and the pick cycle drops an entry that no longer waits.
A walk can be taken as a victim in the step after its start, which the
specification forbids for two cycles, and that only adds cancellations. The
round-robin arbiters and the youngest victim are modelled as any eligible
choice. That covers them for the safety properties, but the liveness check
only shows that every miss can still be answered, not that the round-robin
answers it, and the allocation checks show that an entry is eligible, not
that it starts within the allocator's bound.

For the same reason the liveness check cannot show a miss that keeps being
cancelled while another core floods. With core 0 at CORE_QUOTA 0 and core 1
at CORE_QUOTA 1 in two partitions of maximum 2, core 0's miss takes the free
walker while core 1 is at its quota, and once it walks no other core waits,
so core 1's next miss cancels it as a walk beyond core 0's quota. Core 0 then
waits for the next free walker, and this repeats for as long as core 1
misses again before core 0's walk ends. The allocation run
reaches this loop, but every state on it can still reach one in which core 1
stops missing, so no check fails.

A flood of commands can hold a core off in the same way. A core counts as
waiting only in a partition below its maximum, so in a full partition a stale
walk beyond its core's quota is not flagged and keeps its walker, and a stale
walk is no victim for a swap. A core below its quota in that partition then
waits for as long as the commands keep the walk stale. The leader run reaches
this with one partition of maximum 1, and again no check fails.

Every command reaches every walk of its context, as
an ASID or VMID command does, so the 1 GiB region and the leaf rule of
address commands are left out, and so are the walk caches, the G-stage, walk
faults, the replay queue, merging into an entry, plain following entries,
dead entries, transactions and their A/D logs. With the transactions goes the
rule that a following entry of the token holder's core waits for a walker
when its core takes the token. A following entry is answered
at its leader's fill rather than by its own L2 lookup. The walker's trail of
read PTEs is not modelled either, so the RTL's reads past entry 23, which take
entry 0 only to avoid an unknown value, are outside the model. The leader run
has a single walker, so it never has a victim and a free walker at once, and
the partition run cuts the walks, followers and A/D updates to fit five
minutes. With two-PTE walks, followers and A/D updates and without the
liveness check, the partition run passed 11 million states in 280 s on two
threads and had not finished. The allocation run has one context and no PTE
changes for the same reason. With PTE changes it took 275 s for 1.3 million
states on a loaded machine, and with two contexts it had not finished in
300 s. Its AR-3 case needs a third core and would not fit, so the leader run
holds it with one walker.

Counterexamples
---------------

Each case gives the failing trace, shortened to the steps that matter, and
what went wrong with the plan as first written. The rule that fixes it is in
`Rules`_, and ``dv/tests/cases/protocol_cases.rst`` turns each case into a
directed test.

Second review case 1 (``COMMIT_WAITS_FOR_VERDICT``, and ``NO_DECISION_WHILE_VERDICT`` and ``HOLD_FROM_DECISION`` in the pipeline model)
   Core 1 stores X and reaches END owning X speculatively. Its own data
   cache misses on X, and the home snoops with SnpShared. Core 1 judges a
   conflict, then commits before the merged result arrives. The merge
   answers ACK without data, so the home returns the old X to the data cache
   and the committed value exists only in a write-set entry that the home no
   longer knows. In the pipeline model the same happens when the snoop is
   checked in the decision cycle. The decision, taken from registered state,
   cannot see the verdict formed in the same cycle.

DR-12 (``HOLD_IN_COMMIT``)
   The commit decision is registered, and in the commit cycle a SnpUnique is
   checked against the entry that is still speculative. It is judged a
   conflict while the entry turns committed at the same edge. The merged
   result orders an abort after the commit point, and the committed store is
   lost.

Read-set hit after the commit point (``MASK_READ_SET``)
   The transaction read X and commits. In the cycle after the commit cycle
   the read-set clear has not landed, and a SnpUnique hits the stale read-set
   bit. A conflict is judged for a transaction that has already committed, so
   its abort event reports a commit as an abort, or aborts the next
   transaction.

Second review case 2 (``CACHES_BEFORE_BLOCK``)
   Core 2's data cache holds X. Core 1 stores X, and the home snoops the
   block and invalidates the data caches at the same time. Core 2's read set
   lacks X, so it answers ACK. Core 2 then loads X in a transaction, inserts
   it and is told to read its data cache, which still hits the old X. The
   invalidation arrives afterwards. Core 1 commits the new X, and core 2
   commits having read the old one.

Second review case 6 (``COMMITTED_ANSWERS_OWN``)
   Core 2 commits a store to X, and the line waits to drain. Core 2's plain
   load misses its data cache, and the home snoops with core 2's data cache
   as requester. The block treats it as its own request, skips its write set
   and answers ACK. The home returns the old X from memory, and later ignores
   the WriteBack because core 2 no longer owns X.

Own walker CAS (``OWN_IS_TXSET``, walker run)
   Core 1 stores X, owns it speculatively, and its walker sends a CAS to X.
   Counting the walker as the core's own agent, the block skips the
   speculative check and answers ACK. The CAS compares and writes memory
   while core 1 commits X at the same time, so two writers changed X and the
   CAS compared a value that was no longer the committed one.

DR-6 (``MERGE_BEFORE_ACT``)
   Core 0 holds X committed. Core 1 holds the token and has X in its read set
   with its own ReadUnique pending, and core 2 asks for X. Core 1 answers
   RETRY and core 0 answers with data. When core 0 frees its entry on its own
   verdict, the RETRY leaves the home with neither the data nor an owner
   holding it, and the committed value is lost.

DR-7 (``RETRY_TO_BACK``)
   The holder reads X, another core's ReadUnique X is retried, and the
   holder's own ReadUnique X is queued behind it. The home keeps the retried
   request at the head, snoops it again, and the holder answers RETRY until
   its delay runs out and the next snoop aborts it. The token never lets the
   holder finish. Both models flag the abort of a holder whose own request
   waited behind the request it delayed.

DR-3 (``KEEP_ORPHANS``, pipeline model)
   A transaction stores X and aborts while the ReadUnique is outstanding. The
   freed entry is taken by the next transaction's store, which sends a new
   ReadUnique with the same transaction id while the first is still in
   flight. The first response then fills the new entry.

Data result after the entry drained (``ENTRY_CHECKED_AT_RESULT``, pipeline model)
   A committed entry for X answers a SnpUnique with data. Before the merged
   result arrives, the entry's WriteBack completes and frees it, and a new
   transaction's store takes it for X with a new ReadUnique. The merged
   result then frees the entry by line, dropping the new transaction's
   pending store, and its id is reused while the response is in flight.

Delay limit across holders (found while writing the bound)
   A holder retries a ReadUnique up to the limit and then commits. The next
   holder has the line in its read set and retries the same request for
   another limit. The delay limit bounds each holder transaction, not the
   total delay of one request. The models check the bound for each holder.
   The token unit now keeps a retry table, so a request is retried by one
   holder only, and the interface specification bounds its total wait by
   L + S + P cycles (Serialization token). Both models now have the table
   (``RETRY_TABLE``). With it set to ``false`` the pipeline model and the
   message model's walker run each fail their one-retrier assertion.

ReadOnce during a commit (found while writing the data check)
   A walker's ReadOnce X reaches a core whose entry for X is speculative,
   which answers without data as the table says. The core then commits
   before the merge, and the ReadOnce returns the value from before the
   commit. This is correct, because the read is ordered at the snoop check,
   but the specification has to say so.

A/D compare through the transaction's own store (found while writing the A/D check)
   Stimulus: core 0's transaction walks and logs D for the PTE in line X,
   reading value 0. Core 1's transaction then stores X and commits value 1.
   Core 0 stores X, writing 0, and reaches END. Expected, by the first check
   written: the update commits only over the value it read, so core 0 aborts
   with the A/D-conflict reason. Seen: the update compares the PTE through
   core 0's own store, finds 0, writes its new value into the entry and
   commits over memory's 1. This is what the interface specification asks
   (A/D updates), because core 0's own store replaced core 1's value in any
   case and no other agent's update is lost. The model's commit check now
   skips an update compared against the transaction's own store, and this case
   is left for a directed test, which has not been written.

Report after the holder's release (found while adding the late RETRY report)
   Stimulus: core 2 holds the token and has retried core 0's ReadUnique X,
   which holds the only retry-table entry. The home snoops the request again,
   core 2 answers RETRY from that entry and commits before its set reports
   the RETRY. Expected: the report takes no entry, because the request
   already has one, which the release has made an earlier holder's. Seen, with
   the report written to look the table up again: it no longer finds an entry
   of the current holder for the request, finds no free entry and overflows
   the table. The RTL keeps the check's lookup for the report
   (``take_hit_q`` in skh_fair), and the model now does the same. The model's
   one-retrier check is likewise made at the check, since the report of a
   RETRY can land after the holder's release. The directed test is
   ``retry_report_after_release``.

Transactional follower between the allocator's two cycles (leader run, found while writing the walker pool model)
   Stimulus: one partition with a maximum of 1. Core 1, at CORE_QUOTA 0,
   walks its miss for page P, and core 0, at CORE_QUOTA 1, waits with a miss
   for another page. The allocator's first cycle registers core 1's walk as
   the victim of a swap, and in the next cycle core 0's transactional miss to
   P follows core 1's walk. Expected, under the leader exemption of the time:
   a walk that leads a transactional following entry of another core is never
   cancelled. Seen, when the second cycle checks only the victim's generation,
   end, stale mark and compare-and-set: core 1's walk is cancelled, and the
   follower waits for a walker of its own, so it would walk alone and log an
   update that core 1's compare-and-set then makes stale. The model then made
   the cancel look at the leader flags again. Review case AR-3 has since
   dropped the exemption, and the follower now keeps following the cancelled
   leader, so this case is covered by ``FOLLOWERS_STAY``.

AR-1 (``ZERO_QUOTA_TAKES_FREE``, allocation run)
   Core 0 at CORE_QUOTA 1 and core 1 at CORE_QUOTA 0 share a partition of
   maximum 2. Core 0 walks one miss and has a second one waiting, and core 1
   misses. Core 0 is at its quota while core 1 waits, and core 1 is not below
   its quota while core 0 waits, so neither entry is eligible and the second
   walker stays idle for as long as core 0 keeps a miss waiting.

AR-2 (``PART_QUOTA_AT_LEAST_ONE``, partition and allocation runs)
   Core 1 waits in a partition with quota 0 and maximum 1, and core 0 waits
   in a partition below its quota of 1. The first partition cannot grow while
   the second waits below its quota, so core 1's miss is not eligible for the
   free walker, and a partition that keeps waiting below its quota holds it
   off for as long as it does.

AR-3 (``LEADERS_NOT_EXEMPT`` and ``FOLLOWERS_STAY``, leader and main runs)
   With the exemption, core 1 at CORE_QUOTA 0 holds the only walker for a walk
   that core 0's transactional miss follows, and core 0's second miss waits
   below its quota of 1 with no victim. Without the followers staying, in the
   main run a leader at CORE_QUOTA 0 walks, another core's transactional miss
   follows it, and a third core waits. The leader's walk is flagged as beyond
   its quota, a command marks it stale and releases its walker, and the
   follower takes that walker while the leader's entry waits again. In the
   leader run the same happens when the L2 sends the leader's offered result
   back to waiting.

AR-4 (``WAIT_BELOW_BY_CORE_QUOTA``, allocation run)
   Core 0 (CORE_QUOTA 2) holds one walker in partition 0 (quota 1, maximum 2)
   and has a second miss waiting. Core 1 (CORE_QUOTA 0) waits in partition 1
   (quota 1, maximum 1). Counting core 1's miss, partition 1 waits below its
   quota, so partition 0 cannot grow and core 0 has no swap. Core 1 is held
   off by core 0, which is below its quota, and the second walker stays idle.

Rules
-----

Writing the models forced these decisions. They are phrased as rules of the
specification.

#. A core takes no commit decision while one of its conflict verdicts waits
   for its merged result.
#. A core's snoop check is held from the cycle in which its commit decision
   is taken through the commit cycle. A snoop is judged wholly before or
   wholly after the commit point.
#. From the commit cycle until the read-set clear has landed, a read-set hit
   is not a conflict.
#. A merged result that names a committed entry frees it only if the entry
   still holds that committed line. An entry freed by its WriteBack completion
   and taken again is left alone.
#. skh_mport collects every core's verdict before any core acts. If any
   verdict is RETRY, the SRSP is RETRY, no committed entry gives data or is
   freed, and only the conflicts of cores not holding the token abort.
#. Each core acts on the merged result of a snoop before it checks the next
   snoop for the same line, and the home sends no new snoop for a line until
   every core has taken the previous merged result.
#. The home collects every L1 data cache's invalidation answer for a line
   before it sends the SnpUnique for that line to the block.
#. On RETRY the home puts the retried request behind every other request
   queued for that line, the holder's own included, before it snoops for it
   again. A retried request keeps its REQ credit and its place in the home,
   so a retry never waits for room.
#. A snoop is the core's own only when it names agent c (the block's side of
   core c) and is for core c's own write-set ReadUnique. Such a snoop is
   exempt from the read-set and speculative write-set checks. Requests of core
   c's L1 data cache (agent 8 + c) and of core c's walkers and A/D updates
   (CAS, ReadOnce) are checked like any other agent's. Because SNP names only
   the agent, skh_mport never has a CAS of core c and a write-set ReadUnique
   of core c outstanding to the same line at once, so skh_txset tells them
   apart by its pending entry.
#. A committed or draining write-set line is checked for every snoop,
   whoever the requester is, and answered with its data.
#. A plain access by core c to a line in its own speculative write set, or a
   plain store or CAS to a line in its read set, aborts core c's transaction
   with the conflict reason.
#. An entry with a ReadUnique outstanding at an abort stays allocated,
   orphaned, until its response arrives and is dropped. A store to a line
   with an orphaned or draining entry waits until that entry is freed.
#. An abort taken at a clock edge wins over a transactional request accepted
   at the same edge, which is answered with the aborted flag.
#. A ReadOnce is ordered at the snoop checks, and may return the value from
   before a commit that completes while its snoop is in flight.
#. The snoop-delay limit applies to each holder transaction, and a request
   is retried by one holder only. The retry table of the token unit makes a
   later holder abort rather than retry a request that an earlier holder
   retried, so a request's total wait after its first RETRY is bounded by the
   limit plus one home re-snoop interval and one snoop latency.
#. A grant that sees no BEGIN within the grant timeout is released together
   with the core's token request.
#. A leader's walk has no exemption from cancellation. A transactional
   following entry of another core keeps following its leader when the
   leader's walk is cancelled, given up or sent back to waiting, so no check
   made when a victim is registered has to see a follower that joined later.
