Lindsborg memory BIST interface specification
=============================================

The memory BIST tests the neurostimulator's SRAMs with programmable March
algorithms, finds a repair for each memory from its spare rows and spare IOs
while the test runs, applies it and tests the memory again with the repair in
place. It needs nothing of the logic BIST. One controller (``lb_mbist``)
reaches one collar (``lb_mbist_collar``) per memory over a registered test bus,
and ``lb_mbist_top`` is the reference integration with the default memory set.
Everything runs on one clock, ``clk``, at 600 MHz.

This document gives what is seen at the ports and registers of
``lb_mbist_top``. A cycle is one period of ``clk``, and "cycle c" is the period
that starts with the c-th rising edge. A register written in cycle c shows its
new value from cycle c + 1.

Configuration
-------------

``lb_mbist_top`` takes one parameter, ``CFG`` of type ``lb_mbist_cfg_t``
(package ``lb_mbist_pkg``). It lists 1 to 8 memories in index order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - meaning
   * - ``num_mems``
     - number of memories, 1 to 8
   * - ``post_enable``
     - run the reset program at every release of ``rst_n`` (POST)
   * - ``mem[m].addr_bits``
     - the memory has 2\ :sup:`addr_bits` words (1 to 16)
   * - ``mem[m].col_bits``
     - a row holds 2\ :sup:`col_bits` words (0 to 4, below ``addr_bits``)
   * - ``mem[m].data_bits``
     - data width D of a word (1 to 64)
   * - ``mem[m].spare_rows``
     - spare rows SR (0 to 4)
   * - ``mem[m].spare_ios``
     - spare IOs SIO (0 to 4)

The macro of memory m is C = D + SIO columns wide, so the spare IO columns are
tested with the rest of the array. The spare rows are flops in the collar,
SR × 2\ :sup:`col_bits` words of C bits. The controller's datapath is as wide as
the widest macro (W). The default set (``LB_MBIST_CFG_DEFAULT``) has POST
enabled and these memories:

.. list-table::
   :header-rows: 1

   * - memory
     - words × D
     - words a row
     - SR
     - SIO
     - C
     - macro
   * - 0
     - 2048 × 39
     - 8
     - 2
     - 0
     - 39
     - ``fakeram7_2048x39``
   * - 1
     - 256 × 32
     - 4
     - 2
     - 2
     - 34
     - ``fakeram7_256x34``
   * - 2
     - 64 × 21
     - 2
     - 0
     - 0
     - 21
     - ``fakeram7_64x21``

