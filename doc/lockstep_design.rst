Lindsborg lockstep comparator design
====================================

The block is built from five units under ``lb_lockstep``, with
``lb_lockstep_top`` as the reference integration. Everything is on ``clk`` and
``rst_n``, except the checker core's reset, which is a delayed copy of the main
core's. The Lindsborg lockstep comparator interface specification gives every
cycle that is seen at the ports, and this document explains how the units
produce it.

.. code-block:: text

      main_req, main_side                       chk_req, chk_side
             |                                         |
     +-------v-----------------------------------------v-------+
     | lb_lockstep_cmp                                         |
     |  main input register   walk flip -> XOR -> chk_word_q   |
     |  lb_lockstep_delay (N) injection -> XOR -> inject_word_q|
     |  grouped XOR compare of the main word with each copy    |
     |  OR of both compares, registered flags --> err, err_n   |
     +-----+------------------------+----------------+---------+
           | flags                  | checker word   |
     +-----v-------+         +------v----------------v--+        sys_req, sys_side
     | lb_lockstep |-------->| lb_lockstep_queue        |-------------->
     | _ctrl       | allow,  |  credit ready, FIFO with |<-- sys_rsp.ready
     |  reset, self| held    |  parity and pointers,    |
     |  test, state|<--------|  release and side regs,  |
     +--^----+-----+ errors  |  open and awaited counts |
        |    |               +--------------------------+
        |    | main_rst_n --> lb_lockstep_delay (N) --> chk_rst_n
     +--+----v-----+
     | lb_lockstep |<-- APB       sys_rsp --> response register --> main_rsp
     | _regs       |                                 \--> lb_lockstep_delay (N) --> chk_rsp
     +-------------+

Pipeline
--------

The main core's word (``{main_side, main_req}``) is registered at the input of
``lb_lockstep_cmp`` (stage 0) and passes an ``lb_lockstep_delay`` of N stages,
so the main compare word of cycle x is the main core's word of cycle
x − N − 1. The checker's word is registered twice, in the same cycle: once
XORed with the walk flip of the self-test (``chk_word_q``) and once XORed with
the injection flip (``inject_word_q``), both from ``lb_lockstep_ctrl``. The
checker compare words of cycle x are therefore the checker's word of cycle
x − 1. Each copy is XORed with the main compare word bit by bit (``diff`` and
``inject_diff``), each group of each compare is ORed, and the two group vectors
are ORed into the registered group flags (``flags_q``). The injection compare
counts only while the compare is armed. An accept bit (``main_req.valid`` and
``ready``) travels beside the main word through the same stages but is not
compared. A registered copy of ``chk_word_q`` is kept for one more cycle, so
``lb_lockstep_queue`` sees in one cycle the flags, the accept bit and the
checker's word of the same compare.

Self-test and injection
~~~~~~~~~~~~~~~~~~~~~~~

A flip makes the two compare words differ on one bit, so a healthy compare
flags that bit's group two cycles later. The catch is that a flip also cancels
a real difference on the same bit. Say the main core drives bit 58 wrong in
the very cycle that software injects on bit 58. With one checker register
carrying the flip, the flipped checker bit equals the main core's wrong bit, no
flag is raised, and the queue is handed a word that matches the faulty
request. We avoid this by giving each kind of flip its own checker copy.

The walk flips ``chk_word_q`` only. This is the register the queue takes its
word from, so the self-test exercises every bit of the register, its XOR and
its group's OR tree before the cores run. The walk runs with the compare not
armed, so the injection compare plays no part in it, and a walk check sees
exactly the flags of ``diff``.

