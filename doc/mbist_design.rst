Lindsborg memory BIST design
============================

The controller ``lb_mbist`` holds five units and one test bus register. The
register file ``lb_mbist_regs`` decodes APB and holds the program. The sequencer
``lb_mbist_seq`` takes starts, walks memories, passes, backgrounds and elements
and hands one element job at a time to the address generator ``lb_mbist_agen``,
which issues one operation a cycle. The sequencer owns the test bus register.
Every operation also goes to ``lb_mbist_cmp``, which delays its expected word
and tag by the read latency and compares them with the read return. Failing
reads go to the fail log and to the redundancy analysis ``lb_mbist_bira``.

::

    APB --> lb_mbist_regs --prog--> lb_mbist_seq --job--> lb_mbist_agen
                ^   |                 |    ^                 | op
                |   +--commit-------->|    |                 v
                |                     | bus register <-------+------> lb_mbist_cmp
                |                     v                                 |   |
                |               test bus ---> lb_mbist_collar (x N)     |   | fails
                |                                  |  read return ------+   v
                +------------- fail log, records --+-------------- lb_mbist_bira


Every unit takes ``CFG`` (``lb_mbist_cfg_t``) and derives the datapath width
``WIDTH = width(CFG)``. The test bus structs are declared in ``lb_mbist_top``
with that width and reach ``lb_mbist`` and the collars as the type parameters
``bus_req_t`` and ``bus_rsp_t``.

Test bus
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - ``own[m]``
     - memory m is taken by a test
   * - ``free[m]``
     - memory m is neither taken nor held off by the POST hold, and is not
       about to be taken
   * - ``op_valid[m]``
     - a test operation for memory m
   * - ``op_write``
     - the operation is a write
   * - ``op_spare``
     - the operation goes to the spare-row storage at spare word ``op_addr``
   * - ``op_apply``
     - the record is applied to the operation (verify pass)
   * - ``op_addr``, ``op_wdata``
     - word address and write data (``WIDTH`` bits)
   * - ``rec_write[m]``, ``rec``
     - replace the record of memory m
   * - ``rdata`` (response)
     - registered read data of the collar
   * - ``rec`` (response)
     - the collar's record, registered

The four per-memory fields are one bit per memory of ``CFG``, and at most one
bit of ``own``, ``op_valid`` and ``rec_write`` is high. A collar reads only
its own bits, so it decodes no memory number (section Reset crossing). The
controller registers the request once. Each collar registers it again, so an
operation on the bus register input in cycle k drives the RAM wrapper's
pins in cycle k + 2. The wrapper returns read data in cycle k + 3, the collar
registers them into its response (k + 4), and ``lb_mbist_cmp`` registers the
response of the operation's memory (k + 5) and compares in that cycle
(``READ_LAT`` = 5).

Unit ports
----------