Word address a of memory m has row r = a >> col_bits and column c = a mod
2\ :sup:`col_bits`. A spare word is named by its index s × 2\ :sup:`col_bits` +
c, where s is the spare row.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - port
     - dir
     - description
   * - ``clk``
     - in
     - clock of the controller, the collars and the memories' users
   * - ``rst_n``
     - in
     - controller reset, active low, asserted asynchronously and released
       synchronously to ``clk``
   * - ``fn_rst_n[m]``
     - in
     - reset of collar m (the reset of the memory's user), same rules
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - APB4 slave (``lb_mbist_apb_req_t``, ``lb_mbist_apb_rsp_t``)
   * - ``start``
     - in
     - start request from the power manager, synchronous to ``clk``
   * - ``busy``
     - out
     - a run is in progress (the BUSY bit of STATUS)
   * - ``irq``
     - out
     - done interrupt, DONE of STATUS and IRQ_EN of CTRL
   * - ``fn_req[m]``, ``fn_rsp[m]``
     - in, out
     - functional port of memory m (``lb_mbist_fn_req_t``,
       ``lb_mbist_fn_rsp_t``)

The functional request has ``valid``, ``write``, ``addr`` and ``wdata``, and the
response ``ready``, ``rvalid`` and ``rdata``. Inside, each collar holds one
``lb_mbist_ram`` for its macro and, when SR > 0, one for its spare rows. The RAM wrapper has
the ports ``clk``, ``ce``, ``we``, ``addr``, ``wdata`` and ``rdata``, and
parameters ``WORDS``, ``WIDTH``, ``INDEX`` (the memory index) and ``SPARE`` (1
for the spare-row flops). A read access in cycle c gives its data on ``rdata``
in cycle c + 1 and is undefined in every other cycle (the platform's macro
changes it on a write). The testbench replaces
this module with its own fault model, so its pins are where the operation
stream is observed.

Functional port
---------------

A request is accepted in a cycle in which ``valid`` and ``ready`` are both
high, and reaches the RAM wrapper's pins in the next cycle. A read accepted in
cycle c returns its word in cycle c + 3 with
``rvalid`` high (``FN_READ_LAT``), and ``rvalid`` is low in every other cycle.
A write returns nothing. Requests are served in the order accepted, one a cycle,
and every accepted read is answered exactly once. Data bits at and above D read
as zero, and address bits at and above ``addr_bits`` are ignored. The repair
record is applied to every functional access (section Repair).

``ready`` is low:

* while ``fn_rst_n[m]`` is asserted and in the first three cycles after its
  release,
* while the memory is taken by a test (section Run),
* after a TAKE slot that a controller reset or an abort cancels, in the
  cycles given below and in section Abort,
* with POST enabled, from the third cycle after the assertion of ``rst_n``
  until the POST ends, for every memory (section Start).

The controller takes a memory with its own bit on the test bus and holds every
memory with its hold bit (section Start). Beside the own bit, the test bus
carries a free bit per memory, which the controller registers low while own or
hold is set and in the two cycles before own is set, and high otherwise. For a
TAKE slot t, free is low from cycle t − 1 and own high from cycle t + 1. An
abort in cycle t − 1 cancels the take after free has fallen (section Abort).
``ready`` follows the free bit through a two-flop synchronizer in the collar
that takes that bit alone, because a controller reset can change own and free
at any time. Since free falls two cycles before own rises, the synchronizer
output is low in every cycle in which own is high, and a reset that clears own
never changes what ``ready`` loads. Exactly, ``ready`` is high in cycle n when
the collar has been out of reset in cycles n − 3 to n and free was high in
cycle n − 3. The table gives the resulting cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - event
     - ``ready`` of the memory
   * - taken in TAKE slot t
     - low from cycle t + 2
   * - given back in GIVE slot g
     - high again from cycle g + 4
   * - given back after an abort in cycle a
     - high again from cycle a + T_PASS + 5
   * - POST ends, first idle cycle e
     - high again from cycle e + 3, every memory
   * - ``rst_n`` asserted in cycle c, POST disabled
     - high again from cycle c + 3 for the memory under test and for a
       memory whose TAKE slot is c or c − 1, no change for the others
   * - ``rst_n`` asserted in cycle c, POST enabled
     - low from cycle c + 3 until the POST ends, every memory
   * - ``fn_rst_n[m]`` released, first cycle r
     - high again from cycle r + 3

Each "high again" holds unless another rule keeps ``ready`` low. After a
controller reset the synchronizer can take one more cycle on silicon, because
the reset is asserted asynchronously, so c + 3 in the table is then c + 3 or
c + 4. In simulation it is c + 3.

Near a TAKE slot t the exact rule decides, with POST disabled. The reset
raises free in the cycle c of its assertion and clears own, so the rule gives,
for the memory being taken:

* With ``rst_n`` asserted in cycle t − 2 or earlier free never falls, and
  ``ready`` stays high.
* In cycle t − 1 free rises again at the reset, before the synchronizer
  samples it, and ``ready`` stays high (on silicon it can be low in t + 2
  alone).
* In cycle t ``ready`` is low in t + 2 and high from t + 3.
* In cycle t + 1 it is low in t + 2 and t + 3 and high from t + 4.
* In cycle t + 2 it is low from t + 2 and high from t + 5.

From cycle t on this is the row "``rst_n`` asserted in cycle c" of the table,
high again from c + 3 (on silicon c + 3 or c + 4), and ``ready`` never rises
between t + 2 and that cycle.

A request accepted before ``ready`` falls is completed normally, before any
test operation reaches the memory. A March test destroys the contents of every
memory that it tests. The contents of the memory and of the spare rows after a
run, an abort or a reset in mid-run are undefined.

Program
-------

The program is an element table of up to 16 elements that runs once for each
selected background in every pass. The registers PROG and ELEMENT hold it, and
their reset values are March C- on the solid background over every memory, so
a start after reset needs no programming.

An ELEMENT register is a March element or a pause:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - bits
     - field
     - meaning
   * - 31
     - PAUSE
     - 0 for a March element, 1 for a pause
   * - 1:0
     - ORDER
     - March element address order: 0 up, 1 down, 2 either (runs up), 3 refused
   * - 4:2
     - COUNT
     - March element operation count, 1 to 6
   * - 16:5
     - OPS
     - operation k in bits 5 + 2k (1 for a write, 0 for a read) and 6 + 2k (1
       for the inverted background)
   * - 23:0
     - CYCLES
     - pause length in cycles, 1 to 2\ :sup:`24` − 1 (pause only)

A March element applies its COUNT operations, in order, to every word before
moving to the next word. A write writes the background (or its inverse) and a
read expects it. A pause issues no operation for CYCLES cycles, for retention
testing. Bits that the element's kind does not use are ignored. The reset
table, with its register values, is:

.. list-table::
   :header-rows: 1

   * - element
     - March C-
     - value
   * - 0
     - either (w0)
     - ``0x0000_0026``
   * - 1
     - up (r0, w1)
     - ``0x0000_0188``
   * - 2
     - up (r1, w0)
     - ``0x0000_00C8``
   * - 3
     - down (r0, w1)
     - ``0x0000_0189``
   * - 4
     - down (r1, w0)
     - ``0x0000_00C9``
   * - 5
     - either (r0)
     - ``0x0000_0006``

MATS+, March X, March SS (22 operations a word) and retention tests are written
the same way. For example March X is either (w0), up (r0, w1), down (r1, w0),
either (r0), and a retention test adds pauses between a write element and a
read element.

Address order
~~~~~~~~~~~~~

A pass over n words of R rows walks row index and column index with two nested
counters. With ROW_FAST clear the column index runs fastest (column-fast, which
for the array is the word address itself). With ROW_FAST set the row index runs
fastest. An up element starts at row 0, column 0, and a down element visits the
same words in the reverse order. For example with 4 rows of 2 words, column-fast
up visits addresses 0, 1, 2, ..., 7 and row-fast up visits 0, 2, 4, 6, 1, 3, 5, 7.

Backgrounds
~~~~~~~~~~~

Bit j of the background word at row r and column c is:

.. list-table::
   :header-rows: 1

   * - index
     - background
     - bit j
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - r[0] xor c[0] xor j[0]
   * - 2
     - row stripe
     - r[0]
   * - 3
     - column stripe
     - c[0] xor j[0]

In the spare and raw passes the word is C bits and j is the physical column.
In the verify pass the word is D bits and j is the data bit. In the spare pass r
is the spare row s.

Passes
~~~~~~

Each selected memory is tested in up to three passes, each of which runs the
whole table once for every selected background, in background index order:

* the spare pass, over the SR × 2\ :sup:`col_bits` spare words, when SR > 0,
* the raw pass, over every word of the macro,
* the verify pass, over every word with the new record applied, when the raw
  pass saw a fail and the analysis found a repair.

The spare and raw passes see the bare macro and spare rows with no record
applied, and compare all C columns. The verify pass compares the D data bits.

Run
---

A run walks the selected memories in index order. Its cycles are numbered
from the start cycle s (section Start). ``busy`` is high in cycles s + 1
to s + T and low from cycle s + T + 1, and every cycle in between is one slot of
the schedule below. In a slot the controller issues at most one operation.

For memory m, with B selected backgrounds, let the pass length be

  P(n) = B × (Σ over March elements of COUNT × n + Σ over pauses of CYCLES)

The run takes

  T = T_START + Σ over selected m of T_m + T_END

  T_m = T_TAKE + [SR > 0] × (P(SR × 2\ :sup:`col_bits`) + T_PASS) +
  P(2\ :sup:`addr_bits`) + T_ANALYSIS + V × (P(2\ :sup:`addr_bits`) + T_PASS) +
  T_GIVE

where V is 1 when memory m had a verify pass. The slots of T_m come in this
order: TAKE, the spare pass, its drain (T_PASS), the raw pass, ANALYSIS, the
verify pass, its drain (T_PASS) and GIVE. The slots of each phase are numbered
from 0.

.. list-table::
   :header-rows: 1

   * - constant
     - cycles
   * - T_START
     - 2
   * - T_TAKE
     - 4
   * - T_PASS
     - 8
   * - T_ANALYSIS
     - 12
   * - T_GIVE
     - 2
   * - T_END
     - 2
   * - T_ABORT
     - 12

Within a pass the operations fill consecutive slots with no gap, across
operations, words, elements, backgrounds and direction changes, and a pause
fills CYCLES slots with no operation. An operation issued in slot k reaches the
pins of its RAM wrapper in cycle k + 2 (``ce`` high, ``we``, ``addr``, and
``wdata`` for a write). Spare pass operations reach the spare-row wrapper at
spare word index. A verify pass operation whose row is replaced reaches the
spare-row wrapper, and the macro sees nothing in that cycle.

For example, the default run after reset (March C-, solid, three memories, no
fail) takes 2 + (4 + 160 + 8 + 20,480 + 12 + 2) + (4 + 80 + 8 + 2,560 + 12 + 2)
+ (4 + 640 + 12 + 2) + 2 = 23,994 cycles.

A memory is taken in the first TAKE slot t: its ``ready`` is low from cycle
t + 2. It is given back in the first GIVE slot g: its ``ready`` is high again
from cycle g + 4, unless another rule holds it low (section Functional port).

Analysis and repair
~~~~~~~~~~~~~~~~~~~

Every failing read of the raw pass goes to the analysis with its row and its
fail vector over the C columns. The analysis runs one sub-analyzer for each
order in which the memory's SR spare rows and SIO spare IOs can be allocated,
the sequences of SR row steps and SIO IO steps in lexicographic order with an
IO step before a row step. With SR = 2 and SIO = 2 the six orders are IIRR,
IRIR, IRRI, RIIR, RIRI and RRII, numbered 0 to 5.

Each sub-analyzer takes a failing word of row r and fail vector f:

* if r is already replaced by one of its rows, or every set bit of f is a
  column it has named, nothing changes;
* otherwise it takes its next steps in order until the word is covered. A row
  step replaces row r and covers the word. An IO step names the lowest failing
  column of f that it has not named. If its steps run out first, or a row step
  finds no good spare row left, the sub-analyzer has failed.

The spare pass marks a spare row bad when any read of it fails, and a row step
takes the lowest good spare row that is still free. Failing spare IO columns are
named like any other column.

After the raw pass the repair is the successful sub-analyzer that used the
fewest spares (rows plus IOs), the lowest order number on a tie. A memory with
no raw fail gets an empty record, and a memory with no successful sub-analyzer
gets an empty record and the result UNREPAIRABLE. The record is written in slot
REC_SLOT (10) of ANALYSIS, always whole: valid row entry k holds the row of the
k-th spare row (rows replaced in order of allocation go to the good spare rows
in increasing index), and valid IO entry k the k-th column named. Since every
order is tried, a repair is found whenever the failing cells seen by the raw
pass, over every physical column, can be covered by the good spare rows and the
spare IOs.

A record is applied to every functional access and to the verify pass. An
access whose row matches a valid row entry uses that spare row (the lowest
matching entry) and leaves the macro untouched. Data bit d is placed in the
(d + 1)-th physical column that no valid IO entry names, so the named columns
are skipped and the top data bits move into the spare IO columns. Columns that
carry no data bit are written with zero. The same column placement holds in a
spare row, which keeps the layout of the row it replaces. For example, memory 1 with columns 5
and 10 named places bits 0 to 4 in columns 0 to 4, bits 5 to 8 in columns 6 to
9, and bits 9 to 31 in columns 11 to 33.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - result
     - code
     - when
   * - NONE
     - 0
     - not selected, or not finished when the run was aborted
   * - PASS
     - 1
     - the raw pass saw no fail
   * - REPAIRED
     - 2
     - a repair was found and the verify pass saw no fail
   * - UNREPAIRABLE
     - 3
     - no repair was found, or the verify pass failed

A memory's result is written in the last slot of its ANALYSIS when it has no
verify pass, and in the last slot of its verify drain otherwise. Its SPARE_FAIL
bits are written in slot REC_SLOT of its ANALYSIS. A record
whose verify pass failed stays in the collar for diagnosis.

Start
-----

A run starts from one of three sources, in priority order:

1. POST, in the first cycle after the release of ``rst_n`` when
   ``post_enable`` is set, running the reset program.
2. The ``start`` pin, in a cycle in which it is high and was low in the cycle
   before. After ``rst_n`` the cycle before counts as high, so a pin held high
   through a reset starts nothing.
3. An APB write of 1 to START in CTRL, in its access phase.

The cycle s in which a start is taken is its start cycle. A start in a cycle
in which the controller is busy, or in which a start of higher priority is
taken, is refused: an APB START completes with PSLVERR and a pin start sets
PIN_REFUSED in STATUS. The cycle s counts as busy for every APB rule.

At the start the configuration check runs on the program registers. A start
that fails the check does not run: ``busy`` stays low, and from cycle s + 1
STATUS shows DONE, FAIL and the error code ERR, with PASS and ABORTED clear
and PIN_REFUSED as it was. The other result registers keep
their values. A start that passes clears RESULT, SPARE_FAIL, FAIL_MAP, the fail
log and the DONE, PASS, FAIL, ABORTED and ERR bits, which show their cleared
values from cycle s + 1.

.. list-table::
   :header-rows: 1

   * - ERR
     - name
     - the program has
   * - 1
     - ELEMENTS
     - ELEMENTS = 0 or above 16
   * - 2
     - NO_OP
     - a March element with COUNT = 0
   * - 3
     - OP_COUNT
     - a March element with COUNT above 6
   * - 4
     - ORDER
     - a March element with ORDER = 3
   * - 5
     - PAUSE
     - a pause with CYCLES = 0
   * - 6
     - BACKGROUND
     - no background selected
   * - 7
     - MEMORY
     - no memory selected, or a memory at or above ``num_mems``

Only the first ELEMENTS elements are checked. When a program has several
errors the lowest code is shown.

With POST enabled the test bus holds every functional port off after a
controller reset until the POST ends, so no user reads an unrepaired memory.
The hold reaches ``ready`` in the free bits, through the collar's synchronizer,
so with ``rst_n`` asserted in cycle c, ``ready`` of every memory is low from
cycle c + 3, and it rises again in cycle e + 3, where e is the first cycle with
``busy`` low after the POST. A collar released from ``fn_rst_n`` while the
controller is still in reset keeps ``ready`` low. The reset program always
passes the check.

End
---

In cycle s + T + 1 ``busy`` falls, and DONE and one of PASS or FAIL are set.
PASS is set when every selected memory ended PASS or REPAIRED, FAIL otherwise.
``irq`` is high while DONE and IRQ_EN are both set. DONE is cleared by writing 1
to it or by the next start.

Abort
-----

An APB write of 1 to ABORT in CTRL in a cycle a with ``busy`` high in cycles a
and a + 1 aborts the run. No operation is issued in slot a + 1 or later, so the
last operation reaches its RAM wrapper no later than cycle a + 2. Reads already
issued are compared as usual, so FAIL_MAP and the fail log take the reads
issued up to slot a. No record or result is written in slot a + 1 or later.
``busy`` stays high through cycle a + T_ABORT and falls in cycle
a + T_ABORT + 1, with DONE and ABORTED set and PASS and FAIL clear. A memory
taken at the abort is given back in slot a + T_PASS + 1, so its ``ready`` is
high again from cycle a + T_PASS + 5, and its contents are undefined. An abort
in the cycle before a TAKE slot (a = t − 1) takes no memory, but free of the
memory that slot would take is already low in cycle a, so that memory's
``ready`` is low in cycle a + 3, unless another rule keeps it low longer. Every
record is left as it was or as the run wrote it. An abort while idle, in a
start cycle or while a run is already aborting does nothing.

A CTRL write with both START and ABORT set is an abort when busy and does
nothing when idle, and gives no PSLVERR.

Fail log
--------

Every read is compared with its expected word over the pass's width (C bits in
the spare and raw passes, D bits in the verify pass). A read with any mismatch
is a failing read. It sets the memory's bit in FAIL_MAP for its pass and, while
the log has fewer than 8 entries, writes an entry with the memory, pass,
background, element, operation index, address (word address, or spare word
index in the spare pass) and fail vector (bit j set where bit j mismatched).
Entries are kept in the order of the reads. A failing read that finds the log
full adds one to the overflow count, which stops at 65,535. The log is cleared
by a start that passes the check. An entry at or above the count reads as
zero.