An injection flips ``inject_word_q`` only. In the injected cycle
``inject_diff`` flags the group of the injected bit, or ``diff`` does when the
cores really differ on that bit, so the group's flag is raised in either case.
A real difference anywhere else still shows in both compares, and SYNDROME then
holds every group involved. For example, an injection on bit 58 in a cycle in
which the cores also differ on bit 5 sets SYNDROME to 0x09 (groups 3 and 0 with
16-bit groups). The word pushed into the queue never carries an
injected flip, and because a flag is always set in an injected cycle, the
request compared there is dropped as a mismatch. Outside the injected cycle
the two compares see the same difference, so a fault that blinds one of them
is covered by the other. The injection compare is checked at run time by the
injection itself, and the walk compare by every self-test.

Units and ports
---------------

lb_lockstep_delay
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``data_t``
     - type
     - the word carried
   * - ``DEPTH``
     - parameter
     - number of stages, at least 1
   * - ``RESET_VALUE``
     - parameter
     - the value of every stage in reset
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``data_in``
     - in
     - the word
   * - ``data_out``
     - out
     - the word of ``DEPTH`` cycles earlier, from the last stage

The stages are ``stage_q[0]`` (loaded from ``data_in``) to
``stage_q[DEPTH-1]``. Three instances are used: the main compare word
(``u_cmp.u_main_delay``), the checker's inputs (``u_chk_rsp_delay``) and the
checker's reset (``u_ctrl.u_chk_rst_delay``, reset value 0).

lb_lockstep_cmp
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``WIDTH``, ``DELAY``, ``GROUP_BITS``
     - parameter
     - W, N and ``group_bits``. G = ceil(W / ``GROUP_BITS``).
   * - ``main_word``, ``chk_word``
     - in
     - the two cores' words of this cycle (W bits each)
   * - ``main_accept``
     - in
     - a main request is accepted in this cycle
   * - ``walk_flip``
     - in
     - W bits, at most one set, XORed into the checker's word ahead of
       ``chk_word_q``
   * - ``inject_flip``
     - in
     - W bits, at most one set and never together with ``walk_flip``, XORed
       into the checker's word ahead of ``inject_word_q``
   * - ``armed``
     - in
     - flags of this cycle are mismatches, and the injection compare of this
       cycle counts
   * - ``fault``
     - in
     - an error other than a mismatch is seen in this cycle (queue error,
       self-test failure)
   * - ``clear``
     - in
     - clear the error pair at the end of this cycle (self-test start). A
       mismatch or ``fault`` in the same cycle sets the pair instead.
   * - ``flags``
     - out
     - G registered group flags
   * - ``accept_cmp``
     - out
     - the accept bit of the compare that set ``flags``
   * - ``word_cmp``
     - out
     - ``chk_word_q`` of the compare that set ``flags`` (a register)
   * - ``err``, ``err_n``
     - out
     - the error pair, two flops

Internal names used by tests: ``main_in_q`` (stage 0), ``u_main_delay``,
``chk_word_q`` (checker compare register of the walk and the queue), ``diff``
(its W XOR outputs), ``inject_word_q`` and ``inject_diff`` (the same for the
injection) and ``flags_q``. The ``err_n`` rail is computed from its own
inverted copy of the flags (``flags_n_q``), so that synthesis shares no gate
between the two rails.

The assertions of ``lb_lockstep_delay`` and ``lb_lockstep_cmp`` check that
every stage and compare register carries its word unchanged, which a planted
upset breaks on purpose. A fault-injection run therefore passes the plusarg
``+lb_lockstep_upsets``, which turns those checks off and keeps the others
(at most one flip bit, and the error pair set and cleared by its inputs).
The same plusarg turns off the queue's checks that every read finds its
stored pointer and that the in-queue count matches the entries
(``a_read_pointer_match``, ``a_queued_count``), the checker reset line's
checks in ``lb_lockstep_ctrl``, and the check that ``chk_rsp`` is ``main_rsp``
of N cycles earlier (``a_checker_delayed`` in ``lb_lockstep``).
Note that ``$assertoff`` with a scope argument turns off every assertion in
Verilator 5.052.