The sequencer issues the operation of a slot by registering the agen's
operation into the bus register, and ``lb_mbist_cmp`` sees the same operation
in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - signal
     - from, to
     - meaning
   * - ``prog``
     - regs to seq, agen
     - program registers (``lb_mbist_prog_t``)
   * - ``check_err``
     - regs to seq
     - configuration check of ``prog``, combinational
   * - ``apb_start``
     - regs to seq
     - an APB START accepted in this cycle
   * - ``start_blocked``
     - seq to regs
     - busy, or a start of higher priority taken in this cycle
   * - ``apb_abort``
     - regs to seq
     - an APB ABORT written in this cycle
   * - ``clear_done``, ``clear_refused``
     - regs to seq
     - W1C writes to STATUS
   * - ``status``
     - seq to regs
     - ``lb_mbist_status_t``
   * - ``rec_commit``, ``rec_sel``, ``rec_staged``
     - regs to seq
     - a commit of the staged record to memory ``rec_sel``
   * - ``rec_read``
     - collars to regs
     - record of memory ``rec_sel`` from the bus responses
   * - ``job_valid``, ``job``, ``job_take``
     - seq to agen, agen to seq
     - the next element job (``lb_mbist_job_t``). The agen takes it in the
       cycle it issues the last operation of the current one, or when idle, so
       jobs run back to back
   * - ``job_done``
     - agen to seq
     - the current job issues its last operation (or ends its pause) in this
       cycle
   * - ``flush``
     - seq to agen
     - drop the current job and issue nothing in this cycle (abort)
   * - ``op_valid``, ``op_write``, ``op_spare``, ``op_apply``, ``op_addr``, ``op_data``, ``op_tag``
     - agen to seq, cmp
     - the operation of this cycle, its data (write data or expected read
       word, zero above the pass's width) and its ``lb_mbist_tag_t``
   * - ``fail_valid``, ``fail_tag``, ``fail_vector``
     - cmp to seq, bira
     - a failing read, registered one cycle after its compare
   * - ``log_clear``
     - seq to cmp
     - clear the fail log (a start that passes the check)
   * - ``log_sel``
     - regs to cmp
     - the fail log entry shown on ``log_tag`` and ``log_vector``
   * - ``log_count``, ``log_overflow``, ``log_tag``, ``log_vector``
     - cmp to regs
     - the count, the overflow count and entry ``log_sel``
   * - ``bira_clear``, ``bira_mem``
     - seq to bira
     - start the analysis of memory ``bira_mem`` (its TAKE)
   * - ``bira_fail_seen``, ``bira_repairable``, ``bira_rec``, ``bira_bad_rows``
     - bira to seq
     - the analysis result, final no later than five cycles after the last
       fail of the raw pass reaches the bira

Register file
-------------

``lb_mbist_regs`` is a zero-wait APB4 slave. It holds the program (PROG and
the sixteen ELEMENT words), IRQ_EN, LOG_SEL, REC_SEL and the staged record, and
shows everything else straight from its inputs: the sequencer's status, the
fail log entry that ``log_sel`` picks in ``lb_mbist_cmp`` and the record that
``rec_sel`` picks from the collars' responses. It keeps no copy of a status bit.
A W1C write to DONE or PIN_REFUSED only pulses ``clear_done`` or
``clear_refused``, and the sequencer clears its own bit.

We decode the address one cycle early. In every cycle ``paddr`` is compared
with the 36 listed word addresses, and the one-hot result is registered along
with two summary bits (the address is mapped, and its write is one that a start
blocks). APB holds ``paddr`` from the setup phase through the access phase, so
in the access phase the select already names the word, and read data is an
AND-OR of register bits under a flop. ``prdata`` and ``pslverr`` are still
valid in the access phase, as APB4 expects. The select flops have no reset,
because the setup phase of an access in the first cycle after the release of
``rst_n`` falls in the last cycle of reset. Their value outside an access does not
matter, because every response and strobe is gated by ``psel``, ``penable``
and ``rst_n``. ``pready`` follows ``rst_n``, so no transfer completes while the
controller is in reset.

Writes
~~~~~~

A write is taken only when its address is mapped, PSTRB is all ones and none
of the rules below refuses it. A refused write changes nothing, so a CTRL write
with START refused leaves IRQ_EN as it was.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - write
     - refused when
   * - PROG, ELEMENT, REC_VALID, REC_ROW01, REC_ROW23, REC_IO
     - ``start_blocked``
   * - CTRL with START set and ABORT clear
     - ``start_blocked``
   * - REC_COMMIT
     - BUSY (``status.busy``)
   * - CTRL otherwise, STATUS, LOG_SEL, REC_SEL, read-only registers
     - never

``start_blocked`` is high while the run is busy and in a cycle in which POST or
the pin start is taken. An APB start is the CTRL write itself, so no other APB
write can share its start cycle, and the start cycle counts as busy for every
APB rule without a further term. A commit is refused on BUSY alone because a
commit in the start cycle of a pin start (or of POST) is taken, and the
sequencer must put it on the test bus ahead of the run's first operation.

The strobes to the sequencer (``apb_start``, ``apb_abort``, ``clear_done``,
``clear_refused`` and ``rec_commit``) are combinational from the access phase
of a taken write. ``apb_start`` depends on ``start_blocked`` in the same
cycle, so the sequencer must derive ``start_blocked`` without ``apb_start`` to
avoid a combinational loop. ``apb_abort`` is raised for every taken CTRL write
with ABORT set, including one with START set, and the sequencer ignores it
when idle.

Configuration check
~~~~~~~~~~~~~~~~~~~

``check_err`` is combinational from the program registers. Each of the first
ELEMENTS elements raises its own flag (COUNT of zero or above 6 and ORDER of 3
for a March element, CYCLES of zero for a pause), the flags are ORed over the
table and the lowest code wins. The program cannot change while
``start_blocked`` is high, so the code that the sequencer reads in a start
cycle is the one that governs the whole run.

Timing
~~~~~~

Two paths set the pace at 600 MHz. The read path runs from the select flops
through the AND-OR of 36 words to ``prdata``, and its slowest inputs are
``rec_read`` and the fail log view, which arrive through the record and entry
multiplexers of their own units. The write path starts at ``start_blocked``,
which the sequencer computes in the same cycle, and fans out as the enable of
about 500 register flops.

Sequencer and address generator
-------------------------------

The sequencer (``lb_mbist_seq``) runs the slot schedule of a run, and the
address generator (``lb_mbist_agen``) fills the slots of each pass with
operations. They meet at a one-deep job register. A job is one element of one
pass and one background, and the agen takes the next job in the cycle in which
it issues the last operation (or the last pause cycle) of the current one. The
sequencer always has that job waiting, so a pass lasts exactly the sum of its
jobs and no slot is lost at an element, background or direction change.

Phases
~~~~~~

The sequencer walks the phases below, one slot a cycle. Fixed phases count
their slots down in a 4-bit counter. A pass has no counter of its own and ends
when the agen reports the end of the pass's last job.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - phase
     - slots
     - what happens
   * - START
     - T_START
     - no operation or record reaches the bus, so a commit taken in the
       start cycle lands first. ``free`` of the first memory falls
   * - TAKE
     - T_TAKE
     - ``own`` is set for memory ``mem``, ``bira_clear`` pulses in the first
       slot and the first job of the next pass is prepared
   * - PASS
     - P(n)
     - spare, raw or verify pass, as the agen issues them
   * - DRAIN
     - T_PASS
     - after the spare and verify passes, while the last reads are compared
   * - ANALYSIS
     - T_ANALYSIS
     - record write in slot REC_SLOT (counted from 0), verify decision
   * - GIVE
     - T_GIVE
     - ``own`` is clear and ``free`` of the next selected memory falls
   * - END
     - T_END
     - DONE, PASS and FAIL are written in the last slot
   * - ABORT
     - T_ABORT
     - replaces whatever phase was running

``busy`` is decoded from the phase register, so it is high exactly from s + 1
to s + T. The run length of the default program comes out as in the
specification. Memory 0 takes 4 + 160 + 8 + 20,480 + 12 + 2 slots, memory 1
takes 4 + 80 + 8 + 2,560 + 12 + 2, memory 2 takes 4 + 640 + 12 + 2, and with
the start and end slots the run is 23,994 cycles.

Job feed
~~~~~~~~

The job register is primed with the first job of the coming pass in every slot
of the phase before it except the last. In that last slot ``job_valid`` is
raised, the idle agen takes the job and its first operation goes out in the
first slot of the pass. From then on the sequencer offers the next job
whenever the agen finishes one. The next element is the current one plus one,
and after element ELEMENTS − 1 the walk moves to the next selected background.
A flag registered with each job says whether it is the pass's last, so the
take path holds only a 4-bit increment and the 16-to-1 element mux.

For the verify pass the decision (a raw fail and a repairable result from the
analysis) is registered in slot REC_SLOT, one slot before the first verify job
is offered.

Address generator
~~~~~~~~~~~~~~~~~

At a take the agen loads the element word, the tag template and the
geometry, and registers everything that the following cycles compare against.
A March element steps an operation index and two counters. The inner counter
is the column (column-fast) or the row (row-fast), and the outer one steps when
the inner one wraps. Down elements start at the last row and column and count
to zero. Each counter has an end flag that is registered one step ahead, from a
compare against the value before the end. The job ends when the operation
index, the row and the column are all at their ends, which is an AND of three
flops. A pause loads CYCLES − 1 into a 24-bit down counter with its own
registered end flag.

The background word is built from two masks registered at the take, one of
the pass's width (C, or D in the verify pass) and one of its odd bits (only for
the checkerboard and the column stripe). Per cycle the agen works out one level
bit from row bit 0, column bit 0, the background and the operation's invert
bit, and the word is the level spread over the width mask, XORed with the odd
mask. In the spare pass the row counter is the spare row, so the same logic
gives the spare word index and its background.

