Test plan
=========

The top-level testbench (``tb_top``) drives every port of ``skh_top`` from
behavioral models and checks every answer against a transaction-level
reference model. It is written from the interface specification alone. A test
is one ``+TEST=`` name, run on a fixed seed from the regression list with the
checkers bound and a cycle watchdog, and it passes only if it prints its PASS
line with no error.

Testbench
---------

The bench is made of these parts:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - what it does
   * - home
     - The shared L2 and memory. It serializes requests per line, keeps a
       directory of the agents that hold each line, snoops the block for every
       request except a WriteBack (the block's own requests included), hands
       out REQ and WDAT credits, applies the link reset rule, puts a retried
       request behind every other request of its line, and ignores a
       WriteBack from an agent that no longer owns the line.
   * - L1 data caches
     - One coherent agent per core (agent 8 + core) with shared and owned
       lines, ReadShared for loads, ReadUnique for stores and compare-and-swap,
       and WriteBack on eviction. Before the home sends a SnpUnique for a line
       to the block, every cache has given the line up.
   * - core models
     - The translation side issues lookups on both DTLB lanes and the ITLB.
       It changes ``ctx_i`` only while no lane presents, and presents the
       first lookup of a new context a cycle after driving it, since the
       block translates with the value of the cycle before acceptance. Every
       later lookup waits that cycle too, until the lanes drain, so lookups
       queued a cycle apart are still presented a cycle apart. In reset it
       drives the context of its first queued lookup.
       The transaction side issues BEGIN, END, ABORT and TEST, transactional
       accesses on both lanes, and plain loads and stores through the core's
       data cache. A CACHE answer is followed by a read of the core's own data
       cache. Accesses to one line keep program order across the lanes: a load
       waits for the answer of an older store to its line, and a store waits
       until older loads of its line have read the data cache. Two loads, or
       stores to different words, may go together. The core drops what it had
       not yet presented when its transaction aborts.
   * - snooping agent and probe
     - Other agents of the cluster. The probe makes single ReadOnce or
       ReadShared requests for a test.
   * - translation model
     - Predicts every translation and fault from the page tables in memory.
       A test changes a PTE through the model, which keeps every value the
       PTE has held. The change becomes the only visible value at the
       acknowledge of the last shootdown that covers it, so a lookup accepted
       before that acknowledge may get any value written by its answer, and
       one accepted later must get the new one (invariant 3). Every lookup
       of every test is checked this way.
   * - shootdown drivers
     - One per core, with one command outstanding. They check that ready
       stays low until the acknowledge, that no acknowledge comes without a
       command, that the error bit is set for the reserved types alone and
       that a command presented in the first cycle after reset is taken. They
       keep the latency of every type from acceptance to acknowledge.
   * - mark tracker
     - Keeps the translations each transactional attempt has marked. A
       command in flight may abort any attempt holding a matching mark with
       reason 2. At its acknowledge, an attempt that marked a matching
       translation before the command was accepted, or that got the old
       translation, must abort within 16 cycles and must never commit
       (invariant 1). An attempt whose END was already taken may commit,
       because its commit point can come before the apply cycle.
   * - transaction model
     - Keeps the architectural memory, updated by plain stores when the owning
       cache writes and by a transaction when its END is answered committed. It predicts every
       operation answer, every commit and every abort reason with its code and
       retry hint. It checks every transactional read against memory at the
       commit point (with the transaction's own earlier stores on top), every
       plain load at the time it is read, and, after everything has drained,
       every line it has seen against the home's memory.

In directed tests the model is strict. A snoop that hits a line whose access
was answered before the snoop was sent, while END has not been presented, is
a certain conflict, and the predicted abort must come. For a written line this
holds only once the home has granted the core's ReadUnique, because a snoop
ordered ahead of that ReadUnique may or may not be judged a conflict. A snoop
that races END or an insert only allows a conflict. Random tests allow every
conflict and rely on the read checks, the memory comparison and their own
counters.

The model takes the read-set set of a line from the low four bits of its line
address (address bits 9:6). ``tx_read_capacity`` does not depend on that
choice, but ``tx_read_set_full`` does.

The model counts the pages that a transaction's lookups have marked in each
TLB. A lookup of a new page while all 48 DTLB (or 32 ITLB) pages are counted
only allows the TLB-capacity abort when it is accepted. The abort is predicted
once the lookup is answered with a translation or aborted, and a fault answer
withdraws it, because a faulting lookup takes no entry. A fault answer also
drops a page that no translation of it has counted. A store to a page that
only loads have marked may fail the D check of that entry and refill into an
entry of its own, so with a full TLB it allows the abort in the same way and
predicts it only when it is answered aborted.

Transaction tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``tx_visibility``
     - Stores of 1, 2, 4 and 8 bytes on both lanes, forwarding of stored and
       filled bytes (DATA), CACHE for a line not written, and the committed
       data seen by plain loads of every core and by another core's transaction.
     -
   * - ``tx_dual_lane``
     - Both lanes on one line in the same cycle: two loads of a new line,
       stores to two words of a new line, and stores followed by loads of the
       same words. Everything commits and reads back right.
     -
   * - ``tx_conflict``
     - Read set against a plain store, speculative line against a later
       transactional store with each core first, speculative line against a
       plain load, read set against a transactional store. Each aborts the
       earlier transaction with reason 1 and retry hint 1, and the requester's
       data wins. Two readers both commit, and a ReadOnce takes nothing from a
       speculative line.
     -
   * - ``tx_read_capacity``
     - Eight lines of one read-set set commit, a ninth aborts with reason 4
       and no retry hint, and END after it answers not in a transaction.
     -
   * - ``tx_read_set_full``
     - 128 consecutive lines fill every read-set set and commit.
     -
   * - ``tx_write_capacity``
     - 32 written lines commit while stores of every size keep landing on
       them as their fills return at full RSP rate, and every byte reads back
       right. In a second transaction the 33rd written line aborts with
       reason 5.
     - DR-9
   * - ``tx_tlb_capacity``
     - 48 marked DTLB and 32 marked ITLB translations commit, the 49th DTLB
       and the 33rd ITLB translation abort with reason 6.
     -
   * - ``tx_nesting``
     - BEGIN to depth seven with TEST at each level, END back down and commit.
       An eighth BEGIN answers aborted at depth 0 with reason 8, and none of
       its stores reach memory.
     -
   * - ``tx_explicit``
     - ABORT codes 0x00, 0x01, 0x7F, 0x80, 0xC3 and 0xFF give reason 11 with
       that code and the retry hint from bit 7, at depth 1 and 2.
     -
   * - ``tx_outside``
     - END and ABORT outside a transaction answer not in a transaction, TEST
       answers OK at depth 0, a transactional access answers ABORTED, a
       transactional lookup answers aborted, and none gives an abort event.
     -
   * - ``tx_lookup_fault``
     - A faulting transactional DTLB or ITLB lookup gets its page fault and
       aborts the transaction with reason 9.
     -
   * - ``tx_commit_window``
     - A SnpShared or SnpUnique to a written line and a SnpUnique to a read
       line, swept from three cycles before END to 14 cycles after it. Each
       snoop is judged wholly before the commit point (abort, old data) or
       wholly after it (commit, new data), and the sweep must see both.
     - DR-12, 2R-1
   * - ``tx_drain_snoop``
     - Plain loads and ReadOnces of twelve lines just committed, while their
       WriteBacks drain slowly. Every answer carries the committed data.
     - 2R-6
   * - ``tx_orphan_unique``
     - ABORT with eight ReadUniques outstanding behind a 250-cycle home, then
       a transaction on other lines that reads their unwritten bytes. Its
       lines hold memory's data and no transaction id is reused while its
       request is outstanding.
     - DR-3
   * - ``tx_mem_error``
     - An error on beat 0, beat 1 or both of a ReadUnique aborts with reason
       10 and no retry hint, END answers aborted, and the retry commits.
     -
   * - ``tx_reset``
     - Reset with a transaction open on every core, then reset with 16
       committed lines held back from draining. No abort event follows a
       reset, TEST answers depth 0, the lines that had not drained are lost
       as specified, and a transaction presented right after reset commits.
     - DR-4
   * - ``tx_own_load``
     - A core's plain load of a line that its own committed transaction has
       not drained (the home holds the REQ credits back) is answered with the
       committed data.
     - 2R-6
   * - ``tx_cache_race``
     - Read-only transactions on lines that another core keeps storing to
       and a third core keeps loading. Every committed read matches memory
       at the commit point.
     - 2R-2
   * - ``tx_lane_same_line``
     - Pairs accepted in one cycle on lanes 0 and 1 (the core model presents
       them together), in every combination of load and store, to one word,
       one line and two lines that the write set does not hold yet. A lane-1
       load sees the lane-0 store, a lane-0 load does not see the lane-1
       store, and everything reads back right. 32 pairs of stores to one new
       line each commit, 30 such pairs and a pair of two new lines commit,
       and 31 pairs and a pair of two new lines abort with reason 5.
     -
   * - ``tx_snoop_data_pin``
     - A probe's ReadOnce, ReadShared or ReadUnique reaches the home ahead of
       the WriteBack of a line just committed, while the next transaction's
       stores to both beats of that line wait for its entry. The WriteBack is
       held back by WDAT credits, goes out freely, or has its completion held,
       and the snoop is swept over it. The snoop gets ACK_DATA in two
       consecutive beats with the committed line. After SnpOnce the stores
       wait for the WriteBack completion. After SnpShared or SnpUnique with no
       WriteBack sent, the entry is freed at the snoop and the stores take a
       new one at once. With the WriteBack already out either order is
       accepted and counted. A snoop after the WriteBack completion gets ACK.
       In overlap rounds the home lets the snoop go once the WriteBack is
       performed and sends WriteBack done 0 to 20 cycles after it, alone or
       behind three more snoops of committed lines, so the entry is freed
       while its data is read out, and the data must still be the committed
       line. Both transactions commit and memory ends right.
     -
   * - ``tx_random``
     - Lock elision on 16 shared lines at 8 cores, at 2 cores, and at 8 cores
       with two REQ and two WDAT credits. Each section reads the lock, then
       makes 4 to 12 loads and increments, and takes the lock with plain
       accesses after six failed attempts. Every committed read is
       checked, memory must match the model, and the sum of all counters must
       equal the increments of the committed sections.
     -
   * - ``cov_tx_depth``
     - END, ABORT and TEST with nothing open on every core. ABORT at each
       depth from one to seven, with TEST at every level on the way up,
       answers OK at depth 0 and gives reason 11 with its code and the retry
       hint from bit 7, after which TEST answers depth 0, END and ABORT answer
       not in a transaction, and none of the stores reach memory. END from
       seven to six and BEGIN back to seven, then an eighth BEGIN aborts with
       reason 8, no code and no retry hint. A transaction begun right after
       it commits.
     -
   * - ``cov_tx_abort_cycle``
     - END, ABORT and TEST at depth two presented 0 to 23 cycles after the
       ninth line of a read-set set, so that they are taken before and after
       the read-capacity abort lands. A nested END taken before the abort
       closes one level, and every answer must be one the model allows for
       its cycle. BEGIN at depth two is swept over a conflict abort from
       another core's plain store, with the model lenient about the conflict.
       A BEGIN taken before the abort nests to depth three, one taken in its
       cycle is answered aborted at depth 0, and one taken after it starts a
       new transaction at depth 1. Each sweep must see both sides of the
       abort.
     -

Fault order and L2 latency
--------------------------

The scoreboard checks every answer against the translation model, which
orders faults as the privileged architecture does. The model's own self-test
(``refmodel``) also checks that a walker result, checked the way the L1 checks
its entry, gives the architectural answer for every walk of its random tables,
faulting walks included.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - ``fault_order_gstage_final``
     - A PTE read error at every level, or a table beyond 48 bits at every
       non-leaf level, of the G-stage walk of the final GPA (Sv39x4 and
       Sv48x4). A store to a read-only page, a fetch without X, A or D clear
       and a U-mode access to an S page give a page fault. The accesses that
       pass stage 1 get the access fault, also from both DTLB lanes sharing
       one walk. At the default build and at two cores with two walkers.
   * - ``fault_order_gleaf_wide``
     - G-stage leaves of 4 KiB and 2 MiB beyond 48 bits with W, X, U, A or D
       missing give a guest-page fault with the access's GPA, and only the
       accesses that pass the G-stage leaf get the access fault. A failing
       stage-1 check still comes first. Same two builds.
   * - ``l2_hit_burst``
     - At eight cores, another core walks six pages into the L2, then one core
       looks them up one a cycle so that its four DTLB and two ITLB miss
       buffers all miss the L1 and hit the L2. Every answer must come by
       cycle 8 from its lookup, and each latency is printed.
   * - ``l2_cap_walks``
     - One core keeps every miss buffer busy with walks (some faulting, some
       merging) far past its miss-queue cap behind a 150-cycle home, beside
       lighter traffic of the other cores. Every lookup is accepted and
       answered exactly once with the right translation.
   * - ``cov_walk_faults``
     - At every level of an Sv48 walk and of the G-stage walk of the final
       address in Sv39x4 and Sv48x4 (vsatp Bare), each case in a root entry
       of its own: an invalid PTE (all zero, or every flag but V), a pointer
       with bit 54, 59, 61, 62 or 63 set, a pointer with A, D or U set (and a
       single-stage pointer with G alone, which translates), a valid leaf,
       a leaf with W and no R, a leaf with bit 57 set, a superpage leaf whose
       low PPN bit is set, a top-level Sv48 leaf, and a pointer at the last
       level. Stage-1 cases give page faults and G-stage cases guest-page
       faults, and each answer is checked against the reference model too.

Error responses under traffic
-----------------------------

``err_random`` runs all the traffic of the random tests at once while the home
fails a random share of the block's requests. Each core keeps up to six plain
lookups of host and guest contexts in flight, with ADUE set at random over
pages whose A or D is often clear, and runs lock-elision sections on shared
lines (as in ``tx_random``) or transactions that translate and store to lines
of their own. Page tables change and shootdowns follow as in ``sd_random``.
Every few hundred cycles the home draws new error rates for PTE reads, CASes,
ReadUniques and WriteBacks, a latency of 8 to 160 cycles, response, snoop and
credit gaps, and at times holds every credit back for up to 400 cycles. It
starts with 1 to 12 REQ credits and 2 to 8 WDAT credits. With few REQ credits
the commands come less often (every 300 + 2400 / credits cycles on average),
because a walk whose re-reads take longer than the gap between matching
commands may never end.

A failed response has the error flag on its first beat, its second or both,
and carries random data, so a block that used the data would translate
wrongly. Half the failed CASes return the compare value as the old value.
The test checks the following.

* The translation model knows which PTE reads and CASes failed and when. A
  lookup whose walk reads a line with a failed read in the lookup's window may
  get the access fault of that read. A lookup whose own access needs an update
  of a PTE with a failed CAS in the window may get the fault of that CAS. One
  that needs no update of the PTE never gets it, even when its walk updates
  the PTE for another requester merged into it. A of the G-stage leaf of a
  VS-stage table page is needed by every lookup that reads through the page.
  The window is widened back by the age of the oldest lookup out, which bounds
  a walk that the lookup merged into. Some answer must need a failed read and
  some a failed CAS.
* A failed ReadUnique lets the transaction abort with reason 10, code 0 and no
  retry hint. Every committed transaction must own each line it wrote through
  a ReadUnique of its own, sent after its BEGIN, that did not fail, and some
  transaction must abort with reason 10.
* At random quiet moments the home stops failing requests and waits until
  every failed response has gone out. ERR_STATUS, ERR_ADDR_LO, ERR_ADDR_HI and
  ERR_INFO must then hold what a model of the error log gives from the failed
  responses in the order they went out, and ``irq_o`` must follow IRQ_ENABLE.
  The test clears some or all bits and writes new enables. In between,
  ``irq_o`` may be high only while an enabled bit can be set.
* A lookup that needs no entry is answered in 2 cycles, unless it was taken
  while its core's END waited, because a commit parks it.
* At the end, memory matches the transaction model, every elided increment is
  in memory once, the commit, abort, PTE-read and shootdown counters match the
  bench's counts since the last reset, the home holds its four SNP credits,
  and the block has its whole REQ credit count outstanding at once when every
  core stores to enough fresh lines against a 400-cycle home.

Traffic stops after 25 sections a core or 80,000 cycles
(``+SECTIONS``, ``+TRAFFIC_CYCLES``), and every section must then end within
60,000 cycles. ``+RESETS=n`` resets the block n times at random moments, and
then the counters count from the last reset, the error log starts empty, and
lines lost at a reset are taken from memory. ``+ERR_READ``, ``+ERR_CAS``,
``+ERR_UNIQUE`` and ``+ERR_WB`` set the highest error rates in percent (6, 40,
10 and 10), and ``+ERR_BEATS`` picks the failed beats (1 the first, 2 the
second, 4 both). ``+ERR_REAL_DATA`` sends the real data with a failed
response, and ``+ERRDEBUG`` prints every failure the home picks.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - build and arguments
   * - ``top_err_random``
     - default build
   * - ``top_err_random_resets``
     - default build, three resets
   * - ``top_err_random_resets_151``
     - the same on another seed, on which a transactional lookup that faults
       is answered aborted
   * - ``top_err_random_c2``
     - two cores, 30 sections a core
   * - ``top_err_random_c2_l512_w2``
     - two cores, 512 L2 TLB entries and two walkers, 30 sections a core

Shootdown and walk-cache tests
------------------------------

These run the shootdown port group of every core. Page-table changes are made
by the test and followed by the commands that cover them in every context
that uses the table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``sd_types``
     - Every type from ADDR_ASID to GLOBAL, for the host and for a guest, on
       a 4 KiB page and a 2 MiB page. Every L1 holds the old page, the leaf is
       remapped, and after the acknowledge every core gets the new page. A
       remapped G-stage page is shot down by GPA. Runs at 8 and 2 cores.
     -
   * - ``sd_reserved``
     - Types 6 and 7 are acknowledged with the error bit, and an L1 entry
       whose PTE changed still hits with the old page after them. So it does
       after ADDR_ASID and ASID of another ASID, and after ADDR_ASID, ADDR,
       ASID, VMID and GPA of a guest. A covering ADDR_ASID then gives the new
       page.
     -
   * - ``sd_latency``
     - Every core translates at full rate against a 60-cycle memory while
       each issues ADDR_ASID, ADDR, ASID and VMID commands. The maximum
       latency of each type is printed and must stay within 48 cycles
       (ADDR_ASID, ADDR) and 120 cycles (ASID, VMID).
     - DR-8
   * - ``sd_wcache_reads``
     - Repeated walks in one Sv39, one Sv48 and one nested Sv48 over Sv48x4
       address space, one at a time, with the ReadOnce requests of each walk
       counted and printed. A nested walk must never need more than 24. A new
       level-1 table shot down by ADDR_ASID and a G-stage page shot down by
       GPA must not be served from the walk caches afterwards.
     -
   * - ``sd_wcache_modes``
     - Nested walks of eight neighbouring pages, Sv39 over Sv48x4 and Sv48
       over Sv39x4, one at a time. Every walk after the first must make
       exactly two reads (the stage-1 leaf and the final G-stage leaf), as in
       the example of the walk-cache section of the interface specification,
       which needs G-stage entries tagged with the G-stage mode.
     -
   * - ``sd_stale_walk_progress``
     - ADDR_ASID commands every 100 cycles into one 1 GiB region while
       another core misses on 300 valid Sv48 pages there, one at a time.
       Every miss must be answered within the 2,000 cycles that the interface
       specification gives (``+SD_BOUND``), because a stale walk whose PTEs
       did not change carries on. The ``_4`` line keeps four misses in flight,
       whose walks read the same PTE lines, which the home serializes.
     - 2R-3
   * - ``sd_walk_after_ack``
     - The home holds the answer of a walk's leaf read, taken before the leaf
       was remapped, until the covering command has been acknowledged. The
       walk's result must not be used by a later miss of another core, nor
       filled, so every core then gets the new page.
     -
   * - ``sd_fill_race``
     - As above, with the answer let go at once and the command presented 0
       to 15 cycles later, so that the apply cycle meets the fill.
     -
   * - ``sd_tx_mark``
     - ADDR_ASID of a marked page aborts with reason 2, while a transaction
       that did not mark that page, or runs in another ASID, commits. GPA
       aborts a transaction of its VM and not one of another VM or of the
       host. An ASID command after a remap aborts the transaction that marked
       the page, and the page is then new.
     - DR-15
   * - ``sd_commit_race``
     - A command for a marked page swept from 12 cycles before END to 24
       after it, with the written line already owned. Each transaction
       commits or aborts with reason 2, and the sweep must see both.
     - DR-12
   * - ``sd_reset``
     - Reset while commands are outstanding on every core, three times. A
       lost command is never acknowledged, and the command presented in the
       first cycle after reset is taken and acknowledged.
     -
   * - ``sd_all_cores``
     - Every core presents a command in the same cycle, of mixed types with
       page-table changes, under full translation load, twelve times.
     -
   * - ``sd_random``
     - The random translation test with a page-table change or another
       command every 300 cycles on average (``+SD_EVERY``), never closer than
       150 cycles, so that walks can finish between matching commands. A change remaps a
       leaf, flips V, W, X or U, or puts in a new level-1 table, and is
       covered by ADDR_ASID, ADDR, ASID, VMID or GLOBAL in the host, in every
       guest and in a guest with a Bare G-stage. With guests, some changes
       remap a G-stage leaf of the data region and are covered by GPA. The
       other commands are GPA, reserved types and commands for an unused VM.
       Runs at every corner.
     -
   * - ``sd_tx_random``
     - Every core runs transactions that make one to six transactional
       lookups and up to four accesses to its own lines, while the tables of
       those lookups change as in ``sd_random``, every 150 cycles on average. Some transaction must commit
       and some must abort for a shootdown. Runs at every corner.
     -
   * - ``sd_token_holder``
     - Cores 0 and 1 abort on conflicts until core 0 gets the token hint.
       Core 0 marks a page and is shot down, aborts with reason 2 and gives
       up the token, and core 1 then commits.
     -

   * - ``sd_flood_other_ctx``
     - ASID and VMID commands for one guest context, posted by every core
       with a chance of 1% a cycle while it has none outstanding, as in
       ``sd_latency``. The flooded context makes no lookups, so no walker is
       held by a walk that the commands match. Three cores in
       another VMID replay the same lookups without commands and under ASID
       and VMID commands, and their 99th-percentile latency may rise by at
       most 25%. Then three cores in another ASID of the same VMID join them
       and replay theirs without commands and under ASID commands alone, since
       the VMID commands would match them, with the same limit.
     -
   * - ``sd_flood_walking``
     - The same flood and limits, while cores 0 and 1 also walk in the
       flooded context one miss at a time, as every core translates in
       ``sd_latency``. Their walks are made stale again and again and hold
       walkers meanwhile.
     -

Protocol cases
--------------

These are the directed cases that the protocol models turned up (see the
protocol models document, section Counterexamples). The home can hold a line's
block requests, delay the data caches' invalidation answers and log the
requests it sees. It cannot hold a merged result, which stays inside the
block, so the cases that need one sweep the snoop over the commit instead.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``pc_commit_vs_verdict``
     - Core 1's transactional ReadUnique of a line that core 0 commits,
       swept from 14 cycles before END to 8 after it (commit_vs_verdict and
       snoop_in_decision_cycle). An abort leaves core 1 reading the old value,
       a commit hands core 1 the committed one, and the sweep must see both.
     - 2R-1, DR-12
   * - ``pc_read_set_after_commit``
     - A SnpUnique to a read line 0 to 12 cycles after END. A committed
       transaction gets no abort event, and the transaction begun right after
       it commits.
     - DR-12
   * - ``pc_stale_cache_read``
     - The data caches answer invalidations 10 cycles late while core 0 reads
       X and Y that core 1 writes together, with core 0 starting from 0 to 200
       cycles later. Core 0 never commits the old X beside the new Y, and some
       of its transactions must commit.
     - 2R-2
   * - ``pc_own_cache_speculative_line``
     - A core's plain load of a line in its own speculative write set aborts
       the transaction with reason 1 and reads the old data.
     - 2R-6
   * - ``pc_read_once_during_commit``
     - A walk of core 1 reads a page-table line that core 0's transaction
       writes, swept over END. The translation is right, core 0 commits and
       memory ends with its value.
     -
   * - ``pc_orphan_entry``
     - The home holds core 0's ReadUnique of X while a conflict on Y aborts
       core 0 and the retry stores X again. The retry waits for the orphaned
       entry, takes X with a new ReadUnique and commits.
     - DR-3
   * - ``pc_drained_entry_result``
     - Core 1's store meets a line that core 0 has just committed, while
       core 0 stores the line again at once. Both stores end in memory.
     -
   * - ``pc_store_waits_for_drain``
     - The home holds core 0's WriteBack of X. Core 0's next store to X sends
       no ReadUnique until the WriteBack is let go, then commits after it.
     -
   * - ``pc_abort_same_edge``
     - A store to a new line presented from two cycles before to eight after
       a conflict abort. A store answered ABORTED sends no ReadUnique.
     -
   * - ``tx_abort_lookup_edge``
     - A transactional DTLB lookup presented from four cycles before to six
       after an explicit ABORT, on a page the L1 holds and on a new page. Each
       is answered once, either translated or aborted with no address or
       fault, some of each, and a new transaction then translates the page
       and commits.
     -
   * - ``pc_retry_with_committed_data``
     - Core 0 holds X committed, its WriteBack kept back for want of WDAT
       credits. The holder stores a word of X, whose ReadUnique waits at the
       home, and reads it back, and core 1 reads X. The probe's SnpUnique of
       X must get RETRY, core 1 must abort with reason 1, and neither the
       holder nor core 0's open transaction may abort. The next snoop, for
       the holder's own ReadUnique, must get the committed line's data, and
       core 0's WriteBack must never reach the home. The holder commits
       within the delay limit and the probe gets the last committed line.
     - DR-6
   * - ``pc_retry_to_back``
     - The holder reads the lock word of X and core 0's plain store to it is
       retried. The holder then stores a data word of X, with its ReadUnique
       sent after the RETRY in one round and queued behind the store before
       it in the other. The home must snoop for and answer the holder's
       ReadUnique before it snoops again for the store, and the holder must
       commit within the delay limit. With the home model changed so that a
       retried request keeps its place, both rounds fail (the holder aborts
       at the limit). With the retried request put back only at the RETRY,
       the first round fails on the order. At two and eight cores.
     - DR-7
   * - ``pc_own_walker_cas``
     - With ADUE set, the home holds a plain walk's read of a leaf PTE with A
       clear while a transaction of the same core stores the PTE beside it in
       that line and reads it back. Then it holds the transaction's
       ReadUnique for 300 cycles and sends that ReadUnique's snoop 200 cycles
       late. No CAS of the core may go out while that ReadUnique is
       outstanding. The CAS that follows must abort the transaction with reason 1, the lookup
       must get its page, and memory must hold the PTE with A set and not the
       store.
     -

The case own_cache_committed_line is ``tx_own_load``. The cases
delay_limit, delay_per_holder and grant_timeout are ``token_delay_limit``,
``token_successive`` and ``token_grant_timeout`` below. The cases
retry_with_committed_data and retry_to_back need the token, so the holder
first reaches the threshold with conflict aborts on fresh lines, and the
RETRY monitor of the token tests below runs with them.

The translation tests of the regression list keep running with the
transaction units in place. ``idle_ports`` sends shootdown commands beside
lookups and checks that each is acknowledged within CORES+5 cycles, and that
an APB read of ID returns 0x534B4801 with no error.

``port_widths`` compares the width of each of the 99 ports of ``skh_top`` with
the port tables of the interface specification (sections Clock, reset and
parameters, and Ports). A per-core port must be CORES times its width in the
table, and a DTLB or transactional-access port 2*CORES times. The test fails
on any difference. A narrowed input that the block ignores (``pprot_i``, for
example) changes no answer, so the other tests cannot see it. The list of
ports is kept by hand from the tables, so a port added to ``skh_top`` and to
the specification needs a new line in the test. It makes no lookups and runs
at the default build and at two cores with two walkers.

Token, register and isolation tests
-----------------------------------

The transaction model follows each core's count of conflict aborts and
predicts the token hint of every abort event. The count saturates at
TOKEN_THRESHOLD and only a commit clears it, and the holder's own aborts do
not count. A BEGIN presented within GRANT_TIMEOUT of the core's request is
taken to be the holder's, and a conflict at the holder is never a certain
abort. In every token test and in the fairness runs a monitor on SNP and SRSP
checks that no request gets RETRY later than SNOOP_LIMIT cycles after its
first RETRY, and that each retried request gets another response within
L + S + P cycles of its first RETRY. S is the longest re-snoop interval seen
so far and P the latency of the closing snoop. In the fairness runs the model
allows a conflict for an insert up to 64 cycles after a snoop of its line
(eight elsewhere), because RETRY traffic keeps snoops queued in the block
that long.

Registers are read and written through an APB4 master in the bench, with
random PPROT, wait states up to 16 and a transfer that reset cuts off left
unanswered. The register map test compiles ``include/skh_regs.h`` into the
bench through DPI-C and checks every offset it gives against the register map
of the specification.

The walker tests count the ReadOnce requests that the home holds for each
core. The home gets 63 REQ credits there, so a walker that a core holds always
has a read out except for a few cycles between two reads. A core with more
lookups out than reads out for 16 cycles has a miss waiting for a walker. A
quota test fails if the other side never waited below its quota, because the
quota was then never put to work.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``fair_target``
     - Eight cores run sections of 4 to 12 accesses (loads, and increments as
       a load and a store) over 16 shared lines for 200,000 cycles, each
       section retried until it commits. Every core must complete at least
       60% of its equal share (total sections divided by the cores), and the
       counters in memory must equal the committed increments. The test prints
       each core's sections and the lowest share.
     -
   * - ``fair_token_off``
     - The same run with TOKEN_THRESHOLD written to 0 over APB. It reports the
       lowest share but does not fail on it, so the token's effect can be
       seen. It still fails on any model or memory error.
     -
   * - ``token_all``
     - Every core reaches the threshold at once, the abort event carries the
       token hint on exactly the threshold-th conflict abort, and every BEGIN
       then waits. The holders follow one another round-robin, each BEGIN
       answered only after the previous holder's END. Each holder retries the
       probe's ReadUnique of its read line and commits, and the probe then
       reads the committed data. At two and eight cores.
     -
   * - ``token_capacity``
     - Two cores request the token. The holder aborts with reason 4 and no
       token hint, the other core is granted within 40 cycles, and the former
       holder's next BEGIN does not wait and its transaction aborts on a
       conflict without RETRY. At two and eight cores.
     -
   * - ``token_delay_limit``
     - The holder keeps a transaction open while the probe's ReadUnique of
       its read line is retried. The holder aborts with reason 1 no earlier
       than SNOOP_LIMIT cycles after its first RETRY and within 64 more, and
       the request completes. At two and eight cores, and with SNOOP_LIMIT
       written to 16.
     -
   * - ``token_grant_timeout``
     - A core requests the token and never begins. Another core's BEGIN is
       answered once the unused grant is withdrawn, GRANT_TIMEOUT cycles
       after the first request (within 40 cycles), and the idle core's next
       BEGIN does not wait. At two and eight cores, and with GRANT_TIMEOUT
       written to 200.
     - DR-13
   * - ``token_reset``
     - Reset while one core holds the token and another waits in BEGIN. The
       waiting BEGIN is never answered, and after reset neither core waits or
       holds the token. At two and eight cores.
     -
   * - ``token_successive``
     - The first holder retries the probe's ReadUnique three times and
       commits. The next holder reads the line at once, and the next snoop
       for the waiting request aborts it with reason 1 instead of a second
       round of RETRY. At two and eight cores.
     -
   * - ``reg_map``
     - Every offset of the register header against the register map, the
       header's field macros and abort codes, every register's reset value,
       RO registers refusing writes unchanged, RW registers keeping exactly
       their field bits, W1C bits staying clear, and every other word address
       (core slots at or above CORES among them) refused on read and write.
       At eight cores, and at two cores with two walkers and 512 entries.
     -
   * - ``reg_access``
     - All 16 PSTRB patterns on four RW registers, address bits 1:0 ignored,
       exactly one wait state on every transfer, reset in the setup phase and
       in the access phase of a write (the transfer is never answered and the
       register holds its reset value), and transfers started in the first
       cycle after reset.
     -
   * - ``reg_counters``
     - A short run of lookups to fresh pages (each exactly one walk) and of
       transactions that commit, abort explicitly, overflow a read-set set,
       nest too deep and conflict. Every COUNT register must equal the counts
       of the core models and the transaction model, with walk reads counted
       from the ReadOnce requests on REQ. Walk cycles must lie between the
       cycles the core's reads spent at the home and the summed latency of
       its lookups. A strobed write clears only its bytes, and a full write
       clears the counter. Saturation is not reached. At two and eight cores.
     -
   * - ``reg_errors``
     - A PTE read error gives an access fault and logs its line, kind and
       core. A ReadUnique error behind it sets its own bit and the overflow
       bit and leaves the log. ERR_STATUS clears bit by bit on W1C, the log
       takes a fresh error once every error bit is clear, and ``irq_o``
       follows ERR_STATUS and IRQ_ENABLE.
     -
   * - ``quota_cores``
     - One core floods misses on all three lanes alone, then another core
       starts. From then on the first core never holds more than its quota of
       two walkers for longer than a home round trip while the other waits.
       At two and eight cores.
     -
   * - ``quota_parts``
     - Two guests in partitions 1 and 2, each with PART_QUOTA 2 and the core
       quotas raised to 15, flood nested walks. Neither partition holds more
       than two walkers for longer than a home round trip while a core of the
       other waits. At two and eight cores.
     -
   * - ``quota_change``
     - CORE_QUOTA of a flooding core is lowered from 4 to 1 while its walks
       are in flight. From then on the core holds at most one walker, beyond
       reads already out, while another waits. At two cores, because at eight
       cores the miss queue's cap for each core can keep it below four walkers.
     -
   * - ``quota_zero``
     - Every lookup must be answered in bounded time whatever the quotas hold.
       CORE_QUOTA of both cores is written with 0 (it must read back 0), and
       each core then misses on four fresh Sv48 pages in the same cycle. Each
       lookup must be answered with the reference model's translation within
       twice the time of the round's eight walks run one after another. One
       walk alone takes about 282 cycles at the home's latency of 60 by the
       Timing section, so the bound is 4,512 cycles. Lookups still open at the
       bound fail with their core and address, and the quotas are then put
       back to 2 (or the block is reset) to release them. Then one core at
       quota 0 beside the other at 2, both ways round, under the same bound,
       and last the reset quotas with fresh misses and the same pages again.
       At two cores. It fails and is listed as a known failure, because two
       waiting cores at quota 0 never become eligible. In
       ``make test T=top_quota_zero_c2`` 7 of the 8 lookups were still open
       at the bound, and all 7 were answered within 495 cycles of the quotas
       going back to 2. The rounds with one core at 0 and with the reset
       quotas passed.
     -
   * - ``mask_change``
     - The host partition's way mask goes from 0x0F to 0xF0 while a walk is
       in flight. Pages filled under 0x0F survive 64 fills of the same set
       under 0xF0, and the page of the walk in flight, whose fill starts after
       the write, does not. A first round under one mask shows that the same
       fills evict every page.
     -
   * - ``reg_walk_max``
     - The walker maximum in PART_QUOTA bits 11:8 of every partition: reset
       value WALKERS beside quota 8, every value from 0 to 15 written with a
       quota beside it (0 reads back 1, above WALKERS reads back WALKERS, and
       a quota of 0 reads back 1), and
       byte strobes that write the maximum or the quota alone. The header's
       PART_QUOTA field macros are checked in ``reg_map``. At 6, 8 and 2
       walkers.
     - IR-3
   * - ``csr_directed``
     - The register block alone, in its unit bench, with every expected value
       taken from the register table. Reset values of every register and
       counter, all ones and all zeros written to every RW register (only the
       field bits stay), each byte lane alone, writes without strobes, the
       SNOOP_LIMIT cap judged on the merged value, every walker maximum from 0
       to 15, address bits 1:0 and all eight PPROT values. Writes to the six
       RO registers and reads and writes of unmapped words (core slots at or
       above CORES among them) give PSLVERR and change nothing. Back-to-back
       transfers keep PSEL high. The error log takes the example of the
       register description, each kind on its own, overflow, partial W1C,
       a W1C without lane 0, a new error beside a lone overflow bit, and each
       IRQ_ENABLE bit alone. Every counter of every core gets its own number
       of events, a read includes an event of the cycle before its setup
       phase and not one of the setup phase, a clear drops the events of its
       own cycle, counters stop at 0xFFFFFFFF (by one event and by several
       walkers a cycle) and strobed clears of a full counter keep the other
       bytes. Reset in each of the three cycles of a read and of a write
       leaves the transfer unanswered and every register at reset. At eight
       cores with six walkers and 2048 entries, two cores with two walkers and
       512 entries, and five cores with eight walkers and 1024 entries.
     -
   * - ``iso_target``
     - VM A (cores 0 to 3) and VM B (cores 4 to 7) are Sv39 guests over
       Sv48x4 in partitions 1 and 2, with split way and group masks, all
       written over APB. The partition quotas are two walkers for VM A, four
       for VM B and 0 for the host partition 0, and every partition's walker
       maximum is written equal to its quota, as a host that wants its tenants
       isolated would program it. The host partition so reads back quota 0
       and maximum 1, with its masks at reset, and partition 3 keeps quota 8
       and maximum WALKERS. The test prints these settings. Both phases use
       the same partition map and settings. VM B replays the same list of
       lookups in both phases (85% on 24 hot pages, one outstanding a core)
       and runs small transactions with one transactional lookup each. In the
       second phase VM A keeps six lookups a core outstanding on fresh pages
       and shoots down one of its pages every 100 cycles. VM B's
       99th-percentile latency may rise by at most 25% over the first phase,
       and no VM B transaction may abort. The test needs the shootdown driver
       of the core models and fails at once without it.
     - DR-10, DR-11
   * - ``iso_shared``
     - The same workload and settings with every walker maximum left at
       WALKERS, so the VMs share the walkers. The rise is printed but not
       judged. The test still fails on any model or data error and on a VM B
       abort.
     -
   * - ``walk_max_share``
     - Partition 1 (two cores) floods with maximum 2, partition 2 (four
       cores) floods with maximum WALKERS, and partition 3 (two cores) stays
       idle, then floods too. Core quotas are 15 and partition quotas 8.
       Partition 1 never holds more than two walkers, and no walker stays idle
       for longer than a home round trip while partition 2 or 3 has more
       misses that can hold an entry than walkers. Partition 1 must reach its
       maximum, partition 2 must reach WALKERS - 2, and partition 3 must get a
       walker.
     - IR-2
   * - ``walk_max_host``
     - VM A and VM B in partitions 1 and 2 with quota and maximum 2 and 4, so
       the tenants together may take every walker, and the host partition 0
       at its reset quota and maximum. Both VMs flood. From 3,000 cycles on,
       when the tenants' walk caches are warm, every host miss must be
       answered within twice its latency alone plus 100 cycles, and neither
       VM may hold more walkers than its maximum. Then the host's quota and
       maximum are written as 0, which stores quota 1 and maximum 1, and two
       more host misses must be answered. Their latency is printed, and
       ``ar_host_quota`` judges the host's turn under a flood.
     - IR-3
   * - ``walk_max_lowered``
     - Partition 1 floods alone and takes the walkers, then its maximum is
       written down to 2 while partition 2 starts. Nothing is cancelled, so
       reads out at the home never exceed the walkers held. Partition 1's
       reads never pass what it held at the write and stay at two or below
       over the last 1,000 of 4,000 cycles while it still floods. Partition 2
       reaches WALKERS - 2, and partition 1 grows past two once its maximum is
       raised back to WALKERS.
     -

Following entries
-----------------

A miss that finds an entry of its address space and page but cannot merge
into it follows that entry, and is answered by an L2 lookup once the leader
has been filled. These tests count the walker's ReadOnce requests at the
home with a request log of their own. A group's leader goes alone, and the
other misses are posted once its walk has sent its first read, so each joins
the walk or follows it. Each group uses a new address space, so the walk caches
hold nothing of it and one walk makes the reads that the translation model
gives for the page. The PTE check of the A/D tests runs in all of them.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``follow_plain``
     - Six cores miss on one Sv39 page: a load leader with a fetch, loads
       with SUM, with MXR and in U-mode (a page fault) and a plain load, and
       a store leader with loads, stores with SUM and a fetch. With ADUE set
       on a clean page the followers are answered from the L2 after the
       leader's walk, which makes the model's one CAS (A, or A and D). With
       ADUE clear on a page with A and D the misses merge. Each group makes
       exactly one walk's reads.
     - IR-1
   * - ``follow_tx``
     - Five cores' transactional misses and one plain miss of a page with A
       and D set, under a load leader and under a store leader, with and
       without ADUE. One walk's reads, no CAS, every answer right and every
       transaction commits.
     - DR-2
   * - ``follow_store_after_load_ad``
     - Under ADUE a store follows a load walk of a clean page, on another
       core or on the other lane of the leader's core, 0 to 200 cycles after
       the load's first read. The load's CAS sets A, the store's walk reads
       the leaf once more after that CAS and its CAS sets D, no CAS fails, and
       the page ends with A and D. A guest round with both stages clean ends
       with A and D in the VS-stage and G-stage leaves.
     - IR-1
   * - ``follow_leader_events``
     - The home holds the leader's leaf read while three followers queue,
       then lets it go and 0 to 15 cycles later applies an ADDR_ASID command
       with the page remapped or an ASID command that retires the context.
       For an eviction, the read of a page 16 MiB away, whose fill takes the
       one way that the host partition is given, is let go 48 to 33 cycles
       before the leader's. Every answer is checked against the model. A round with no
       event must read the leaf once, and each event must make the leaf be
       read again in some round.
     - IR-1
   * - ``follow_leader_fault_stale_cancel``
     - The leader faults (a W-only leaf), and each follower walks again and
       gets its page fault. The leader's leaf is remapped and shot down while
       its read waits at the home, the leaf is read again, and a lookup after
       the acknowledge gets the new page. CORE_QUOTA of the leader's core is
       written to 0 while four other cores flood, which cancels its walk. The
       core must hold no walker for most of the next 600 cycles, and every
       follower is answered.
     -
   * - ``follow_tx_behind_plain``
     - A transactional load or store of core 1 behind a plain load or store
       of core 0 on a clean page under ADUE. The transaction commits without
       an abort. Behind a plain store, or a load behind a load, one walk is
       made and the plain CAS is the only write. A transactional store behind
       a plain load walks for D itself, and D lands at the commit.
     - IR-4
   * - ``follow_token_holder``
     - With the walk caches warm, core 1's plain store walk of a clean page
       reads the leaf behind a 200-cycle home, and the token holder's
       transactional load of the page is posted after that read. The holder
       must be answered before the plain store. Its END commits or aborts
       with the A/D-conflict reason, in which case its retry commits, and the
       page ends with A and D.
     - IR-5
   * - ``follow_reset``
     - Reset while four followers (one transactional) wait behind a leader
       whose leaf read the home holds. Nothing outstanding is answered after
       the reset, lookups posted during reset are presented in the first cycle
       after it and answered right, and a later group makes one walk.
     -

Walker allocation and port timing
---------------------------------

These tests check the two-cycle allocator, its swaps and charged counts, and
the DTLB's ready and registered context. Most of them run at four cores, where
a core can hold four miss-queue entries and so more walkers than its quota.
To see exactly which walkers each core holds, the home holds the leaf line of
every flooded page, so that every walk stops at its leaf read and nothing
moves except by a cancellation or a swap. Once no core's outstanding reads
have changed for 200 cycles, each core's walk-cycle counter (counter 15) is
read twice, 96 cycles apart, and the rise divided by the cycles between the
reads is the number of walkers the core holds. A rise that does not divide
fails the test. Reads out at the home cannot be used for this, because the
read of a cancelled walk stays held there. The expected counts follow from
the rules of Walker allocation in the interface specification. For example,
with the host partition at a maximum of 4 and core 1 holding all four walkers
alone, core 0's four misses must take two of them by swaps, leaving two to
each core.

A core that waits for a walker without a swap waits as long as the lines are
held, so a swap must also start the waiting core's walk at once. Its first
read must reach the REQ channel within 48 cycles of its lookup's acceptance.
From the Timing and Walker reads sections that is about 16 cycles (8 to find
the L2 miss, 1 for the miss queue's second cycle, 3 to ``walk_start_valid``,
1 for the walk-cache grant and 2 to the memory port), and the bound leaves
room for a dropped start and the REQ arbiter.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``alloc_victim_race``
     - Host partition at quota 8 and maximum 4, core quotas 2. In each of 40
       rounds one core misses on six pages, half of them clean under ADUE so
       that their walks send CASes, and at random offsets within six home
       latencies the other cores make one to four misses each while zero to
       three ADDR_ASID commands hit the victim's pages. The home latency is
       drawn from 20 to 160 cycles each round. Every answer is checked.
       Throughout the rounds the four walk-cycle counters are read in turn,
       and the rise of a counter between two reads is the sum of the core's
       walkers over those cycles. The cores together must never hold more than
       4, checked over the span between any two of the last 16 rounds of
       reads. A core must hold no more than its quota between two of its reads
       while another core has waited below its quota for 48 cycles (16 to see
       the wait and 32 for the swaps). Each of its CASes out at the home adds
       one walker, because a walk waiting on its CAS cannot be swapped. A core
       is not checked from a command of its context until its reads that
       reached the home within 16 cycles of the acknowledge, and the re-reads
       that follow them, are answered, nor for 32 cycles after, because a swap
       whose victim is stale is dropped. Both checks must run at least once.
       Afterwards a probe on every core k: core k+1 floods four held pages
       alone and must hold exactly 4, then core k's four held misses must
       start within 48 cycles and leave exactly 2 to each, and two misses of
       core k+2 must then get none.
     - TR-1
   * - ``alloc_swap_at_max``
     - Cores 0 and 1 in the host partition at quota 3 and maximum 3, cores 2
       and 3 in partition 2 at quota 1 and maximum 3, every read held. Core 0
       must hold 3 alone and partition 2 then 3 beside it, which are the
       youngest walks and beyond their partition's quota. Core 1's two
       misses must start within 48 cycles and leave core 0 with 2, core 1
       with 1 and partition 2 with 3. Released, neither partition has more
       than 3 walker requests out for longer than a home latency and 40
       cycles.
     - TR-2
   * - ``cov_swap_at_max``
     - The swap of ``alloc_swap_at_max`` at eight cores in the default
       build, where a core holds at most two miss-queue entries. The host
       partition has maximum 2 and core 0 has CORE_QUOTA 1, every read held. Core 0 alone must hold both
       walkers, the second beyond its quota. Core 1's miss must then start
       within 48 cycles and leave one walker to each, and core 2's miss, which
       finds no walk beyond its core's quota, must wait with none.
     -
   * - ``alloc_swap_at_quota``
     - The host partition (cores 0 and 1) and partition 2 (cores 2 and 3) at
       quota 3 and maximum WALKERS, every read held, and core 0 at a core
       quota of 3. Core 0 alone must hold 4. When partition 2 floods, it must
       take the two free walkers and one of core 0's, leaving 3 to each
       partition. Core 0's quota then goes back to 2, and the counts must not
       move. Core 1's two misses must start
       within 48 cycles and take one walker by a swap and no second. Released,
       with 24 more misses each, core 0 keeps no more than 2 walker reads out
       for longer than a home latency while core 1 waits.
     - TR-3
   * - ``alloc_part_rewrite``
     - Two Sv39 guests over Sv39x4 on two cores each walk fresh pages while
       their PART_MAP entries are written 60 times, 20 to 200 cycles apart,
       with a random partition or cleared, and every partition at quota and
       maximum 2. Afterwards, for the maps (1, 2) and (3, 0), both guests
       flood held pages: each partition must hold exactly 2 with core quotas
       of 15, and each core exactly 1 with core quotas of 1.
     - TR-5
   * - ``alloc_swap_keeps_leader``
     - Host partition at maximum 4 under ADUE. Core 0 holds four walkers with
       every read held (one of them a fetch, so that the DTLB has two misses
       out and takes X's lookup), the youngest a plain load walk of clean
       page X. Core
       1's transactional load of X follows it, and core 2's miss then must
       start within 48 cycles by a swap, which must not take X's walk. When
       X's leaf is let go, core 1 is answered, its END commits with no abort,
       X's leaf is read once and its only write is core 0's CAS of A.
     - TR-6
   * - ``dtlb_full_rate``
     - Core 0's DTLB streams 40 L1 hits on each lane, loads and stores, while
       one and then two misses wait at the home. Both lanes must take a
       lookup in every cycle, and every hit is answered in 2 cycles. With a
       third miss out, ready must stay low on both lanes for 60 cycles and
       nothing is taken, and once the first miss is answered the stream
       resumes at two lookups a cycle.
     - TR-4
   * - ``ctx_registered``
     - Two spaces map one address to different pages. On each lane, a lookup
       of either space is presented with ``ctx_i`` at that space in the cycle
       before and at the other space in its own cycle, first as an L1 miss
       and then as a hit. It must be accepted at once and translated to its
       own space's page.
     - TR-4

Quota 0, partition turns and cancelled leaders
----------------------------------------------

These tests check the allocation rules that let a core at CORE_QUOTA 0 and a
partition written with quota 0 get walkers while others flood, and the
following entries whose leader's walk is cancelled or given up. The expected
bounds come from Walker allocation in the interface specification (Cases with
bounds), and a walk's start is seen at the ports as its core's first ReadOnce
on REQ. A walker that goes free starts an eligible entry within 5 cycles, and
a single-stage walk's first read reaches REQ some 7 cycles after that (a
walk-cache lookup answered 3 cycles after its take, and 2 cycles to the
memory port). The walk that freed the walker ended before its own answer, so
a waiting core's first read must come within 20 cycles of that answer.

A nested walk makes walk-cache lookups of both stages before its first read,
so a guest's miss that finds a walker free is seen on its core's walks-started
counter (COUNT[c][12]) instead. Its entry waits from cycle 8 after the
lookup's acceptance, starts within 5 cycles and shows ``walk_busy`` a cycle
later, and a read returns the events before its setup phase. A read begun 16
cycles after the acceptance must therefore count the walk. As in the tests
above, the home holds a page's leaf line to stop a walk at its leaf read, and
the walk-cycle counters give the walkers each core holds.

Under a flood, each answer to a flooding core's walked lookup (one answered
more than 20 cycles after its acceptance) stands for a walk end and so for a
walker going free. A waiting miss may let such answers pass only as the rules
allow (none for a core at quota 0, one for the host partition) before its
first read, counting those from 24 cycles after its own acceptance, because
its entry waits from cycle 8 at the earliest and a walk that ended before
that is not one it could take.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``ar_quota_zero``
     - Two cores, core 0 at CORE_QUOTA 0 and core 1 at 2, Sv48 pages. Core
       1 misses on six held pages. With six walkers it holds all six, and core
       0's miss must get no walker for 200 cycles, since it never cancels.
       When one of core 1's leaves is let go, core 0's first read must come
       within 20 cycles of that lookup's answer and before any new walk of
       core 1, whose next miss waits in the ITLB. Then core 0's first miss
       takes a walker alone, its second waits, and core 1's six misses must
       leave it at its quota of 2. When core 0's leaf is let go, its second
       miss must start within 20 cycles of the answer. Last, core 1 keeps five
       misses out on fresh pages, and each of ten misses of core 0 must start
       by the first walk end of core 1 that it can take. With two walkers
       core 1 holds both, and after each of the first four walk ends core 1,
       below its quota with misses waiting, must take the walker back within
       20 cycles while core 0 gets none. Core 0 must start within 20 cycles
       of the fifth. In the flood core 0 must get no walker for 2,000 cycles,
       and once the flood stops it must start by the answer that leaves core
       1 one miss out. At six and at two walkers.
     - AR-1
   * - ``ar_host_quota``
     - VM A (cores 0 to 3) and VM B (cores 4 to 6) are Sv39 guests over
       Sv48x4 in partitions 1 and 2, each at quota and maximum 3, on six
       walkers. PART_QUOTA[0] written with quota 0 and maximum 0, then with
       quota 0 and maximum 1, must read back quota 1 and maximum 1. VM A
       keeps five misses a core out on fresh pages and sends an ADDR command
       for one of its pages every 100 cycles, and VM B keeps two a core out.
       From 3,000 cycles on, core 7 makes twelve HS-mode misses one at a
       time on Sv48 pages 1 GiB apart. At most one tenant walk end may pass
       between a host miss's wait and its start, and every tenant core must
       still flood at the end.
     - AR-2
   * - ``ar_leader_swap``
     - Four cores, four walkers, ADUE set. Core 1 holds every walker on four
       clean pages with held leaves, and core 2's transaction follows each
       walk with a transactional fetch or load. Core 3's two misses must
       start within 48 cycles by swaps, and leave core 1 with 2 walkers, core
       3 with 2 and core 2 with none, while no follower is answered. After the
       leaves are let go core 2's END must commit with no abort, and every
       leaf must end with A set by exactly one CAS on REQ.
     - AR-3
   * - ``ar_follow_pick``
     - Core 1 holds every walker, its youngest a walk of clean page X, and
       core 3's plain miss swaps X's walk out. Core 2's transactional load
       of X is posted from 4 cycles before core 3's to 12 cycles after, one
       round each, so that in some round it starts to follow in the pick
       cycle of the swap. In every round core 3 must start within 48 cycles,
       core 2 must not be answered while X's leaf is held, its END must
       commit with no abort, and X's leaf must get A from exactly one CAS.
     - AR-3
   * - ``ar_leader_give_up``
     - Core 1 holds the four walkers of partition 0 at its maximum, three
       of them waiting on CASes that the home holds and the youngest a walk
       of clean page X, in a 1 GiB region of its own, that waits on its held
       leaf read while core 2's transaction follows it. An ADDR_ASID command
       for X makes that walk stale while no core waits. Core 3's miss then
       finds no walk it may take and must get no walker for 200 cycles. Core
       1 holds more than its quota while core 3, below its own, waits in the
       partition, so the next command for X must give X's walker up, and
       core 3's first read must come within 20 cycles of that command's
       acknowledge. After four more commands for X the walkers held must be
       3 by core 1, 0 by core 2 and 1 by core 3, and core 2 must commit as in
       ``ar_leader_swap``.
     - AR-3
   * - ``ar_part_core_quota``
     - Four cores, six walkers, CORE_QUOTA 2. VM 1 (cores 0 and 1, two
       ASIDs) in partition 1 at quota 2 and VM 2 (cores 2 and 3) in
       partition 2 at quota 4, both at maximum 6. Core 0 misses on three held
       pages and core 2 on four in the same cycle, so each must hold 2 and
       wait at its quota, held off by the other's waiting miss. Core 1's miss
       must then be counted by a read of COUNT[1][12] begun 16 cycles after
       its lookup, and the walkers held must be 2, 1 and 2. With ``+ASID_FLOOD``, ASID commands for core 0's
       context come every 14 cycles from 300 cycles before core 1's miss.
     - AR-4

A/D updating tests
------------------

With the relevant ADUE set (menvcfg.ADUE for single-stage and G-stage PTEs,
henvcfg.ADUE for VS-stage PTEs), the translation model no longer faults on a
leaf whose A, or D for a store, is clear. It records a write of the whole PTE
with the bits set, for an access that the leaf permits, and walks on with the
new value. Under V=1 the write of a VS-stage leaf is a store to the guest page
that holds it, so that page's G-stage leaf needs W and gets D, or the lookup
gets a guest-page fault at the PTE's address. The writes come out in the
order of the specification: the G-stage leaf of each table page as its PTE is
read, the G-stage leaf of the page that holds the VS-stage leaf, the VS-stage
leaf, then the G-stage leaf of the final address. A compare-and-set that the
home answers with the error flag gives the lookup an access fault. The model
makes only the writes that the lookup itself needs, so a write that fails for
another requester of a shared walk never changes its answer.

The home reports every PTE word that the block changes, by CAS, WriteBack or
snoop data, before memory takes it. A CAS write must be one that the model
predicts, from the value memory holds, for the walk of a plain lookup that has
been accepted and not yet answered. We allow one CAS to set the bits of two
consecutive writes of one PTE, for example A and D of a table page's G-stage
leaf together. Any other PTE write is an error unless the transactional side
accepts it as the deferred update of a committed transaction (invariant 2).
Every test runs this check. No shootdown follows a value that the block
writes, so a TLB or walk cache may keep the value before it until the next
reset. A lookup may therefore see either value, and one with ADUE clear may
get a Svade fault for a bit that memory already holds, as the privileged
architecture allows for a cached PTE.

Two points are left open by the specification and are checked only by the
invariant: whether a VS-stage leaf is written when the G-stage translation of
the final address then faults, and whether a leaf beyond 48 bits is written
before its access fault.

In the directed tests each lookup runs alone, and its CASes must match the
model's writes in order, with every PTE ending at the value wanted. Page
flags after each step are also compared with the test's own figures.
The ``admerge`` tests instead send a store and a load or fetch of one page
close together, so that both are served by one walk where the block merges
them. Each prints how many lookups of each kind got each answer.

The ``adcas_`` tests also send a store and a load of one
fresh page in each of 14 rounds, so that the two can share a walk, and the
home answers every CAS of one PTE of the page with the error flag. In round 0
one core sends them on lanes 0 and 1 in the same cycle. Rounds 1 to 7 send the
store first and the load 0 to 6 cycles later from the next core, and rounds 8
to 13 the load first and the store 1 to 6 cycles later. Both ADUE bits are
set. Every core first loads another page of the same context, because a core
spends a cycle on a new context and the rounds would start late. The test
prints the answers of each kind and checks that the PTE is unchanged in
memory.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - ``ad_sv39``, ``ad_sv48``
     - With menvcfg.ADUE set, loads, stores and fetches of clean 4 KiB, 2 MiB
       and 1 GiB pages succeed and set A, and D for a store, once. A store to
       a read-only page, a load of an X-only page without MXR and an S-mode
       load of a U page fault and write nothing. A page with D set and A clear
       gets A alone. With menvcfg.ADUE clear and henvcfg.ADUE set, the same
       pages give Svade page faults and no CAS is sent.
   * - ``ad_nested``
     - Sv39 over Sv48x4 with each of the four ADUE settings: a clean VS-stage
       leaf, a clean G-stage leaf, both clean, both with D clear, and
       vsatp Bare. henvcfg.ADUE alone decides the VS-stage update and
       menvcfg.ADUE the G-stage one, and the VS-stage leaf is written before
       the G-stage leaf.
   * - ``ad_gstage_table``
     - The G-stage leaf of the page that holds a VS-stage leaf, each case in a
       guest of its own: D clear gets D before the VS-stage leaf is written,
       A and D clear get both, and with menvcfg.ADUE clear the walk ends with
       a guest-page fault at the PTE's address. When that page is read-only,
       an update gives the same guest-page fault and writes nothing, and a
       VS-stage leaf that needs no update still translates.
   * - ``ad_cas_lost``
     - Between the walk's read of a leaf and its CAS, the home remaps the
       page (with A set or clear) or a snooping agent takes the line and sets
       A, or A and D. The CAS fails, the leaf is read again, a second CAS
       sets what is still missing, and the answer uses the new page.
   * - ``ad_cas_error``
     - A CAS answered with the error flag gives an access fault and leaves
       the PTE alone. ERR_STATUS, ERR_ADDR_LO, ERR_ADDR_HI and ERR_INFO log
       it as kind CAS with the 8-byte address and the core, the interrupt
       rises when enabled, and a second error sets the overflow bit. The same
       PTE is updated normally once the error is gone.
   * - ``adcas_s1``
     - Single stage, leaf with R, W and A set and D clear. The CAS that sets
       D fails. The store gets an access fault and the load translates.
   * - ``adcas_vs``
     - V=1, VS-stage leaf with A set and D clear in a writable guest page.
       Its CAS fails, with the same answers.
   * - ``adcas_gimp``
     - V=1, the same VS-stage leaf in a guest page whose G-stage leaf has W
       and A set and D clear. The CAS that sets D in that G-stage leaf fails,
       with the same answers, and neither leaf changes.
   * - ``adcas_gfinal``
     - V=1, final G-stage leaf with W and A set and D clear. Its CAS fails,
       with the same answers.
   * - ``adcas_both``
     - Leaves with A and D clear, single stage in 14 rounds and VS-stage in
       14 more. The load needs the failing CAS as well, so both get the
       access fault.
   * - ``adcas_gfinal_retry``
     - As ``adcas_gfinal``, then the home answers normally and the store is
       sent again from its own core and from another one (the load's core
       where there is one). The first of the two must walk and set D of the
       final G-stage leaf by a CAS of its own before it is answered, and
       memory ends with D set. No store may be translated before the CAS that
       set D in memory.
   * - ``adcas_gimp_retry``
     - The same for the G-stage leaf of the page that holds the VS-stage
       leaf. Each round has a leaf table of its own with a 4 KiB G-stage
       leaf. The store sent again sets D of that G-stage leaf, then D of the
       VS-stage leaf, before it is answered.
   * - ``ad_store_merge``
     - A store to a clean page 0 to 33 cycles behind a load miss of it, on
       the other lane or another core, sometimes with a second load. The
       store always gets D set, never a Svade fault, and a read-only page
       gets A alone with a page fault for the store.
   * - ``admerge_gw``, ``admerge_gd``
     - Sv39 over Sv39x4 with henvcfg.ADUE set. The 4 KiB G-stage leaf of the
       guest page that holds the VS-stage leaf table has W clear
       (``admerge_gw``), or W set and D clear with menvcfg.ADUE clear
       (``admerge_gd``). Each round takes a fresh VS-stage leaf in that table
       with R, W and A set and D clear, and sends a store and a load of its
       page. In case a they go on the two lanes of core 0 in one cycle (13
       rounds). In case b core 1's load is accepted k cycles after core 0's
       store, and in case c the store comes k cycles after the load, for k
       from 0 to 12. Every store must get a guest-page fault at the leaf's
       address and every load its translation. No CAS may be sent, and the
       VS-stage leaf and the table page's G-stage leaf keep their values.
   * - ``admerge_ra``
     - As ``admerge_gw``, with the table page's G-stage leaf readable and
       not writable and a VS-stage leaf with R alone. Every load must get the
       guest-page fault of its A update at the leaf's address, and every
       store a page fault.
   * - ``admerge_rx``
     - As ``admerge_ra``, with a fetch on the ITLB in place of the load and a
       VS-stage leaf with X alone. The fetch must get the guest-page fault and
       the store a page fault.
   * - ``admerge_restart``
     - As ``admerge_gw`` with both ADUE bits set, one fresh leaf table a
       round. While the walk runs, the test sets W in the table page's
       G-stage leaf and sends a GPA command for that page. Round 0 sends it
       after the answers and measures the walk, and 48 more rounds sweep the
       command from the misses to just past that length. A store answered
       from the acknowledge on must be translated. A translated store needs
       its own CAS of D in the VS-stage leaf before the answer, and the load
       always translates. The test counts the rounds by outcome, using the
       home's reads to tell which walks saw the old leaf and were judged
       against it before the command was applied, and fails when no such
       walk was restarted.
   * - ``ad_reset``
     - CASes held at the home are dropped by a reset and leave the PTEs
       clean, and the stores made again after it set A and D. Resets at
       random points of update traffic follow, and every page ends with A
       and D after a last store.
   * - ``ad_random``
     - The random translation test with 60% of the leaves cleaned (A and D,
       D alone or A alone), G-stage leaves of data and table pages cleaned
       in guests, and each ADUE set in 80% of the contexts. It runs on the
       default build and at 2 cores, 512 L2 TLB entries, 2 and 8 walkers.

   * - ``ad_cas_per_core``
     - Core 0's plain walk has read a clean PTE, and core 0's transaction has
       stored beside it, so the walk's CAS waits for the ReadUnique of that
       line, which the home holds. Core 1's plain store walk of another clean
       page in a new address space must take no more than its latency alone
       in the same test plus a tenth and 20 cycles. Core 0's CAS then aborts
       its transaction with reason 1 and sets A.

Deferred A/D tests
------------------

These tests run with menvcfg.ADUE and henvcfg.ADUE set over clean pages. The
PTE check above applies, and its transactional side accepts a write that only
sets A (and D after a store lookup) of a PTE that a transaction looked up,
once that transaction's END was taken, and a WriteBack only from that
transaction's core. Committed transactions are searched first, because their
lines can drain after the core has begun others, and every transaction
credited with a write must have committed by the end of the test. The same
side accepts a transaction's own data stores to a page-table line.

A changed PTE lets the transaction model accept an A/D-conflict abort of a
live transaction that looked it up before, and after END a snoop of a
looked-up PTE line may abort it with the conflict reason. In the directed
tests a deferred update that lands must change its PTE exactly once, after
END was taken, with a ReadUnique of its line by the core after END and no CAS.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``adtx_commit``
     - In Sv39 and Sv48, a transaction makes loads, a store, a fetch, a load
       then a store of one page, and a store to a page with A and D set. A
       second load of a logged page makes no walk read. Before END no PTE
       changes, and another core with ADUE clear still gets a page fault on the
       logged pages. After the commit each PTE holds A, and D for the stores.
       A second transaction logs a load, a store and a fetch and aborts. Its
       PTEs never change, not even at the core's next commit, and its core's
       next plain lookups walk again and set A and D by CAS. Last, a load and
       a store of one clean page on both lanes in one cycle, inside a nested
       transaction: the inner END takes no PTE line, and the outer END sets A
       and D.
     - DR-2
   * - ``adtx_race``
     - Core 0 logs D for a clean page while core 1 makes a plain store to the
       page. With the plain store first, END aborts with reason 3. With the
       commit first, core 1 finds D set. Then the plain store is presented from
       240 cycles before END to 40 after it. Every round ends with A and D set
       once, a commit only when the PTE was clean at END, and an abort (reason
       3 or 1) only beside a CAS of the plain walk.
     - DR-2
   * - ``adtx_log``
     - Eight pages loaded and then stored make eight merged entries and
       commit, and pages that need no update take no entry. A full log still
       merges a store into its entry and commits. A ninth page aborts with
       reason 7, no retry hint and its lookup answered aborted, and none of the
       nine PTEs changes.
     -
   * - ``adtx_conflict``
     - A PTE written by another agent between the walk and END, and a PTE
       whose A a plain walk of another core sets, abort at END with reason 3
       and the retry hint, and D of the transaction never reaches memory. A
       store whose walk reads another value than the logged load aborts with
       reason 3 before END. A conflict on a read line while the home holds
       the ReadUnique of a logged PTE's line aborts with reason 1, and the PTE
       stays clean through the core's next commit.
     -
   * - ``adtx_write_capacity``
     - 31 data lines and one deferred update commit. 32 data lines and one
       update abort at END with reason 5 and leave the PTE unchanged.
     - DR-14
   * - ``adtx_dead_walk``
     - The home holds the leaf read of a transactional walk while the core
       aborts and begins again at once. The dead walk's lookup is answered
       aborted and its PTE never changes. A lookup of the same page in the new
       transaction is translated by a walk of its own and its update commits.
       When the new transaction has logged eight pages before the dead walk
       ends, it still commits without an A/D-log capacity abort. Then the
       leaf read is let go and ABORT follows 0 to 23 cycles later, over the
       walk's log request, and the next transaction must neither take the
       PTE's line nor change the PTE.
     - 2R-4
   * - ``adtx_vs_stage``
     - A VS-stage leaf with A clear in a guest page whose G-stage leaf has D
       clear. A load commits with A in the VS-stage leaf and D in the G-stage
       leaf of the table page, and a store also sets A and D of a clean G-stage
       leaf of the data. An aborted transaction leaves all three unchanged. With
       the table page read-only in the G-stage, the lookup gets a guest-page
       fault at the PTE's address and the transaction aborts with reason 9.
     - 2R-5
   * - ``adtx_reset``
     - Reset while a transactional walk waits for its leaf, and while END
       waits for the ReadUnique of a logged PTE line. No PTE changes, and the
       same updates commit after reset. This test, ``adtx_race`` and
       ``adtx_dead_walk`` also run at two cores with two walkers.
     -
   * - ``adtx_plain_deferred``
     - In Sv39, core 0 makes a transactional load of a clean page, which
       leaves a deferred L1 entry, and then a plain load of the same page. The
       plain load must miss that entry, and it is answered only after its walk
       has set A by CAS. A transactional store and a plain store of a second
       clean page follow, and the plain store's CAS sets A and D. After ABORT
       both PTEs keep exactly these bits, and plain lookups of the two pages
       hit the L1 in 2 cycles without a walk. Last, both rounds on one page:
       the transactional store's walk reads A set where the log holds the
       clean value, so the transaction aborts with reason 3, and the plain
       store that follows sets D.
     -
   * - ``adtx_random``
     - Every core runs transactions of 1 to 10 lookups on one of three spaces
       (Sv39, Sv48 and an Sv39 guest over Sv39x4), with stores to its own
       lines and 10% of them aborted, or bursts of plain lookups, over 42
       pages that are clean, have only A, or have both. Each PTE must end with
       A when a plain lookup or a committed transaction used it, and D when a
       store did, and otherwise as it started. Some deferred update must land.
       Runs at every corner, and a longer run of 60 sections a core
       (``top_adtx_random_long``) on another seed.
     - 2R-4
   * - ``adtx_restart_log``
     - A transactional load or store walk of a guest page logs A of its clean
       VS-stage leaf while the home holds the G-stage leaf read of the final
       address. The VS leaf is remapped to another guest page and an ADDR_ASID
       command is acknowledged before the read is let go, so the walk re-reads
       the leaf, restarts and logs the new value. The lookup gets no fault,
       END commits with no abort event, and the VS leaf ends as the new value
       with A, and D for the store, written through the write set and never by
       CAS.
     - 2R-4

Mixed traffic under register rewrites
-------------------------------------

Every core runs sections of four kinds at random: lock elision over shared
lines, transactions that translate pages whose tables keep changing
(``sd_tx_random``), transactions that log A/D updates (``adtx_random``), and
bursts of plain lookups of host and guest contexts with ADUE mostly set. The
page-table churn of ``sd_random`` runs beside them, and the snooping agent
reads the page tables and takes the elided lines without writing them, so its
ReadUniques abort the transactions that read them. Every answer goes through
the scoreboard, committed increments and every A/D bit must be in memory at
the end, and each lookup must be answered within 20,000 cycles.

Meanwhile a register process rewrites a random register every 50 to 300
cycles and reads it back against what the write must leave (clamped maxima,
SNOOP_LIMIT above 512, undefined bits). The L2 way, superpage and context
masks are never written all clear, because the specification gives no
meaning to a partition without ways or groups there. The models follow the
rewrites as the specification puts them in force:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - register
     - what the bench checks
   * - PART_MAP, PART_MASK, CORE_WEIGHT, quotas
     - Answers, progress and the walk counters only, because these change
       where entries go and who walks next but no answer. A core at
       CORE_QUOTA 0 takes no walker while other cores wait, and a partition
       at maximum 1 walks one miss at a time, so the register process lifts
       such a value after 4,000 cycles to keep the lookup bound a measure of
       progress.
   * - PART_QUOTA maximum
     - At the end, from idle, partition 0 (the host on even cores) and
       partition 1 (one guest on odd cores) get maxima below WALKERS and a
       burst of misses in contexts that nothing has cached, while quotas,
       weights and masks keep changing. The walk cycles of each partition's
       cores over the burst must stay within its maximum times the burst's
       length.
   * - TOKEN_THRESHOLD
     - The token hint of every abort event. An abort within 12 cycles of a
       write may follow either value, and after a raise a core that had
       reached the old value may or may not ask at once, because the
       specification does not say where the count saturates. A conflict abort
       of a BEGIN that may not have held the token may or may not count.
   * - GRANT_TIMEOUT
     - A BEGIN is taken as the holder's only if it was presented at least 8
       cycles before the smallest timeout in force since its request ran out.
       Writes go mostly below the age of a holder's grant, which the timeout
       must leave alone.
   * - SNOOP_LIMIT
     - No request gets RETRY later than the limit after its first RETRY, with
       the value before a write still counting for 8 cycles, and every retried
       request gets another response within L + S + P cycles, L being the
       largest value since its first RETRY.
   * - IRQ_ENABLE
     - ``irq_o`` stays low, because no error is injected.

After every rewrite TOKEN_STATUS must name the holder that the model is sure
of, unless TOKEN_THRESHOLD was written during its transaction. The walk
counters are sampled every eight rewrites. They never go down, and over the
cycles between two samples at most one walk starts every two cycles and the
walk cycles of all cores stay within WALKERS times the span. At the end the
commit and abort counters must equal what the cores saw, the walker-read
counter the ReadOnces the home took for each core, the shootdown counter the
commands accepted, ERR_STATUS must read 0 and no core may hold the token.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``mix_random``
     - The mix above, 60 sections a core in the default build
       (``top_mix_random``) and 150 in the two-core builds
       (``top_mix_random_c2``, ``top_mix_random_c2_l512_w2``), and one more
       two-core line with KEEP_MAXIMA, which leaves a maximum of 1 in place
       instead of lifting it (``top_mix_random_c2_l512_w2_keep``). SECTIONS,
       REG_EVERY and ANSWER_BOUND change the size, the rewrite interval and
       the lookup bound, and MIX_DEBUG prints the rewrites, snoops and abort
       events, lookups and shootdowns of a failing seed.
     -

Suspended transaction tests
---------------------------

A guest's transaction is suspended when its core traps into the hypervisor.
The bench's trap sends SUSPEND in the guest's context (V=1 and the guest's
VMID), switches the core's context to the hypervisor's (V=0), and then runs the
hypervisor's work: plain lookups of its own pages, plain loads and stores
through the core's data cache (agent 8 + core) to lines that include the
transaction's own, and shootdowns of its own context. It switches back to the
guest's context and sends RESUME. Each context switch is held for three cycles
before the next operation, so the operation sees the same context whether the
block reads ``ctx_i`` or its register.

The transaction model keeps a suspended state and the suspended-abort flag F
of each core, with the V and VMID they hold, and predicts every operation's
answer from the operation table of the interface specification. A
transactional lookup or access accepted after the SUSPEND cycle, up to and
including the RESUME cycle, must be answered aborted, and the first one
predicts an abort with reason 12. An abort event of a suspended transaction
sets F unless its reason is the explicit one, and SUSPEND or RESUME taken in
the cycle of an abort event must be answered aborted at depth 0. A SUSPEND of
the token holder makes its transaction a non-holder from then on, so its later
conflict aborts count toward the token. With CTRL.GPF_SUSPEND set, a
guest-page fault of a transactional lookup predicts no abort. When the
hypervisor raises a G-stage permission whose old value could only fault, the
reference model takes the new PTE as the only visible value at once, because
faults are never cached.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - review case
   * - ``sus_random``
     - Lock elision as in ``tx_random`` over 32 lines, with guest
       transactions that also mark guest translations and read lines that
       only the hypervisor writes. Half of the attempts trap at a random
       point, and 40% of the traps are short (one host lookup). The
       hypervisor's stores and loads, other cores' sections and, now and then,
       a shootdown of a guest page abort suspended transactions, and RESUME
       must then be answered aborted. The usual elision checks hold, and at
       least one transaction must commit after a suspension. It runs on 8 and
       on 2 cores.
     -
   * - ``sus_plain``
     - Three transactions suspend after a marked store lookup, a store and a
       load. TEST answers SUSPENDED, the hypervisor works on other lines, RESUME
       answers OK at depth 1 with no abort event, and each transaction stores
       again and commits both stores. RESUME and SUSPEND with no transaction
       answer not in a transaction.
     -
   * - ``sus_pin``
     - 48 marked DTLB entries stay while the hypervisor translates 60 other
       pages twice. No lookup of the second pass may hit the L1, and no abort
       event may come. After RESUME the 48 marked translations are looked up
       again and each is answered within 2 cycles, and the transaction commits.
     -
   * - ``sus_shootdown``
     - While suspended, ASID and ADDR shootdowns of the hypervisor's own
       context abort nothing. An ADDR_ASID shootdown of a guest page that the
       transaction marked aborts it with reason 2 by the cycle of its
       acknowledge, and RESUME answers aborted at depth 0. In a second round
       only the host's shootdowns come, and the transaction commits.
     -
   * - ``sus_conflict``
     - The hypervisor's plain store to a line in the suspended read set, and
       another core's plain store (a ReadUnique) to a line in the suspended
       write set, each abort with reason 1. RESUME answers aborted and a second
       RESUME not in a transaction. The requesters' data wins.
     -
   * - ``sus_token``
     - Two cores reach the token threshold and the holder suspends. The other
       core's BEGIN is taken within 40 cycles of the SUSPEND and holds the
       token, and TOKEN_STATUS names it. The former holder resumes, no core
       holds the token, and it commits. Its next transaction needs no grant.
       ``fair_target`` still meets its target.
     -
   * - ``sus_context``
     - RESUME in another VMID and in the hypervisor's context answers not in a
       transaction at depth 0, with one abort event of reason 12, and leaves F
       clear. ABORT of a suspended transaction answers OK with reason 11 and
       its code, and the RESUME of another vCPU of the same VM then answers not
       in a transaction. Without the ABORT that RESUME takes the transaction
       on, answered OK at depth 1.
     - SR-1
   * - ``sus_store_edge``
     - A store and SUSPEND presented together are taken in one cycle. The
       store answers STORED and commits after RESUME. In a second round a load
       presented after SUSPEND answers ABORTED, with reason 12, and RESUME
       answers aborted.
     - SR-2
   * - ``sus_abort_edge``
     - A conflicting plain store swept over 32 offsets around SUSPEND, after
       a first store has measured when its abort comes. SUSPEND
       answers not in a transaction when the abort comes first, aborted at
       depth 0 when the abort falls in its cycle, and OK when the abort comes
       later. RESUME then answers not in a transaction in the first case and
       aborted in the other two. Each of the three outcomes must occur. Then the
       hypervisor's own transaction begins and commits while F is set, and the
       guest's RESUME still answers aborted.
     - SR-3
   * - ``sus_walk``
     - A transactional store walk over a clean VS-stage leaf is in flight at
       SUSPEND and is answered while suspended, with no fault and no PTE
       change. After RESUME the guest's store lookup of the page is answered
       within 2 cycles with no walk read, and END sets A and D once through the
       write set, after END and with no CAS.
     - SR-4
   * - ``sus_gpf``
     - With CTRL.GPF_SUSPEND set, a transactional store to a guest page
       without G-stage W is answered with a guest-page fault and no abort. The
       transaction suspends, the hypervisor sets W with no shootdown, and after
       RESUME the retried store walks, gets its translation and commits. With
       the bit clear the same fault aborts with reason 9.
     - SR-5
   * - ``sus_gpf_full``
     - The same fault with all 48 DTLB entries marked by loads, on a VS leaf
       with D clear whose leaf table page has W and D clear in its G-stage
       leaf. A store to a 49th page and a store to a marked page are each
       answered with a guest-page fault at the exact address of their VS
       leaf and raise no abort. The transaction suspends, W is raised with
       no shootdown and it resumes. The retried store then needs an entry of
       its own, so it aborts with reason 6 and leaves both PTEs as they were.
       Run again with 47 pages marked first, the store walks, gets its
       translation, all 48 marked translations hit the L1, and END commits
       and sets D in the VS leaf and in the G-stage leaf of the table page.
       With GPF_SUSPEND clear the store to the 49th page aborts with reason
       9, never 6.
     -
   * - ``sus_refuse``
     - A transactional DTLB lookup (a miss and a hit), ITLB lookup, load or
       store while suspended answers aborted with no translation or ABORTED. Exactly one abort event
       of reason 12 follows, TEST answers OK at depth 0, RESUME answers aborted
       and a second RESUME not in a transaction.
     -
   * - ``sus_nested``
     - SUSPEND at depth 3. TEST, BEGIN, END, SUSPEND and code 6 answer
       SUSPENDED at depth 3. RESUME answers OK at depth 3, and the three ENDs
       after it answer depths 2, 1 and 0 and commit every store.
     -
   * - ``sus_reset``
     - A reset while suspended, with and without F set, and RESUME presented
       from the first cycle after it, answered not in a transaction at depth 0
       with no abort event.
     -
   * - ``sus_reserved``
     - Codes 6 and 7 answer as TEST outside, inside and while suspended, and
       change nothing. CTRL reads 0 after reset and keeps only bit 0.
       COUNT_SUSPEND of each core counts its aborts with reason 12 (two on
       core 1, one on core 0, none elsewhere), and a write clears it.
     -

Svade retries, token withdrawal, credits and failed fills
---------------------------------------------------------

These tests cover the rows LR-1 to LR-4 of the design review.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - test
     - stimulus and check
     - review row
   * - ``svade_load``
     - Sv39 loads of 4 KiB, 2 MiB and 1 GiB pages with A clear and ADUE clear
       fault. Software sets A in memory with no shootdown, and the load is
       retried 0 to 40 cycles after the fault's answer, on the same core or
       another. Every retry must translate and read its leaf again.
     - LR-1
   * - ``svade_store``
     - The same for stores to pages with A set and D clear, alone, after a
       load that cached the page, and after a load under ADUE whose walk set A.
     - LR-1
   * - ``svade_vs``, ``svade_gstage``
     - The same for a VS-stage leaf under henvcfg.ADUE clear and for a final
       G-stage leaf under menvcfg.ADUE clear, with the other ADUE clear or set.
     - LR-1
   * - ``limit_grant_timeout0``
     - TOKEN_THRESHOLD 1 and GRANT_TIMEOUT 0. A conflict abort requests the
       token, and BEGIN follows 0 to 12 cycles after the abort event. Every
       BEGIN must be answered OK at depth 1 without the token, and its
       transaction must commit.
     - LR-2
   * - ``limit_wdat_one``
     - The home's full counts are REQ 4 and WDAT 1 (2 and 3 in the lines
       ``_two`` and ``_three``). Commits of one to four lines must each drain
       by a WriteBack within a bound, later transactions must store to the
       same lines, and a random run of elided sections follows.
     - LR-3
   * - ``limit_fill_err``
     - A transactional store of bytes 8 to 15 of a line, then a load of bytes
       0 to 7 that waits for the fill. The home fails one beat of the
       ReadUnique response, 0 to 5 cycles after the other. The load must be
       answered ABORTED, never DATA, and the memory-error abort must follow.
     - LR-4