lb_lockstep_queue
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``req_t``, ``side_t``
     - type
     - the request channel and side-band structs
   * - ``DEPTH``, ``MAX_OUTSTANDING``
     - parameter
     - Q and ``max_outstanding``
   * - ``allow``
     - in
     - from ``lb_lockstep_ctrl``: ``ready`` may be high in the next cycle
       (``main_rst_n`` high and not contained in the next cycle)
   * - ``held``
     - in
     - ``main_rst_n`` is low in this cycle (the value of its flop)
   * - ``main_valid``
     - in
     - ``main_req.valid``
   * - ``ready``
     - out
     - registered ``ready`` to the main core
   * - ``push_valid``
     - in
     - ``accept_cmp``: a request reaches its compare
   * - ``push_ok``
     - in
     - no flag is set and the block is not contained in this cycle
   * - ``push_req``, ``push_side``
     - in
     - the checker's request and side-band words of that compare
   * - ``sys_req``, ``sys_side``
     - out
     - from the release register (``valid`` gated by its parity check) and
       the side-band register
   * - ``sys_ready``
     - in
     - ``sys_rsp.ready``, the system's ready for ``sys_req``
   * - ``rsp_valid``
     - in
     - ``rvalid`` of the response register
   * - ``rsp_deliver``
     - out
     - the response in the response register goes to the cores
   * - ``queue_error``
     - out
     - a queue, release or side-band error is seen in this cycle
   * - ``protocol_error``
     - out
     - a response arrived with none awaited, in this cycle

``lb_lockstep_queue`` flushes itself on its own queue error, and drops every
push while ``push_ok`` is low. Internal names used by tests: ``entry_q`` (the Q
stored entries), ``write_addr`` and ``read_addr`` (the storage indices decoded
from the pointers), ``release_q`` and ``side_q``.

lb_lockstep_ctrl
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``WIDTH``, ``DELAY``, ``GROUP_BITS``
     - parameter
     - W, N and ``group_bits``
   * - ``core_reset_req``
     - in
     - asynchronous, synchronized inside by ``lb_sync``
   * - ``main_rst_n``, ``chk_rst_n``
     - out
     - core resets, ``main_rst_n`` from a flop and ``chk_rst_n`` from
       ``u_chk_rst_delay``
   * - ``flags``
     - in
     - registered group flags
   * - ``err``
     - in
     - the ``err`` rail of ``lb_lockstep_cmp``, shown as STATUS.ERR
   * - ``queue_error``, ``protocol_error``
     - in
     - from ``lb_lockstep_queue``
   * - ``walk_flip``, ``inject_flip``
     - out
     - to ``lb_lockstep_cmp``, the walk's one-hot flip register and the
       registered decode of a taken INJECT write
   * - ``armed``, ``fault``, ``clear``
     - out
     - to ``lb_lockstep_cmp``
   * - ``allow``, ``held``, ``push_ok``
     - out
     - to ``lb_lockstep_queue``
   * - ``inject``, ``inject_bit``
     - in
     - from ``lb_lockstep_regs``: a taken INJECT write in this cycle
   * - ``inject_ok``
     - out
     - an INJECT write would be taken in this cycle (RUNNING and not
       contained)
   * - ``clear_status``
     - in
     - the four sticky bits to clear at the end of this cycle, from a STATUS
       write
   * - ``status``
     - out
     - ``lb_lockstep_status_t``: sticky bits, live bits, self-test result,
       syndrome and count

lb_lockstep_regs
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``CFG``, ``WIDTH``
     - parameter
     - the configuration and W, for CONFIG and SIZE
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - APB4 slave
   * - ``status``
     - in
     - from ``lb_lockstep_ctrl``
   * - ``inject_ok``
     - in
     - from ``lb_lockstep_ctrl``
   * - ``inject``, ``inject_bit``
     - out
     - a taken INJECT write
   * - ``clear_status``
     - out
     - the sticky bits written with 1 in a STATUS write

lb_lockstep
~~~~~~~~~~~

