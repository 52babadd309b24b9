Skomer-HTM interface specification
==================================

Skomer-HTM translates addresses and runs best-effort hardware transactions for
a cluster of up to eight RV64 cores. Every core has its own translation,
transaction and shootdown ports on ``skh_top``. The block reaches the shared L2
and memory (the home) through one set of coherent cluster channels, and
software configures it over APB. This page specifies what is seen at those
ports and registers, and the interfaces between the units inside the block.
The build status of each part is given in the README.

Clock, reset and parameters
---------------------------

The block runs on one clock ``clk`` (target 533 MHz in ASAP7). ``rst_n`` is an
active-low asynchronous reset whose deassertion is synchronized inside the
block, so the block leaves reset two to three cycles after ``rst_n`` rises.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
     - meaning
   * - ``CORES``
     - 2 to 8
     - 8
     - cores served, each with its own port set
   * - ``L2TLB_ENTRIES``
     - 512, 1024 or 2048
     - 2048
     - entries of the L2 TLB banks (four banks, 8 ways)
   * - ``WALKERS``
     - 2 to 8
     - 6
     - page walkers

Per-core signals are packed into vectors with core ``c`` at slice ``c``. The
DTLB and transactional-access ports have two lanes a core, and lane ``l`` of
core ``c`` is at slice ``2*c+l``. The port tables give each port's width,
and the localparams of ``rtl/include/skh_defs.vh`` hold the same widths and
codes for the RTL.

Reset
~~~~~

While the block is in reset, every ``ready`` output and every response or event
valid is low, ``link_active_o`` is low, APB ``pready_o`` is low and no port
accepts a transfer. A core must not present requests during reset, and any
request outstanding when ``rst_n`` falls is never answered. After reset every
TLB, walk cache, read set, write set and log is empty, no transaction is
active, every counter is zero and every credit count is zero. RAM contents
are not reset. A request presented in the first cycle after reset is handled
normally. Committed write-set lines that had not drained when the reset came
are lost, so a reset of the block alone loses data that software believed
committed. The home must apply the link reset rule below.

Ports
-----

Translation lookups
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width a lane
     - meaning
   * - ``itlb_req_valid_i`` / ``itlb_req_ready_o``
     - in / out
     - 1
     - ITLB lookup handshake, one lane a core
   * - ``itlb_req_vaddr_i``
     - in
     - 64
     - fetch address
   * - ``itlb_req_tx_i``
     - in
     - 1
     - transactional lookup
   * - ``itlb_req_tag_i``
     - in
     - 6
     - tag returned with the answer
   * - ``dtlb_req_valid_i`` / ``dtlb_req_ready_o``
     - in / out
     - 1
     - DTLB lookup handshake, two lanes a core
   * - ``dtlb_req_vaddr_i``
     - in
     - 64
     - load or store address
   * - ``dtlb_req_store_i``
     - in
     - 1
     - 1 for a store (or an AMO), 0 for a load
   * - ``dtlb_req_tx_i``, ``dtlb_req_tag_i``
     - in
     - 1, 6
     - as for the ITLB
   * - ``*_rsp_valid_o``
     - out
     - 1
     - answer pulse, always accepted
   * - ``*_rsp_tag_o``
     - out
     - 6
     - tag of the answered lookup
   * - ``*_rsp_paddr_o``
     - out
     - 48
     - physical address, valid when the fault is none
   * - ``*_rsp_fault_o``
     - out
     - 2
     - 0 none, 1 page fault, 2 guest-page fault, 3 access fault
   * - ``*_rsp_gpa_o``
     - out
     - 50
     - faulting guest physical address for a guest-page fault, else 0
   * - ``*_rsp_aborted_o``
     - out
     - 1
     - transactional lookup refused because its transaction has aborted
   * - ``ctx_i``
     - in
     - 201 a core
     - translation context, registered at the block edge and used for lookups accepted in the next cycle

The context bundle holds, from bit 0: effective privilege (2 bits, U=0, S=1,
M=3, with MPRV already applied by the core for data accesses), V, sstatus.SUM,
sstatus.MXR, vsstatus.SUM, vsstatus.MXR, menvcfg.ADUE, henvcfg.ADUE, then satp,
vsatp and hgatp of 64 bits each in the layout of the privileged architecture.
The block keeps no other copy of these registers, so a core can change them
in any cycle and each lookup is translated with the value of the cycle before
it was accepted (see Timing). As usual, a core must issue a shootdown when it changes a page table or
reuses an ASID or VMID.

Tags must be unique among a core's outstanding ITLB lookups, and among its
outstanding DTLB lookups over both lanes. Each answer comes back on the lane
of its lookup. Answers can come out of order.

Transaction operations and abort events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width a core
     - meaning
   * - ``txop_valid_i`` / ``txop_ready_o``
     - in / out
     - 1
     - operation handshake, one operation outstanding a core
   * - ``txop_op_i``
     - in
     - 3
     - 0 BEGIN, 1 END, 2 ABORT, 3 TEST, 4 SUSPEND, 5 RESUME; 6 and 7 are reserved, change nothing and are answered as TEST
   * - ``txop_code_i``
     - in
     - 8
     - ABORT code
   * - ``txop_rsp_valid_o``
     - out
     - 1
     - answer pulse
   * - ``txop_rsp_status_o``
     - out
     - 2
     - 0 OK, 1 not in a transaction, 2 aborted, 3 suspended (the core's transaction is suspended and the operation changed nothing)
   * - ``txop_rsp_depth_o``
     - out
     - 3
     - nesting depth after the operation
   * - ``txab_valid_o``
     - out
     - 1
     - abort event pulse, one per aborted transaction
   * - ``txab_reason_o``
     - out
     - 4
     - abort reason, table below
   * - ``txab_code_o``
     - out
     - 8
     - the ABORT code for an explicit abort, else 0
   * - ``txab_retry_o``
     - out
     - 1
     - retry hint
   * - ``txab_token_o``
     - out
     - 1
     - the core has requested the serialization token, so its next BEGIN waits for the grant

Transactional accesses
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width a lane
     - meaning
   * - ``txa_req_valid_i`` / ``txa_req_ready_o``
     - in / out
     - 1
     - access handshake, two lanes a core
   * - ``txa_req_store_i``
     - in
     - 1
     - 1 store, 0 load
   * - ``txa_req_addr_i``
     - in
     - 48
     - physical address, naturally aligned to its size
   * - ``txa_req_size_i``
     - in
     - 2
     - log2 of the size in bytes (1 to 8 bytes)
   * - ``txa_req_wdata_i``, ``txa_req_mask_i``
     - in
     - 64, 8
     - store data and byte mask, placed in the byte lanes of the aligned 8-byte word
   * - ``txa_req_tag_i``
     - in
     - 4
     - tag, unique among the core's outstanding accesses
   * - ``txa_rsp_valid_o``, ``txa_rsp_tag_o``
     - out
     - 1, 4
     - answer pulse and tag, always accepted
   * - ``txa_rsp_status_o``
     - out
     - 2
     - 0 DATA, 1 CACHE, 2 STORED, 3 ABORTED
   * - ``txa_rsp_rdata_o``
     - out
     - 64
     - load data in its byte lanes, valid with DATA

Shootdown commands
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width a core
     - meaning
   * - ``sd_req_valid_i`` / ``sd_req_ready_o``
     - in / out
     - 1
     - command handshake, one command outstanding a core (ready stays low until its ack)
   * - ``sd_req_type_i``
     - in
     - 3
     - 0 ADDR_ASID, 1 ADDR, 2 ASID, 3 VMID, 4 GPA, 5 GLOBAL, 6 and 7 reserved
   * - ``sd_req_virt_i``, ``sd_req_vmid_i``
     - in
     - 1, 14
     - context: the host (virt=0) or one guest (virt=1 and its VMID)
   * - ``sd_req_asid_i``
     - in
     - 16
     - ASID for ADDR_ASID and ASID
   * - ``sd_req_addr_i``
     - in
     - 64
     - virtual address for ADDR_ASID and ADDR, guest physical address for GPA
   * - ``sd_ack_valid_o``, ``sd_ack_err_o``
     - out
     - 1, 1
     - completion pulse, with error for a reserved type

Cluster channels
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``req_valid_o``
     - out
     - 1
     - one request, sent only with a REQ credit in hand
   * - ``req_credit_i``
     - in
     - 1
     - one REQ credit returned by the home
   * - ``req_op_o``
     - out
     - 3
     - 0 ReadOnce, 2 ReadUnique, 3 WriteBack, 4 CAS (1 ReadShared is used only by other agents)
   * - ``req_addr_o``
     - out
     - 48
     - line address (low six bits zero), or the 8-byte aligned address of a CAS
   * - ``req_src_o``
     - out
     - 5
     - requesting agent, the index of the core the request is for
   * - ``req_txid_o``
     - out
     - 10
     - transaction id, unique among the block's outstanding requests, echoed on RSP
   * - ``wdat_valid_o``, ``wdat_credit_i``
     - out, in
     - 1, 1
     - one data beat, credited per beat like REQ
   * - ``wdat_data_o``, ``wdat_be_o``, ``wdat_last_o``
     - out
     - 256, 32, 1
     - beat data, byte enables and last beat
   * - ``rsp_valid_i``
     - in
     - 1
     - response beat, always accepted
   * - ``rsp_op_i``
     - in
     - 2
     - 0 data, 1 WriteBack done, 2 CAS result
   * - ``rsp_txid_i``, ``rsp_beat_i``, ``rsp_err_i``
     - in
     - 10, 1, 1
     - transaction id, beat number, error
   * - ``rsp_data_i``
     - in
     - 256
     - data beat, or the old value in bits 63:0 for a CAS result
   * - ``snp_valid_i``, ``snp_credit_o``
     - in, out
     - 1, 1
     - one snoop, sent only with a SNP credit, and one credit returned by the block
   * - ``snp_op_i``
     - in
     - 2
     - 0 SnpOnce, 1 SnpShared, 2 SnpUnique
   * - ``snp_line_i``, ``snp_src_i``, ``snp_id_i``
     - in
     - 42, 5, 6
     - line address bits 47:6, requesting agent, snoop id
   * - ``srsp_valid_o``
     - out
     - 1
     - snoop response beat, always accepted
   * - ``srsp_id_o``, ``srsp_resp_o``
     - out
     - 6, 2
     - snoop id and response: 0 ACK, 1 ACK_DATA, 2 RETRY
   * - ``srsp_data_o``, ``srsp_beat_o``
     - out
     - 256, 1
     - line data for ACK_DATA, beat 0 then beat 1 in consecutive cycles
   * - ``link_active_o``
     - out
     - 1
     - the block takes cluster traffic

APB and interrupt
~~~~~~~~~~~~~~~~~

The APB signals form a 32-bit APB4 slave (see Registers).

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1, 1, 1
     - APB select, enable and write
   * - ``paddr_i``
     - in
     - 12
     - byte address of the register
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection type, ignored
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1, 1
     - transfer done, and transfer error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while an enabled error bit is set

Translation
-----------

Translation follows the RISC-V privileged architecture: Sv39 and Sv48 for a
single stage or the VS-stage, Sv39x4 and Sv48x4 for the G-stage, 16-bit ASIDs,
14-bit VMIDs and 4 KiB, 2 MiB and 1 GiB pages. Physical addresses are 48 bits.

Which translation applies
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - privilege and V
     - translation
   * - M-mode, or V=0 with satp Bare
     - none, the physical address is the virtual address
   * - V=0 with satp Sv39 or Sv48
     - single stage from satp
   * - V=1
     - VS-stage from vsatp (may be Bare) and G-stage from hgatp (may be Bare)

Without translation, an address with any of bits 63:48 set gets an access
fault. An Sv39 address whose bits 63:39 differ from bit 38, or an Sv48
address whose bits 63:48 differ from bit 47, gets a page fault. With V=1 and
vsatp Bare, the address is a guest physical address, and one beyond 41 bits
(Sv39x4) or 50 bits (Sv48x4) gets a guest-page fault.

Permissions and faults
~~~~~~~~~~~~~~~~~~~~~~

Fetches need X, loads need R (or X with MXR) and stores need W. For the
VS-stage, MXR is vsstatus.MXR or sstatus.MXR, and SUM is vsstatus.SUM. For
a single stage, both come from sstatus. The G-stage uses sstatus.MXR alone and
treats every access as a U-mode access. An S-mode data access to a U page
needs SUM, an S-mode fetch from a U page faults, and a U-mode access needs U.

A PTE is invalid, and the walk faults, when V is clear, when W is set without
R, when any of bits 60:54 is set, when PBMT is not zero (Svpbmt is not
supported), or when N is set (Svnapot is not supported). A non-leaf PTE with
A, D or U set, a non-leaf PTE at the last level and a superpage whose low PPN
bits are not zero fault too. A leaf whose PPN reaches beyond 48 physical
address bits, and a PTE read that ends with an error on RSP, give an access
fault. Stage-1 problems are page faults and G-stage problems are guest-page
faults, including the G-stage translation of a VS-stage PTE address.

Sv48 and Sv48x4 leaves at the top level (512 GiB pages) are not supported
and end the walk with a page fault (guest-page fault for the G-stage). The G
bit of a non-leaf PTE makes every mapping below it global. Implicit reads of
VS-stage PTEs are checked against the G-stage as loads, and MXR does not apply
to them.

A fault on the final address of a walk is reported only after the stage-1
permission and A/D checks of the access have passed, so a store to a read-only
page gets its page fault first, as the privileged architecture orders them.
Faults on the final address are a guest-page fault of the final guest physical
address, an access fault for a leaf beyond 48 bits, and a PTE read error or a
table beyond 48 bits in the G-stage walk of the final guest physical address.
A final G-stage leaf beyond 48 bits whose G-stage permission or A/D check fails
for the access gives a guest-page fault, not an access fault.

For a guest-page fault, ``*_rsp_gpa_o`` gives the guest physical address that
faulted: the final guest physical address of the access (the page offset taken
from the virtual address), or the guest physical address of the PTE whose
implicit G-stage translation faulted, in its low 50 bits. Faults are never
cached.

A TLB entry is kept whatever access walked it, and every lookup checks its own
access against it. An L2 hit whose entry fails the permission check of the
access in either stage is treated as a miss, as an L1 hit that fails its check
is. The check is the one the L1 makes: stage-1 R, W, X and U with the
request's privilege, SUM and MXR, and G-stage R, W and X with sstatus.MXR for
loads. The access then walks, so a permission that software raises in memory
is seen without a fence. For example,
a guest store that took a guest-page fault for a missing G-stage W, and is
retried after the hypervisor sets W, misses both TLBs and walks again.

Accessed and dirty bits
~~~~~~~~~~~~~~~~~~~~~~~

With the relevant ADUE clear (menvcfg.ADUE for single-stage and G-stage PTEs,
henvcfg.ADUE for VS-stage PTEs), an access to a page whose A is clear, or a
store to a page whose D is clear, faults as Svade requires. With ADUE set, a
walk for a plain lookup sets A (and D for a store) by a compare-and-set of the
whole PTE on the cluster channels, and walks again if the PTE changed. The update is made only for an access that the PTE permits. A walk
for a transactional lookup never writes. It logs the update in the core's
deferred log (eight entries, updates of one PTE merged) and the update is
applied at END, before the commit point, by a compare-and-set through the
core's write set. A mismatch aborts the transaction with the A/D-conflict
reason, and a ninth update aborts it with the A/D-log capacity reason. An
aborted transaction leaves no A or D bit set in memory.

Setting A or D in a VS-stage PTE is a store to the guest page that holds the
PTE. The G-stage translation of that page must permit it as it would a data
store (W, and D unless menvcfg.ADUE is set), or each access that needs the
update gets a guest-page fault for the PTE's address. When it permits it, the
G-stage PTE of that page gets its own D set (plain walk) or logged
(transactional walk) in the same way as a data store.

A walk serves every requester merged into its miss-queue entry. It sets A
when the leaf permits the access of at least one requester, and D when it
permits a store of at least one requester. An update that cannot be made,
because its store to the guest page is denied or its compare-and-set is
answered with the error flag, faults only the requesters whose own access
needs it: those whose access passes the leaf's permission check and whose A,
or D for a store, is clear in the leaf. The walk then goes on for the other
requesters as if they alone had missed, with that leaf's A and D as read,
which is then the only value of the leaf that a walk cache may be filled with.
At a stage-1 leaf, if no other
requester passes its permission check, the walk ends there with a page fault,
which only requesters that fail the check take. At the final G-stage leaf the
walk ends with the translation as read, and the L1 checks the other
requesters against it. A walk that goes back to its start judges every
requester of its entry again. For example, take a
store and a load of one page under V=1 with henvcfg.ADUE set, merged into one
walk, whose VS-stage leaf has R, W and A set and D clear and lies in a guest
page whose G-stage leaf has W clear. The store gets a guest-page fault for the
leaf's address, and the load gets its translation, with D clear in the entry.
If the leaf instead has R alone, the load gets the guest-page fault for its A
and the store gets a page fault.

The walker judges these accesses with the privilege mode and the SUM and MXR
bits of the miss that took the entry, so
with either ADUE set only misses that agree on all of them share a walk. A
store miss never merges into an entry whose walk has already started for loads
or fetches only, because that walk may have passed its leaf. It takes its own
entry, which follows the started walk and waits for a walker of its own once
that walk answers (see Following entries). With either ADUE set, the same holds
for a load or fetch miss and a started walk without its access kind, since a
walk for a store that the page does not permit leaves A clear.
An L2 hit whose entry has A clear, or has D clear for a store, in either stage
is treated as a miss whatever ADUE says, in the same way as in the L1. With
ADUE set the walk then sets the bit, and with ADUE clear it reads the PTE
again, so a bit that a Svade fault handler sets in memory is seen by the retry
without a fence.

The walker checks the leaf against the access kinds of its miss-queue entry
(load, store, fetch) with the privilege, SUM and MXR of the entry's context,
which are those of the miss that allocated the entry. A final G-stage leaf
counts only the kinds that pass the stage-1 leaf, taken with its bits after its
own update. Each leaf is updated at its check, before the walk goes on, so a
stage-1 leaf keeps its update when the final address then faults. A leaf whose
PPN is beyond 48 bits is updated in the same way before its access fault.

The walker uses a G-stage leaf hit only when the PTE it stands for would pass
the walk's check. For the final guest physical address, every access kind of
the entry that passes the stage-1 leaf must pass the hit's R, W and X (with
sstatus.MXR). A VS-stage table address needs R. The hit also needs A, and a
hit with W set needs D where D may be wanted. D may be wanted for the final
guest physical address when the entry has a store. Under henvcfg.ADUE a VS-stage table
address needs W as well as D, because the VS-stage PTE read there may turn out
to be a leaf that needs an update. When a hit fails, that G-stage walk reads
its PTEs from the root and any fault comes from memory. This holds with
menvcfg.ADUE clear as well, because the hypervisor or another walk may have
raised a permission or set a bit in memory since the entry was filled, without
a fence. For example, a guest store that faults on a G-stage leaf with W clear
(during dirty logging) is retried after the hypervisor sets W, and the retry
walks to the leaf again. A G-stage leaf is filled into its cache only with the
value after the update, and only by a walk that has logged nothing.

