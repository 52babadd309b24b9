Instruction-set cross-check
===========================

The translation reference model predicts every translation and fault that the
testbenches check, so we compare it with an independent implementation of the
privileged architecture. Spike runs a bare-metal program of ours on the same
page tables that the model walks, and every load, store and fetch of a case
must give the same physical address or the same page-fault cause on both
sides. The check covers single-stage translation (Sv39 and Sv48) at S and U
mode with SUM and MXR. Nested translation, A/D updating and shootdowns are
outside it, because Spike runs the accesses one at a time with Svade
behaviour.

How a case runs
---------------

A case is a text file in ``dv/tests/cases/isa``. The testbench
``dv/isa/tb_isa.sv`` reads it in the simulator, builds the page tables with the
testbench page-table builder and asks the reference model
(``skh_ref_model::translate``) for each access. It writes the predictions to
``expected.txt`` and the table words, leaf pages and accesses to ``case.h``.
The program in ``dv/tests/fixtures/isa`` is then compiled against ``case.h`` and run on Spike.
In M mode it copies the table words into place, writes satp and prepares every
page that an access could land in. Then it enters each access at S or U mode
with the case's SUM and MXR through a probe page, takes the trap that ends it
back in M mode and prints one line.

The program finds the physical address without trusting the model:

* A load reads a word that holds its own physical address.
* A store writes a marker, and the program looks for the marker in the words
  that the store could have reached, then gives that word its address back.
* A fetch jumps to a stub of five instructions that loads the stub's own
  physical address into a0 and calls ecall.

Both sides print lines such as ``3 pa 000090001018`` or ``7 fault 13``, and
the run compares the two files line by line. A trap anywhere else (on the
probe page or inside a stub) prints a ``trap`` line, which never matches a
prediction.

Memory map
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Physical range
     - Use
   * - 0x8000_0000 to 0x800F_FFFF
     - Program, with the probe page at 0x8000_1000
   * - 0x8010_0000 to 0x801F_FFFF
     - Page-table pool of the builder
   * - 0x8020_0000 to 0xFFFF_FFFF
     - Free for the pages of a case

Every case maps the probe page at VA 0x3F_C000_0000 (supervisor) and
0x3F_C000_1000 (user), so cases must leave the gigabyte at 0x3F_C000_0000
unmapped. The testbench refuses a case whose candidate words leave free RAM or
whose fetch stubs overlap the data words of another access.

Case format
-----------

One record per line, numbers in hexadecimal except the level and the SUM and
MXR bits, and ``#`` for comments. The ``mode`` line comes first.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Record
     - Meaning
   * - ``mode sv39`` or ``mode sv48``
     - Translation mode of satp
   * - ``asid 5``
     - ASID field of satp
   * - ``map VA PA SIZE FLAGS``
     - Leaf of size ``4k``, ``2m`` or ``1g`` with flags from ``vrwxugad``
   * - ``pte VA LEVEL VALUE``
     - Raw PTE at a level of the walk of VA, for reserved encodings
   * - ``load MODE SUM MXR VA``
     - Access at mode ``s`` or ``u``, also ``store`` and ``fetch``

Accesses are 8-byte aligned, and a fetch leaves 20 bytes to the end of its
page for the stub. For example, ``fetch u 0 0 13900`` fetches from VA 0x13900
in U mode with SUM and MXR clear.

Planted disagreements
---------------------

To show that a disagreement is caught, ``dv/isa/plants.tsv`` lists deliberate
test bugs. Each replaces one line in a copy of a case under ``build/``, and the
program runs on the copy while the model predicts from the original. The run
passes only if the comparison fails at the access that the table names.

.. list-table::
   :header-rows: 1
   :widths: 8 16 18 58

   * - Plant
     - Case
     - Access
     - Change in the copy
   * - P1
     - sv39_basic
     - 3 (S store)
     - The read-only page at VA 0x11000 gains W
   * - P2
     - sv48_levels
     - 3 (S load)
     - The page at VA 0x4000_0000_0000 moves to PA 0xA001_2000
   * - P3
     - sum_mxr
     - 18 (U fetch)
     - The execute-only user page at VA 0x3000 loses U

Results
-------

``make isa`` runs every case and every plant, and the full ``make test`` runs
it after the test list. A run took 16 s on an eight-core machine shared with
other jobs. The results below are from that run, with Spike 0.0.5.dev20 and
GCC 14.2 for riscv64-unknown-elf.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Case
     - Accesses
     - Faulting
     - Result
   * - sv39_basic
     - 40
     - 20
     - Spike agrees on every access
   * - sv48_levels
     - 23
     - 8
     - Spike agrees on every access
   * - sum_mxr
     - 33
     - 17
     - Spike agrees on every access

Each of P1, P2 and P3 was caught at the access it names.
