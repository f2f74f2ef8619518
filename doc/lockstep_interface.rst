Lindsborg lockstep comparator interface specification
=====================================================

The lockstep comparator runs two copies of the neurostimulator's controller
core, a main core and a checker core, on the same inputs with the checker a
fixed number of cycles behind. It compares every output of the two cores in
every cycle and lets a request of the main core out to the system only after
that request has been compared. A fault in either core, or in the comparator's
own datapath, therefore stops at the block: no mismatching request or output
level reaches the system, the error shows on a two-rail pair within a fixed
bound, and the cores stay isolated until they are reset. Before the cores run,
the comparator tests itself by flipping every compare bit in turn.

The block is ``lb_lockstep``, generic in its port structs, and
``lb_lockstep_top`` is the reference integration with concrete structs. It
needs nothing of the logic BIST or the memory BIST. Everything runs on one
clock, ``clk``, at 600 MHz.

This document gives what is seen at the ports and registers of
``lb_lockstep_top``. A cycle is one period of ``clk``, and "cycle c" is the
period that starts with the c-th rising edge. A register written in cycle c
shows its new value from cycle c + 1.

Configuration
-------------

``lb_lockstep`` and ``lb_lockstep_top`` take one parameter, ``CFG`` of type
``lb_lockstep_cfg_t`` (package ``lb_lockstep_pkg``). Each limit is checked at
elaboration.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - field
     - default
     - meaning
   * - ``delay``
     - 2
     - N, the number of cycles the checker runs behind the main core, 1 to 4
   * - ``queue_depth``
     - 8
     - Q, the number of requests that can be accepted and not yet handed to
       the system, N + 4 to 16
   * - ``group_bits``
     - 16
     - the width of a compare group, 8 to 32
   * - ``max_outstanding``
     - 16
     - the number of requests that can be accepted and not yet answered, 1
       to 255

The compare word has W = ``$bits(req_t)`` + ``$bits(side_t)`` bits, and it is
split into G = ceil(W / ``group_bits``) groups. W must be at most 255 and G at
most 32. Bit b of the compare word is bit b of ``{side, req}`` (the request
channel in the low bits), and group g holds bits g·``group_bits`` up to
(g + 1)·``group_bits`` − 1, the last group being shorter when W is not a
multiple. In ``lb_lockstep_top`` W = 78, and the default configuration gives
G = 5 (the last group has 14 bits).

Port structs
------------

``lb_lockstep`` takes three struct types as parameters. The block reads only
the fields named here, and every other field is carried and compared as it is.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - type
     - required fields
     - meaning
   * - ``req_t``
     - ``valid``
     - the core's request channel. A request is accepted in a cycle in which
       ``valid`` and ``ready`` are both high. The payload is every other
       field.
   * - ``rsp_t``
     - ``ready``, ``rvalid``
     - every input of the core: the request channel's ``ready``, the response
       with ``rvalid`` and its payload, and any other input (interrupts). The
       system returns exactly one response for every request it accepts, in
       order, and the core cannot refuse a response.
   * - ``side_t``
     - none
     - every core output outside the request channel, a level in every cycle