Registers
---------

Every register is 32 bits wide. PSTRB must be all ones, and a write with any
other strobe is refused with PSLVERR. An access to an address not listed is
refused with PSLVERR. A write to a read-only register is ignored without error,
and a read of REC_COMMIT returns zero. PREADY is high except while ``rst_n`` is
asserted, so every access completes in its first access cycle. PPROT is
ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - address
     - register
     - access
     - content
   * - 0x000
     - CTRL
     - RW
     - [0] START (write 1, reads 0), [1] ABORT (write 1, reads 0), [8] IRQ_EN
   * - 0x004
     - STATUS
     - RO, W1C
     - [0] BUSY, [1] DONE (W1C), [2] PASS, [3] FAIL, [4] ABORTED, [5]
       PIN_REFUSED (W1C), [11:8] ERR
   * - 0x008
     - RESULT
     - RO
     - [2m+1:2m] result of memory m
   * - 0x00C
     - SPARE_FAIL
     - RO
     - [4m+k] spare row k of memory m failed the spare pass
   * - 0x010
     - FAIL_MAP
     - RO
     - [m] spare pass, [8+m] raw pass, [16+m] verify pass of memory m saw a
       failing read
   * - 0x014
     - CONFIG
     - RO
     - [3:0] ``num_mems``, [4] ``post_enable``, [14:8] W
   * - 0x020
     - PROG
     - RW
     - [4:0] ELEMENTS, [11:8] BACKGROUNDS (bit i selects background i), [12]
       ROW_FAST, [23:16] MEMORIES (bit m selects memory m)
   * - 0x040 + 4e
     - ELEMENT[e]
     - RW
     - element e, for e = 0 to 15
   * - 0x080
     - LOG_COUNT
     - RO
     - [3:0] entries (0 to 8), [31:16] overflow count
   * - 0x084
     - LOG_SEL
     - RW
     - [2:0] entry shown by LOG_TAG, LOG_ADDR and LOG_FAIL
   * - 0x088
     - LOG_TAG
     - RO
     - [2:0] memory, [5:4] pass (0 spare, 1 raw, 2 verify), [9:8]
       background, [15:12] element, [18:16] operation
   * - 0x08C
     - LOG_ADDR
     - RO
     - [15:0] address
   * - 0x090 + 4i
     - LOG_FAIL[i]
     - RO
     - fail vector bits 32i + 31 to 32i, for i = 0 to 2
   * - 0x0A0
     - REC_SEL
     - RW
     - [2:0] memory whose record REC_VALID to REC_IO show and REC_COMMIT writes
   * - 0x0A4
     - REC_VALID
     - RW
     - [3:0] row entry valid, [11:8] IO entry valid
   * - 0x0A8
     - REC_ROW01
     - RW
     - [15:0] row entry 0, [31:16] row entry 1
   * - 0x0AC
     - REC_ROW23
     - RW
     - [15:0] row entry 2, [31:16] row entry 3
   * - 0x0B0
     - REC_IO
     - RW
     - [6:0] IO entry 0, [14:8] entry 1, [22:16] entry 2, [30:24] entry 3
   * - 0x0B4
     - REC_COMMIT
     - WO
     - [0] write 1 to send the staged record to memory REC_SEL