For example, with 4 rows of 2 words, a row-fast up element visits rows 0 to 3
with column 0 and then rows 0 to 3 with column 1, and the addresses are 0, 2,
4, 6, 1, 3, 5, 7. A down element visits 7, 5, 3, 1, 6, 4, 2, 0.

Test bus register
~~~~~~~~~~~~~~~~~

The sequencer builds the bus register input field by field each cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - source
   * - ``own[m]``
     - TAKE through the verify drain, or through the abort drain, for the
       memory under test
   * - ``free[m]``
     - neither the next ``own[m]``, nor the next hold, nor a take of memory m
       announced in the last two slots of START or GIVE (``taking``), which an
       abort in the same slot cancels. The hold is a flop of its own that
       resets to ``post_enable`` and clears in the last busy slot of the run
       (or at a start that fails the check)
   * - ``op_valid[m]``
     - the agen's operation of this slot, for the memory under test
   * - other ``op_*``
     - the agen's operation of this slot
   * - ``rec_write[m]``, ``rec``
     - the analysis record in slot REC_SLOT for the memory under test, or a
       commit from the register file to memory ``rec_sel`` while idle

The per-memory bits are decoded from ``mem_q`` (or ``rec_sel``) before the
register, which adds one 3-bit compare and an AND ahead of flops that had
their whole cycle, so the bus stays at one register stage at 600 MHz. The
analysis record is ``bira_rec`` when the raw pass failed and the analysis
found a repair, and the empty record otherwise. Because the hold clears in the
last busy slot s + T, the collars release ``ready`` in cycle s + T + 4, which
is e + 3 for the first idle cycle e. ``free[m]`` falls two slots ahead of
``own[m]`` at a take, rises with the fall of ``own[m]`` at a give-back, and
resets to ``!post_enable``, the value that the hold and ``own[m]`` give in
reset (section Reset crossing). The early fall needs two START or GIVE slots
before every TAKE slot, so ``lb_mbist_seq`` stops elaboration with an error
when T_START or T_GIVE is below 2.