For a VS-stage PTE the G-stage PTE of the page holding it is updated first,
then the VS-stage PTE. For a final G-stage leaf the order is stage-1 leaf,
then G-stage leaf. A compare-and-set that fails (another agent changed the
PTE) sends the walk back to its start, where it looks up the stage-1 cache
again, and its earlier successful updates stay in memory, which the
architecture allows because they were made for a real access. A
compare-and-set answered with the error flag is recorded by the error log
with kind CAS and gives an access fault to the requesters that needed the
update. A of the G-stage leaf of a page that holds a VS-stage PTE is needed by
every requester, because the PTE is read through it, so an error there ends
the walk with an access fault that carries ``gpa_imp`` as a read error of the
same PTE would.

For example, take a plain store miss under V=1 with both ADUE bits set, whose
VS-stage leaf has A and D clear, whose VS-stage leaf table lies in a guest
page mapped by a G-stage leaf with W and A set and D clear, and whose final
G-stage leaf has A set and D clear. The walk sends three compare-and-sets in
this order: D of the G-stage leaf of the table page, A and D of the VS-stage
leaf, then D of the final G-stage leaf. The implicit read of the VS-stage
leaf needs A of the G-stage leaf of its page, and when that A is clear it is
set by one more compare-and-set before the VS-stage leaf is read.

A walker keeps its walk until its update is answered. A shootdown that
reaches it meanwhile marks it stale, and it re-reads or restarts after the
answer as the re-read rule says. A plain walk keeps the value it wrote among
the PTEs it has read, so a re-read expects the new value. A transactional walk
keeps the value read, because memory still holds it.

An update is logged for a transactional walk with the value read and the value
wanted. A second update of a PTE already in the log sets more bits in the wanted
value when the value read is the same, and aborts the transaction with the
A/D-conflict reason when it differs. A walk that logged anything answers with
``deferred`` set and is filled into neither the L2 TLB nor the walk caches.

A transactional walk that goes back to its start after it logged an update
(a stale walk that found a PTE changed, a walk that used a walk-cache entry
that a command cleared, or one whose lookup was answered after such a
command) first takes back every update that it alone logged. The same holds
for a stale walk that gives up its walker under a quota, whose miss
is walked again later. The restarted walk then logs what it needs from the
PTEs it reads again, so its update of a PTE replaces its own earlier one and
is never compared with it. For example, if a transactional load's walk logs
A for a leaf that holds 0x2000_0c03, and the leaf is then rewritten to
0x2000_1003 with a shootdown, the walk restarts and logs A for 0x2000_1003.
END compares the PTE with 0x2000_1003 only, the transaction commits, and
memory holds 0x2000_1043. An update that a walk of another walker merged into
the same entry is kept, because that walk may already have answered with it,
and so is every update of a walk that has answered. Updates are taken back
only before END, because once END is being applied an update of a restarted
walk aborts the transaction anyway.

A transaction's walk that logs D for a clean page and another core's plain
store to the same page race as follows. If the plain walk's compare-and-set
reaches memory first, the transaction's compare at END finds D set where it
expected it clear and aborts with the A/D-conflict reason. If the transaction
has already taken the PTE's line into its write set at END, the plain walk's
compare-and-set snoops that line and the transaction aborts with the conflict
reason (or the snoop gets RETRY while it holds the token). If the transaction
commits first, the plain compare-and-set fails, its walk starts again and finds
D set. Memory ends with D set once and never from an aborted transaction.

Walk caches
~~~~~~~~~~~

The walkers share two walk caches of 64 entries each, fully associative and
split into eight groups of eight (entries 8g to 8g+7 form group g). The
stage-1 cache holds non-leaf PTEs of a single stage or of the VS-stage. An
entry maps the virtual page number bits above one level to the page number of
the next table, which is a guest physical page under V=1 and a physical page
otherwise. The G-stage cache holds G-stage PTEs of both kinds. A leaf entry
maps a guest physical page of a VMID (4 KiB, 2 MiB or 1 GiB) to its host
physical page with the leaf's R, W, X, A and D bits, and a table entry maps the
guest page number bits above its level to the host page of the next G-stage
table.

.. list-table::
   :header-rows: 1

   * - cache
     - tag
     - data
   * - stage-1
     - V, VMID (under V=1), ASID, Sv39 or Sv48, the PTE's level (1 to 3) and the
       virtual page number bits above it
     - next-table page number (38 bits), global (G set in this PTE or above it)
   * - G-stage
     - VMID, Sv39x4 or Sv48x4, leaf or table, the PTE's level (0 to 2 for a
       leaf, 1 to 3 for a table) and the guest page number bits above it
     - host page number, and R, W, X, A and D for a leaf

A walk looks up the stage-1 cache once at its start and goes on from the
deepest hit, or from the root when nothing hits. Under V=1 every guest
physical address that the walk needs (each stage-1 table address and the final
address) is looked up in the G-stage cache first. A leaf hit takes the place of
that G-stage walk, and a table hit starts it at the next table. A leaf hit wins
over any table hit, and among table hits the lowest level wins. A leaf hit
that would fail the walk's check of the PTE it stands for is not used (see
Accessed and dirty bits), and that G-stage walk starts from the root. Each
cache takes one lookup a cycle, round-robin over the walkers, and answers
three cycles after taking it. The walker sees its grant one cycle after the
take, so a lookup taken in cycle 0 is granted in cycle 1 and answered in
cycle 3. Lookups search every entry. A nested walk that misses everywhere
still makes at most 24 reads.

For example, a walk for a new 4 KiB page next to pages already walked makes
one read in Sv39 or Sv48, its leaf. Over Sv48x4 it makes two. The level-1
stage-1 entry gives the guest page of the leaf table, a G-stage leaf entry
translates that page, the stage-1 leaf is read, and the final guest physical
address hits a level-1 G-stage table entry, so only its G-stage leaf is read.
Without the caches the same walk makes 24 reads.

A walk fills an entry only from a PTE it has read itself, at the check of
that PTE, and only when the walk is not dead or cancelled then. A stale walk
fills no stage-1 entry, but it can still fill G-stage entries while the
commands that made it stale leave the G-stage cache alone (see Miss queue and
walker pool, section Stale walks and walkers). Stage-1
entries come from valid non-leaf PTEs whose next-table page number fits in 38
bits. G-stage entries come from valid PTEs within 48 bits that do not end the
walk with a fault. Faults are never cached. A fill with the tag and level
of an entry already present rewrites that entry. Otherwise it takes the lowest
free entry of the walk-cache groups of the walk's partition (PART_MASK, with the
partition taken from the partition table as in the L2), and when those are
full, the first of their entries at or after a replacement pointer, which then
moves past it. The pointer moves in the cycle after the victim is picked, so a
fill picked in that cycle still searches from the earlier position and skips
only the entry being written. That gives the same victim unless the two fills
come from partitions with different groups. A fill whose partition has no
group is dropped.

Shootdowns clear entries as the walk-cache column of the shootdown table says,
in the walker pool's apply cycle, one cycle after the broadcast. In this
section the apply cycle is that cycle. A command reaches a context when it
could clear an entry of that context, whatever the address: the context part
of the walk-cache column. A lookup whose compare or select falls in an apply
cycle (cycle 1 or 2 after its take) answers a miss when the command reaches
the lookup's context, and a fill that is taken, compared or written in an
apply cycle (cycle 0, 1 or 2 after its take) is dropped when the command
reaches the fill's context. So no walk that starts after the apply cycle can
hit an old entry, and lookups and fills of other contexts go on. For example,
an ASID command of one VM leaves the G-stage cache alone and kills no lookup
of another VM. Reset clears every entry.

Timing
~~~~~~

A lookup accepted in cycle 0 that hits the L1 is answered in cycle 2. A lookup
that misses the L1 and hits the L2 TLB is answered in cycle 8, six cycles after
the L1 found the miss, when no other lookup competes for its L2 bank. These
are the figures the testbench measures. Lookups that translate without an
entry, and non-canonical addresses, are answered in cycle 2.

A miss that the L2 TLB accepts in cycle t and that misses there is merged,
given an entry or parked in cycle t+5, and a new entry waits for a walker
from cycle t+6. An L1 miss that needs a walk thus waits for a walker from
cycle 8 at the earliest, counted from its lookup.

Walk latency depends on memory. On top of the memory's latency, a walk spends
four cycles between its entry starting to wait and ``walk_start_valid``, two
between issuing each PTE read and showing it to the memory port, four between
the last beat of each read and its check, and one before its result is offered
(see Walker reads and the memory port).

The DTLB accepts two lookups a cycle and the ITLB one. A lookup that misses
waits in a miss buffer (four in the DTLB, two in the ITLB). Ready is computed
from registered occupancy that already counts the misses that the lookups
accepted in the cycle before will take, through a few gates and no input of
the same cycle. A lookup accepted in cycle t-1 is still in its second cycle in
cycle t and takes a miss buffer at the end of it if it misses. The first
cycle registers, for every entry, whether the entry matches the lookup's page
and context and whether it passes the lookup's checks (permissions, A set,
and D set for a store), together with whether the lookup translates without
an entry. In cycle t the lookup counts as a miss unless one of these holds:

* it hit at least one entry that is still valid, and every such entry passes
  its checks,
* it translates without an entry or faults on its address (Bare, a
  non-canonical address, a guest physical address too wide),
* it is transactional and its transaction had already aborted or ended in
  cycle t-1,
* it was accepted in the first cycle of a commit hold and will be parked.

When several valid entries match and one of them fails its checks, the lookup
counts as a miss even if the first, which is the one used, passes. A
transactional lookup whose transaction aborts or ends in cycle t still counts,
and if it misses it takes its miss buffer (see Lookups in the abort cycle). In
cycle t a TLB raises ready on its lanes when all of the following hold:

* its free miss buffers, less its lookups of cycle t-1 that count as misses,
  number at least its lanes (two for the DTLB, one for the ITLB),
* none of its lookups waits to be looked up again (a miss that found no free
  buffer, or a lookup parked by a commit),
* the lane has no miss answer waiting for its answer slot (per lane),
* the transaction controller held no lookups in cycle t-1.