Bits not listed read as zero and are ignored on write. Reset values are zero
except PROG and ELEMENT (the reset program, with MEMORIES selecting every
memory of the configuration) and CONFIG.

While busy, a write to PROG, ELEMENT, REC_VALID, REC_ROW01, REC_ROW23,
REC_IO or REC_COMMIT, or a CTRL write with START set and ABORT clear, is
refused with PSLVERR and changes nothing. In a start cycle the same holds for
PROG, ELEMENT and START, while the record registers and REC_COMMIT are taken.
Writes to CTRL without START, to STATUS, LOG_SEL and REC_SEL are taken at any
time.

Records over APB
~~~~~~~~~~~~~~~~

A record is read and written over the test bus, so software can restore a
repair kept in non-volatile memory. Writes to REC_VALID, REC_ROW01, REC_ROW23
and REC_IO go to a staging record inside the controller, and REC_COMMIT sends
the whole staged record to the collar of memory REC_SEL, which replaces its
record with it at once. Reads of these four registers show the record that the
collar of memory REC_SEL holds, not the staging record. Entries beyond the
memory's SR or SIO read as zero and are dropped by the collar. A commit in
cycle c applies to functional accesses accepted from cycle c + 2 on, and reads
show it from cycle c + 3. A functional access accepted in cycle c + 1 uses the
old or the new record from its acceptance to its answer, never a mix of both.
A write to REC_SEL selects the record shown from the next cycle. A REC_SEL at
or above ``num_mems`` names no memory: REC_VALID to REC_IO read zero and
REC_COMMIT does nothing, without PSLVERR. A row entry matches a row only when
all its 16 bits are equal, so an entry with bits set above the memory's row
bits never matches. An IO entry that names a column at or above C names
nothing, and two valid row entries of the same row use the lower entry.