Coverage
--------

``make coverage`` builds each testbench configuration once in Verilator with
line and user coverage, runs its tests and merges the results of the passing
runs. It reports the line and branch coverage of the RTL by unit and in total,
and the hits of the cover points below. Lines and branches must each reach
90% and every cover point must be hit. A shortfall fails the target unless
``dv/coverage/known_short.list`` gives its reason, and listed shortfalls are
still printed. A build or run that fails also fails the target, unless the
test is a known failure of the regression or is listed in
``dv/coverage/known_fail.list``, which holds the tests that pass in the
simulator and fail only in Verilator.

The run inside ``make ci`` measures a subset (``COVERAGE_SCOPE=ci``, the
default). It runs every leaf and unit test and the top-level tests of
``dv/coverage/ci.list``, all in the default build of eight cores,
2048 L2 TLB entries and six walkers. Each line of that list names a test and what it adds,
such as a cover point, a reset, an error, a full queue or a corner of the
interface. The whole regression would take several CPU-hours in Verilator,
most of it in the long random runs and in the nine top-level builds, so it
is run outside CI with ``make coverage COVERAGE_SCOPE=full``.
The CI figure therefore says nothing of the top-level tests that are not in
the list, nor of the two-core, two-walker, eight-walker and 512-entry
builds, which are measured in CI only through the unit testbenches.