Start, abort and results
~~~~~~~~~~~~~~~~~~~~~~~~

POST is a flop that comes out of reset with ``post_enable`` and clears after
one cycle. The pin edge is decoded against a flop that resets high.
``start_blocked`` is busy, POST or a pin edge, which covers every start that
would refuse an APB START in the same cycle.

An abort is taken when ``apb_abort`` arrives while busy, outside the last busy
slot and outside an abort already running. The agen is flushed in every ABORT
slot, so the last operation is the one of slot a. The memory under test keeps
``own`` for the T_PASS drain slots of the abort and is given back in slot
a + T_PASS + 1, as after a normal drain, so the last reads are never mixed with
functional traffic.

Results are written in the slots that the specification gives, from the
current memory's raw and verify fail flags. These flags and FAIL_MAP are set by
``fail_valid`` and the memory and pass of ``fail_tag``. SPARE_FAIL of a memory
is written from ``bira_bad_rows`` in slot REC_SLOT, masked to its spare rows.
A DONE or PIN_REFUSED write-1-to-clear in the cycle in which the bit is set
loses, so the event is never missed.

Ports added
~~~~~~~~~~~

These signals are not in the unit ports table above. The agen takes its row
order from the job, so it does not read ``prog``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - signal
     - from, to
     - meaning
   * - ``start``
     - pin to seq
     - the start pin
   * - ``busy``
     - seq to top
     - the ``busy`` pin, the same as ``status.busy``
   * - ``job_done``
     - agen to seq
     - the current job issues its last operation or pause cycle in this cycle
   * - ``bus_req``
     - seq to collars
     - the test bus register (``bus_req_t``)

Compare and fail log
--------------------

``lb_mbist_cmp`` sees every operation in the cycle k in which it enters the
bus register. Writes are dropped at once. A read goes down a shift register of
``READ_LAT`` stages with its expected word and tag, and the data stages load
only when a read moves, so an idle or writing run does not toggle them. In
cycle k + 4 the stage holding the read selects the response of memory
``tag.mem`` and registers it, together with the expected word. Both words are
masked to the pass's width on the way into that register (C bits in the spare
and raw passes, D bits in verify), so whatever a collar returns above the width
is never compared. The compare in cycle k + 5 is then just an XOR and an OR
tree, and its result is registered.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - signal
     - cycle
     - meaning
   * - ``fail_valid``
     - k + 6
     - the read issued in cycle k had at least one mismatching bit
   * - ``fail_tag``
     - k + 6
     - its tag, unchanged from the operation
   * - ``fail_vector``
     - k + 6
     - bit j set where bit j mismatched, zero above the pass's width

The fail log is filled from these registers, so an entry shows from cycle
k + 7. It keeps the first 8 failing reads in read order, and every later one
adds one to the overflow count, which stops at 65,535. ``log_clear`` empties
the log and zeroes every entry, so an entry at or above ``log_count`` reads as
zero. A fail in the cycle of ``log_clear`` is dropped, because it belongs to
the run before the start. ``log_sel`` picks the entry shown on ``log_tag`` and
``log_vector``, combinationally.

Redundancy analysis
-------------------