Every lookup that ready lets in finds a free miss buffer. The DTLB takes two
lookups every cycle while its lookups hit and at least two miss buffers are
free, so with one or two misses outstanding. With three outstanding its ready
is low on both lanes. A pair with one miss in its second cycle keeps ready
high only with three buffers free, one for its miss and two for the next pair.
For example, with one miss outstanding the DTLB takes a pair every cycle, and
after a pair with one miss it has two outstanding and goes on taking pairs
while they hit. The ITLB takes one lookup every cycle while one buffer is free
and its lookups hit.

The transaction controller holds lookups in the cycles of a commit (see
Transactions). Because ready sees the hold one cycle late, a lookup can be
accepted in the first cycle of a commit. The L1 parks it in its second cycle
and looks it up again once the hold has ended, so it sees the entries after
the commit's clears, and a hit is answered three cycles after the last cycle
of the hold at the earliest.

A lookup that waits to be looked up again is picked a cycle ahead, from the
registers of the cycle before. It goes in cycle t when in cycle t-1 it was
parked or already waiting, a miss buffer was free and its lane had no miss
answer waiting. A parked lookup therefore goes in the cycle after it was
parked, while a miss that found no free buffer goes two cycles after its
second cycle at the earliest. If the buffer that was free has been taken
meanwhile, the lookup misses again and waits once more.

No path runs combinationally from an input of ``skh_top`` to an output. Every
output is driven from flops through a few gates at most, and every input
reaches a flop through at most one compare or a few gates. ``ctx_i`` is
registered at the block edge: a lookup accepted in cycle t is translated with
the value that ``ctx_i`` had in cycle t-1, so a core drives a new context at
least one cycle before the first lookup that uses it.

The L2 TLB takes one miss request of each core a cycle, and a request that
hits needs no miss-queue entry. So when all six miss buffers of a core miss
the L1 and hit the L2, each is answered six cycles after the L1 sent it, even
while the core holds its whole share of the miss queue. Only a miss that needs
a walk is bounded by that share. A miss that finds no room is parked and
replayed later (see Miss queue and walker pool). While a core has a replay
ready, the replay takes the core's request slot and the L1's request waits. A
lookup of a following miss-queue entry takes the slot ahead of both.

The L2 resolves the context number of a core's request in the cycle before
its bank arbitration, from the key (V, VMID and ASID) that the core's request
slot showed two cycles before, so the arbitration and the context-table search
never fall in one cycle. While the L1 has no request it shows the context of
its lookups of that cycle (see L1 to L2 miss requests), so a miss that is sent
as soon as it is found has its number ready. A request whose key differs from
the one its slot showed two cycles before, for example after a context change
while the miss waited, or a replay or a following entry's lookup of another
context, is arbitrated two cycles later than the figures above. A change of
the context table drops the numbers that it reaches, and their requests are
arbitrated one cycle later than otherwise. It reaches a key whose table entry
an ASID, VMID, GPA or GLOBAL command retires or a fill replaces, and the key
of a new table entry. So no request is arbitrated with a number that the
table no longer holds, and commands of one context never delay the requests
of another.

Transactional-use marks
~~~~~~~~~~~~~~~~~~~~~~~

A lookup with the transactional flag, made while the core's transaction is
active, marks the L1 entry it used. Marked entries are never replaced. A
refill for a transactional lookup that finds every entry of that TLB marked
aborts the transaction with the TLB-capacity reason, so a transaction that
needs a 49th DTLB (or 33rd ITLB) translation aborts. A lookup answered with
the fault of an A/D update (``ad_fault`` in L2 answers) used no entry, so it
marks nothing and never meets a full TLB. A transactional lookup
that faults aborts the transaction with the fault reason, and the lookup is
still answered with its fault, one cycle ahead of the abort event. A faulting
refill whose lane is busy raises the abort only when its answer goes out,
because an abort that came first would turn that answer into an aborted one.
A transactional lookup made while no transaction is active, or after the
transaction aborted, is answered with ``aborted`` set and no translation.
Marks are cleared at commit and at abort.

A translation obtained by a transactional walk that logged a deferred A/D
update is filled only into the requesting core's L1, marked and flagged
deferred. At abort, deferred entries are invalidated. A lookup without the
transactional flag treats a deferred entry as a miss, so its own walk sets A
and D in memory, and its refill replaces the deferred entry.

At an abort, every transactional miss and walk of the core becomes dead. A
dead walk finishes its outstanding reads but never logs an update, fills a
TLB or merges with a later miss, and its requesters are answered with
``aborted`` set.

Lookups in the abort cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller's abort and active flags reach the L1 late in the cycle,
because the same abort net also runs to the L2, the walker pool, the memory
port and the A/D log. So the L1 never steers a lookup, a refill or an answer
with them in the cycle they change. It registers them with the lookup in its
first cycle, and a kill in the second cycle (the abort cycle, or the first
cycle in which the transaction is no longer active) acts only on registers:

* A transactional lookup in its second cycle runs on as if its transaction
  were live. An answer leaves with ``aborted`` set and no translation or
  fault, because the kill is registered beside the answer and clears it at
  the output. A miss takes its miss buffer dead, sends nothing to the L2 and
  is answered aborted from the next cycle. A lookup that would be parked is
  parked dead and answered aborted when it is looked up again. The lookup
  marks no entry and raises no fault abort.
* A transactional miss still waiting for its refill at an abort is answered
  aborted from the cycle after the abort, out of its miss buffer.
* A refill whose every requester is killed in its cycle is written into its
  target entry, which is left invalid, unmarked and not deferred. So a
  deferred translation of an aborted transaction never becomes visible, and
  the refill costs at most the victim it displaced. Entries of the same page
  stay as they are.

For example, a transactional lookup accepted in cycle t-1 of a transaction
that aborts at the start of cycle t is answered in cycle t+1 with ``aborted``
set if it hits, or in cycle t+2 if it misses.

Transactions
------------

A core runs at most one transaction. Nesting is flattened to a depth of
seven.

.. list-table::
   :header-rows: 1

   * - operation
     - outside a transaction
     - inside, depth d
   * - BEGIN
     - starts a transaction at depth 1, status OK
     - depth d+1, status OK; at d=7 the transaction aborts with the nesting reason and the status is aborted
   * - END
     - status not in a transaction
     - d>1: depth d-1, status OK; d=1: commit, status OK and depth 0 once the commit has landed, or aborted if an abort came first
   * - ABORT
     - status not in a transaction
     - the transaction aborts with the explicit reason and the given code, status OK, depth 0
   * - TEST
     - status OK, depth 0
     - status OK, depth d

A transactional lookup or access taken in the same cycle as a BEGIN at depth
0 is outside the new transaction and is answered aborted (ABORTED for an
access). One taken in the cycle of BEGIN's answer or later is inside it.

BEGIN at depth 0 waits for the serialization token when the core has
requested it, and no BEGIN is accepted until the clears of the previous
commit have landed. A lookup accepted in the first cycle of the commit is
parked in the L1 until the clears have landed (see Timing).

Abort reasons
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - reason
     - retry hint
   * - 1
     - conflict with another agent's request
     - 1
   * - 2
     - shootdown of a marked translation
     - 1
   * - 3
     - A/D conflict at END
     - 1
   * - 4
     - read capacity, a ninth line in one read-set set
     - 0
   * - 5
     - write capacity, a 33rd written line
     - 0
   * - 6
     - TLB capacity
     - 0
   * - 7
     - A/D-log capacity, a ninth deferred update
     - 0
   * - 8
     - nesting deeper than seven
     - 0
   * - 9
     - fault on a transactional lookup
     - 0
   * - 10
     - memory error on a ReadUnique
     - 0
   * - 11
     - explicit ABORT
     - bit 7 of the code
   * - 12
     - suspend rule: a transactional lookup or access while suspended, or RESUME in another context
     - 1

An abort clears the read set, the speculative write-set lines, the marks, the
deferred log and the deferred L1 entries, and raises exactly one abort event.
When causes meet in one cycle, the event reports the transaction set's reason
(conflict, capacity or memory error) first, then the L1's (shootdown, TLB
capacity or fault), then that of the A/D log (A/D conflict or A/D-log
capacity), then the core's own ABORT or nesting. A BEGIN or END taken
in the cycle of an abort is answered aborted at depth 0, and an ABORT or TEST
taken then is answered OK at depth 0.
Outstanding transactional lookups and accesses are answered with the aborted
flag or status. Such an answer can lead the abort event by at most one cycle:
a transactional access, or a lookup refused while the transaction is
suspended, can be answered ABORTED or aborted one cycle before its
transaction's abort event.

Transactional loads and stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load inserts its line into the read set (16 sets of 8 ways, the set picked by
address bits 9:6) and checks the write set. If the write set holds every byte of the access, the load is
answered DATA with the bytes. Otherwise it is answered CACHE, and the core
reads its own L1 data cache. The CACHE answer is sent only once the insert is
visible to snoop checks. A load that needs bytes of a written line whose fill
has not arrived waits for it.

Accesses take effect in the order they are accepted, and two accesses accepted
in one cycle take effect lane 0 first, so a load on lane 1 sees the bytes of a
store on lane 0 in the same cycle. A deferred A/D transfer at END that is
offered in the same cycle as an access is taken after it. A taken transfer
waits in a register of its own until it enters the access stage, and
``txa_req_ready_o`` stays low meanwhile, so no later access can pass it. A load to a line
that the running transaction has written is answered DATA. When it needs
bytes that were not stored, it waits until both beats of the line's ReadUnique
response have arrived, and it is answered ABORTED if either beat failed. A load to a line that a previous transaction
committed and that is still draining is answered CACHE.

A store allocates a write-set line (32 a core) on its first store to the line,
writes its bytes and is answered STORED. A store to a line whose entry is
committed, draining or orphaned waits until that entry is freed, and write
capacity aborts only when all 32 entries hold lines of the running
transaction. The block issues a ReadUnique for the
line at once. The line is owned once that response has arrived. Lines taken
for deferred A/D updates count toward the 32.

END at depth 1 starts the commit. Deferred A/D updates are applied, then the
commit waits until every written line is owned. The commit point makes every
written line visible at once. After it, the line is committed and drains to
the home by WriteBack. A snoop that hits a committed line gets its data. A
new transaction can begin while lines drain, but its stores to a draining
line wait until that line has drained.

The commit decision is taken one cycle ahead of the commit point from
registered state. The core's snoop check is held from the decision cycle
through the commit cycle, and no decision is taken while one of the core's
conflict verdicts waits for its merged result. So every snoop is judged
wholly before or wholly after the commit point, and a conflict judged before
it always aborts the transaction.

Snoops and conflicts
~~~~~~~~~~~~~~~~~~~~

