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