``lb_mbist_bira`` analyses one memory at a time. ``bira_clear`` (the TAKE)
loads the memory's geometry, empties the bad-row map and starts every
sub-analyzer on its own allocation order. Fail events of the spare pass mark
spare row ``addr >> col_bits`` bad. Fail events of the raw pass go down a
five-stage pipeline, one word a cycle with no stall. Fail events of the verify
pass are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - f
     - the fail event arrives from ``lb_mbist_cmp``. The vector is cut into
       groups of 8 bits, each group gives its failing-bit count and the
       positions of its first failing bits, and a prefix scan over the groups
       counts the failing bits below each group. Counts are thermometer coded
       and saturate at LIST + 1.
   * - f + 1
     - the lowest LIST failing columns are gathered from the groups, and
       ``word_many`` is set when the word has more than LIST failing columns
   * - f + 2
     - every sub-analyzer takes the word (the loop)
   * - f + 3
     - the successful sub-analyzers with the fewest spares are found, and the
       lowest order number among them is picked as a one-hot vector
   * - f + 4
     - the picked sub-analyzer's rows and columns are laid out as a record,
       and ``bira_rec`` and ``bira_repairable`` are registered

The result therefore settles in cycle f + 5 after the last raw fail event f,
which is the slot REC_SLOT of ANALYSIS in which the sequencer samples it.
Between fail events the outputs can show a mix of old and new state, and only
a value that has been quiet for five cycles is meaningful.

Allocation orders
~~~~~~~~~~~~~~~~~

The orders of every memory are built at elaboration by a constant function,
which walks the integers below 2\ :sup:`SR + SIO` in increasing order, keeps
those with SR ones and reads each one from its top bit down as the step
sequence (1 for a row step). This gives the lexicographic numbering with an IO
step first. For SR = 2 and SIO = 2 the kept values are 0011, 0101, 0110, 1001,
1010 and 1100, that is IIRR to RRII. At ``bira_clear`` sub-analyzer n loads
order n of memory ``bira_mem`` into a step register, whose bit 0 is the next
step, and the step count SR + SIO. Sub-analyzers at or above the memory's
order count start as failed and are never picked.

Sub-analyzer
~~~~~~~~~~~~

``lb_mbist_bira_sub`` holds its used rows in allocation order, its named
columns in naming order (as column numbers), the remaining steps and a failed
flag. Because a sub-analyzer names at most IOS columns, the lowest IOS
uncovered failing columns of a word are always among its lowest LIST = 2 × IOS
failing columns, and a word with more than LIST failing columns has more
uncovered columns than any IO run can name. So the loop never looks at the
fail vector itself. It compares each listed column with the named ones, ranks
the uncovered ones, and reads the number of IO steps ahead of the next row
step from the step register. Then:

* a word whose row is used, or whose listed columns are all named (and
  ``word_many`` clear), changes nothing,
* a word with u uncovered columns and at least u IO steps ahead names its u
  lowest uncovered columns,
* otherwise the IO steps ahead name that many lowest uncovered columns, and
  the next step must be a row step with a good spare row still free, or the
  sub-analyzer has failed.

The number of good spare rows is registered from the bad-row map, so a row
step only compares its used-row count with it. For example, with SR = 2 and
SIO = 2, a word of row 5 failing in columns 3, 7 and 9 makes order IIRR name
columns 3 and 7 and then replace row 5, while order RIIR replaces row 5 at
once and keeps both IOs.

Record
~~~~~~

The pick takes the successful sub-analyzer with the fewest spares and the
lowest order number on a tie. The k-th row it allocated goes to the k-th good
spare row, using a rank of each spare row among the good ones that is
registered from the bad-row map, and its named columns become IO entries 0
upward. Entries beyond the configuration's spare counts are zero. With no raw
fail, order 0 is successful with no spares, so the record is empty and
``bira_repairable`` is high, and ``bira_fail_seen`` tells the sequencer that no
repair is needed. With no successful sub-analyzer the record is empty and
``bira_repairable`` is low.

Sizes
~~~~~

The sub-analyzers are sized by the largest spare counts in ``CFG``, not by the
package limits.

.. list-table::
   :header-rows: 1

   * - configuration
     - sub-analyzers
     - LIST
     - width
   * - default set
     - 6
     - 4
     - 39
   * - 4 spare rows and 4 spare IOs, 64 data bits
     - 70
     - 8
     - 68

Collar, RAM wrapper and integration
-----------------------------------

A collar sits next to its memory and holds three register stages: its own copy
of the test bus and the functional request register, the access stage that
drives the RAM wrappers, and the read register that answers both ports. Every
access, functional or test, passes the same access stage, so the macro and the
spare-row storage see at most one access a cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - port
     - dir
     - description
   * - ``clk``
     - in
     - the memory's clock
   * - ``rst_n``
     - in
     - the collar's reset (``fn_rst_n[m]`` at the top)
   * - ``fn_req``, ``fn_rsp``
     - in, out
     - functional port (``fn_req_t``, ``fn_rsp_t``)
   * - ``bus_req``, ``bus_rsp``
     - in, out
     - test bus (``bus_req_t``, ``bus_rsp_t``), one request shared by every
       collar and one response per collar

