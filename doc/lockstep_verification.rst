Lindsborg lockstep comparator verification
==========================================

Gate-level tests
----------------

``make gls-lockstep`` (part of ``make gls``) runs two tests on the netlist that
``make synth-lb_lockstep_top`` writes, which has the default configuration
(N = 2, Q = 8, 16-bit groups, ``max_outstanding`` 16, so W = 78 and G = 5).
The netlist is the one before placement, simulated in zero delay, so these
tests check the mapped logic and its reset, not its timing.

The first test runs in Verilator with the flops starting at random values.
The sequential cells come from ``lb_gls_cells.sv`` and the rest from the
platform's models, as in the memory BIST's gate-level test, because Verilator
evaluates the library's UDP flops with a race. Two copies of the testbench's
behavioural core (``lb_ls_tb_core``) run as main core and checker. The harness
computes its expected values from the cycle rules of the Lindsborg lockstep
comparator interface specification and does not use the reference model. The
netlist has no internal names to force, so the fault is made at the ports: in
one cycle in which the main core presents a request and ``main_rsp.ready`` is
high, the harness inverts address bit 10 of that request (compare bit 46, in
group 2).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - phase
     - stimulus and checks
   * - block reset
     - ``rst_n`` is raised a little after the edge that starts cycle r, as
       in the lockstep testbench. ``main_rst_n`` must rise in exactly
       r + N + W + 5 (r + 85) and ``chk_rst_n`` N cycles later. SELFTEST
       must read DONE and PASS, STATUS only RUNNING, and CONFIG and SIZE the
       configuration.
   * - full rate
     - 400 cycles with a system that is always ready and answers 4 cycles
       after each handover. A request must be accepted in every cycle and
       handed to the system exactly N + 3 = 5 cycles after its acceptance.
   * - random traffic
     - 3,000 cycles with ``sys_rsp.ready`` high in 3 of 4 cycles, response
       latencies of 1 to 12 cycles (above 9 the open limit stops the cores
       now and then), an interrupt in 1 of 64 cycles and a bus error in 1 of
       32 responses.
   * - mismatch
     - the fault in main cycle t, then a system stall of 8 cycles, so clean
       requests are still queued when the block contains. 300 cycles later
       STATUS must read 0xB01 (MISMATCH, CONTAINED, RUNNING, ERR), SYNDROME
       0x4 and COUNT 1. An INJECT write must be refused with PSLVERR, and a
       write of 1 to MISMATCH must leave STATUS 0xB00 with SYNDROME and
       COUNT cleared.

In every cycle from the release of ``rst_n`` the harness checks that:

- every ``sys_req`` with ``valid`` high is, in full, the oldest request
  accepted before cycle t that has not been handed over, so nothing from the
  mismatching request on reaches the system,
- ``sys_side`` shows the main core's side-band outputs of cycle c − N − 3, and
  from cycle t + N + 2 on those of cycle t − 1,
- ``main_rsp`` carries the previous cycle's ``sys_rsp`` (``rvalid``, read
  data, bus error, interrupts) and ``chk_rsp`` equals ``main_rsp`` of N
  cycles earlier,
- the error pair shows no error up to cycle t + N + 2 and an error from cycle
  t + N + 3 on, and ``main_rsp.ready`` is low from cycle t + N + 3 on,
- ``main_rsp.ready`` and ``sys_req.valid`` are low until ``main_rst_n``
  rises, and neither core reset falls again.

At the end every clean request must have been handed over and answered, and
at least one of them handed over while the block was contained.

The second test runs Icarus with the platform's own cell models. ``rst_n`` and
``core_reset_req`` start at X and every other input is known. Icarus cannot
read ``lb_lockstep_pkg``, so the cores are a small plain-Verilog model
(``lb_gls_lockstep_core.sv``) with reset outputs that are not zero. The
system's ``ready`` comes from an LFSR, each handover is answered 3 cycles
later, and interrupts come now and then. After the block reset SIZE is read,
an INJECT of bit 5 at r + 1,200 contains the block, and a 10-cycle core reset
request at r + 1,500 runs the self-test again, during which an INJECT write
must be refused. From the assertion of ``rst_n`` on, ``main_rst_n``,
``chk_rst_n``, ``ready`` and ``rvalid`` of ``main_rsp`` and ``chk_rsp``,
``sys_req.valid``, ``err``, ``err_n``, PREADY and PSLVERR must be known at
every falling edge. The run must also show X on them before the reset, more
than 1,000 handovers, ``err`` high after the injection and low at the end, two
releases of ``main_rst_n`` and STATUS 0x201 at the end.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test (``make gls-lockstep``)
     - result
   * - self-test, traffic and a mismatch (Verilator)
     - pass. ``main_rst_n`` at r + 85, ``chk_rst_n`` at r + 87. 400 full-rate
       requests, each handed over in exactly 5 cycles. 2,634 requests
       accepted, 2,630 handed over (4 of them while contained) and 2,630
       responses delivered, 4 dropped from the mismatching one on, ``err``
       from t + 5. 3,867 cycles, 27,590 checks.
   * - reset from X (Icarus)
     - pass. 3,003 cycles checked from the reset on, none with an unknown
       control output. 1,912 handovers, two core releases.