``lb_lockstep_top`` uses ``lb_lockstep_bus_req_t`` (``valid``, ``write``,
``addr[31:0]``, ``wdata[31:0]``, ``be[3:0]``, 70 bits),
``lb_lockstep_bus_rsp_t`` (``ready``, ``rvalid``, ``rdata[31:0]``, ``error``,
``irq[7:0]``) and ``lb_lockstep_side_t`` (``level[7:0]``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - port
     - direction
     - meaning
   * - ``clk``
     - in
     - clock, 600 MHz
   * - ``rst_n``
     - in
     - block reset, active low, asserted asynchronously and released
       synchronously to ``clk``
   * - ``core_reset_req``
     - in
     - core reset request, a level from the safety manager or the PMU,
       asynchronous to ``clk``
   * - ``main_rst_n``, ``chk_rst_n``
     - out
     - resets of the main and checker cores, active low, each from a flop
   * - ``main_req``, ``main_side``
     - in
     - the main core's request channel and side-band outputs
   * - ``chk_req``, ``chk_side``
     - in
     - the checker core's
   * - ``main_rsp``, ``chk_rsp``
     - out
     - every input of the main and checker cores
   * - ``sys_req``, ``sys_side``
     - out
     - the compared request channel and side-band outputs towards the system
   * - ``sys_rsp``
     - in
     - the system's ``ready`` for ``sys_req``, its responses and interrupts
   * - ``err``, ``err_n``
     - out
     - two-rail error pair, ``err`` = 1 and ``err_n`` = 0 for an error
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - APB4 slave (``lb_lockstep_apb_req_t``, ``lb_lockstep_apb_rsp_t``)

The payload of ``sys_req`` is meaningful only while ``sys_req.valid`` is high.

Operation
---------

While the cores run, the compare sees two registered words in every cycle: the
main core's request channel and side-band outputs of cycle t, delayed, and the
checker's of cycle t + N. Both words are compared bit for bit in every cycle,
in reset as in operation, so a request is compared with its payload and so is
every cycle with ``valid`` low. A group's flag is the OR of its bit
differences, registered, so the flags of the words of main cycle t are known in
cycle t + N + 2.

A request accepted from the main core in cycle t is pushed into the queue at
the end of cycle t + N + 2 when no flag is set in that cycle and the block is
not contained. The stored copy is the checker's, which was equal at the
compare. When the queue is empty and the release register is free or handed
over in that cycle, the push loads the release register directly, so the
request is presented on ``sys_req`` in cycle t + N + 3. Otherwise it waits in
the queue, and requests leave in the order they were accepted. The release
register is loaded from the head of the queue at the end of every cycle in
which it is free or handed over (``sys_req.valid`` and ``sys_rsp.ready`` both
high).

``sys_side`` is a register. It is loaded at the end of cycle t + N + 2 with
the checker's side-band outputs compared there, when no flag is set in that
cycle and the block is not contained, so it shows the main core's cycle t
outputs in cycle t + N + 3. Otherwise it holds. It is loaded in reset and
during the self-test by the same rule.

Flow control
~~~~~~~~~~~~

``main_rsp.ready`` is a register. A request counts as in the queue from its
acceptance until it is handed to the system or dropped, and as open from its
acceptance until its response reaches the response register (whether it is
delivered or discarded) or it is dropped. ``main_rsp.ready`` is high in cycle
x + 1 exactly when, counting the events of cycle x:

- ``main_rst_n`` is high and the block is not contained in cycle x + 1,
- fewer than Q requests are in the queue, and
- fewer than ``max_outstanding`` requests are open.

A request is dropped when it is not pushed at its compare, when a queue error
flushes it (section Errors), or when the release register is cleared by a
parity error. A dropped request is never handed to the system, and no response
is awaited for it.

With a ready system one request a cycle is sustained when
Q ≥ N + 4 and ``max_outstanding`` ≥ N + L + 5, where L ≥ 1 is the number of
cycles from the cycle a request is handed to the system to the cycle its
response is on ``sys_rsp``. The defaults sustain full rate up to L = 9.

Responses
~~~~~~~~~

``sys_rsp`` is registered once at the block's boundary, and that one register
(the response register) feeds both cores. ``main_rsp`` is the response
register with ``ready`` replaced by the block's ``ready`` and ``rvalid``
cleared for a response that is discarded or dropped. ``chk_rsp`` is
``main_rsp`` delayed by N cycles. An interrupt or response on ``sys_rsp`` in
cycle y therefore reaches the main core in cycle y + 1 and the checker in
cycle y + N + 1.

A response in the response register is the response of the oldest request
handed to the system and not yet answered. It is discarded, and ``rvalid`` is
low to both cores, when ``main_rst_n`` has been low in any cycle after the
cycle that request was accepted, up to and including the current cycle. A
response that arrives when no request awaits one is a protocol error: it is
dropped and sets PROTOCOL_ERROR, and nothing else changes.

Error pair and containment
--------------------------

A set flag while the compare is armed is a mismatch. From the cycle after a
mismatch the block is contained: no request is pushed any more (requests that
reach their compare are dropped), ``main_rsp.ready`` stays low, ``sys_side``
holds, and the error pair shows an error. Requests already in the queue or the
release register were compared clean and are still handed to the system, and
their responses are delivered, so the system's handshake stays legal.

A mismatch in a core output of main cycle t (or of checker cycle t + N) sets
the flags in cycle t + N + 2 and shows on the error pair from cycle t + N + 3.
The mismatching request is never handed to the system. ``err`` and ``err_n``
come from two flops computed separately from the flags. They are
complementary while the comparator is sound, so a stuck rail can be seen.

The compare is armed from the first cycle in which ``main_rst_n`` is high
after a self-test passed, up to the start of the next self-test. It stays
armed while the cores are held in reset, so the last requests before a core
reset are compared as usual.

The block leaves containment only at the start of a self-test, which also
clears the error pair. The sticky status bits and the syndrome stay.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - error
     - outcome
   * - mismatch
     - contained and error pair from the next cycle. MISMATCH is set. When
       MISMATCH was clear, SYNDROME takes the flags of that cycle. COUNT
       counts every armed cycle with a flag set, including the cycles after
       the first, and stops at 65,535.
   * - queue error
     - an entry read from the queue with a byte parity error, or whose stored
       write pointer (with its wrap bit) differs from the read pointer. An
       entry is read in every cycle in which the queue holds one and the
       release register is free or handed over. The entry is not loaded into
       the release register, and it and every entry behind it are dropped, as
       is a request that reaches its compare in that cycle, so nothing from
       that entry on is ever handed to the system. Contained and error pair
       from the next cycle, QUEUE_ERROR set.
   * - release or side-band parity error
     - the release register and the ``sys_side`` register keep a byte parity
       and are checked in every cycle. A parity error in the release register
       holds ``sys_req.valid`` low in that same cycle, and the request in it
       is dropped with the queue behind it and a request that reaches its
       compare in that cycle. A parity error in ``sys_side``
       leaves the register as it is and drops nothing, and the parity is taken
       afresh from the register at the end of that cycle, so the error is seen
       in that one cycle and a later flip is seen again. Both are queue
       errors: contained and error pair from the next cycle, QUEUE_ERROR set.
   * - self-test failure
     - see section Self-test. SELFTEST_FAIL is set, the cores stay in reset,
       and the error pair shows an error from the next cycle.
   * - protocol error
     - a response with no request awaiting it. It is dropped and
       PROTOCOL_ERROR is set. No containment, no error on the pair.
   * - injection
     - an APB write to INJECT flips one compare bit for one cycle (section
       Registers). It is a mismatch like any other.

Any single flipped bit of a stored queue entry, of the release register or of
the ``sys_side`` register is seen. A stuck bit of the queue's write or read
address is seen at the first read of an entry that was written to, or read
from, the wrong place.

Resets and self-test
--------------------

Block reset
~~~~~~~~~~~

While ``rst_n`` is low both core resets are low, ``main_rsp.ready`` and
``sys_req.valid`` are low, the error pair shows no error (``err`` = 0,
``err_n`` = 1), every register of the block is at its reset value and the
response register and both delay lines hold zeros. The system is reset with
the block. PREADY is low while ``rst_n`` is low.

Let cycle r be the first cycle after the release of ``rst_n``. The cores stay
in reset and the compare is not armed. An APB access in cycle r is served from
the reset values. The self-test starts in cycle b = r + N + 2, unless
``core_reset_req`` is seen high first, and ``main_rst_n`` rises in cycle
r + N + W + 5 when it passes.

Core reset
~~~~~~~~~~

``core_reset_req`` passes a two-flop synchronizer. When it is sampled high at
the edge that starts cycle e, it is seen in cycle s = e + 1:

- ``main_rst_n`` is low from cycle s + 1, and ``main_rsp.ready`` is low from
  cycle s + 1. The last request the block accepts is one accepted in cycle s.
- ``chk_rst_n`` is ``main_rst_n`` delayed by N cycles on both edges, so it is
  low from cycle s + N + 1. The checker finishes the main core's last N
  cycles before it is reset too, and the two compare words stay aligned
  through the reset. A core output that differs from its reset value raises
  no flag.
- Requests accepted up to cycle s are compared and handed to the system as
  usual. The responses of all of them are discarded (section Responses).
- The sticky status, the syndrome and the count are kept.

When ``core_reset_req`` is sampled low at the edge that starts cycle e', it is
seen low in cycle f = e' + 1. The self-test starts in cycle b, the first cycle
with b ≥ f + 1 and b ≥ a + N + 2, where a is the first cycle of the current
low period of ``chk_rst_n`` (a = s + N + 1 for a core reset of running cores,
and a = r after a block reset). The second rule lets the main side's delay
line and both compare registers hold reset words before the walk starts. A
request that lasts long enough (e' ≥ e + 2N + 2) therefore gives
``main_rst_n`` high from cycle e' + W + 5 after a passing self-test (83 cycles
for ``lb_lockstep_top`` with N = 2). A one-cycle request (e' = e + 1) gives
b = e + 2N + 4.

A request that is seen high again before ``main_rst_n`` rises stops the
self-test, and the cores stay in reset. The self-test starts again after the
request falls, by the same rule.

Self-test
~~~~~~~~~

In cycle b the block leaves containment and the error pair is cleared, so
STATUS.CONTAINED and ``err`` are low from cycle b + 1. The
walk flips compare bit i on the checker side, ahead of its input register, in
cycle b + i, for i from 0 to W − 1, and flips nothing in cycle b + W. The
flags of cycle b + i + 2 must be exactly the flag of the group that holds bit
i, and the flags of cycle b + W + 2 must all be clear. When every check passes,
``main_rst_n`` is high from cycle b + W + 3, and ``chk_rst_n`` from cycle
b + W + N + 3. ``main_rsp.ready`` can be high from cycle b + W + 3, so a
request in the first cycle after the release is accepted.

At the first failing check, in cycle b + i + 2 (i = W for the last check), the
walk stops, SELFTEST_FAIL is set, the first failing bit i is recorded, the
error pair shows an error and the block is contained from the next cycle. Both
cores stay in reset until a later core reset request runs the self-test again.

Flags raised during the self-test are neither mismatches nor counted.

Registers
---------

Every register is 32 bits wide. PSTRB must be all ones, and a write with any
other strobe is refused with PSLVERR. An access to an address not listed is
refused with PSLVERR. A write to a read-only register is ignored without error.
PREADY is high except while ``rst_n`` is low, so every access completes in its
first access cycle. PPROT is ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 15 10 65

   * - address
     - register
     - access
     - content
   * - 0x000
     - STATUS
     - RW1C, RO
     - bit 0 MISMATCH, bit 1 QUEUE_ERROR, bit 2 SELFTEST_FAIL, bit 3
       PROTOCOL_ERROR (sticky, a write of 1 clears). Bit 8 CONTAINED, bit 9
       RUNNING (``main_rst_n`` is high), bit 10 SELFTEST (the walk runs), bit
       11 ERR (the value of ``err``), all read-only.
   * - 0x004
     - SYNDROME
     - RO
     - bits G−1:0, the group flags of the first mismatch since MISMATCH was
       last clear
   * - 0x008
     - COUNT
     - RO
     - bits 15:0, the number of armed cycles with a flag set, stopping at
       65,535
   * - 0x00C
     - SELFTEST
     - RO
     - bit 0 DONE (a self-test has passed or failed since the block reset, a
       self-test stopped by a request has not), bit 1 PASS
       (the last one passed), bits 15:8 FAIL_BIT (the first failing bit of
       the last failing self-test, W for the check without a flip)
   * - 0x010
     - INJECT
     - WO
     - bits 7:0 BIT. A write flips compare bit BIT for one cycle. Reads as
       zero.
   * - 0x014
     - CONFIG
     - RO
     - bits 2:0 N, bits 12:8 Q, bits 21:16 ``group_bits``, bits 31:24
       ``max_outstanding``
   * - 0x018
     - SIZE
     - RO
     - bits 7:0 W, bits 13:8 G

Writing 1 to MISMATCH also clears SYNDROME and COUNT. The sticky bits, the
syndrome and the count are cleared by ``rst_n`` only otherwise, and a core
reset leaves them.

An INJECT write completed in cycle c is taken when STATUS.RUNNING is high and
STATUS.CONTAINED is low in cycle c and BIT < W. It flips bit BIT on the
checker side in cycle c + 1, so the flags are set in cycle c + 3, the error
pair shows an error from cycle c + 4 and SYNDROME names the group of BIT. Any
other INJECT write is refused with PSLVERR and changes nothing.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - a mismatch and a core reset request seen in one cycle
     - both take effect: the block is contained and the error pair set, the
       cores are reset as usual, and the self-test clears containment and
       the pair. MISMATCH stays set.
   * - a response in the response register in cycle s, the cycle the reset
       request is seen
     - delivered to the main core, and to the checker N cycles later, because
       both still run in those cycles. A response in cycle s + 1 or later
       for a request accepted up to cycle s is discarded.
   * - an INJECT write during the self-test, in reset or while contained
     - refused with PSLVERR
   * - a queue error on the entry that would be loaded into the release
       register in a cycle in which the release register is handed over
     - the request handed over is released as usual (it was accepted earlier),
       the entry read is dropped with every entry behind it
   * - a write of 1 to MISMATCH in a cycle with a new mismatch
     - MISMATCH stays set, SYNDROME takes the new flags and COUNT restarts at
       1
   * - a write of 1 to another sticky bit in the cycle it is set again
     - the bit stays set
   * - a real mismatch in the cycle flipped by an injection
     - one mismatch, whose syndrome holds the injected group and the groups
       of the real difference. The flip never cancels a real difference on
       the same bit, and the mismatching request is not handed to the system.
   * - a request accepted in cycle s, the cycle the reset request is seen
     - compared and handed to the system as usual, its response discarded
   * - a queue error in cycle b, the cycle the self-test starts
     - the block stays contained and the error pair shows an error. The
       self-test runs as usual.
   * - a core reset request seen in a cycle of the self-test with a check
     - the walk stops. A failing check in that cycle still counts as a
       self-test failure (SELFTEST_FAIL, FAIL_BIT, containment and the error
       pair). A passing last check does not: the cores stay in reset, and
       DONE and PASS are unchanged.