Functional path
~~~~~~~~~~~~~~~

A request accepted in cycle c is held in the request register in cycle c + 1,
when it drives the RAM wrappers. The wrapper returns the word in cycle c + 2,
the collar undoes the column remap and loads the read register, and
``rvalid`` is high with the word in cycle c + 3. Writes take the same path and
return nothing. The read register is shared with the test response because
the access stage never carries two accesses at once.

``ready`` is a flop of its own. An ``lb_sync`` synchronizer takes the
collar's ``free`` bit straight from the bus, and ``ready`` is loaded every
cycle with the synchronizer output ANDed with the inverse of the own bit. For
a TAKE slot t the controller lowers ``free`` from cycle t − 1 and raises own
from t + 1, so in cycle t + 1 the synchronizer output falls as own rises, and
``ready`` falls in t + 2. After a give-back in GIVE slot g, ``free`` is high
from g + 1 and ``ready`` from g + 4. The hold reaches ``ready`` only through
the synchronizer. Own never decides the flop's input alone, because the
synchronizer output is already low whenever own is high (section Reset
crossing). Both ``ready`` and the synchronizer reset low, so the port
refuses requests while the collar is in reset and in the first three cycles
after the release, and a collar released while its controller is still in
reset with POST sees the hold before it could open. The user and the accept
logic read the same flop, so they always agree on acceptance.

The assertion ``a_ready_released`` checks that ``ready`` rises only in a
cycle after the synchronizer output was high and the own bit low,
``a_ready_taken`` that it is low in the cycle after the own bit was set,
``a_ready_held`` that it is low in the cycle after the synchronizer output was
low, and ``a_own_released`` that the synchronizer output is low in every
cycle in which the own bit is high. For example, a controller reset asserted
in cycle t + 1 clears the own bit while the synchronizer output is already
low, so the input of ``ready`` stays low. ``ready`` is low in t + 2 and t + 3
and rises in t + 4, the cycle after the synchronizer shows the ``free`` that
the reset raised.

Sharing the macro
~~~~~~~~~~~~~~~~~

The take and the first test operation are four slots apart, and that is what
keeps the two ports off each other. With TAKE in slot t, ``ready`` is low
from cycle t + 2, so the last request can be accepted in cycle t + 1 and
drives the macro in cycle t + 2. The first operation of the following
pass is issued in slot t + 4 and drives the macro in cycle t + 6. Its read
returns in cycle t + 8, well after the last functional word has gone out in
cycle t + 4. We assert that a test operation and a functional access never
meet in the access stage and that a test operation only arrives while
``ready`` is low.

Test path
~~~~~~~~~

The collar registers its own ``op_valid`` bit and, when that bit is set, the
operation's fields, and drives the RAM wrappers from that copy, so an
operation on the controller's bus register input in slot k reaches the
wrapper pins in cycle k + 2 and its word is in ``bus_rsp.rdata`` in cycle
k + 4. The operation goes to one of three places:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - fields
     - access
   * - ``op_spare``
     - spare-row storage at spare word ``op_addr``, all C columns, no record
   * - ``op_apply``
     - as a functional access, with row match and column remap
   * - neither
     - the macro at ``op_addr``, all C columns, no record

Repair record
~~~~~~~~~~~~~

The collar's own ``rec_write`` bit loads the record register in the next cycle,
with the entries above the memory's spare counts cleared. In the cycle after
that, the applied copy of the record and the per-column selects are loaded
from it. The applied copy is also ``bus_rsp.rec``, so the readback and the
functional path switch to a new record in the same cycle. With ``rec_write``
in the controller's bus register in cycle x, accesses accepted from cycle
x + 1 use the new record and ``bus_rsp.rec`` shows it from cycle x + 2. In the
analysis the record is written in slot 10 of ANALYSIS, so it is in place one
cycle before the first verify operation reaches the pins.

The selects come from the IO entries that name a column. An entry names a
column when it is valid, below C and not a repeat of a lower entry. For
physical column j the write select is the number of named columns below j,
and column j carries data bit j minus that number unless it is named or the
bit is at or above D, in which case it is written with zero. For data bit d the
read select counts the named columns whose index less their rank among the
named columns is at most d. Both counts are sums of at most four compares, so
the selects settle in one cycle, and the datapath is a mux of at most SIO + 1
inputs per bit with registered selects.