The block holds the response register (``rsp_q``) and the checker's input
delay line (``u_chk_rsp_delay``), checks every limit of ``CFG`` and the
widths at elaboration, and instantiates ``u_cmp``, ``u_queue``, ``u_ctrl`` and
``u_regs``. ``lb_lockstep_top`` instantiates it as ``u_lockstep``.

``rsp_q`` takes the whole ``sys_rsp`` word in every cycle and is cleared only
by ``rst_n``. ``main_rsp`` is ``rsp_q`` with ``ready`` replaced by the queue's
registered ``ready`` and ``rvalid`` ANDed with ``rsp_deliver``, and
``u_chk_rsp_delay`` (N stages, reset value zero) turns ``main_rsp`` into
``chk_rsp``. The checker therefore gets the main core's ``ready`` and the
discard decision too, N cycles later, and no field of either core's inputs
comes from anywhere but ``rsp_q``. The compare words are ``{main_side,
main_req}`` and ``{chk_side, chk_req}``, and the accept bit is
``main_req.valid`` AND ``ready``. The queue gets the checker's request and
side-band words back by splitting ``word_cmp`` at ``$bits(req_t)``.

Elaboration stops with an error when ``delay`` is outside 1 to 4,
``queue_depth`` outside N + 4 to 16, ``group_bits`` outside 8 to 32,
``max_outstanding`` is zero, W is above 255 or G above 32. The assertions at
the end of ``lb_lockstep`` check that ``rsp_q`` is ``sys_rsp`` of the cycle
before, that ``main_rsp`` equals ``rsp_q`` in every field but ``ready`` and
``rvalid`` and never shows an ``rvalid`` that ``rsp_q`` does not hold, that
``chk_rsp`` is ``main_rsp`` of N cycles earlier (and zero in the first N
cycles after ``rst_n``), that ``main_rsp.ready`` is low whenever
``main_rst_n`` is low, and that ``rst_n`` low holds ``main_rsp.ready``,
``sys_req.valid`` and both core resets low.

Timing paths
------------

Most ports of ``lb_lockstep_top`` end at or start from a flop. The core words
land in the compare input registers (``main_in_q``, and ``chk_word_q`` and
``inject_word_q`` behind one XOR each with their flip), ``sys_rsp`` lands in
``rsp_q``, and ``sys_req``, ``sys_side``, the error pair and both core resets
come out of flops. The exceptions are short. ``main_rsp.rvalid`` passes the discard
decision, a few gates behind the awaited counts, ``sys_req.valid`` passes the
parity check of the release register, ``sys_rsp.ready`` decides the hand-over
of the release register, and the APB port is answered in the access cycle.
Inside, the compare stage is an XOR of two compare registers and an OR tree
of at most 32 inputs per compare, then one OR of the two compares into
``flags_q``.

Three paths are the longest at 600 MHz. ``main_req.valid`` enters the credit
logic of ``lb_lockstep_queue`` (the accept bit, the open and queued counts and
the next ``ready``), which starts late because the core's request comes out of
its own logic. The APB access runs from ``paddr``, ``pwrite`` and ``pwdata``
through the registered select and the refusal check of INJECT to ``prdata``
and ``pslverr`` in the same cycle. The longest path between flops is the queue
read check: the head entry picked by ``read_addr``, its parity tree and pointer
compare, and the queue error that drops the entry and gates the write enables
of every storage entry.

.. list-table:: ``make synth-lb_lockstep_top``, ASAP7, 600 MHz, default configuration, before placement
   :header-rows: 1
   :widths: 45 55

   * - figure
     - value
   * - cells
     - 6,524, of them 1,646 flops (1,638 with asynchronous reset and the 8 APB
       select flops without)
   * - area
     - 1,096.6 µm²
   * - worst setup slack, slow corner
     - +264.3 ps, ``main_req.valid`` to the open count of the queue (14 cells)
   * - worst setup slack between flops, slow corner
     - +554.0 ps, ``read_addr`` to a storage entry (24 cells, buffers
       included)
   * - worst hold slack, fast corner
     - +21.4 ps, ``sys_rsp`` to ``rsp_q``, with ideal clocks and so only
       indicative
   * - unconstrained endpoints
     - ``apb_rsp.pready``, which follows ``rst_n``, whose path is cut before
       clock tree synthesis. Once ``syn/lockstep_reset_timing.tcl`` has
       dropped that cut, ``check_setup -verbose`` on the same netlist reports
       nothing.