Both harnesses were also run once against hand-edited copies of the netlist
to see that they fail: ``err`` tied low fails the first test at cycle
t + N + 3, and the ``err`` flop without its reset fails the second. Not
covered at gate level: a core reset in the Verilator test, queue, release and
side-band parity errors, the self-test failure, the protocol error and any
configuration but the default.

Proofs
------

``make formal`` runs six SymbiYosys proofs of the whole ``lb_lockstep`` at
small sizes. Each property is written as one-expression assertions in the
harness ``dv/formal/lb_fv_lockstep_block.sv``, and the same properties run as
concurrent assertions in the test ``ls_fv_twins``, which drives six copies of
the harness in Verilator on random stimulus for 200,000 cycles.

The harness gives the block free cores and a free system. While a core runs,
its request channel and side-band outputs are free inputs, so the checker can
differ from the main core in any bit and any cycle. A core in reset shows one
reset word, chosen freely at the start and the same for both cores. The
system's ``ready``, its responses (including ones that no request awaits) and
the block reset and core reset request are free too, with ``rst_n`` low in the
first cycle. The structs are small: ``req_t`` is ``valid`` and a 2-bit
payload, ``rsp_t`` is ``ready``, ``rvalid`` and one data bit, and ``side_t``
has 1, 2 or 6 bits. Groups are 8 bits wide and Q = N + 4.

The harness keeps the main core's words of the last N cycles and compares
each with the checker's word N cycles later. A request is kept when that
compare and every earlier one in the same run of the main core matched,
because a mismatch contains the block until the next self-test. Requests are
followed by their payload. The main core gives a marker value, chosen freely
at the start, to at most one accepted request per block reset, and in the
pair proof a second value to at most one later request. This relies on the
block treating the payload as opaque, which it does apart from its parity,
and the parity always matches when nothing is upset.

.. list-table::
   :header-rows: 1
   :widths: 17 43 16 13 11

   * - proof
     - what it shows
     - configuration
     - reach
     - time
   * - ``lockstep_release``
     - The marked request reaches ``sys_req`` at most once, only after its
       compare, and only when the checker's request N cycles after the main
       core's was the same.
     - N = 2, W = 5
     - full (PDR)
     - 30 to 100 s
   * - ``lockstep_order``
     - The marked request is handed to the system at most once and only
       when kept, so nothing from a mismatch on is released before the next
       self-test and nothing is duplicated.
     - N = 2, W = 5
     - full (PDR)
     - 40 to 129 s
   * - ``lockstep_order_pair``
     - With two marked requests, the second is handed over once, only when
       kept, and never while a kept first one is still waiting, so a kept
       request is never lost or overtaken.
     - N = 1, W = 4
     - bounded, depth 25
     - 25 to 37 s
   * - ``lockstep_credit``
     - Counted by the rules of section Flow control of the specification,
       the requests in the queue never exceed Q and the open ones never
       exceed ``max_outstanding``.
     - N = 1, W = 4, ``max_outstanding`` = 2
     - full (PDR)
     - 63 to 84 s
   * - ``lockstep_error``
     - A difference in main cycle t of a running main core shows as ``err``
       high and ``err_n`` low in cycle t + N + 3, and the two rails always
       differ.
     - N = 2, W = 5
     - full (PDR)
     - 4 to 5 s
   * - ``lockstep_selftest``
     - ``main_rst_n`` rises only after ``chk_rst_n`` has been low for
       N + W + 5 cycles and the request has been seen low for W + 4, and only
       when in each cycle b + i of the walk no group but that of bit i
       differed and nothing differed in cycle b + W. Here the checker may
       show any word while it is in reset, as a broken checker would.
     - N = 2, W = 9, G = 2
     - full (PDR)
     - 19 to 22 s

The times are those of two runs of ``make formal``, because PDR times vary
from run to run. The pair proof is bounded
because PDR did not close it in 400 s and BMC past depth 26 does not fit in
the 300 s limit. With ``rst_n`` low only in cycle 0, the cores are released in cycle 11
at the earliest and the first handover comes in cycle 15, so depth 25 covers
about ten cycles of traffic with backpressure but no core reset. The credit
proof did not close at N = 2 within 600 s and is run at N = 1.

Each proof was checked against a planted fault in a copy of the RTL, run as a
BMC of depth 30 (25 for the pair proof), and each failed it: pushes that
ignore the flags (release), a release register that is never freed (order),
a push that passes the queued entries (pair), ``ready`` that admits one open
request too many (credit), an error pair that is never set (error) and a
walk whose checks never fail (self-test). ``ls_fv_twins`` fails on the first
and the last of these too.

The test ``ls_fv_twins`` runs each harness in the configuration of its
proof. The checker copies the main core's word N cycles later with a
one-bit fault now and then, and the self-test harness's checker shows a
wrong bit in reset now and then. The test fails when a harness sees no
handover, no release of the cores or no mismatch, or when a marked request
never reaches the system.

Not covered by the proofs: APB is held idle, so injection and the clearing
of STATUS are not exercised, and nothing is upset, so queue, release and
side-band parity errors are not. The self-test proof checks a necessary
condition of a pass, not that a fault on the flipped bit itself fails the
walk. That the error pair rises for no other reason than a mismatch was
tried as a property and did not close within 400 s, so it was left out.