For example, memory 1 with columns 10 and 5 named has ranks 1 and 0, so the
read select is 0 for bits 0 to 4, 1 for bits 5 to 8 and 2 from bit 9 on. Bit 9
is read from column 11, and column 11 has write select 2, so it carries bit 9.

A row match compares the row field of the address with every valid row entry,
and the lowest matching entry e wins. The access goes to spare word
e × 2\ :sup:`col_bits` + column, which is the entry index placed above the
column bits, and the macro's ``ce`` stays low. The column remap applies to a
spare row as it does to the macro, so a spare row holds the same column layout
as the row it replaces. Row entries are compared over all 16 bits, so an entry
with bits set above the memory's row field matches no row.

Reset crossing
~~~~~~~~~~~~~~

The controller and the collars share ``clk`` but not their resets. A
controller reset is asserted asynchronously and clears the bus register at
once, so every bus field that it changes can change at any point of a cycle,
while the collar's flops go on sampling it. We arrange the bus so that a
controller reset moves every bit in one direction only, no bit that a reset
moves reaches a synchronizer through a gate, and no collar flop outside a
synchronizer has an input that a reset can move, except in the memory under
test and in a record being written. Then we go through every collar flop that
samples the bus.

Take the first case that the review found: memory 2 is under test with an
operation on the bus, while memories 0 and 1 serve their users. With a shared
memory number, collar 0 decoded ``mem == 0`` while ``mem`` fell from 2 to 0
and ``op_valid`` fell beside it, and could catch a test write. With one bit per
memory, memory 0's ``op_valid``, ``own`` and ``rec_write`` bits are low before
the reset and stay low, so collar 0 sees no change at all.

The second case is the release. With POST enabled a controller reset lowers
``own[m]`` and raises the hold, each from its own flop with its own delay. A
gate that formed ``free`` from the two in the collar could go high for the
skew between them, and a clock edge inside that window would set the
synchronizer's first flop cleanly, so ``ready`` would rise for one cycle in
c + 3 while the hold is set. Two synchronizers, one for each bit, with the
gate behind them, would not help either, because they can resolve in
different cycles and give the same one-cycle pulse. So the controller
registers ``free[m]`` itself, and the collar's synchronizer takes that one
flop output. A reset lowers it with POST and raises it without, where the hold
is never set, and a single edge, either way, is what a synchronizer handles.
The elaboration of ``lb_mbist_top`` checks this structure (section
Integration).

The third case is the take. If ``free[m]`` fell together with the rise of
``own[m]``, the synchronizer would still show the high ``free`` of cycles
t − 1 and t in t + 1 and t + 2, and own alone would hold the input of
``ready`` low. A reset in either cycle would clear own and raise that input
at any point of the cycle, and a reset close to the clock edge could leave
``ready`` metastable, so the user and the accept logic could disagree on a
request. So the controller lowers ``free[m]`` in the last two slots of START
or GIVE, ahead of the TAKE slot t. At the collar ``free[m]`` is low from
cycle t − 1 and the synchronizer output from t + 1, the cycle in which
``own[m]`` rises. In every cycle in which own is high the synchronizer
output is already low, and a reset that clears own leaves the input of
``ready`` low. A reset in t − 1 or t finds own still low and moves at most
``free[m]``, which the synchronizer takes. ``ready`` still falls in t + 2,
and no slot is added to the run.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - collar flop
     - samples
     - why a controller reset is safe
   * - ``ready``
     - ``own[m]``, the synchronizer output
     - ``ready`` loads the synchronizer output AND NOT ``own[m]``. A reset can
       only lower ``own[m]``, which is high from t + 1 to the give-back. In
       all those cycles the synchronizer output is low, so the flop's input is
       low on both sides of the reset, and ``ready`` then rises from the
       synchronizer alone.
   * - ``u_release`` first flop
     - ``free[m]``
     - one controller flop that a reset moves one way only, in any cycle in
       which it differs from its reset value. The first flop of the
       synchronizer may go metastable and has a whole cycle to settle before
       its second flop samples it, so ``ready`` changes at most one cycle
       late (c + 4 for c + 3).
   * - ``test_valid``
     - ``op_valid[m]``
     - stays low for every memory but the one under test. For that memory the
       reset can meet a falling bit, and the access can happen or not.
   * - ``test_write``, ``test_spare``, ``test_apply``, ``test_addr``,
       ``test_data``
     - the operation fields
     - loaded only while ``op_valid[m]`` is set, so only for the memory under
       test, where a torn operation writes an undefined word
   * - ``record``
     - ``rec_write[m]``, ``rec``
     - loaded only while ``rec_write[m]`` is set, so a reset changes no other
       record. A reset that meets the write leaves an undefined record, which
       the specification states.
   * - ``applied``, selects, access and read stages
     - collar flops only
     - not on the bus, but they follow ``record`` and ``test_valid``