Because a record write is refused while busy, a commit can never meet a test.
A commit in the same cycle as a pin start is taken first, and the collar holds
the new record before the run's first operation.

Resets
------

A reset of the controller alone (``rst_n``) clears every controller register to
its reset value, ends any run at once and gives every memory back. It moves
each bit of the test bus in one direction only. The free bits fall with POST
enabled and rise without it, and every other bit falls, so each collar sees a
give-back. With ``rst_n`` asserted in cycle c and POST disabled, ``ready`` of
the memory under test, and of a memory whose TAKE slot is c or c − 1, is high
again from cycle c + 3. The ``ready`` of every other memory does not change,
except that on silicon the memory whose TAKE slot is c + 1 can be low in cycle
c + 3 alone (section Functional port). With POST enabled the reset raises the
hold, and every ``ready`` is low from cycle c + 3 until the POST ends (section
Start). The memory under test is left with undefined contents, and so are its
spare rows. A memory whose TAKE slot t is cycle c or c − 1 is not yet under
test, so it keeps its contents. Every record and all functional traffic of the
other memories are untouched, apart from that hold. After the release, POST
runs when enabled. An APB access in the first cycle after the release is served
from the reset values, and with POST enabled that cycle is POST's start cycle.

A record write is on the test bus in the cycle after the slot REC_SLOT of an
analysis, and in the cycle after the access phase of a REC_COMMIT. A
controller reset asserted in that cycle meets the collar's record register as
it loads, and leaves that memory's record undefined: each bit holds its old
value, its written value or zero. For a commit, the functional accesses of that
memory accepted in that cycle and the next one are undefined as well (a write
can land in other columns or rows, and a read returns an undefined word).
After such a reset the record must be written again, by a new run of that
memory (POST does this when enabled) or by repeating the commit. A controller
reset asserted in any other cycle leaves every record as it was.