Every snoop is checked by every core's read and write set. The agent named by
``snp_src_i`` is the requester. A snoop is core ``c``'s own only when it names
agent ``c`` (the block's side of the core) and is for one of core ``c``'s own
write-set ReadUniques, and such a snoop is exempt from the read-set and
speculative checks. Requests of the core's L1 data cache (agent ``8 + c``) and
of walks and A/D updates made for the core are checked like any other
agent's, so a plain access by core ``c`` to a line in its own speculative
write set, or a plain store or CAS to a line in its read set, aborts its
transaction with the conflict reason. The block never has a CAS and a
write-set ReadUnique of one core outstanding to the same line at once, so the
two can be told apart. Committed and draining lines are checked for every
requester, the core's own included, and are answered with their data.

.. list-table::
   :header-rows: 1

   * - snoop
     - read-set hit
     - speculative line hit
     - committed line hit
   * - SnpOnce
     - nothing
     - nothing, no data
     - ACK_DATA, line kept
   * - SnpShared
     - nothing
     - conflict
     - ACK_DATA, line freed
   * - SnpUnique
     - conflict
     - conflict
     - ACK_DATA, line freed

A snoop that hits a written line whose ReadUnique has not been answered yet is
not a conflict by itself, because the home has ordered that ReadUnique after
the snooping request, so the transaction's stores land after it. A read-set
hit on the same line still is. A conflict aborts the transaction (the
requester wins), except at the holder
of the serialization token, which can answer RETRY within the limits given
under Serialization token below. The verdicts of every core
are merged before any core acts on the snoop. If any core answers RETRY, the
response is RETRY, no committed line gives data or is freed, and only the
conflicts of other cores abort.

A few more rules order the snoop path:

* From the commit cycle until the read-set clear has landed, a read-set hit is
  not a conflict.
* A merged result frees a committed entry only if the entry still holds that
  committed line. An entry freed by its WriteBack completion and taken again
  is left alone.
* A line counts as draining once the memory port has accepted its WriteBack.
  A committed line whose WriteBack still waits in the transaction set (for
  example for WDAT credits) is freed by the merged result, and the waiting
  WriteBack is withdrawn, so it never reaches the home.
* A SnpShared or SnpUnique that hits a draining line is answered ACK_DATA, but
  the entry stays allocated until WriteBack done, because the entry number is
  the WriteBack's transaction id. Stores to the line wait for that
  completion. A WriteBack that reaches the home after the snoop is ignored
  there, because the block no longer owns the line.
* Each core acts on the merged result of a snoop before it checks the next
  snoop for the same line, and the home sends no new snoop for a line until
  every core has taken the previous merged result.
* An entry whose ReadUnique is outstanding at an abort stays allocated,
  orphaned, until its response arrives and is dropped. A store to a line with
  an orphaned or draining entry waits until that entry is freed.
* An abort taken at a clock edge wins over a transactional request accepted at
  the same edge, which is answered with the aborted flag or status.
* A ReadOnce is ordered at the snoop checks, so it can return the value from
  before a commit that completes while its snoop is in flight.

These rules, and those of the commit decision above, were checked on the
protocol models of ``dv/protocol`` (see the protocol document).

Serialization token
~~~~~~~~~~~~~~~~~~~

A core counts its consecutive conflict aborts, and a commit clears the count.
Only the conflict reason counts, other reasons leave the count as it is, and
the holder's own aborts are not counted. A holder's own aborts never request
the token, so their events have ``txab_token_o`` clear. The count saturates, so a core that
has reached TOKEN_THRESHOLD once asks again at its next conflict abort. A
threshold of 0 turns the token off.

At the threshold the core requests the token, the abort event carries
``txab_token_o``, and the core's next BEGIN waits for the grant. There is one
token in the cluster. We grant it round-robin over the requesting cores,
starting after the last core granted. A request raised in cycle t is granted
at the earliest in cycle t+1. A BEGIN that meets the grant makes its core the
holder, and the holder keeps the token for exactly that transaction. Any abort
reason ends it as well as a commit, and the token is released in the cycle
after the commit or abort cycle. The next grant is visible two cycles after the
release, so at no time do two cores hold the token or see a grant.

A grant that no BEGIN takes stays visible for GRANT_TIMEOUT cycles and is then
withdrawn, and the core's request is cleared with it. A BEGIN in the cycle of
the withdrawal runs without the token. The next conflict abort of that core
requests the token again. This holds for a grant withdrawn before it was
ever visible as well. With GRANT_TIMEOUT at 0 every grant is withdrawn before
it can be used, the request is cleared with it, and a waiting BEGIN runs
without the token (status OK, depth 1).

The holder answers a snoop that conflicts with its transaction with RETRY only
while all of these hold:

* its delay timer has not reached SNOOP_LIMIT. The timer starts in the cycle
  of the holder's first RETRY and counts every cycle after it, so RETRY can be
  given in SNOOP_LIMIT consecutive cycles at most. With SNOOP_LIMIT at 0 the
  holder never answers RETRY.
* no earlier holder has retried a request to the same line that is still
  waiting.
* the retry table has room. It keeps the line and requesting agent of every
  retried request, eight entries in all, and a request that this holder has
  already retried needs no new entry.

Otherwise the conflict aborts the holder with the conflict reason, as it would
abort any other core. A table entry is freed when a snoop for its line and
agent gets a response other than RETRY. When the holder releases the token,
its entries become entries of an earlier holder.

For example, say core 2 holds the token and has read line X, and core 5's data
cache sends a ReadUnique for X. Core 2 answers RETRY and the entry (X, agent
13) is taken. If core 2 commits and core 6 is granted next, a SnpUnique for X
that conflicts with core 6 aborts core 6, because (X, agent 13) is still in
the table. The entry is freed once the home's snoop for core 5's request is
answered ACK.

So a request is retried by one holder only, and for at most SNOOP_LIMIT
cycles. A request that the block answers RETRY gets a response other than
RETRY no later than L + S + P cycles after its first RETRY, where L is
SNOOP_LIMIT, S is the home's re-snoop interval (the most cycles from a RETRY on
SRSP to the home's next snoop for the same request on SNP) and P is the
block's snoop latency for that snoop, from SNP to the first beat on SRSP. P
is 6 cycles for ACK or RETRY and 11 cycles to the first beat of ACK_DATA,
when no other snoop is in the snoop path and no core holds its snoop check.
ACK_DATA is the case that matters here, because a holder that retried a
request and then committed answers the next snoop for that line from its
committed or draining write-set line.

Suspended transactions
~~~~~~~~~~~~~~~~~~~~~~

A guest's transaction can be suspended while its core traps into the
hypervisor, and resumed when the hypervisor returns to the guest, instead of
being aborted at the trap. The core sends SUSPEND on the trap and RESUME on
the return; the block never sees the trap itself. A suspended transaction
keeps its read set, write set, marks, deferred L1 entries and deferred A/D
log, and every snoop and shootdown is still checked against them. So a
conflict, or a shootdown of a marked translation, aborts a suspended
transaction exactly as it aborts a running one. The hypervisor's own work is
plain: its lookups mark nothing and its walks set A and D by compare-and-set.
Its plain accesses to the transaction's lines go through the core's data cache
(agent 8 + c) and are checked like those of any other agent.

The block tells guests apart only by V and VMID. SUSPEND records the V bit
and the VMID (``hgatp.VMID``) of the core's translation context in the cycle
it is accepted, and RESUME compares its own cycle's context with them. Both
take ``ctx_i`` of that very cycle, not the registered copy that lookups use,
and both fields are compared also when V is 0. A
hypervisor that runs another vCPU of the same VM on the core must therefore
ABORT the suspended transaction first.

Each core has a suspended-abort flag F, which holds the recorded V and VMID.
F tells the guest at RESUME that its transaction is gone, whatever the
hypervisor saw of the abort event. F is set when a suspended transaction
aborts for any reason but ABORT, and when SUSPEND meets an abort in its own
cycle. RESUME, ABORT outside a running transaction and reset clear F. BEGIN,
END, TEST and SUSPEND leave it as it is.

A few cases follow from these rules. RESUME in a running transaction changes
nothing, F included, unless it meets an abort. ABORT taken in the cycle in
which a suspended transaction aborts for another reason clears F, as any ABORT
outside a running transaction does. A SUSPEND taken while the transaction is
already suspended records nothing, so an abort in its cycle leaves F with the
V and VMID of the first SUSPEND. The suspend-rule abort of a refused lookup
or access always sets F, also when the request was taken in the RESUME cycle
and its abort reaches the transaction after RESUME has run it again. The
suspend-rule abort of a RESUME in another context leaves F clear, as the
table gives.

.. list-table::
   :header-rows: 1

   * - operation
     - no transaction
     - running, depth d
     - suspended, depth d
   * - BEGIN
     - starts a transaction at depth 1 (as above)
     - as above
     - SUSPENDED, depth d, no change
   * - END
     - not in a transaction
     - as above
     - SUSPENDED, depth d, no change
   * - ABORT
     - not in a transaction, clears F
     - as above, F unchanged
     - aborts with the explicit reason and the given code, OK, depth 0, F stays clear
   * - TEST, and the reserved codes 6 and 7
     - OK, depth 0
     - OK, depth d
     - SUSPENDED, depth d
   * - SUSPEND
     - not in a transaction
     - suspends, records V and VMID, OK, depth d
     - SUSPENDED, depth d, no change
   * - RESUME
     - F set with the same V and VMID: aborted, depth 0; otherwise not in a transaction, depth 0; clears F
     - not in a transaction, depth d, no change
     - same V and VMID: runs again, OK, depth d; otherwise aborts with the suspend-rule reason and is answered not in a transaction, depth 0, F clear

An operation taken in the cycle of an abort is answered as follows. SUSPEND
and RESUME are answered aborted at depth 0. The abort keeps its own reason,
SUSPEND suspends nothing and sets F with the V and VMID of its cycle, and
RESUME leaves F clear. A commit cannot meet SUSPEND, because END is answered
only after its commit has landed and a core has one operation outstanding.

Requests accepted up to and including the SUSPEND cycle take effect as those
of a running transaction. Their answers go to the core as usual, their refills
are marked (and deferred where their walk logged an update), their walks log
their updates, their loads and stores enter the read and write sets, and an
abort that one of them raises (capacity, fault, memory error) aborts the
suspended transaction and sets F. From the cycle after SUSPEND up to and
including the RESUME cycle, a transactional lookup or transactional access of
the core is answered aborted (``aborted`` set with no translation, or status
ABORTED), marks nothing and changes nothing else, and it aborts the suspended
transaction with the suspend-rule reason and sets F. Only the first such
request raises the abort, and those after it are answered as requests outside
a transaction. Plain lookups treat deferred entries as misses, as they always
do. A plain refill that finds every entry of its TLB marked is answered and
not written, so the hypervisor runs at L2 latency when the guest's transaction
has pinned the whole TLB. The transaction runs again from the cycle after
RESUME.

For example, a core that issues SUSPEND in cycle t and a transactional store
on a lane in cycle t gets that store into its write set. A transactional load
in cycle t+1 is answered ABORTED, and the abort event with reason 12 follows.
RESUME in the guest's context later is answered aborted at depth 0.

A guest-page fault is the commonest reason for a guest to trap out of a
transaction (dirty logging, guest memory paged in). With CTRL.GPF_SUSPEND set,
a transactional lookup whose answer is a guest-page fault is answered with
its fault, marks nothing and raises no abort, so the core can suspend the
transaction and take the trap. Once the hypervisor has raised the G-stage
permission, the guest's retried access walks again, because faults are never
cached and a hit in either TLB that fails its permission check is treated as a
miss, so no fence is needed. With the bit clear, a guest-page fault aborts
with the fault reason. Page faults and access faults abort in either case.

A token holder that suspends releases the token in the cycle after SUSPEND, as
at a commit or abort, because a suspension can last as long as the hypervisor
runs. Its retry-table entries become entries of an earlier holder. After
RESUME the transaction runs on without the token, its conflicts abort it as
they abort any core, and its conflict count is as it was.

Each abort raises exactly one abort event, in the cycle of the abort, with its
own reason. Seen at the ports, the cycle of the abort is the cycle before
``txab_valid_o``. An operation, lookup or access whose valid and ready are
both high in that cycle meets the abort. One taken in the ``txab_valid_o``
cycle does not, so a BEGIN taken then starts a new transaction. While a transaction is suspended, ``txop_rsp_depth_o`` of TEST
gives the suspended depth. After reset no transaction is suspended and F is
clear, so a RESUME in the first cycle after reset is answered not in a
transaction.

Shootdowns
----------

A shootdown names a type and a context, the host (virt=0) or one guest
(virt=1 with a VMID).

.. list-table::
   :header-rows: 1

   * - type
     - TLB entries invalidated
     - walk-cache entries invalidated
     - walks made stale
   * - ADDR_ASID
     - non-global entries of the ASID in the context that map the address
     - VS-stage or single-stage non-leaf entries of the ASID covering the address
     - walks of the ASID in the same 1 GiB region
   * - ADDR
     - every entry of the context that maps the address
     - non-leaf entries of the context covering the address
     - walks of the context in the same 1 GiB region
   * - ASID
     - non-global entries of the ASID in the context
     - non-leaf entries of the ASID
     - walks of the ASID
   * - VMID
     - every entry of the context, and for a guest its G-stage entries
     - every entry of the context
     - walks of the context
   * - GPA
     - every entry of the VMID
     - G-stage entries of the VMID mapping the guest physical page
     - walks of the VMID
   * - GLOBAL
     - everything
     - everything
     - every walk

An entry maps an address when the address falls in the entry's stage-1 page.
A GPA command over-invalidates, as the privileged architecture permits, and
so aborts every transaction of the VM that holds a marked guest translation.
A reserved type is acknowledged with ``sd_ack_err_o`` and invalidates nothing.

Service and acknowledge
~~~~~~~~~~~~~~~~~~~~~~~

Each core has one command outstanding. ``sd_req_ready_o`` is low from the
cycle after a command is taken until the cycle after its ack, so the next
command of that core can be taken one cycle after the ack pulse. Commands of
different cores wait in the shootdown unit and are broadcast round-robin over
the cores, one a cycle, with the issuer's core number as tag. The cycle in
which a command is on the broadcast is its apply cycle. The walker pool
registers the broadcast and applies each command one cycle later, in its own
apply cycle. Every L1, the L2 and the walker pool take a new command every
cycle, so the broadcast is never paced. The issuer is acknowledged in the
cycle after the last target has answered.

A command taken in cycle 0 while no other command waits goes through these
cycles:

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - 0
     - the command is taken
   * - 2
     - the apply cycle, in which the L2 retires context numbers and marks its pipeline stages stale
   * - 3
     - the L1s invalidate matching entries and compare them with the marks, the walker pool marks walks stale and the walk caches clear their entries
   * - 4
     - an L1 that hit a marked entry raises the shootdown abort, which its transaction controller takes at the end of the cycle, and the walker pool answers
   * - 5
     - the L1s and the L2 answer
   * - 6
     - ``sd_ack_valid_o`` pulses

The answer delays of the targets do not depend on traffic, so a command that
waits behind the commands of other cores is acknowledged at most ``CORES + 5``
cycles after it was taken (13 cycles with eight cores). Because every target
answers in command order, acks leave in broadcast order, and several can leave
in one cycle. Cores must not rely on that order, which the interface leaves
free.

A reserved type is acknowledged with ``sd_ack_err_o`` in the cycle after it is
taken, and is never broadcast.

The acknowledge means that no TLB, walk cache or in-flight walk can return the
old translation from then on, and that every transaction whose marked entry
matched has aborted. A lookup accepted before the acknowledge can still return
the old translation. Shootdowns of one context never touch another context's
entries, walks or transactions.

The commit decision of a transaction is taken from registered state, so the
L1's abort (cycle 4 above) is seen only by a transaction that has not taken its
decision by cycle 3. A transaction that took its commit decision in cycle 3 or
earlier commits although its marked entry matched. Its commit point is then no
later than cycle 4, before the acknowledge, so no committed transaction used a
translation whose shootdown was acknowledged before its commit. Every other
transaction whose marked entry matched aborts with the shootdown reason before
the acknowledge. A lookup that marks an entry in cycle 3 counts as marked.

A command outstanding when the block enters reset is never acknowledged. No
command is taken in reset, and ``sd_req_ready_o`` rises with the other ready
outputs after reset.

A walk made stale is not restarted from the root at once. It keeps the
addresses and values of the PTEs it has read, re-reads them after the apply
cycle together with its next read, continues if all are unchanged, and
restarts only if one differs. A walk gives up its walker instead, and returns
its miss to waiting, when the command finds it flagged by the allocator (see
Miss queue and walker pool, section Stale walks and walkers).

A walk must re-read whatever a matching command could have changed, so a
flood of commands that match a walk delays that walk, without bound if the
commands never stop. With each context's cores in a partition of their own,
with its walker quota and maximum set, such a flood delays only the walks that
the commands match. With the walkers shared, the flooded walks can hold every
walker within their core quotas for as long as the flood lasts, and the walks
of other contexts then start only when it stops (see Stale walks and walkers).
A command never makes a walk of another context stale, and never
clears or blocks another context's TLB or walk-cache entries. Walks of other
contexts share with the flooded walks only the walkers and the walkers' path
to the memory port, and a stale walk of a core or partition beyond its
walker quota gives up its walker as above.

We let the walk's reads in flight finish first, so the home never holds two
reads of one PTE for a walker, and then issue every kept PTE and the next read
back to back as one batch. If another matching command is applied before the
batch is answered, the batch is issued again once it is. A walk that used a
walk-cache entry cannot re-read it, so it restarts (through the walk caches)
when the command clears that kind of entry: a stage-1 entry for ASID, VMID and
GLOBAL, a G-stage entry for VMID, GPA and GLOBAL. An ADDR_ASID or ADDR command
orders only leaf PTEs, as in the privileged architecture, where a changed
non-leaf PTE needs a fence without an address. So of the walks in the table it
makes stale only those whose deepest stage-1 PTE, read or in flight, could be
the leaf that maps the address, that is, whose page at that PTE's level holds
the address. A top-level Sv48 PTE never counts, because a 512 GiB leaf ends the
walk with a page fault anyway. When that PTE is still in flight, the batch is
issued again only if it turns out to be a leaf.

A walk's result, and any walk-cache fill it makes, may be filled only when no
matching command was applied after its last batch was issued. Every PTE it
used was then read after the last matching apply cycle and found unchanged. A
G-stage walk-cache fill needs this only of VMID, GPA and GLOBAL commands,
because the other types cannot have changed a G-stage PTE. A
result already offered on the done port in the walker pool's apply cycle of a
matching command goes to the L2 with fill clear. A result is never offered for
the first time in that cycle, since the L2 applied the command a cycle earlier
and does not watch the result for it. The walk re-reads instead, as a walk
whose result was not yet offered does.

From the first cycle a result is offered, the L2 watches it instead. A command
applied from then (that cycle included) until the L2 answers the result, and
matching the miss-queue entry by the rule of the L2 pipeline (the context, and the 1 GiB region for an
address command), sends the entry back to waiting for a new walk, and the old
result answers nobody. This holds for faults as well. So the L2 never answers a
translation that a command applied up to its answer cycle could have reached,
whether from a hit or from a walk. The L1 applies a command one cycle after the
L2, which is also the delay of the L2's answer register, so it keeps every
refill, including one that a matching command reached while its miss waited.

With matching commands at least 100 cycles apart, a 60-cycle memory and no
other reads queued ahead of the batch on the same lines, each batch issued
after a command is answered before the next command or the one after, so every
read of a walk costs at most three batches. A stale walk that keeps its walker
is then never starved by commands into its region while its PTEs stay
unchanged. In
the case of an Sv48 space whose walks get ADDR_ASID commands every 100 cycles
into their 1 GiB region, every miss must be answered within 2,000 cycles of
its lookup.

An ADDR_ASID or ADDR command completes within 48 cycles of acceptance, and an
ASID or VMID command within 120 cycles, while every core translates at full
rate against a 60-cycle memory.

How the acknowledge is proved
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acknowledge rule above is too large to prove on the whole block, so we
split it into properties of single units. Each is stated on its own unit with
every input free except for the assumptions in the table, at two cores and at
sizes cut down as far as the logic allows, and ``make formal`` proves them all.
Each property also appears as a concurrent assertion in the unit's bound
checker, so every simulation checks it as well.

.. list-table::
   :header-rows: 1
   :widths: 14 40 26 20

   * - unit
     - property
     - assumes of its neighbours
     - proof
   * - shootdown unit
     - A command is acknowledged only in the cycle after the L1 of every core,
       the L2 and the walker pool have answered it, and an error ack goes only
       to a command that was never broadcast.
     - Each target answers each broadcast command once, with its tag, at any
       time after the broadcast.
     - two cores, PDR
   * - L1 TLB
     - The answer comes exactly three cycles after the broadcast, with its tag.
       After the apply cycle no valid entry is in the command's scope, except a
       refill written at the apply edge. A valid marked entry in scope,
       including one marked in the apply cycle, raises the abort request with
       the shootdown reason in the next cycle, one cycle before the answer.
     - Refills carry pages of 4 KiB, 2 MiB or 1 GiB. The L2 answers no refill
       that a command applied up to the refill's answer cycle covers.
     - entry array at four entries and two lanes, k-induction; answer timing
       on the whole TLB with both arrays cut out, PDR
   * - L2 context table
     - After the apply cycle of an ASID, VMID, GPA or GLOBAL command, no number
       of an entry in its scope is live, and after GLOBAL no entry is valid. A
       lookup resolves only to a live number, a fill never to a retired one,
       and a fill's number stays live unless a command applied in the fill's
       cycle retired it. A valid entry has a live number of its own, and no two
       valid entries share a key.
     - None.
     - eight entries (one a partition group), 16 numbers, two lookup ports,
       k-induction of depth 1
   * - L2 superpage array
     - After a probe no valid entry of a number in the probe's scope maps the
       probed address, after a scrub no valid entry has the scrubbed number, and
       after a global clear no entry is valid, except a fill written at that
       edge.
     - The fill engine writes only live numbers, and drops a fill whose
       context a command matched from its search to its write.
     - eight entries (one a partition group), 16 numbers, k-induction of
       depth 1
   * - walk caches
     - After the apply cycle no valid entry is in the command's scope. No fill
       of a context that the command reaches, presented up to the apply cycle,
       is written after it, and a lookup of such a context whose compare or
       select meets the apply cycle answers a miss.
     - The walkers present no fill of a walk that a command covers, except
       a table PTE that an address command does not order and a G-stage PTE
       under a command that leaves the G-stage cache alone.
     - eight entries in each cache (one a partition group), two walkers,
       k-induction of depth 3
   * - walker
     - From the apply cycle of a command that covers its walk, the walker
       offers no result with fill set until it has issued a PTE read after the
       apply cycle or gone back to the start of the walk. Until then it
       presents no stage-1 fill either, unless the command is an address
       command, and no G-stage fill under a VMID, GPA or GLOBAL command. It
       never offers a covered walk's result for the first time in the apply
       cycle.
     - The done port offers a walker only its own result, takes only an
       offered one and keeps offering it until it is taken. The command on the
       walker's shootdown input is the one on its next-command input a cycle
       earlier, as the walker pool registers it.
     - one walker with the abort inputs of two cores, k-induction of depth 1

A command covers a walk when the walk is in the command's scope by the last
column of the shootdown table and holds something the command could have
changed: a PTE read or in flight, or a walk-cache entry of a kind the command
clears. An address command covers a walk only while the walk's deepest
stage-1 PTE could be the leaf that maps the address, as described above, so a
table PTE that was in flight at its apply cycle may still be filled into the
stage-1 walk cache. In the same way, a G-stage PTE may be filled under a
command that leaves the G-stage cache alone. A walk that has read nothing,
such as one that found its whole translation in the G-stage walk cache, has
nothing to re-read and is not covered by a command that leaves that cache
alone.

A walk can hold a G-stage fill that has not been granted and then check a
stage-1 table PTE in the apply cycle of an ASID command that covers it. The
check loads that PTE over the held fill, so the command drops the fill in
that cycle whatever its stage. The proof found this case, which the
walker's fill rule had missed.

The walk caches and the walker are proved on their own inputs, so their apply
cycle there is the walker pool's, one cycle after the broadcast.

Together these give the rule. The shootdown unit acknowledges a command only
after every L1, the L2 and the walker pool have answered it, and each of them
answers only after its apply cycle. When the issuer sees the acknowledge,
every L1 has cleared the entries in scope two cycles earlier, and any refill
it took since was answered by the L2 after the L2's apply cycle. A retired
context number can no longer be reached by a lookup, so the L2 banks and the
superpage array cannot hit an entry of the command's contexts, and the number
is handed out again only after the scrubber has cleared its entries. An
address command reaches the superpage array through the probe and the banks
through their probe of one row. The walk caches hold nothing in scope after
the apply cycle and drop every fill of a context it reaches that meets it. A
covered walk fills neither the L2 nor the stage-1 walk cache until it has read
its PTEs again after the apply cycle, and fills the G-stage cache before then
only under a command that leaves that cache alone. Those reads go through
walk caches that hold nothing in scope, so every PTE it then uses was read
after the command. A result that a
walker offered up to the L2's apply cycle is watched by the L2 for the
command, and one first offered later comes from a walk that the walker pool
has already marked, so the cycle between the two apply cycles leaves no gap.
Every marked entry in scope raised the abort one cycle before the L1's answer, and the
transaction controller takes it at that edge unless the transaction has
already passed its commit decision, which is the case described under Service
and acknowledge.

The walk caches' assumption is the walker's property, and the L1's assumption
about refills is the L2 pipeline's watch of offered results, which simulation
checks. The done port is that of ``skh_walk``, whose checker asserts that an
offered result stays offered, unchanged, until it is taken. The walker's
proof holds for walks of every length. Its induction rests on invariants of
the walker's own state, each proved along with the property: a walk keeps at
most five reads for each stage-1 level it has passed, the read slots agree
with the count of reads in flight, and a covered walk stays stale until it
has issued a read. The one exception is a walk of an address command that has
since checked a table PTE, which can only go on to read again or fault.

The banks' probe and scrub, the L2 pipeline's stale marks and the fill engine
are checked by simulation only.

Cluster channels
----------------

REQ and WDAT are credited by the home. ``req_credit_i`` and ``wdat_credit_i``
each return one credit a pulse, and the block counts credits from zero after
reset. The home's full count of each must be between 1 and 63. The block sends a request only while it holds a REQ credit. A CAS or
WriteBack also needs a WDAT credit that no earlier request has reserved. A
WriteBack sent with only one such credit sends its second beat when the next
WDAT credit returns, and the block sends no other CAS or WriteBack until then.
WDAT beats are sent in the order of their requests: two beats for a WriteBack
(byte enables all set) and one for a CAS, with the compare value in bits 63:0,
the new value in bits 127:64 and those sixteen byte enables set.

The home reserves a response buffer when it accepts a request, so RSP is never
held back. A ReadOnce or ReadUnique is answered by two data beats (beat 0 holds
bytes 0 to 31), which can be separated by other responses. A WriteBack is
answered by one WriteBack-done beat and a CAS by one CAS-result beat whose data
bits 63:0 hold the old value. The CAS succeeded when the old value equals the
compare value. ``rsp_err_i`` on any beat marks the response as failed.

SNP is credited by the block, which returns one credit for each snoop once
the snoop has left its four-entry snoop buffer for the snoop path, about two
cycles after SNP and before the snoop's SRSP. A credit returned in cycle t may
be used from cycle t+1, on SNP as on REQ and WDAT. Every snoop gets exactly one response on SRSP: ACK, ACK_DATA with two
beats in consecutive cycles, or RETRY. SRSP never waits for REQ or WDAT
credits.

The home must:

* serialize requests per line, and may have snoops to different lines
  outstanding at once;
* before it sends a SnpUnique for a line to the block, collect the
  invalidation answer of every L1 data cache for that line, so no core can
  read an old copy of a line that its transaction has just inserted into its
  read set;
* on RETRY, put the retried request behind every other request queued for that
  line, the token holder's own among them, before snooping for it again, with
  the retried request keeping its REQ credit and its place, so a retry never
  waits for room;
* send no new snoop for a line until the block has answered the previous one;
* return the credit of a WDAT beat without waiting for a later beat of the
  same request;
* ignore a WriteBack from an agent that no longer owns the line, and answer it
  with WriteBack done;
* follow the link reset rule.

Link reset rule
~~~~~~~~~~~~~~~

``link_active_o`` is low in reset and until the block can take traffic, which
is the first cycle after the block leaves reset. While
it is low the block ignores RSP and SNP, and the home must drop or complete the
block's outstanding requests, count the block's outstanding snoops as ACK,
zero its SNP credits and hold its REQ and WDAT credits. When it rises, the home
returns its full REQ and WDAT credit counts and the block returns its full SNP
credit count (four).

Registers
---------

The register block is a 32-bit APB4 slave. Every access takes exactly one wait
state: ``pready_o`` is low in the first access cycle and high in the second,
which completes the transfer. A write takes effect at the end of that second
cycle. ``pslverr_o`` is set for an access to an unmapped address and for a
write to a read-only register, and such a write changes nothing. Byte lanes
whose ``pstrb_i`` bit is low keep their old value. ``pprot_i`` is ignored, and
so are ``paddr_i`` bits 1:0. While the block is in reset ``pready_o`` is low
and no transfer is accepted. A transfer that the master still holds in its
access phase when the block leaves reset completes in the first cycle after
reset and takes effect in the freshly reset register, and one that the master
drops during the reset is lost. An access that starts in the first cycle after
reset is handled normally. Bits that a register does not define read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields and reset value
   * - 0x000
     - ID
     - RO
     - 0x534B4801
   * - 0x004
     - BUILD
     - RO
     - CORES in 3:0, WALKERS in 7:4, L2TLB_ENTRIES in 23:8
   * - 0x008
     - TOKEN_THRESHOLD
     - RW
     - consecutive conflict aborts before a token request, 7:0, reset 4, 0 turns the token off
   * - 0x00C
     - SNOOP_LIMIT
     - RW
     - cycles in which the holder may answer RETRY, counted from its first RETRY, 9:0, reset 512, a value above 512 written to 9:0 stores 512, 0 means no RETRY
   * - 0x010
     - GRANT_TIMEOUT
     - RW
     - cycles an unused grant stays visible before it is withdrawn, 15:0, reset 1024
   * - 0x014
     - TOKEN_STATUS
     - RO
     - bit 0 a core holds the token (its BEGIN has taken the grant), 6:4 the core granted last, reset 0
   * - 0x018
     - ERR_STATUS
     - W1C
     - bit 0 WriteBack error, bit 1 overflow, bit 2 PTE read error, bit 3 CAS error, bit 4 ReadUnique error, reset 0
   * - 0x01C
     - ERR_ADDR_LO
     - RO
     - bits 31:0 of the logged address
   * - 0x020
     - ERR_ADDR_HI
     - RO
     - bits 47:32 of the logged address in 15:0
   * - 0x024
     - IRQ_ENABLE
     - RW
     - one enable for each ERR_STATUS bit, 4:0, reset 0
   * - 0x028
     - ERR_INFO
     - RO
     - kind of the logged error in 1:0 (0 PTE read, 1 CAS, 2 ReadUnique, 3 WriteBack), its core in 6:4
   * - 0x02C
     - CTRL
     - RW
     - bit 0 GPF_SUSPEND: a guest-page fault on a transactional lookup raises no abort (see Suspended transactions), reset 0
   * - 0x040 + 4c
     - CORE_QUOTA[c]
     - RW
     - walkers core c may hold while others wait, 3:0, reset 2
   * - 0x060 + 4c
     - CORE_WEIGHT[c]
     - RW
     - weight of core c on REQ, 3:0, reset 1 (0 counts as 1). The arbiter gives a core up to CORE_WEIGHT grants in a row before it moves on, so the weights set the shares of REQ only while every core has a request waiting.
   * - 0x080 + 4e
     - PART_MAP[e]
     - RW
     - entry e of the partition table (e from 0 to 7): bit 0 valid, 14:1 VMID, 16:15 partition, reset 0
   * - 0x0A0 + 4c
     - COUNT_SUSPEND[c]
     - RW, write clears
     - aborts of core c with reason code 12, counted as the counters below, reset 0
   * - 0x0C0 + 8p
     - PART_MASK[p]
     - RW
     - partition p (p from 0 to 3): L2 way mask 7:0, superpage group mask 15:8, context group mask 23:16, walk-cache group mask 31:24, reset 0xFFFFFFFF
   * - 0x0C4 + 8p
     - PART_QUOTA[p]
     - RW
     - walker quota, the walkers partition p may hold while another partition waits below its own quota, 3:0, reset 8, a write of 0 stores 1; walker maximum 11:8, reset WALKERS, a write of 0 stores 1 and a write above WALKERS stores WALKERS
   * - 0x400 + 0x40c + 4k
     - COUNT[c][k]
     - RW, write clears
     - core c counter k, reset 0, see below

Core-indexed registers of cores at or above ``CORES`` are unmapped. There are
four partitions. The host and any VMID not in the partition table use
partition 0. The register header ``include/skh_regs.h`` gives these offsets
and fields to software.

Counters
~~~~~~~~

Each core has sixteen 32-bit counters. A counter adds its events of every
cycle and stops at 0xFFFFFFFF. Events are registered where they enter the
register block and counted one cycle later, so a read returns every event up
to the cycle before its setup phase, and the events of the setup phase itself
are left to the next read. A write to a counter clears the bytes whose strobe
is set, whatever the write data, and the counter's events of the cycle in which
the write takes effect are not counted.

.. list-table::
   :header-rows: 1

   * - k
     - counts
   * - 0
     - commits of core c
   * - 1 to 11
     - aborts of core c with reason code k
   * - 12
     - walks started for a miss of core c
   * - 13
     - PTE reads sent for core c
   * - 14
     - shootdown commands accepted from core c
   * - 15
     - walk cycles of core c, one for every walker serving core c in every cycle

Error log
~~~~~~~~~

The memory port reports a response with the error flag once, with the kind of
its request, the core it was sent for and its address (the line address, or
the 8-byte address of a CAS). The first error while no error bit (0, 2, 3 or 4)
of ERR_STATUS is set is logged in ERR_ADDR_LO, ERR_ADDR_HI and ERR_INFO, and
its bit is set. A later error sets its own bit and the overflow bit and leaves
the log as it is. The log takes a new error once software has cleared every
error bit. ``irq_o`` is high while a bit of ERR_STATUS is set whose IRQ_ENABLE
bit is set.

For example, a WriteBack of line 0x1234_5678_9A40 answered with an error by the
home of core 3 gives ERR_STATUS 0x01, ERR_ADDR_LO 0x56789A40, ERR_ADDR_HI
0x1234 and ERR_INFO 0x33. Writing 0x01 to ERR_STATUS clears it.

Changes under traffic
~~~~~~~~~~~~~~~~~~~~~

A written value holds from the cycle after the transfer completes. Requests
already under way see the old or the new value as follows.

.. list-table::
   :header-rows: 1

   * - register
     - which requests see the new value
   * - PART_MAP
     - misses allocated in the L2 miss queue after the write. A miss keeps the partition it was allocated with until it is filled.
   * - PART_MASK way, superpage and context group masks
     - fills that start after the write. A fill in progress keeps the masks it latched at its start, and a waiting miss fills with the masks current when its fill starts.
   * - PART_MASK walk-cache group mask
     - walk-cache fills taken after the write. Entries already cached stay, and lookups do not use the groups.
   * - CORE_QUOTA, PART_QUOTA quota
     - every walker allocation and cancellation judged from the cycle after the value holds, because the walker pool registers the quotas first, so lowering a quota can cancel walks already running
   * - PART_QUOTA maximum
     - every walker allocation and cancellation judged from the cycle after the value holds. A maximum written below the walkers a partition holds cancels none of them, and the partition starts no walk until it holds fewer than the new maximum.
   * - CORE_WEIGHT
     - REQ arbitration from the next cycle
   * - TOKEN_THRESHOLD
     - conflict aborts from the next cycle
   * - SNOOP_LIMIT
     - the current holder as well, so lowering it can end a holder's RETRY window at once
   * - GRANT_TIMEOUT
     - the current grant as well while no BEGIN has taken it, which is withdrawn at once if it is already older than the new value. A taken grant stays until its holder's release.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two DTLB lanes look up one page in the same cycle
     - both are answered with the same translation, each on its own lane, in either order
   * - a lookup and a refill of its page in the same cycle
     - the lookup is answered correctly, from the refill or after a miss of its own
   * - a lookup and a shootdown apply in the same cycle
     - the lookup may return the old translation and counts as a use of it (a transactional lookup marks it, and the transaction aborts)
   * - misses of several cores to one page and context
     - plain misses share one walk, and a transactional miss shares a walk only with misses of the same core and transaction; the other misses follow the oldest entry and look up the L2 when it is filled
   * - a store miss and a walk of its page started for loads or fetches only
     - the store takes its own miss-queue entry, which follows that walk and waits for a walker of its own once the walk answers (with ADUE set, any miss whose access kind the started walk lacks follows it too)
   * - the token holder's transactional miss and a walk of its page
     - the miss takes its own entry and walk and never follows
   * - a walk result and a matching shootdown applied between the result's first offer and its answer
     - the entry waits for a new walk, which answers its requesters
   * - shootdowns from several cores
     - served round-robin, one new command a cycle; the order of their acks is free
   * - a snoop and the commit point of a core
     - the snoop is judged wholly before or wholly after the commit point
   * - a snoop and a transactional load to one line
     - if the CACHE answer was sent, the snoop sees the line in the read set
   * - transactions of two cores on one line
     - the request that the home serializes later wins and the other transaction aborts, unless it holds the token
   * - a walk's CAS and another agent's store to the PTE
     - the CAS fails and the walk starts again
   * - requests of several cores for REQ
     - weighted round-robin by CORE_WEIGHT; walker requests count for the core whose miss they serve
   * - an APB write and traffic that uses the register
     - the new value holds from the next cycle for new requests
   * - SUSPEND and a transactional lookup or access of its core in one cycle
     - the lookup or access takes effect as one of the running transaction
   * - SUSPEND or RESUME and an abort of the core's transaction in one cycle
     - the operation is answered aborted at depth 0; after SUSPEND the suspended-abort flag is set, after RESUME it is clear

Internal interfaces
-------------------

The units are connected as in ``rtl/skh_top.v``. Everything below is on
``clk``. A pulse is high for one cycle, and a valid and ready pair transfers in
a cycle where both are high.

L1 to L2 miss requests
~~~~~~~~~~~~~~~~~~~~~~

Each core's L1 has one request port into the L2 (``l2_req_*``), shared by its
DTLB and ITLB. A request carries the virtual page number (address bits 49:12),
the miss buffer id (0 to 3 DTLB, 4 and 5 ITLB), the access kind, the
transactional flag and the whole context. The L1 keeps the miss buffer until
an answer names its id.

The port is driven from a request register in the L1. The register is loaded
when it is empty or the L2 takes its request, from the DTLB and the ITLB in
turn. Each TLB offers its oldest miss buffer whose request has not yet been
loaded, or else the lookup that takes a miss buffer in that cycle, so a miss
found in cycle 1 of its lookup is shown to the L2 in cycle 2. A request stays
on the port until the L2 takes it. The turn is decided from registers, before
the lookups of the cycle have resolved: a TLB with a buffer not yet loaded
goes first, then a TLB whose lookup in its second cycle may miss. So when
both TLBs have such a lookup, a miss can wait a cycle behind a lookup of the
other TLB that hits. A transactional miss that is killed in the
cycle it would be loaded (see Lookups in the abort cycle) is not kept in the
register, so the L2 never sees it.

While the register holds no request, ``l2_req_ctx`` shows the context that the
core's lookups use in that cycle (``ctx_i`` of the cycle before), which lets
the L2 resolve its context number ahead of the next miss. The other fields
then hold their last values.

L2 answers
~~~~~~~~~~

``l1_rsp_*`` answers a core with one pulse, always accepted, and ``ids`` names
every miss buffer of that core that the answer serves. The answer carries the
combined entry, the walk fault, the guest physical address with ``gpa_imp``,
the ``deferred`` and ``aborted`` flags, and the faults of A/D updates
(``ad_fault`` and ``ad_gpa``). ``gpa_imp`` set means the address
is the exact address of a faulting implicit PTE read, and clear means it is
the guest physical base of the combined page, to which the L1 adds the page
offset. On a guest-page or access fault, ``gpa_imp`` is set when an implicit
read of a stage-1 PTE faulted: a read error, a table or root PPN beyond 48
bits, a G-stage fault while translating the PTE's address, or an error on the
compare-and-set of A in the G-stage leaf of its page. A fault of any other A/D
update is in ``ad_fault`` instead. When ``gpa_imp`` is clear, the fault is on
the final address and the entry still holds the
stage-1 leaf (page number, sizes, stage-1 bits and context), and the L1
answers a page fault to each requester that fails its stage-1 permission or
A/D check and the walk's fault to the others. For a final G-stage leaf beyond
48 bits the walk's fault is an access fault and the entry also holds the
leaf's G-stage bits, so that the L1 can answer a guest-page fault to each
requester that passes its stage-1 check and fails its G-stage check. The L1
checks every requester against the entry itself. An L1 hit whose permission
or A/D check fails is treated as a miss, so every fault is reported from an
answer of the L2.

``ad_fault`` holds one fault code for each access kind, load at bits 1:0,
store at bits 3:2 and fetch at bits 5:4. A code other than none means that
the walk could not make an A/D update that requesters of that kind needed,
and each such requester gets that fault instead of the rest of the answer.
A code is a guest-page fault when the G-stage translation of the page
holding a VS-stage leaf denied the store that sets its A or D, with ``ad_gpa``
the exact guest physical address of the leaf PTE, and an access fault when a
compare-and-set of the update was answered with the error flag (the D of the
G-stage leaf of that page, the stage-1 leaf, or the final G-stage leaf). The
other requesters are answered from the entry and the walk fault as above. An
aborted answer aborts every requester, and an answer from an L2 hit has no
code set.

The combined entry (``L1E_*`` fields) holds the page number of the combined
page, its PPN, V, VMID, ASID, global bit, combined page size, stage-1 page
size, whether stage 1 is active, the stage-1 R, W, X, U, A and D bits and the
G-stage R, W, X, A and D bits. Bits of a stage that is not active are all set.

Transaction flags
~~~~~~~~~~~~~~~~~

Each core's skh_txctl tells its L1 and its skh_txset the state of the
transaction. ``active`` is high while a transaction lives, running or
suspended, and falls only at a commit's clears or an abort, so work accepted
up to the SUSPEND cycle finishes as a running transaction's. ``susp`` is high
while transactional lookups and accesses must be refused, from the cycle after
SUSPEND up to and including the RESUME cycle. A lookup or access that meets
``susp`` is answered aborted and raises the suspend-rule abort through the
unit's abort request, as a capacity or fault abort is raised. CTRL.GPF_SUSPEND
reaches the L1s through the configuration vector.

Miss queue and walker pool
~~~~~~~~~~~~~~~~~~~~~~~~~~

The miss queue has 16 entries shared by the cores, and a core holds at most
16/CORES of them, rounded down (two at eight cores). An entry counts for the core whose miss
allocated it, and a miss that merges into an entry takes no room. An L2 miss
that can neither merge nor take an entry is parked in its core's replay queue,
which has one place for each miss buffer, and later goes back into its bank
lane as a fresh lookup. We send a core's oldest parked miss only while the
entries the core holds plus its replays still in the lanes are fewer than its
share, and a new miss of a core waits behind the core's parked misses. So a
replay that misses again always gets an entry, and a core's parked misses get
entries in the order they parked. A parked miss is held in a register for one
cycle before it joins the replay queue, so its replay enters the lanes two
cycles after it parked at the earliest. For example, at eight cores a core that sends
six misses to pages that are not in the L2 takes two entries and parks four.
When one of its walks has answered, its oldest parked miss is replayed, and it
hits if another walk has filled its page meanwhile, merges with a matching
entry, or takes the freed entry.

Replay guarantees the following:

* Every request that the L2 accepted is answered exactly once, and a parked
  miss holds no entry and no walker.
* A replay searches the context table, its bank and the superpage array again,
  so it never returns a translation that a shootdown applied after its first
  attempt has invalidated. In the lanes it is marked stale like any lookup.
* A parked miss takes at most one entry, and it is counted once against its
  core's share.
* A parked transactional miss whose transaction aborts is replayed dead,
  answered with ``aborted`` set and never walked.

The queue takes a lane's miss in two cycles, so that the merge compare and the
allocation are never in one cycle. In the first it compares the miss with
every entry and registers the match vectors, the miss itself, and for every
entry whether the entry lacks the miss's access kind. In the second it masks
them with the entries' current state, compares the miss with the entry that
its own lane allocated or merged into in the cycle between, and merges,
follows, allocates or parks. The second cycle thus starts from registers
alone.
Every miss of a page comes down the lane of its bank, so that one compare
covers the cycle between. A miss is counted exactly once, as merged,
following, allocated or parked, and two entries of one page, context and walk
key are never both waiting or walking unless one follows the other. The
second cycle adds one cycle to every walked miss and none to an L2 hit.

``mq_wait_o`` flags the miss-queue entries waiting for a walker, with their
core and partition. A following entry is never flagged, and the walker pool
treats the walk of a leader like any other walk. The walker pool takes at most one entry every two cycles with
``walk_start_valid``; the L2 drives that entry's fields on ``mq_rd_*`` in the
same cycle, and the entry stops waiting in the next. ``walk_requeue`` returns
entries to waiting after a cancel or a stale walk. ``walk_done_*`` (valid and
ready) ends a walk with its result, the faults of its A/D updates and whether
it may be filled into the L2.
While a result waits for ready, fill may fall and aborted may rise, and every
other field holds.
``tok_holder`` flags the core whose transaction holds the serialization
token, for the following rule below.
``tx_abort`` of a core kills its transactional entries and walks, and
``mq_rd_dead`` marks a walk started for an entry that an earlier abort killed
while it waited, so that walk is dead from its start.
``walk_busy`` and ``walk_core`` show, for every walker, whether it holds a walk
and the core whose miss it serves, for the register block's counters.

Following entries
^^^^^^^^^^^^^^^^^

A plain miss merges into a plain entry of the same context and 4 KiB page,
waiting or walking, and a transactional miss merges only into a transactional
entry of its own core, under the rules of Accessed and dirty bits. A miss that
finds an entry of its context and page, waiting or walking, but cannot merge
into it still takes an entry of its own, and that entry follows the oldest such
entry, its leader. Here the context is the address space alone (V, the
translation modes, the VMID, the ASID and the ADUE bits), so the miss may
differ from the leader in privilege, SUM, MXR and access kind. Typical
followers are a transactional miss of another core, a store behind a walk
started for loads, and with ADUE set a miss whose privilege, SUM, MXR or access
kind the leader lacks. A group of cores that miss on one page thus uses one
walker.

A following entry is never offered to a walker. It holds a place in its
core's share like any other entry, and later misses merge into it under the
usual rules, with its lookup in flight counting as a started walk from the
cycle it is offered to its bank. An entry whose result waits at the head of
the done path takes no more requesters and is not followed, so a miss that
arrives then takes an entry of its own. A leader waits or walks and never
follows another entry, so followers form no chains. A dead entry is never
followed.

A transactional miss of the core that holds the serialization token never
follows. It takes an entry that waits for a walker at once. The walk it would
follow may send a compare-and-set that snoops the holder's read set, and the
holder would answer RETRY to that snoop while it waited on the same walk. A
transactional entry that is following when its core takes the token waits for
a walker from the next cycle.

What a following entry does depends on how its leader ends:

.. list-table::
   :header-rows: 1

   * - leader
     - following entry
   * - answered with a translation that is filled into the L2
     - makes one L2 lookup, or waits for a walker at once if it has a store among its requesters and the leader had none
   * - answered with a fault, a deferred or an aborted result, or answered dead
     - waits for a walker
   * - result stale, walk cancelled, or walk given up at a stale mark, so that the leader waits again
     - a plain entry, or a transactional entry of the leader's own core, waits for a walker. A transactional entry of another core keeps following the leader.

Unless its core takes the token, a transactional following entry of another
core thus waits for a walker only after its leader has been answered, and it
is never offered to a walker while the leader waits or walks. Its own walk
would log an update that the leader's compare-and-set then makes stale, and
its transaction would end with the A/D-conflict reason. A leader's walk has no
exemption from cancellation. With one, another core's transactional misses
could follow every walk of a core, and that core would keep every walker
against its quota. A miss that starts to follow in the cycle its leader's walk
is cancelled or given up follows the leader as it waits again, whether plain
or transactional, as a miss that finds its leader waiting does.

For example, core 1's plain load miss walks page X, and core 2's
transactional load miss to X follows it. Core 3 then misses while core 1
holds more walkers than its quota, so core 1's walk of X is cancelled and its
entry waits again. Core 2's entry still follows it. When core 1's entry gets a
walker again and its walk fills the L2, core 2's entry looks the page up and
hits. Had core 2's miss been plain, its entry would have waited for a walker
of its own as soon as the leader's walk was cancelled.

The lookup is an ordinary L2 lookup with the entry's own context, including
its privilege, SUM and MXR, and its own access kind (store when a store is
among its requesters, else the kind of the miss that allocated it). Lookups
of following entries are made one at a time, lowest entry first, and only
while the fill engine is idle, so the leader's fill has been written. A lookup
takes its core's request slot ahead of the core's replays and L1 requests,
and goes through the bank lanes like any lookup. Its result then answers as
follows:

* A hit answers every requester of the entry with the translation, as a walk
  result would, and frees the entry.
* A miss, a stale result (a matching shootdown applied while the lookup is in
  the lanes or before its answer), a hit whose entry fails the permission
  check of the lookup's access, or a hit that lacks A, or D for a store, in
  either stage, sends the entry back to waiting for a walker.
* A dead entry (its transaction aborted) is answered with ``aborted`` set.

So an entry leaves the queue only when its requesters have been answered. For
example, with ADUE set a load miss of core 1 starts a walk of a clean page,
and a store miss of core 2 to the page then follows it. The walk sets A only
and fills the L2 with D clear. When it answers, core 2's entry has a store and
its leader had none, so it waits for a walker, whose walk sets D.

A following entry's lookup accepted by its bank in cycle t is answered on the
done path in cycle t+5 at the earliest and reaches the L1 in cycle t+6, one
cycle later than a core's own lookup that hits. It waits behind a walk result
that is answering, as walk results do.

Walker allocation
^^^^^^^^^^^^^^^^^

Allocation takes three cycles, and the walker pool starts at most one walk
every two cycles. In the first cycle the allocator registers a copy of the
queue's ``mq_wait``, core and partition fields, so that no path runs from the
queue's registers into the allocator's counts. In the second, the judge
cycle, it computes from its own registers and that copy which waiting entries
are eligible and which walker each would take, chooses round-robin the entry
that goes first among the waiting entries of each core and partition, and
registers all three. In the third, the pick cycle, it picks round-robin over
the partitions with an eligible entry, then over the cores of the chosen
partition, and starts the walk of that core's chosen entry. No path runs from
one walker's state through the arbiters into another walker or the counts in
one cycle. An entry that starts waiting in cycle 0 is judged in cycle 1 and
picked in cycle 2 at the earliest, and ``walk_start_valid`` names it in
cycle 4.

Each walker records the core and the partition it was charged to when its walk
started (the core of the entry and the partition the entry was allocated
with). The per-core and per-partition walker counts are registers that follow
every start, cancellation and release by those charges, so a rewrite of the
partition table moves no count. A walker whose end, stale mark and
cancellation fall in one cycle is released once.

Each partition p has a walker quota (PART_QUOTA[p] bits 3:0, 1 or more) and a
walker maximum (bits 11:8, 1 to WALKERS), and each core c a walker quota
(CORE_QUOTA[c]). The rules below use these terms, all judged from the counts
and the copy of the judge cycle:

* An entry waits when the copy shows it waiting and no walker is charged with it.
* Partition p waits when it has a waiting entry and holds fewer walkers than
  its maximum. Core c waits when it has a waiting entry in a partition that waits.
* Core c is below its quota when it holds fewer than CORE_QUOTA[c] walkers.
* Partition p waits below its quota when it waits, holds fewer walkers than
  its quota, and one of its waiting entries belongs to a core below its own
  quota. A miss that no core quota lets start cannot use the partition's share,
  so it holds no other partition back.
* Partition p can grow when it holds fewer walkers than its maximum, and either
  fewer than its quota or no other partition waits below its quota.
* A walk is held beyond a quota when its core is beyond CORE_QUOTA while
  another core below its own CORE_QUOTA waits, or its partition is beyond its
  quota while another partition waits below its own.

A partition never holds more walkers than its maximum, even when nothing else
waits. Partitions that are all at or above their quotas share the free
walkers. For example, two partitions with quota 1 that both miss beyond their
first walker are both walked, and neither holds the other off a free walker.
Core quotas are stricter. While another core waits, a core takes a walker only
while it is below its quota (cores at CORE_QUOTA 0 aside, as below). By the
definition above, a walk held beyond a core quota is taken only for a core
below its own CORE_QUOTA, as one held beyond a partition quota is taken only
for a partition that waits below its own. A core at or above its own
CORE_QUOTA never cancels a walk, because the victim's core would then wait
while the canceller holds more than its quota. For example, at two walkers,
core 1 (CORE_QUOTA 1) walks one miss and has a second waiting when core 0
(CORE_QUOTA 0) takes the free walker. Core 1 no longer has another core
waiting, but it is at its quota, so core 0's walk is not held beyond a quota
and core 1 waits for a walk to end. Otherwise core 1 could take every walk
that core 0 starts for as long as it keeps missing.

Cores at CORE_QUOTA 0 are served last rather than never. A core at
CORE_QUOTA 0 that holds no walker may take a free walker, never by
cancellation or by a swap, while no other waiting core is below its own
CORE_QUOTA. Cores at quota 0 take turns among themselves, so this holds only
while no other waiting core at CORE_QUOTA 0 holds a walker. When every waiting
core is at quota 0 and holds no walker, each of them is eligible, as if no
other core waited.

For example, cores 2 and 3 have CORE_QUOTA 0 and each has two misses waiting
in partition 0, and no other core waits. The round-robin starts core 2's first
miss on a free walker. Core 2 now holds a walker and still waits, so core 3
is held off, and core 2 is beyond its quota while core 3 waits, so it is held
off too. When core 2's walk ends, the round-robin starts core 3's first miss
next. If core 1 (CORE_QUOTA 2) then misses while it holds one walker, it is
below its quota, and neither core at quota 0 starts until core 1 holds two
walkers or no longer waits.

A waiting entry of core c in partition p is eligible as follows:

.. list-table::
   :header-rows: 1

   * - partition p
     - entry is eligible when
     - walker it takes
   * - can grow
     - core c is below its quota, or no other core waits
     - a free walker, else the youngest walk held beyond a quota
   * - can grow
     - a walker is free, core c has CORE_QUOTA 0 and holds no walker, and no other waiting core is below its CORE_QUOTA or is at CORE_QUOTA 0 and holds a walker
     - a free walker
   * - cannot grow
     - core c is below its quota, and another core holds a walk of partition p and more walkers than its own CORE_QUOTA
     - by a swap, the youngest such walk of partition p
   * - either
     - no walker can be taken
     - none, the entry is not eligible

A walk is never taken as a victim while it waits on its compare-and-set,
while it is stale (it re-reads its PTEs, see Stale walks and walkers), or in
the two cycles after its start. Any other walk may be taken, including one
that other entries follow. A following entry whose leader's walk is cancelled
goes on as Following entries describes. A partition that cannot grow takes
part in the round-robin only through its entries that have a swap, so a swap
leaves every partition's count unchanged and no other partition sees the
miss. Core quotas therefore hold inside a partition that cannot grow, the
default partition with its reset maximum of WALKERS included.

In the pick cycle the winner takes its registered walker. A free walker is
started at once. A victim is cancelled only if it still runs the walk that was
registered in the judge cycle (the same generation, not ended, not stale and
not waiting on its compare-and-set), and the freed walker starts the winner's
walk in the same cycle. A victim that has become free in between is taken
without a cancellation. Otherwise the start is dropped and the entry is judged
again. The pick cycle reads the copy taken one cycle after the judge cycle's,
and drops an entry that this copy no longer shows waiting with the same core
and partition. An entry leaves waiting only when a walk starts for it, so an
entry that passes this check still waits when ``walk_start_valid`` names it.
The cancelled walk's entry goes back to waiting, and its outstanding read
completes and is discarded by the generation bit of its transaction id. The
pick cycle never follows a start, so no walker registered in the judge cycle
has been given a new walk since. Both round-robin arbiters move on at every
pick, started or dropped, so a pick that keeps failing never holds the other
partitions and cores off. The stale mark is the walker's own register, so a
command applied in the pick cycle itself is not seen there. A walk that gives
up its walker for such a command does so as the cancellation lands, and the
walker is released once.

Free walkers are never left idle for long while the rules let an entry take
one. If in each of 8 consecutive cycles a walker is free and a waiting entry
is eligible for a free walker, judged from the allocator's counts and copy
of that cycle, a walk starts on a free walker in one of those cycles. The
bound covers a round-robin turn of each of the three other partitions, each
taking a pick and the cycle after it. The allocator's checker asserts it.

The quotas are shares guaranteed by cancellation. For example, with cores 0
and 1 in partition 0 at its reset maximum of six walkers and CORE_QUOTA of 2,
core 0 can hold all six walkers while core 1 has no miss. When core 1 misses,
partition 0 cannot grow, so core 1's entry swaps with core 0's youngest walk,
and so on until core 0 holds no more than its quota while core 1 waits.

For two VMs in partitions 1 and 2 on six walkers, PART_QUOTA[1] and
PART_QUOTA[2] can be written with quota 3 and maximum 3, so that neither VM
ever holds more than three walkers and neither VM's walk latency depends on
whether the other is busy. The host partition 0 is then written with quota 0
and maximum 1, and both read back as 1. A maximum cannot be 0, because a
partition with no walker would never be answered, and a quota cannot be 0,
because a partition at quota 0 would never wait below its quota and would
lose every freed walker to a tenant that floods. With maxima above the quotas,
walkers are shared and an idle partition's quota is lent out.

This setting, each VM in a partition of its own with its walker quota and
maximum set, is what isolates the VMs' walks. With the registers at reset
every core is in partition 0 with six walkers, and a VM whose walks a flood
of commands keeps stale holds its walkers within its core quotas for as long
as the flood lasts. For example, VM A on four of eight cores walks at full
rate and sends an ASID command for its own ASID every 14 cycles, while VM B
walks fresh pages on a fifth core. VM A's stale walks can hold all six
walkers, and VM B's walks then wait for VM A's walks to end. With the
partitions above, VM B keeps its three walkers whatever VM A does. Splitting the
L2 ways alone does not help, because the walkers are still shared.

Cases with bounds
"""""""""""""""""

Below, a walker goes free in the first cycle that ``walk_busy`` shows it
idle, and a miss starts when ``walk_start_valid`` names its entry. When a
walker is free in the cycle that an eligible entry starts waiting, or goes
free while it waits, the entry starts at most 5 cycles later if it is the
only eligible entry. The fifth cycle allows for a start of another entry in
the cycle before its pick.

.. list-table::
   :header-rows: 1

   * - setup
     - what the rules guarantee
   * - Two cores in partition 0 at its reset values, six walkers, CORE_QUOTA[0] 0 and CORE_QUOTA[1] 2. Core 1 has six misses queued, so it holds up to six walkers while core 0 has no miss. Then core 0 misses.
     - Core 1 holds two or more walkers and is not below its quota, so core 0's miss takes the first walker that goes free in or after the cycle its entry starts waiting, and starts at most 5 cycles after that walker goes free. Core 1 starts nothing while core 0 waits, so this is at most one walk end of core 1 after core 0's entry waits, and none if a walker is free then.
   * - The same at WALKERS=2. Core 1 holds both walkers, two of its misses walking and four waiting.
     - When one of core 1's walks ends, core 1 holds one walker and is below its quota, so it takes the freed walker and core 0 stays held off. Core 0's miss starts only at a walk end that finds no miss of core 1 waiting, here the fifth walk end after core 0 missed if core 1 adds no misses. While core 1 keeps a miss waiting at every walk end, core 0 waits for as long as that lasts. The rules allow this, because core 1 is below its own quota.
   * - Six walkers. The host partition 0 written with quota 0 (stored 1) and maximum 1, partitions 1 and 2 with quota and maximum 3. VM A (partition 1) floods, VM B (partition 2) may miss, and an HS-mode miss of a core below its CORE_QUOTA waits in partition 0.
     - Partition 0 holds no walker and waits below its quota, so it can grow, and in the round-robin over partitions it goes ahead of the partition granted last. The HS-mode miss takes the first walker that goes free in or after the cycle its entry starts waiting if only VM A waits below its quota, and at most the second if VM B does too. It starts at most 5 cycles after that walker goes free. It never waits for VM A to stop flooding.
   * - Four cores, six walkers, CORE_QUOTA 2. Partition 1 (cores 0 and 1) with quota 2, partition 2 (cores 2 and 3) with quota 4, both maxima 6. Core 0 holds two walkers, core 2 holds two with two misses waiting, and core 1 misses.
     - Core 2 is at its core quota, so partition 2 does not wait below its quota and partition 1 can grow. Core 1 is below its quota and two walkers are free, so core 1's miss starts at most 5 cycles after its entry starts waiting. Core 2 starts nothing while core 1 waits.

Stale walks and walkers
^^^^^^^^^^^^^^^^^^^^^^^

A walk that a command makes stale keeps its walker and re-reads its PTEs. A
steady flood of matching commands can keep it stale for as long as the flood
lasts. The walk gives its walker up at a stale mark, and its miss goes back to
waiting, only when a waiting miss has a claim on the walker. That is the case
when the walk is held beyond a quota as Walker allocation defines it, or when
its core holds more walkers than its CORE_QUOTA and a core below its own
CORE_QUOTA has a waiting entry in the walk's partition. The second case covers
a partition at its maximum, where the waiting core could take the walk by a
swap if it were not stale. In the judge cycle the allocator flags every such
walk, and a command that makes a flagged walk stale releases its walker in the
walker pool's apply cycle. A walk waiting on its compare-and-set or offering
its result keeps its walker, and so does a walk that the command does not
reach. A walk given up starts again from its root (through the walk caches)
when its entry next takes a walker.

A flooded walk within its quotas holds its walker for as long as the flood
goes on, and the other cores share the walkers that are left. The G-stage
fills below keep the walks of other ASIDs of a flooded VMID short.

The 2,000-cycle bound on stale walks (see Service and acknowledge) holds for a
walk that keeps its walker.

A stale walk still fills the G-stage walk cache while the commands that made
it stale leave that cache alone. An ADDR_ASID, ADDR or ASID command orders
stage-1 PTEs only, so the G-stage PTEs that the walk reads after the last
VMID, GPA or GLOBAL command that matched it are still good to cache. When a
batch ends with its G-stage read back and only commands of the first three
types were applied during it, the walk checks that read and fills it as a
clean walk would. It then goes on to its next read and stays stale, so each
later batch re-reads every kept PTE as before, and its result and stage-1
fills still wait for a batch that no matching command interrupts.

Fills that a command covers are still dropped. Any command that makes the
walk stale drops a stage-1 fill still waiting for its grant, and a VMID, GPA
or GLOBAL command drops a waiting G-stage fill as well. A G-stage read that
was in flight when such a command was applied is read again in the next batch
before it is checked. A G-stage leaf that needs its A or D bit set waits for
a batch that no command interrupts, so no update starts from a stale walk.

For example, with ASID commands for one guest ASID every 14 cycles or so, the
walks of that ASID never get a re-read batch answered before the next
command. They still step through the G-stage walks of their stage-1 tables
and fill the G-stage cache with the VMID's table entries, so another ASID of
the same VMID finds those entries for its first walks, as it does when no
command comes.

Walker reads and the memory port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walker pool asks for the PTE at an address with the core it serves and an
8-bit id. The memory port sends a ReadOnce for the line and returns both beats
with the id and the error flag.

Every port that the walkers share is registered on both sides, so that no
path runs from one walker's state into another's. Each walker puts its reads
into a queue of two places, and the pool's read register takes one queued
read a cycle, round-robin over the walkers. A read that a walker issues in
cycle 0 is shown to the memory port in cycle 2 at the earliest. The pool
registers every response beat before a walker sees it, the walker finds the
read's slot and PTE word in the next cycle and compares or keeps the PTE in
the cycle after, so a PTE whose last beat comes back in cycle r is checked in
cycle r+4. A walker sees the grant of its A/D request, and of its walk-cache
lookup or fill, one cycle after the request was taken. A walk that ends in
cycle 0 is offered on the done port from cycle 1. For an entry that starts
waiting in cycle 0 while a walker is free, the allocator copies the queue's
fields in cycle 0, registers the entry's eligibility in cycle 1 and chooses it
in cycle 2, the choice reaches the walker in cycle 3, and
``walk_start_valid`` for that entry is shown in cycle 4.

A/D updates
~~~~~~~~~~~

The walker pool sends every A/D update to ``skh_adupd`` on one valid and ready
port (``ad_req_*`` of ``skh_walk``, ``wk_req_*`` of ``skh_adupd``). A request
carries the walker index, the core, the 8-byte aligned PTE address, the value
read, the value wanted and ``log``, which is clear for a compare-and-set now
(plain walk) and set for a deferred update (transactional walk). A walker has
at most one request outstanding and gets exactly one answer (``ad_rsp_*``, a
pulse with the walker index and an ``ADS_*`` status).

.. list-table::
   :header-rows: 1

   * - status
     - compare-and-set
     - deferred update
   * - ``ADS_OK``
     - the PTE held the value read and now holds the value wanted
     - logged or merged
   * - ``ADS_CHANGED``
     - the PTE differed, nothing written, the walk starts again
     - not used
   * - ``ADS_ERROR``
     - the response had the error flag, the requesters that needed the update get an access fault (see Accessed and dirty bits)
     - not used
   * - ``ADS_ABORTED``
     - not used
     - the update aborted the transaction (a ninth entry, a merge with another value read, or a log already handed over at END), the walk answers ``aborted``

A walker with a compare-and-set outstanding is neither cancelled nor given a
new walk until the answer arrives. ``skh_adupd`` sends the compare-and-set on
the memory port's A/D group with the walker index as id, one request a cycle,
and the port counts it for the core.

``skh_adupd`` takes one request a cycle into a two-place queue, whose ready
output comes from a register. A deferred update at the head of the queue is
handled at once, unless a compare-and-set answer from the memory port takes
the answer register in that cycle, and it is answered in the next cycle. A
compare-and-set leaves the head in the cycle it gets there. It moves into the
register that drives the memory port's A/D group when that register is free,
no parked compare-and-set may go and its own core does not hold it (the
holds are given below). Otherwise it is parked in a place of its walker, one
place a walker, and the queue goes on with the next request. Parked
compare-and-sets that their cores no longer hold take the register
round-robin over the walkers, before the head. So a compare-and-set held for
one core never delays a request of another core, and a compare-and-set taken
while the queue is empty and nothing is parked is shown to the memory port
two cycles after it was taken. It is answered in the cycle after the memory
port's answer. The log request of a core whose transaction is not active
(``tx_active`` of the controller is low) is answered ``ADS_ABORTED`` and is
neither logged nor turned into an abort. The same holds for a log request that
waited at the input or in the queue in a cycle in which its core aborted or
had no active transaction, even when the core has begun a new transaction by
the time the request reaches the head of the queue.

Each core's transaction controller pulses ``ad_apply`` in the cycle after END
at depth 1 is taken, and waits for ``ad_applied`` before it waits for
ownership. A new entry takes the lowest free place of the log's eight.
``skh_adupd`` hands every entry of that core's log to the core's transaction
set (``ad_*`` of ``skh_txset``: valid, ready, address, compare value, new
value) from the lowest place up, one entry per transfer. That is the order
in which the entries were logged, unless a restarted walk freed a place that
a later entry took. It pulses ``ad_applied`` in the cycle after the last
transfer, or in the cycle after ``ad_apply`` when the log is empty. A deferred update handled
in the ``ad_apply`` cycle is still logged and handed over. One handled later
can no longer be applied, so it is answered ``ADS_ABORTED`` and aborts the
transaction with the A/D-conflict reason.
The set takes the PTE's line into the write set like a store that writes no
byte, so a 33rd line aborts with the write-capacity reason. Once the line is
owned it compares the eight bytes, seen through the transaction's own stores,
with the compare value, and writes the new value when they match.
``ctl_owned`` stays low from the cycle after a transfer until that compare
and write are done. A mismatch raises the abort request with the A/D-conflict
reason. ``skh_adupd`` raises its own abort request (``ad_abort_req`` with a
reason) for a ninth entry, for a merge with a different value read and for an
update after the handover. The request is a one-cycle pulse in the cycle after
the update was handled, and a transaction gets at most one. The log is
cleared at every abort of the core and when the transaction ends.

The block never has a CAS and a write-set ReadUnique of one core out to the
same line at once, because the core's set would take the CAS's snoop for the
snoop of its own ReadUnique. ``skh_adupd`` keeps them apart for every line of
the core. A compare-and-set of core ``c`` moves to the memory port's register
only while core ``c``'s set shows no request to the memory port and waits for
no ReadUnique data, and waits in its walker's place meanwhile. While a compare-and-set of core ``c`` is shown to the memory
port or waits for its answer, every request of the set is held back
(``set_req_hold`` of ``skh_adupd`` masks the set's request valid toward the
memory port). The hold covers WriteBacks as well, so that it comes from
registers through a few gates, and it never withdraws a request already shown.

A compare-and-set to a line of the core's own write set would abort the
transaction, so the lines of the log get one more rule. From the cycle after
``ad_apply`` until the transaction ends, a compare-and-set of that core to the
line of any log entry waits in its walker's place (one already shown to the
memory port stays shown), and an entry is not handed over while a
compare-and-set of the core to its line is shown or waits for its answer. A
parked compare-and-set is neither shown nor out, so it does not hold the
handover back. For example, if core 2's log holds the PTE at 0x8000_0048 and
core 2's instruction fetch walks through the PTE at 0x8000_0040 while END is
being applied, that walk's compare-and-set is sent once the transaction has
committed or aborted, and requests of other cores and walkers pass it
meanwhile.

The walker pool also tells ``skh_adupd`` which walks gave up what they have
logged (``ad_drop``, one bit a walker, a pulse in the cycle the walk goes back
to its start or gives up its walker) and which walkers begin a new walk
(``ad_start``, one bit a walker, a pulse in the cycle the walker is given the
new walk, one cycle after the allocator picks it). A cancelled walk's last
``ad_drop`` comes no later than that cycle, and the new walk's first comes
after it. A walker
pulses ``ad_drop`` only after its last update was answered, and only when
its walk has logged an update since it was allocated. Each log entry keeps
the walker that made it and whether that walk alone made it. The entry is
shared once an update of another walker merges into it. ``skh_adupd``
registers both pulses and acts on them in the cycle after the pulse. In that
cycle an entry stops being the walk's own when its walker pulsed
``ad_start``, and, while the log is still in the logging phase, ``ad_drop``
removes every entry that is the walk's own. A deferred update handled in that
cycle already finds the place free and no entry to merge with. It takes the
freed place even when the log held eight entries, because it is no ninth
entry. One handled in the pulse cycle itself can still merge and so share the
entry, which then stays. Entries handed over, or in a log past ``ad_apply``,
are never removed.

Shootdown broadcast
~~~~~~~~~~~~~~~~~~~

``inv_valid`` broadcasts a command (``inv_cmd`` in the ``SDC_*`` layout of
``skh_defs.vh``) with the issuer's core number as tag (``inv_tag``) to every
L1, the L2 and the walker pool in the same cycle, at most one command a cycle.
Each target answers every command exactly once with ``inv_done`` and the tag,
in command order. Counted from the broadcast cycle, the targets answer with
fixed delays:

.. list-table::
   :header-rows: 1

   * - target
     - applies
     - answers
     - meaning of the answer
   * - L1 of each core
     - 1 cycle later
     - 3 cycles later
     - entries are invalidated, and any shootdown abort was taken by the core's transaction controller a cycle earlier
   * - L2
     - same cycle
     - 3 cycles later
     - context numbers are retired and the address probe of the bank has cleared its ways
   * - walker pool
     - 1 cycle later
     - 2 cycles later
     - matching walks are stale and the walk caches have applied the command

The L2 retires context numbers in the apply cycle and reads and compares one
bank row for an address command in the two cycles after it, one row per
command. Back-to-back commands therefore each get their own probe, and none is
dropped. The shootdown unit relies on the tag alone, which is unique because a
core has one command in flight.

L1 and the transaction controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tx_active`` enables marks, ``tx_hold`` stops every lookup, ``tx_commit``
clears marks and deferred flags, and ``tx_abort`` clears marks, drops deferred
entries and answers transactional misses as aborted. The L1 raises
``tx_abort_req`` with the shootdown, TLB-capacity, fault or suspend-rule
reason, and ``tx_susp`` refuses new transactional lookups (see Transaction
flags). The abort and active flags of one cycle reach only registers of the L1
(see Lookups in the abort cycle). The transaction set takes the abort, active
and ``susp`` flags from flops of its own in the controller, which hold the
same values as the L1's, so that its wide answer registers do not hang on the
shared abort net. The set records ``susp`` with each access it takes, and
asks for the suspend-rule abort when the first refused access reaches its
access stage. Among the set's own reasons, the suspend rule comes last.

Snoop fan-out
~~~~~~~~~~~~~

The memory port broadcasts each snoop to every core and waits for exactly one
verdict from each core, in order: none, conflict, retry, or data for a
committed line. It then pulses the merged result to every core (retry if any
core said retry) and sends the SRSP, with the data of the core that has the
committed line unless the result is retry.

The broadcast and the merged result both leave the memory port from
registers. A snoop that leaves the SNP buffer in cycle 0 is broadcast in
cycle 1 and judged by every core that does not hold its check in cycle 2. The
verdicts arrive in cycle 3, the snoop resolves in cycle 4, and the merged
result reaches the cores in cycle 5, the cycle of the SRSP (or of the wait
for the owner's data). The port has at most two snoops between the broadcast
and the merged result, and each core can hold two snoops that it has not yet
judged, so the broadcast needs no ready from the cores.

A transaction set holds every request to the memory port until it is
accepted, except a WriteBack whose line a merged result has just freed, which
it withdraws in the cycle of that result.

Token and the snoop check
~~~~~~~~~~~~~~~~~~~~~~~~~

Each transaction controller raises ``tok_req`` at its threshold, sees its
``tok_grant`` and pulses ``tok_release`` in the cycle after the holder's
commit, abort or SUSPEND, so the token unit needs no change for suspension.
The token unit pulses ``tok_withdraw`` to the grantee for one cycle when it
withdraws an untaken grant, whether or not the grant was ever visible. The
controller then clears ``tok_req``, and a BEGIN waiting for the token runs
without it. Its ``ts_holder`` output tells the token unit that the grant has
been taken. Each transaction set shows the line and requesting agent of the
snoop in its check register, and the token unit answers in the same cycle with
``tok_retry_ok``, which is set only for the holder and only when the holder may
answer RETRY to that snoop. The set pulses ``tok_retry_take`` from its verdict
register, in the cycle after it judges a RETRY. The unit keeps the line, agent
and table lookup of each cycle's check for one cycle, so it starts the delay
timer and fills its retry table as if in the judging cycle. The
memory port gives the line and agent of every merged result, from which the
unit frees table entries.

Memory-port errors
~~~~~~~~~~~~~~~~~~

The memory port keeps the opcode, core and address of every request on REQ
until its response ends (64 entries, more than the 63 REQ credits a home can
give). A response beat with the error flag makes one pulse on ``mp_err_valid``
in the next cycle with the kind, core and address, and later beats of the same
response are not reported again.

Configuration bundle
~~~~~~~~~~~~~~~~~~~~

The register block drives ``cfg`` with the partition table, the partition
masks, quotas and walker maxima, the core quotas and weights, the token
controls and CTRL.GPF_SUSPEND (``CFG_GPF_SUSP``), in the ``CFG_*`` layout of
``skh_defs.vh``. Quotas and weights of cores at or above
``CORES`` are 0.

``skh_cfg_default`` is a cell of constants that drives a whole bundle in the
``CFG_*`` layout at the registers' reset values, except that every
partition's walker maximum is 15 where the register resets to ``WALKERS``.
The walker pool treats a maximum of 15 as ``WALKERS``. The top does not use
it. It stands in for the register block where a unit is tested without one.
