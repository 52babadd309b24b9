Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. A second review of the plan
followed later. Each row is a failing case they showed, its severity, the
change made, and the test or run that covers it. A row whose covering test
does not exist yet says so, and the README lists it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A VMID shootdown cleared L2 valid flops one context number a cycle, so a core that missed its L1 just after the apply cycle refilled the old translation from a not yet cleared entry, and the issuer was acknowledged anyway.
     - high
     - ASID, VMID and GPA commands retire every matching context-table entry in one cycle at the apply cycle. Stages carrying a retired number are stale, and a background scrubber clears valid flops before a number is reused.
     - skh_l2tlb unit bench, context retirement for every command type, a parked miss replayed around an address shootdown, and bursts of one command a cycle (``l2tlb`` lines); ``top_sd_latency`` (ASID and VMID commands acknowledged within 7 and 6 cycles under translation load); ``top_sd_types`` and ``top_sd_random`` with the scoreboard's check that no lookup accepted after an acknowledge returns the old translation
   * - DR-2
     - A transactional store miss merged with another core's plain miss to the same page. Either the plain walk set D for a transaction that then aborted, or the plain requester got a translation whose D bit memory lacked.
     - high
     - A transactional miss merges only with a transactional miss of the same core. A merged plain walk sets D only if a requester is a store.
     - skh_l2tlb unit bench, merging in both directions and a store that never joins a started load walk; ``top_miss_merge``; ``top_ad_store_merge`` (a store behind a load miss of the page gets D set); ``top_adtx_race`` (a transaction's update and another core's plain store to one PTE)
   * - DR-3
     - A transaction aborted with a ReadUnique outstanding. The freed write-set entry and its id were reused for another line, and the old line's data filled the new one.
     - high
     - An entry with a ReadUnique outstanding stays allocated, orphaned, until its response arrives and is dropped.
     - ``top_tx_orphan_unique``, ``top_pc_orphan_entry``; pipeline protocol model
   * - DR-4
     - A reset of the block alone with reads and snoops outstanding left the credit counts at the two ends in disagreement, snoops unanswered, and an old response routed to a new walker.
     - high
     - A link-active output and the link reset rule of the interface specification, with the loss of undrained committed lines specified.
     - ``top_reset_traffic`` and ``top_tx_reset``, with the home model applying the link reset rule
   * - DR-5
     - One core took every walker while alone. Cancelling its over-quota walks pushed misses back into a full miss queue, so a miss was lost or the cancel was held back.
     - high
     - A miss-queue entry stays allocated, waiting or walking, until its fill, so a cancelled or stale walk returns its miss to its own entry.
     - ``top_walker_quota`` (three builds); skh_l2tlb unit bench, requeue, and misses parked for replay while every core holds its share of the queue
   * - DR-6
     - The token holder answered RETRY to a SnpUnique while another core held the line committed and answered with data in the same cycle. No single response was safe.
     - high
     - The memory port merges every core's verdict before any core acts. RETRY wins, no committed line gives data or is freed, and only conflicts of other cores abort.
     - message protocol model (merge rule); ``top_pc_retry_with_committed_data`` (RETRY from the holder, a committed line on another core and a reader's conflict in one snoop); ``top_token_*`` and ``top_fair_target`` reach RETRY in simulation
   * - DR-7
     - The holder's own ReadUnique queued at the home behind a request that the holder had retried, so the holder waited out its delay limit in the commonest lock pattern.
     - medium
     - On RETRY the home puts the retried request behind every other request queued for the line.
     - message protocol model (retry reordering); ``top_pc_retry_to_back`` (the holder's ReadUnique served between the RETRY and the next snoop, sent after the RETRY and queued before it); ``top_tx_cache_race`` and ``top_token_successive`` with the home model putting a retried request behind every request queued for its line
   * - DR-8
     - Two VMID shootdowns, each flushing 60 context numbers one a cycle on one flush engine, made the second take about 140 cycles and a later address shootdown wait past 48 cycles.
     - high
     - Retirement in one cycle (DR-1) and one command in flight a core.
     - skh_l2tlb unit bench, one-cycle retirement; ``top_sd_latency`` and ``top_sd_all_cores`` (every core's command in one cycle)
   * - DR-9
     - One single-port write-set RAM a core served stores, fills, drains and snoop data. Fill beats arrived at RSP rate while the RAM merged one beat every two cycles, and RSP cannot be held back.
     - high
     - Two RAMs a core. Stores go to the store RAM, fills to the fill RAM unmerged at one beat a cycle with priority, and every read picks bytes by their byte-valid bits.
     - ``top_tx_write_capacity``, ``top_tx_random`` (fills at response rate beside stores)
   * - DR-10
     - The flooding VM's four cores each held two walkers within quota, all six, and its stale walks restarted in place, so the other VM's walks waited.
     - high
     - Allocation round-robin over partitions first, a partition walker quota, immediate cancellation beyond either quota with the read discarded by a generation bit, and stale walks return their miss to waiting.
     - ``top_walker_quota`` (core quota and cancellation), ``top_quota_cores`` and ``top_quota_parts`` (partition quota programmed over APB)
   * - DR-11
     - Way masks partitioned only the L2 RAM. The flooding VM turned over the shared superpage array, and its ASIDs pushed the other VM's contexts out of the context table.
     - high
     - The superpage array, the context table and the walk caches are grouped, with a group mask of each kind for every partition.
     - skh_l2tlb unit bench, partition way and group masks; ``top_mask_change``; walk-cache group masks in the ``wcache`` unit bench. ``top_iso_target`` measures the isolation figure (see the README)
   * - DR-12
     - The one-cycle commit depended on that cycle's snoop compare and fanned out to about 330 flops, and registering only the mark clear lost a mark set in the next cycle.
     - medium
     - The commit decision is registered a cycle ahead, the snoop check is held in the commit cycle, the clears follow from registers, and END and the next transactional lookups wait until the clears land.
     - ``top_tx_commit_window``, ``top_pc_read_set_after_commit``; pipeline protocol model
   * - DR-13
     - A grant timeout released the token but left the core's request set, so its next BEGIN waited for a grant that never came.
     - medium
     - A timed-out grant clears the core's request too.
     - message protocol model (grant timeout); ``fair_c8`` and ``fair_c2`` unit benches; ``top_token_grant_timeout``
   * - DR-14
     - Lines taken for deferred A/D updates count toward the 32-line write set, so 32 data lines plus one update abort for write capacity.
     - low
     - None. The write-set RAMs hold exactly 32 lines and the abort reason says what happened.
     - ``top_adtx_write_capacity`` (31 data lines and one deferred update commit, 32 and one abort at END with reason 5)
   * - DR-15
     - A GPA shootdown invalidates every combined entry of the VM and so aborts every transaction of that VM with a marked guest entry.
     - low
     - None. Combined entries are not indexed by guest physical address, the privileged architecture permits over-invalidation, and no other VM is touched.
     - ``top_sd_tx_mark`` (a GPA command aborts a transaction of its VM and not one of another VM or the host)
   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - 2R-1
     - A core at END judged a SnpUnique a conflict, then took its commit decision before the merged result came back, and committed. The merged result ordered an abort too late, the home got ACK without data, and the committed store was lost.
     - high
     - The snoop check is held from the commit decision through the commit cycle, and no decision is taken while a conflict verdict of the core waits for its merged result.
     - ``top_pc_commit_vs_verdict``, ``top_tx_commit_window``; both protocol models
   * - 2R-2
     - The block answered a SnpUnique just before a transactional load inserted the line, and the core then read an old copy still in its L1 data cache, whose invalidation came later. The transaction committed with an old and a new value.
     - high
     - The home collects every L1 data cache's invalidation answer for a line before it sends the SnpUnique to the block.
     - ``top_pc_stale_cache_read``, ``top_tx_cache_race`` with the home model collecting data-cache answers first; message protocol model
   * - 2R-3
     - Address shootdowns every 100 cycles marked a four-read Sv48 walk in the same region stale before it could finish, and it restarted from the root each time, so the thread never got its translation.
     - high
     - A stale walk re-reads the PTEs it used after the apply cycle and restarts only if one changed.
     - ``top_sd_stale_walk_progress`` (one miss at a time) and ``top_sd_stale_walk_progress_4`` (four misses in flight), every miss answered within 2,000 cycles. The L1 keeps every refill and the miss queue sends a walk back only for a command that meets its result on the done port.
   * - 2R-4
     - A walk outlived its aborted transaction, logged its D update into the next transaction's log and set D in memory at that transaction's commit.
     - high
     - At an abort every transactional miss and walk of the core becomes dead, and never logs, fills or merges.
     - skh_l2tlb unit bench (abort kills transactional entries and parked transactional misses); ``top_adtx_dead_walk`` (an abort while the walk waits for its leaf and a new transaction at once: the dead walk is answered aborted, its PTE never changes, a new lookup of the page gets a walk of its own, and a new log of eight entries still commits)
   * - 2R-5
     - Setting A in a guest PTE wrote the guest page table page without G-stage write permission and without setting that page's G-stage D bit.
     - medium
     - A VS-stage A/D update is a G-stage store to the page holding the PTE: it needs write permission and sets or logs that page's G-stage D bit.
     - ``top_adtx_vs_stage`` (a transaction's VS-stage update logs the G-stage D of the table page and both land at commit, nothing lands at abort, and a read-only table page gives a guest-page fault at the PTE's address)
   * - 2R-6
     - A core's plain load of a line that its own committed transaction had not yet drained was snooped with the core as requester. The block skipped its own write set, the home returned old data, and later ignored the WriteBack.
     - high
     - Only the block's side of a core (agent c) making that core's own write-set ReadUnique is exempt from the read-set and speculative checks. Requests of the core's data cache, walks and A/D updates are checked like any other agent's, and committed lines are checked for every requester and answered with data.
     - ``top_tx_own_load``, ``top_pc_own_cache_speculative_line``; message protocol model

Isolation change review
-----------------------

The design of following entries and walker maxima was reviewed before its RTL
was written. The top-level tests named below are written from the interface
specification alone.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - IR-1
     - Under ADUE a plain store miss followed a plain load walk of a clean page. The walk filled the L2 with D clear, and the store's replay either missed and left the entry neither answered nor waiting, so the core hung, or answered with D clear. A shootdown, an eviction or a context retirement between the fill and the replay also lost the replay.
     - high
     - The following entry's replay is an ordinary lookup with its own access kind, privilege, SUM and MXR. A miss, a stale result, or a hit lacking A (or D for a store, in either stage) sends it back to waiting, a store following an entry with no store waits for a walker directly, and an entry leaves the queue only when answered.
     - ``top_follow_store_after_load_ad``, ``top_follow_leader_events``; skh_l2tlb unit bench, a store following a load leader and the bounded progress check
   * - IR-2
     - A flooding partition at its maximum still counted as waiting, so walks of a busy partition were cancelled for a miss that could not take the freed walker, and walkers sat idle.
     - high
     - A miss counts as waiting, for the round-robin, both quota rules and cancellation, only while its partition is below its maximum, and a walk is cancelled only for such a miss, which takes the freed walker in the same cycle.
     - ``top_walk_max_share``
   * - IR-3
     - With maxima set equal to quotas, the host partition's quota of 0 gave it a maximum of 0, so an HS-mode miss was never walked and the core hung.
     - high
     - The maximum is 1 to WALKERS and a write of 0 reads back 1. The isolation example of the interface specification gives the host partition's settings.
     - ``top_walk_max_host``
   * - IR-4
     - A transactional miss found the plain entry of its page waiting, not walking, and took its own entry without following. Both walked, the transactional walk logged A, the plain walk set A, and END aborted with the A/D-conflict reason.
     - medium
     - A miss follows the oldest entry of its context and page, waiting or walking. A second L2 fill of a page clears the older copy in its set as it writes, so one copy remains.
     - ``top_follow_tx_behind_plain``
   * - IR-5
     - The token holder's transactional miss followed another core's plain walk, whose compare-and-set snooped the holder's read set. The holder answered RETRY and waited on the walk until the 512-cycle limit aborted it.
     - medium
     - The token holder's transactional misses never follow.
     - ``top_follow_token_holder``; skh_l2tlb unit bench, the token holder's miss walked on its own

Timing and core quota change review
-----------------------------------

The change to two-cycle walker allocation with charged counts, the two-cycle
miss intake, ready from registered occupancy and the registered ``ctx_i`` was
reviewed before its RTL was written. The top-level tests named below are
written from the interface specification alone.

Two rules were changed while the RTL was built and were reviewed later with
the allocation rules below. The TR-6 fix first covered every following entry of another core,
which kept a core's walk through a core quota of 0 while plain followers
waited on it (``top_follow_leader_fault_stale_cancel``), so it now covers
transactional followers only. A partition at its quota is held back only by
another partition that waits below its own quota, because two partitions at
quota 0 that both waited never walked, even with every walker free (unit
bench ``walk_alloc_c8``).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-1
     - The victim registered in the first allocation cycle ended its walk, went stale or sent its CAS in that cycle. The second cycle cancelled it anyway and released its walker a second time, so the core and partition counts fell one below the truth. A later release wrapped a count, and that core never got a walker again.
     - high
     - The second cycle cancels the victim only if it still runs the walk registered in the first cycle. A victim that has become free is taken without a cancellation, and otherwise the start is dropped and the entry is judged again. A walker whose end, stale mark and cancellation fall in one cycle is released once.
     - ``top_alloc_victim_race`` (victim walks that end, are made stale by ADDR_ASID commands or send CASes at random offsets around swaps, with every answer checked and core quotas and the partition maximum watched, then a swap probe on every core that needs exact walker counts)
   * - TR-2
     - A swap at a partition's maximum took the younger walk of another partition held beyond its quota, so the partition passed its maximum, or the swap never happened.
     - high
     - An entry of a partition that cannot grow takes part only through a swap, and the swap takes the youngest walk of its own partition held by another core beyond that core's quota.
     - ``top_alloc_swap_at_max`` (host partition at its maximum of 3 beside partition 2 with three younger walks beyond its quota of 1, every read held at the home: the waiting core's first read within 48 cycles and exact walker counts from the walk-cycle counters)
   * - TR-3
     - Two partitions were at their quotas with misses waiting in both. Core A held three walkers against a core quota of 2 while core B of the same partition waited, because neither partition could grow and no swap was made.
     - high
     - An entry of a partition that cannot grow is eligible when its core holds fewer walkers than its quota and another core of the partition holds a walk beyond its own quota, so core quotas hold inside every partition.
     - ``top_alloc_swap_at_quota`` (both partitions at quota 3 with every read held, one swap and no second, then core 0 within its quota while core 1 waits)
   * - TR-4
     - The DTLB took lookups only every other cycle with one miss outstanding.
     - high
     - Ready comes from registered occupancy that counts the misses the lookups of the cycle before may take, so both lanes stay ready while two miss buffers are free. ``ctx_i`` is registered at the block edge, and a lookup is translated with its value of the cycle before acceptance.
     - ``top_dtlb_full_rate`` (two lookups a cycle with one and with two misses held at the home, ready low on both lanes with three), ``top_ctx_registered`` (``ctx_i`` switched to another space in the acceptance cycle, as an L1 miss and as a hit, on every lane)
   * - TR-5
     - A rewrite of the partition table moved a VMID with walks in flight, and their releases were taken from the new partition's count.
     - high
     - Each walker records the core and partition it was charged to when its walk started, and the counts follow those charges, so a rewrite moves no count.
     - ``top_alloc_part_rewrite`` (two guests walking while their PART_MAP entries move between all four partitions, then exact walker counts for every partition and core with every read held)
   * - TR-6
     - A swap cancelled core A's plain walk of page X that core B's transactional miss was following. B walked on its own and logged A, A's CAS then set A in memory, and B's END aborted with the A/D-conflict reason.
     - medium
     - A walk is never taken as a victim while it waits on its CAS or leads a transactional following entry of another core. A plain follower waits for a walker when its leader is cancelled, so core quotas still cancel such a leader. AR-3 replaces this rule.
     - ``top_alloc_swap_keeps_leader`` (the followed walk is the youngest of a core at the partition's maximum when another core's miss forces a swap, and B commits with no abort and A set by one CAS, whether the swap takes the followed walk or another)
   * - TR-7
     - Two cores at CORE_QUOTA 0 both had misses waiting. Each counted as another waiting core for the other, so neither was eligible, even with every walker free, and their lookups hung.
     - high
     - When every core with a waiting entry of a partition that waits has CORE_QUOTA 0 and holds no walker, each of them may take a free walker, never by cancellation or swap. Such cores take turns, one walk at a time while the holder still waits. AR-1 widens this rule.
     - ``top_quota_zero_c2`` (two cores at quota 0 with four misses each, every lookup answered within the bound of its round's walks in series); unit bench ``walk_alloc_c8`` and ``walk_alloc_c2_w2``

Allocation rules review
-----------------------

The allocation rules that were changed while the RTL was built were reviewed
together: TR-6 as narrowed to transactional followers, a partition at its
quota held back only by a partition waiting below its own quota, the turns of
cores at CORE_QUOTA 0 (TR-7), and the L1's registered abort and active flags
(LT-1). No fault was found in LT-1. The rules that replace the others are in
the interface specification, sections Walker allocation, Stale walks and
walkers, and Following entries. The tests named below observe a walk's start
at the ports, as its core's first ReadOnce on REQ or on its walks-started
counter.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AR-1
     - Two cores and six walkers, with CORE_QUOTA 0 for core 0 and 2 for core 1. Core 1 had two walks and four misses waiting when core 0 missed. The quota-0 rule applied only while every waiting core was at quota 0, and core 1 was at its quota while core 0 waited, so four walkers sat idle and core 0's lookup hung for as long as core 1 kept misses queued.
     - high
     - A core at CORE_QUOTA 0 that holds no walker may take a free walker, never by cancellation or swap, while no other waiting core is below its own CORE_QUOTA. Cores at quota 0 still take turns among themselves, and a lone waiting core at quota 0 behaves as before.
     - ``top_ar_quota_zero_c2`` (core 0's miss starts within 20 cycles of the answer to the walk that freed a walker, whether core 1 holds all six walkers or waits at its quota beside core 0's first walk, and takes the first walker freed during a flood of core 1); ``top_ar_quota_zero_c2_w2`` (at two walkers core 1 takes back each walker while it is below its quota with misses waiting, and core 0 starts at the fifth walk end, or once core 1's flood has one miss left); ``top_quota_zero_c2``
   * - AR-2
     - The isolation setup, with partitions 1 and 2 at quota and maximum 3 and the host partition at quota 0 and maximum 1. VM A flooded, so at each of its walk ends partition 1 waited below its quota while the host partition could not grow, and the freed walker went back to VM A. An HS-mode miss was walked only when VM B missed nothing for a whole host walk, so the hypervisor stalled for as long as VM A flooded.
     - high
     - A partition quota written as 0 is stored as 1, as the maximum is, so the host partition waits below its quota and takes a freed walker in its turn of the round-robin.
     - ``top_ar_host_quota`` (PART_QUOTA[0] written with quota 0 reads back quota and maximum 1, and twelve HS-mode misses under the flood each start by the second tenant walk end after they wait); ``top_walk_max_host``
   * - AR-3
     - Four cores and four walkers in partition 0. Core 1 took every walker and core 2's transactional misses followed each of its walks, so no walk could be a victim, and core 3's miss waited while core 1 held four walkers against a quota of 2. Also, a follower that attached in the pick cycle was not seen, so its leader was cancelled, and a leader flagged for give-up released its walker at a matching command. In both cases the follower walked on its own and logged A, and its END aborted with the A/D-conflict reason.
     - high
     - No walk is exempt as a leader. A transactional following entry of another core keeps following its leader when the leader's walk is cancelled or given up, and never walks on its own while the leader waits or walks.
     - ``top_ar_leader_swap`` (core 3's two misses swap two of core 1's followed walks within 48 cycles, leaving two walkers to each, and core 2 holds none), ``top_ar_follow_pick`` (core 2's miss posted from 4 cycles before to 12 after the swapping miss, 17 rounds), ``top_ar_leader_give_up`` (an ADDR_ASID command gives the followed walk's walker up to a core below its quota that could take no other walk). In each, core 2's transaction commits with no abort and every leaf gets A from exactly one CAS on REQ.
   * - AR-4
     - Four cores, six walkers and CORE_QUOTA 2. Partition 1 (cores 0 and 1) at quota 2 and partition 2 (cores 2 and 3) at quota 4, both at maximum 6. Core 0 held two walkers, core 2 held two with two misses waiting, and core 1 missed. Partition 2 waited below its quota, so partition 1 could not grow, core 1 had no swap because core 0 was within its quota, and core 2 was at its core quota while core 1 waited. Two walkers stayed idle, and under a flood of commands for core 0's context core 1 waited for the whole flood.
     - high
     - A partition waits below its quota only through waiting misses of cores below their own CORE_QUOTA.
     - ``top_ar_part_core_quota`` (core 1's walk is on its walks-started counter 16 cycles after its lookup, and the walkers held are then 2, 1 and 2); ``top_ar_part_core_quota_flood`` (the same with ASID commands for core 0's context every 14 cycles)

L1 abort timing change
----------------------

This change was made while the RTL was built for timing and was reviewed
later with the allocation rules, which found no fault in it. The rule it
changes is in the interface specification, section Lookups in the abort
cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LT-1
     - At full size the controller's abort reached the L1 about 880 ps into the cycle, because the same net runs to the L2, the walker pool, the memory port and the A/D log. The L1 used it to cancel a refill's write and the hit of every rewritten entry, and to decide each stage 1 lookup and miss answer, so setup failed by 371 ps into the registered hit vector.
     - high
     - The L1 acts on the abort and active flags of a cycle only through registers. A lookup killed in its second cycle runs on, and its answer is cleared at the output, its miss buffer starts dead, or it is parked dead. Waiting misses are answered aborted from the next cycle, and a killed refill leaves its target entry invalid.
     - ``top_tx_random``, ``top_tx_tlb_capacity``, ``top_sd_tx_mark``, ``top_adtx_dead_walk``, ``top_pc_abort_same_edge`` and the other transactional top-level tests, with the L1 checker's mark and victim assertions on kept refills, and ``top_tx_abort_lookup_edge`` (a transactional lookup swept across an explicit ABORT)

Walker pool apply cycle
-----------------------

This change was made while the RTL was built and has not been reviewed. The
walker pool registers the shootdown broadcast at its edge, so the walkers and
the walk caches apply each command one cycle after the L2 and answer two
cycles after the broadcast, still before the L1s and the L2. The walk caches
also stopped killing lookups and dropping fills of contexts that a command
cannot reach. The rows give the cases behind both changes and how they are
closed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WP-1
     - A walk that finished from PTEs read before a command offered its result for the first time in the walker pool's apply cycle. The L2 had applied the command a cycle earlier, before the offer, so it did not watch the result for it, and the walker only cleared fill. The old translation would have been answered and refilled into an L1 after its own apply cycle.
     - high
     - A walker never offers its result for the first time in a cycle whose command hits its walk. The walk re-reads its PTEs instead, as one not yet offered does, and a result offered earlier stays offered with fill clear while the L2 watches it.
     - walker proof (``walk prove``, property ``p_no_first_offer``) and the checker's ``a_stale_no_first_offer`` in every simulation; ``top_sd_types``, ``top_sd_random`` and ``top_sd_walk_after_ack`` with the scoreboard's check that no lookup accepted after an acknowledge returns the old translation
   * - WP-2
     - Once G-stage fills carried the G-stage mode, a nested walk of one VM found most of its G-stage translations in the cache, and every shootdown of another VM made the walk's lookups in its apply cycle miss and its fills drop. VM B's p99 rose 40.7% (280 to 394 cycles) under VM A's flood of commands in ``top_iso_target``, against the 25% target.
     - high
     - A command kills only lookups and drops only fills of a context it reaches (its scope without the address), as the interface specification already asked of shootdowns of another context.
     - walk-cache proof (``wcache prove``) and checker on the narrowed properties; ``wcache`` unit bench races with a command that reaches the context and one that does not; ``top_iso_target`` (VM B p99 280 cycles idle, 240 cycles under VM A's flood)

Stale walks under a shootdown flood
-----------------------------------

These faults were found by tests of the built design, not in the review of
the plan. The rules they change are in the interface specification, section
Stale walks and walkers.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SW-1
     - ASID commands for one guest context, about one every 14 cycles, kept the walks of the two cores that walked in it stale for the whole flood, because no re-read batch was answered before the next command. Each of the two cores held one walker, within its CORE_QUOTA of 2, so neither walk gave its walker up, and the six cores in other contexts shared the four walkers left. In ``top_sd_flood_walking`` another ASID of the same VMID saw its p99 rise 43.8% (593 to 853 cycles), against the 25% target.
     - high
     - A first fix let a stale walk within its quotas give its walker up, while no walker was free, to a waiting miss of another core below its CORE_QUOTA. It brought the rise to 28.4%, but under commands that reach every context the freed walker went to another walk that was made stale in turn. ``top_sd_latency`` then answered 156 lookups where it needs 160, and VM B's p99 in ``top_iso_target`` rose 9.8% where it had fallen 6.8%, so the rule was taken out again. SW-2 is the fix.
     - ``top_sd_latency`` (161 answers again), ``top_iso_target`` (-6.8%), ``walk_alloc`` unit bench, walker pool model (``make model``).
   * - SW-2
     - The flooded walks stayed stale, and a stale walk filled no walk cache, so the G-stage entries of the shared VMID that those walks fill when no command comes were missing, and the other ASID's first walks ran cold.
     - high
     - A batch that only ADDR_ASID, ADDR or ASID commands made stale still checks its G-stage read and fills the G-stage walk cache, and the walk stays stale. A VMID, GPA or GLOBAL command applied since the batch was issued still stops G-stage fills and drops a pending one. Stage-1 fills, the result and a leaf that wants an A/D update still wait for a batch that no command interrupts. A stage-1 check in the apply cycle of a command loads its PTE over a held G-stage fill, so the command drops the held fill then whatever its stage (a case the walker's proof found).
     - walker proof (``walk prove``, property ``p_no_fill``, which allows a covered walk a G-stage fill only under a command that leaves the G-stage cache alone, and cover ``c_g_fill_exposed``) and the checker's ``a_stale_no_fill`` in every simulation; ``top_sd_flood_walking`` (p99 593 to 739 cycles, +24.6%); ``top_sd_stale_walk_progress``, ``top_sd_walk_after_ack``, ``top_sd_random`` and ``top_sd_random_guests`` with the scoreboard's check that no lookup accepted after an acknowledge returns the old translation.

Suspended transactions
----------------------

Each row is a case that suspended transactions must handle, with the rule
of the interface specification (section Suspended transactions) that closes
it and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - The block never sees the trap. A RESUME sent after the hypervisor has switched the core to another guest would run the first guest's transaction on in the other guest's address space, and two vCPUs of one VM cannot be told apart at all.
     - high
     - SUSPEND records V and VMID, and a RESUME in any other context aborts the transaction with reason 12 and is answered not in a transaction. A hypervisor that runs another vCPU of the same VM must ABORT the suspended transaction first.
     - ``top_sus_context`` (RESUME in another VMID and in the host's context, ABORT before a vCPU switch, and the takeover without it)
   * - SR-2
     - A store taken in the cycle of SUSPEND could be refused by one unit and enter the write set in another, and the transaction would go on with a store that it was told had failed.
     - high
     - Requests taken up to and including the SUSPEND cycle are those of the running transaction. The refusal starts in the next cycle (``susp``), and ``active`` stays high while suspended.
     - ``top_sus_store_edge`` (store and SUSPEND in one cycle, then a load in a later cycle); ``top_sus_refuse``
   * - SR-3
     - An abort in the SUSPEND cycle could leave SUSPEND answered OK with nothing suspended, and a transaction that the hypervisor begins and ends meanwhile could clear any trace of it. The guest's RESUME would then be answered not in a transaction, as if nothing had been lost.
     - high
     - SUSPEND or RESUME taken in the cycle of an abort is answered aborted at depth 0, and SUSPEND sets F. F is cleared only by RESUME, ABORT outside a running transaction and reset, so the hypervisor's own BEGIN and END leave it set and the guest's RESUME is answered aborted.
     - ``top_sus_abort_edge`` (a conflict swept over the SUSPEND cycle, and the hypervisor's transaction while F is set); ``top_sus_conflict``
   * - SR-4
     - A transactional walk in flight at SUSPEND finishes while the core runs the hypervisor. Taken as plain, it would set A and D by CAS for a transaction that may still abort and fill an unmarked entry. Dropped, it would make the guest's store walk again after RESUME.
     - medium
     - The walk finishes as one of the running transaction. It logs its update, and its refill is marked and deferred, so the guest's later store hits it and END sets D through the write set.
     - ``top_sus_walk``
   * - SR-5
     - A guest-page fault is the commonest reason to trap out of a transaction (dirty logging, guest memory paged in). If it aborts the transaction before the core can suspend it, a guest under dirty logging never commits a transaction that stores to a page not yet logged.
     - medium
     - With CTRL.GPF_SUSPEND set, a transactional lookup that gets a guest-page fault is answered with the fault and raises no abort. The core suspends, the hypervisor raises the permission, and the retried access walks again with no fence, because faults are never cached. With the bit clear the fault aborts as before.
     - ``top_sus_gpf`` (with the bit set and clear); ``top_sus_reserved`` (CTRL read back)

Review of the laid-out design
-----------------------------

After the units were laid out, the design and its constraints were reviewed
against the interface specification and the sign-off rules. Each row is a
case the reviewers showed, with the fix and what covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-1
     - With ADUE clear, a load faults on a page whose A is clear, software sets A in memory with no fence, and the retry is answered the same fault from the L2 entry. The same holds for D and a store, for a VS-stage leaf and for a final G-stage leaf.
     - high
     - An L2 hit that lacks A, or D for a store, in either stage is a miss whatever ADUE says, so the retry reads the PTE again.
     - ``top_svade_load``, ``top_svade_store``, ``top_svade_vs``, ``top_svade_gstage``; ``l2tlb`` unit tests
   * - LR-2
     - With GRANT_TIMEOUT at 0, a core's request is granted and withdrawn in the same cycle, the request is never cleared, and its next BEGIN waits for the token for ever.
     - high (hang)
     - The token unit pulses ``tok_withdraw`` for every grant it withdraws, seen or not, and the controller clears the request and lets a waiting BEGIN run without the token.
     - ``top_limit_grant_timeout0``; token proof (a withdrawn core neither sees the grant nor holds the token)
   * - LR-3
     - With a home WDAT count of 1, a WriteBack waits for two WDAT credits that never come, so committed lines never drain.
     - high (hang)
     - A WriteBack is sent with one free WDAT credit and its second beat goes out when the next credit returns. No other CAS or WriteBack is sent meanwhile. The home returns the credit of each beat without waiting for the request's later beats.
     - ``top_limit_wdat_one`` (directed drains); the random runs of ``top_limit_wdat_one``, ``_two`` and ``_three`` are known failures
   * - LR-4
     - A load that needs fill bytes of a written line is answered DATA with beat 0 of a ReadUnique response whose beat 1 then fails.
     - medium
     - The load waits for both beats and is answered ABORTED if either failed.
     - ``top_limit_fill_err``; ``txset_ad_unit`` (a failed second beat at gaps of 1, 3 and 5 cycles)
   * - LR-5
     - The release of the reset is timed in no layout, so a skew between flops that must leave reset together is never seen.
     - medium
     - The unit constraints give ``rst_n`` the input delays of a port between units, and the layout reports recovery and removal at both corners and fails a unit without them.
     - ``make pnr``
   * - LR-6
     - The minimum port delays of 20% of the period make hold at the outputs impossible to fail and give every input a fifth of a cycle of hold margin.
     - medium
     - Minimum input delay 30 ps (a flop's clock-to-q at the fast corner) and minimum output delay -15 ps (a flop's hold time), with hold repaired against them.
     - ``make pnr``
   * - LR-7
     - ``ctx_i`` reaches each transaction controller and the shootdown handshake reaches the register block through at most a gate, but those ports had the 30% budget between units instead of the top's 60%. The DTLB and ITLB ports of ``skh_l1tlb_tlb`` had no list at all.
     - low
     - The ports are listed with the top's budget.
     - ``make pnr`` of ``skh_txctl``, ``skh_csr`` and ``skh_l1tlb_tlb``

A/D update faults of merged walks
---------------------------------

A walk used to end with the fault of an A/D update for every requester merged
into it, also for those whose own access needed no update. It now gives that
fault only to the access kinds that need the update and goes on for the
others (interface specification, Accessed and dirty bits). The change was
reviewed against the interface specification and the requirements before its
RTL was integrated. Each row is a case the reviewers showed, with the fix and
what covers it. The first row is the fault that started the change.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AF-1
     - A store and a load of one page merged into one walk under V=1, whose VS-stage leaf has A set and D clear and lies in a guest page whose G-stage leaf has W clear. The load is answered the store's guest-page fault for the leaf's address instead of its translation. With a VS-stage leaf of R alone, a merged store is answered the load's guest-page fault instead of its page fault. A failed compare-and-set of an update that only the store needs faults the load in the same way.
     - medium
     - The walker keeps a fault code for each access kind (``ad_fault``) with the leaf's address (``ad_gpa``), drops the kinds that needed the update and goes on for the others. The L1 answers each requester from the code of its own kind first.
     - ``top_admerge_gw``, ``_gd``, ``_ra``, ``_rx``; ``top_adcas_s1``, ``_vs``, ``_gimp``, ``_gfinal``, ``_both``
   * - AF-2
     - The compare-and-set setting D of a final G-stage leaf is answered with the error flag, and the walk goes on for a merged load. If the leaf were then filled into the G-stage walk cache with the value wanted, a later store would hit it with D set and never set D in memory, so a hypervisor's dirty scan would miss the page.
     - high
     - A leaf whose update failed keeps the value read, and the walker fills no walk cache from it.
     - ``top_adcas_gfinal_retry``, ``top_adcas_gimp_retry``
   * - AF-3
     - A store is dropped with a guest-page fault, a GPA command then makes the walk restart, and the text did not say whether the store is judged again. Kept, it would be answered after the command from a G-stage leaf that the command replaced.
     - medium
     - Every restart clears the codes and judges every requester of the entry again.
     - ``top_admerge_restart``; the walker's proof (dropped kinds are kinds of the entry)
   * - AF-4
     - The A/D status table still said that an error answer ends the walk with an access fault.
     - low
     - The row gives the access fault to the requesters that needed the update.
     - ``top_adcas_*``
   * - AF-5
     - With henvcfg.ADUE set and menvcfg.ADUE clear, the text had the walk set D of the G-stage leaf of the page that holds a VS-stage leaf.
     - low
     - The implicit store needs W, and D unless menvcfg.ADUE is set, as a data store does, and is denied otherwise.
     - ``top_admerge_gd``
   * - AF-6
     - The marks and the full-TLB check of a requester answered from ``ad_fault`` were not stated, so a transactional store with CTRL.GPF_SUSPEND set could have been aborted for TLB capacity instead of taking its guest-page fault.
     - low
     - Such a requester used no entry, so it marks nothing and never meets a full TLB.
     - ``top_sus_gpf_full``
   * - AF-7
     - The text did not say what a walk answers when no requester is left that passes the leaf, nor what happens when kinds drop at the final G-stage leaf.
     - low
     - At a stage-1 leaf the walk ends with a page fault, which only requesters that fail the leaf's check take. At the final G-stage leaf it ends with the translation as read, and the L1 checks the others against it.
     - ``top_admerge_ra``, ``top_adcas_gfinal``