A reset of collar m alone (``fn_rst_n[m]``) clears its record and its
functional pipeline, so reads accepted and not yet answered are never answered,
and holds its ``ready`` low while it lasts and in the first three cycles after
its release. A test operation that reaches the collar while it is in reset is
dropped. The controller does not see a collar reset: a run goes on, and its
result for that memory is what its reads return. A read whose answer is
registered while the collar's reset is asserted compares an undefined word,
and an APB read of the record of memory m completes with undefined data when
``fn_rst_n[m]`` is asserted during its access phase. A record written by the
analysis after the release is taken as usual. A functional write accepted in
the cycle before ``fn_rst_n[m]`` is asserted leaves the word it addresses
undefined. On silicon the reset meets that write at the RAM pins, so it can
leave another word of the memory or of its spare rows undefined as well.

Neither reset affects the other side. A request on a functional port in the
first cycle after a controller reset is accepted as usual when ``ready`` is
high.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - POST, pin and APB start in one cycle
     - the highest priority is taken, the others are refused
   * - start and abort in one CTRL write
     - abort when busy, nothing when idle
   * - start pin while busy
     - refused, PIN_REFUSED set
   * - record commit or program write while busy
     - PSLVERR, no change
   * - record commit in the cycle of a pin start
     - the commit is taken and reaches the collar before the first operation
   * - functional request in the cycle a memory is taken
     - accepted while ``ready`` is high, completed before the first test
       operation
   * - controller reset while a memory is taken
     - the memory is given back, ``ready`` high again from cycle c + 3 (with
       POST enabled, every port is held from cycle c + 3 instead)
   * - controller reset in the two cycles before a TAKE slot t
     - the memory is not taken, and with POST disabled ``ready`` stays high
       (on silicon it can be low in cycle t + 2 alone after a reset in t − 1)
   * - abort in the cycle before a TAKE slot t
     - the memory is not taken, and its ``ready`` is low in cycle t + 2
   * - controller reset in the cycle a record write is on the test bus
     - that memory's record is undefined (each bit old, written or zero), every
       other record is kept
   * - abort in the last busy cycle of a run, or in a start cycle
     - ignored, the run goes on
   * - write 1 to DONE or PIN_REFUSED in the cycle the bit is set
     - the bit stays set