These figures are from ``syn/report.tcl`` after ``make synth`` with the flow's
``NUM_CORES`` at 2.

``make pnr-lb_lockstep_top`` routes the block clean at both corners. Hold
repair after clock tree synthesis adds 1,412 hold buffers, because the input
minimum delays of 30 ps credit none of the neighbours' clock insertion delay,
and syn/pnr_report.tcl reads the routed result with the extracted parasitics.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, area
     - 8,838, 1,281.2 µm²
   * - worst setup slack
     - +69.0 ps at WC, +407.4 ps at BC
   * - worst hold slack
     - +30.9 ps at WC, +19.7 ps at BC
   * - router DRC violations, unrouted nets
     - 0, 0
   * - unconstrained endpoints (``check_setup``)
     - none
   * - threads, wall time
     - 2, 37 min, on a machine shared with two other layout runs

Physical design constraints
---------------------------

``syn/lb_lockstep_top.mk`` and ``syn/lb_lockstep_top.sdc`` set up the stock
OpenROAD flow on ASAP7 with the whole block in one run and no macros. The
clock is 1,667 ps, mapped at the slow corner and timed at the slow and fast
corners. Every port has its own maximum and minimum delay.

.. list-table::
   :header-rows: 1
   :widths: 32 14 14 40

   * - ports
     - maximum
     - minimum
     - reason
   * - ``main_req``, ``main_side``, ``chk_req``, ``chk_side``
     - 50%
     - 30 ps
     - they come out of the cores' logic late in the cycle
   * - ``main_rsp``, ``chk_rsp``
     - 50%
     - 0
     - the cores' logic needs most of the cycle after its inputs
   * - ``sys_rsp``, ``sys_req``, ``sys_side``, ``apb_req``, ``apb_rsp``
     - 30%
     - 30 ps, outputs 0
     - the system's interconnect and the APB master, as on the other blocks
   * - ``err``, ``err_n``
     - 30%
     - 0
     - read by the safety manager's flops
   * - ``main_rst_n``, ``chk_rst_n``
     - 50%
     - 0
     - each drives a core's reset tree, released in step with ``clk``
   * - ``core_reset_req``
     - 0, path at most one period
     - 0, hold cut
     - asynchronous into ``lb_sync``
   * - ``rst_n``
     - 30%
     - 30 ps
     - cut before clock tree synthesis, timed from then on

The input minimum delay of 30 ps is the fastest clock-to-output of a library
flop at the fast corner, because any input can come straight from a
neighbour's flop. It credits none of the neighbours' clock insertion delay, so
hold repair after clock tree synthesis may have to pad every input path that
ends in a flop. ``core_reset_req`` has no clock relation to ``clk``, so its
input delays are zero, and the path from the pin to the first synchronizer
flop is bounded to one period by ``set_max_delay``. The specification counts
every core reset from the edge at which the synchronizer samples the request,
so a sample one edge late only moves that count, and the bound keeps a long
route from adding a further edge. Hold is cut on that path because a late
sample is already allowed for. This is the form ``lb_field`` uses for
``pmu_gnt`` and ``pmu_abort``, and it leaves the flop's D pin timed.
``rst_n`` reaches the asynchronous pin of every flop.
``syn/lockstep_buffer_trees.tcl`` builds its fanout tree after the floorplan,
so that placement does not buffer it as one chain, and
``syn/lockstep_reset_timing.tcl`` drops the false path before clock tree
synthesis, so that recovery and removal are timed from there on.