Tests added to the CI list should be chosen for what they add to the figures.
The run leaves the missed points of each unit in ``missed.txt`` and the
annotated sources in ``annotated/`` under its output folder
(``build/coverage`` by default), so a test writer can aim at the gaps.

``dv/coverage/sizes.tsv`` can shorten a long random run for the coverage run
alone, by giving it other simulator arguments. It is never used for a test
that measures a target.

Cover points
~~~~~~~~~~~~

The corner cases below are cover properties of ``tb_cover``, which is placed
in ``tb_top`` beside the design and reads its internal signals. ``make
coverage`` fails when one of them is never hit by the tests it runs, unless
the known-shortfall list gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - hit when
   * - ``cover_stale_walk_after_ack``
     - A walk that a shootdown matched is answered after that shootdown's
       acknowledge, so the walk re-read its PTEs instead of returning the old
       translation.
   * - ``cover_ad_race_abort``
     - A transaction whose first store to a clean page logged D aborts at END
       with the A/D-conflict reason, because another core's plain store set D
       by CAS first.
   * - ``cover_gpa_marked_same_vm``
     - A GPA command is applied while an L1 holds a marked entry of the
       command's VMID.
   * - ``cover_gpa_marked_other_vm``
     - A GPA command is applied while an L1 holds a marked guest entry of
       another VMID, which the command must leave alone.
   * - ``cover_gpa_marked_both_vms``
     - Both of the above in the same apply cycle.
   * - ``cover_dtlb_49th_mark``
     - A DTLB refill for a transaction finds all 48 entries marked (the 49th
       marked translation).
   * - ``cover_itlb_33rd_mark``
     - The same for the ITLB with all 32 entries marked.
   * - ``cover_holder_shot_down``
     - The token holder's transaction is aborted by a shootdown of one of its
       own marked entries.
   * - ``cover_miss_queue_full``
     - All 16 miss-queue entries are allocated.
   * - ``cover_swap_at_maximum``
     - A walker is taken from a walk of a partition at its walker maximum and
       given to a waiting miss of the same partition (a swap).
   * - ``cover_reset_in_traffic``
     - ``rst_n`` falls while walks are in flight.