The memory under test is the one place where a reset can tear an operation.
Its contents and spare rows are undefined after a controller reset anyway, so
a torn write is harmless, and the specification says so. A half-settled
``test_valid`` cannot reach its user either. Its ``ready`` is low from the take
until cycle c + 3, so ``fn_valid`` is low, and ``read_functional`` is taken from
``fn_valid``, so a test read can never raise ``rvalid``. A torn record write is
harmless in the same way for the analysis write of the memory under test.
``applied`` and the selects are loaded from ``record`` every cycle, so they
agree again two cycles after the reset, before the memory's ``ready`` rises in
cycle c + 3. A commit is different, because its memory may be in use. The
specification makes the record and the two functional accesses that meet
such a reset undefined, since a commit under traffic already moves the
columns under the user.

Near a take the outcome of a reset or an abort depends on the synchronizer
alone. For example, with POST disabled, a reset in t − 1 raises ``free[m]``
in the cycle in which it fell. In simulation ``ready`` stays high, while on
silicon the first flop can take the low, and ``ready`` is then low in t + 2
alone. An abort in t − 1 leaves the same one-cycle low in ``free[m]``, and
``ready`` is low in t + 2 in simulation too. The specification gives the
outcome for every cycle from t − 2 to t + 2 (Lindsborg memory BIST interface
specification, section Functional port).

The lead of ``free`` is exactly the depth of the synchronizer, so the path
from the ``free`` flop to the synchronizer must stay an ordinary timed path.
A false path or a multicycle exception there could let the first flop take
the fall of t − 1 one cycle late, and the synchronizer output would still be
high in t + 1 with own set. A synchronizer cell with a third flop would need
``free`` to fall one slot earlier for the same reason. The metastability
model of ``lb_sync`` (``+lb_sync_random``) delays any change of its input,
including one launched by a clock edge, so ``a_own_released`` fails under it
at a take, and no memory BIST test runs with it.

In the other direction the controller samples the collars' responses, which
a collar reset clears asynchronously. ``lb_mbist_cmp`` registers
``bus_rsp[m].rdata`` only when a read of memory m is at its return stage, and
the mux in front of it is steered by a flop, so a reset of another collar
never reaches it. A reset of the collar under test can tear the word of that
read, whose compare the specification leaves undefined. The record readback
``bus_rsp[m].rec`` reaches ``prdata`` through gates only, so the APB master is
the one that samples it, and the specification makes that read undefined.

RAM wrapper
~~~~~~~~~~~

``lb_mbist_ram`` is a behavioural array in simulation and under ``FORMAL``. A
read in cycle c loads ``rdata`` at the end of the cycle, and a write leaves
``rdata`` as it was. For synthesis the macro instance (``SPARE`` = 0) maps to
the ASAP7 macro of the same size, ``fakeram7_2048x39``, ``fakeram7_256x34`` or
``fakeram7_64x21``. Any other size stops elaboration with an error, so a new
memory set needs a new macro here. The spare-row instance is a flop array with
no reset. The testbench compiles its own fault model under the same module
name in place of this file.

Integration
~~~~~~~~~~~

``lb_mbist_top`` declares the test bus structs with ``WIDTH = width(CFG)`` and
passes them to ``lb_mbist`` and to one collar per memory. It stops elaboration
with an error when ``CFG`` is outside the specification's limits: 1 to 8
memories, ``addr_bits`` 1 to 16, ``col_bits`` at most 4 and below
``addr_bits``, ``data_bits`` 1 to 64, and at most 4 spare rows and 4 spare IOs.
``lb_mbist`` connects its five units by name and picks ``rec_read`` from the
response of memory ``rec_sel``, which the collar has already registered.

``make lint`` and ``make elab`` take ``lb_mbist_top`` as a third build with its
own file list. Elaboration reads the three macros as black boxes from port
declarations kept under ``syn/``, and the build must have no latch. It then
runs ``syn/mbist_sync_inputs.ys`` (section Reset crossing). The script fails
unless the D pin of the first flop of every ``lb_sync`` is driven by the
``free[m]`` flop of the collar's own memory and nothing else, and unless the
D pin of every ``ready`` flop reads the bus only through ``own[m]`` and the
synchronizer output. In the default set the two spare-row arrays hold 896
flops.
