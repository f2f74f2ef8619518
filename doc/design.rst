Lindsborg-LBIST design
======================

This page describes how the block is built inside. What is seen at the ports
and registers is specified in the Lindsborg-LBIST interface specification, and
this page does not repeat it. Read that first.

Units
-----

``lb_core`` holds every unit and is shared by both builds. A generate on
``CFG.mfg`` adds the manufacturing parts: the TAP and JTAG bridge, the
decompressor and the compactor, placed in ``lb_core``, and the MODE, COMP_MASK
and signature registers inside ``lb_acc``. ``lb_field`` ties the manufacturing
ports of ``lb_core`` off and ``lb_mfg`` brings them out.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - unit
     - job
   * - lb_acc
     - APB4 slave and register file. The program registers reset to ``CFG.post``.
   * - lb_seq
     - start arbitration, golden compare, status, fail lock and POST retry,
       with three submodules: the periodic timer (``lb_seq_timer``), the
       configuration check (``lb_seq_check``, a three-stage pipeline on the
       program registers) and the pattern and interval counters with the
       weight schedule and the pattern descriptor (``lb_seq_sched``)
   * - lb_pwr
     - PMU synchronizers, request and grant, timeout, kill path, the CUT control
       output flops (test mode, scan enable, clock enables, reset), isolation
       and the exit sequence
   * - lb_occ
     - cycle counters of the pattern period and every timing strobe
   * - lb_prpg
     - 64-bit PRPG, phase shifter, weighting and the weighting register
   * - lb_hold
     - hold LFSR and hold decision register, the chain-input register
       (``cut_req.si``) and the scan-output gate flop (``cut_req.so_gate``)
   * - lb_cmp
     - chain-output register, length and X masks, MISR, interval signatures

The manufacturing build adds four modules:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - module
     - job
   * - lb_tap
     - IEEE 1149.1 state machine, instruction register, IDCODE, BYPASS, STATUS
       and REGACC data registers, TDO on the falling edge of ``tck``
   * - lb_jtag_bridge
     - four-phase handshake of one register access between ``tck`` and
       ``clk``, the abandon report after a ``clk``-domain reset, and the
       snapshot handshake of the STATUS bits
   * - lb_decomp
     - 32-bit ring fed by the four channel inputs and its phase shifter to the
       chain inputs
   * - lb_compact
     - XOR of the samples that ``lb_cmp`` has masked with COMP_MASK into four
       registered channel outputs

Wrappers: ``lb_sync`` (two-flop synchronizer), ``lb_rst_sync`` (asynchronous
assert, synchronous release), ``lb_iso_cell`` (output clamp) and
``lb_clk_gate`` (latch-based clock gate). The seed, weight, mask and golden
tables are flops, because none is large enough for a RAM macro.

In simulation ``lb_sync`` can model a first flop that resolves late. With the
plusarg ``+lb_sync_random``, an input that has changed since the last edge is
taken one edge late with probability one half, drawn with ``$urandom`` so that
the test seed fixes it. The new value therefore shows one cycle later than
nominal, never later and never as a value that was not at the input. The model
sits under ``ifndef SYNTHESIS``, so Yosys and the synthesis flow see the plain
two flops. The tests listed with a ``_meta`` suffix run with it on.

Timing strobes
--------------

``lb_occ`` works one cycle ahead of the ports. Each of its outputs is a flop
gated by ``kill``, which clears every strobe while the kill lasts, from the
cycle in which it reaches the CUT controls, so that ``lb_cmp`` never samples a
CUT in reset. A strobe high in cycle t makes its consumer's flop change at edge
t+1, so the effect is seen in cycle t+1. Cycle numbers below are those of the
Lindsborg-LBIST interface specification, section Pattern timing (cycle 0 is the
first test-mode cycle, T0(p) is the first cycle of load p and Ts = T0(p) + s·D
is the first cycle of shift period s).

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - strobe
     - high in cycle
     - consumer action
   * - ``run_start`` (lb_pwr)
     - −1
     - lb_occ starts, lb_hold clears ``si`` and engages ``so_gate``, lb_pwr raises test mode in cycle 0
   * - ``prep``
     - T0(p) − 3, p = 0..N
     - lb_prpg, lb_hold and lb_cmp take the pattern descriptor ``pat`` (reseed, weight set, unload fields)
   * - ``advance``
     - Ts − 2
     - weighting register and hold decision register load from the current LFSR states, and both LFSRs step
   * - ``shift_load``
     - Ts − 1
     - chain-input register loads (``si`` changes in Ts), chain-output register samples ``so``
   * - ``se_next``, ``clk_en_*_next``
     - t − 1
     - lb_pwr output flops take them for cycle t, unless killed
   * - ``so_release``, ``so_engage``
     - one cycle before the change
     - lb_hold's gate flop
   * - ``unload_done``
     - X0 − 1
     - lb_pwr starts the exit, lb_hold clears ``si`` and ``so_gate``
   * - ``chan_strobe`` (compressed)
     - Tj − 2 of every period, and X0 − 2
     - the tester's channel inputs are sampled into the ring and ``chan_out``
       is read, an output of ``lb_occ`` that leaves the block directly

For load 0, ``prep`` is in cycle 21, ``advance`` in 22 and ``shift_load`` in 23.
The PRPG is loaded with the seed at edge T0 − 2, the weighting register takes
f(S_0) at edge T0 − 1 while the PRPG steps to S_1, and ``si`` shows the bit of
shift 0 from T0. The pattern consumes exactly L steps.

Pattern descriptor
------------------

``lb_seq`` keeps ``pat`` (``lb_pat_t``) and the values selected for it
(``pat_seed``, ``pat_hold_seed`` and ``pat_unload_mask``) stable in flops
before each ``prep``, and updates them for the next load in the cycles after
it. The load side names the pattern being loaded (``reseed`` on the first
pattern of an interval, ``interval``, ``wset``, and ``final_load`` for the
final unload). The unload side names the pattern being unloaded
(``unload_valid`` is clear on load 0, ``unload_first`` clears the MISR,
``unload_last`` produces a signature). The shortest legal pattern period is 12
cycles (L = 1, D = 2, W = 10), so there is time for the counters and the
schedule.

``final_load`` is the one exception. It describes the load in progress, so it
rises in the cycle after the prep of the final load and holds until the next
start. ``lb_prpg`` and ``lb_hold`` read it as a level (the final unload shifts
zeros and the LFSRs stand still), and ``lb_occ`` samples it two cycles after
each prep, to end the run with ``unload_done`` instead of a window.

Signature compare
-----------------

``lb_cmp`` absorbs each sample in the cycle after ``shift_load`` and raises
``sig_valid`` for one cycle after the last sample of an unload marked
``unload_last``. ``lb_seq`` compares the signature with the golden value of
that interval, which a register selects ahead from the count of signatures
already compared, and records the result in the next cycle. The final
interval is therefore recorded by cycle X0, well before the isolation decision
in cycle X0 + RERESET + ISO_HOLD − 1.

``keep_isolation`` from ``lb_seq`` tells ``lb_pwr`` whether isolation must stay
on at the end of the current power window: it is the fail lock, except that a
run that completes with no mismatch will clear the lock at its DONE.

Kill path
---------

``pmu_abort`` and ``pmu_gnt`` each pass an ``lb_sync``. While armed (from the
grant until ``pmu_req`` falls) the synchronized abort, or the synchronized
grant low, feeds the D inputs of the CUT control output flops in ``lb_pwr``
directly, with no other register between. ``kill`` is also given to the other
units as a registered level, which stops ``lb_occ`` and clears ``lb_hold``.
``lb_cmp`` and the compare in ``lb_seq`` are not stopped, so a signature whose
last sample was taken is still compared.

Clock gating
------------

``lb_prpg``, ``lb_hold`` and ``lb_cmp`` run on ``clk_data``, gated by
``run_active`` from ``lb_seq``. ``run_active`` rises when a start is accepted
and falls when DONE is set, so the gate is open well before ``run_start`` and
until after the exit has cleared ``si`` and ``so_gate``.

Compressed mode
---------------

In compressed mode ``lb_occ`` starts every load with P_INIT = 8 fill periods
with no shift edge, and raises ``chan_strobe`` in every period, in the cycle
that holds ``advance`` in a shift period. ``lb_decomp`` clears its ring at
``prep`` and steps it at each strobe, and ``lb_hold`` takes its phase-shifter
output instead of the weighted bits, with no holding. ``lb_cmp`` exports each
sample to ``lb_compact``, masked by the chain lengths and by COMP_MASK in
place of the X mask, and keeps its MISR still. The PRPG and hold LFSR keep stepping,
which costs a little power but keeps the weighted pipeline unchanged.

Register file
-------------

``lb_acc`` completes every APB access in its access phase, so a read has one
cycle from the clock edge to ``prdata``. We keep the address decode out of that
cycle by doing it in the setup phase. APB holds ``paddr`` from the setup phase
on, and the JTAG address is held while its slot is pending, so the next access
address (``addr_next``) is known one cycle ahead. It is registered as
``addr_q``, and at the same edge its match against the address of every
readable word is registered as a one-hot word select, ``read_sel_q``.

Every readable word has one entry in ``read_words`` and one select flop: the
17 named registers, then the seed, hold seed, X mask, weight plane, golden and
signature tables, 93 words in all. The read data is the OR of every word ANDed
with its select bit, and the access is mapped when any select bit is set. For
example, a read of SEED_HI[2] at 0x114 sets one select bit at the edge that
ends the setup phase, and in the access phase ``prdata`` is bits [63:32] of
that seed through one AND-OR level. An unaligned address, the free fourth word
of a weight set and, in the field build, MODE, COMP_MASK and the signatures
match no word, so they read zero and get ``pslverr``.

The same select gives the access error and the old value that a write merges
with under its byte strobes. The write itself still decodes ``addr_q`` after the
edge, because the register it loads has the whole cycle. The select flops have
no reset, like ``addr_q``, because a setup phase may fall in the last cycle of
a reset.

Register access from JTAG
-------------------------

``lb_jtag_bridge`` holds the REGACC payload of an update in ``tck`` flops and
passes a request through ``lb_sync`` to ``clk``. The ``clk`` side takes
the payload when it sees the request, waits for a cycle without an APB access
phase, performs the access on ``lb_acc``'s second port and raises the
acknowledge, which crosses back. The request falls and then the acknowledge,
so one access is in flight at a time, which is all a JTAG scan can issue.

The edge that leaves Update-DR loads the payload and raises the request
together, because a tester may stop ``tck`` in Run-Test/Idle right after it
and an access must not wait for an edge that never comes. The payload needs no
head start. ``clk`` copies it at least two ``clk`` periods after that edge,
behind the request's synchronizer, and the one-``clk``-period bound on every
crossing path (see Physical design) has settled it a period before. Only an
update that comes while ``tck`` still sees the acknowledge of the access before
it waits in ``TCK_WAIT`` until that falls. A scan meets this only when the
access before ended in the last three edges before the update, and the request
then rises at most three edges late.

A ``clk``-domain reset needs its own handshake, because the access handshake
alone cannot tell ``tck`` about it. Take an Update-DR in ``TCK_WAIT``: the
reset clears the old acknowledge, ``tck`` sees it fall as if the access before
had ended normally, and raises a fresh request that ``clk`` would serve after
the reset. So the reset sets ``report_q``, which crosses to ``tck``, and the
``clk`` side stays in ``CLK_REPORT`` and serves nothing until it sees
``tck``'s echo ``report_ack_q`` high and the request low. ``tck`` echoes the
report as it sees it. While it sees the report or its echo, ``tck`` drops the
request of the access in flight and takes no new one, and each of those
accesses waits in ``TCK_ABANDON`` until the report has gone and then reads
RESULT 3. The ``tck`` side makes RESULT 3 itself, so ``clk`` never answers an
old request after a reset, and each access gets at most one acknowledge. A
second reset that comes while the echo is still high is answered by the same
echo, which is safe because ``tck`` takes no access through the whole of it.

The response registers (``response_result_q``, ``response_data_q``) have no
reset, and load only when ``clk`` finishes an access. A reset therefore never
changes them while an acknowledge that it cut short is still crossing, and
``tck`` takes either the finished access's own result or, if it sees the
report first, RESULT 3.

A TAP reset drops the request at once. ``clk`` may still take it, perform it
and raise and drop the acknowledge within seven ``clk`` cycles, which the TAP
hides behind the IR and DR scans that a new access needs. The acknowledge
synchronizer resets to 1 on ``trst_n`` and the report synchronizer too, so
that ``tck`` waits for the true levels of both before it raises a request.

The STATUS bits take one more handshake of the same kind, kept running all the
time. ``tck`` raises ``status_request_q`` whenever it has seen the acknowledge
low. The ``clk`` side loads all seven bits into ``snapshot_q`` in the cycle in
which it raises ``status_acknowledge_q``, and loads nothing more until the
request has fallen and risen again, so ``snapshot_q`` is steady whenever
``tck`` may be looking at it. ``tck`` samples ``snapshot_q`` on every edge into
two flops and, when it sees the acknowledge, copies the sample into
``status_view_q`` if both agree, then drops the request. The TAP captures
``status_view_q``, so a capture always holds one ``clk`` cycle of status. We
need the agreement check only around a ``clk``-domain reset. The reset clears
the acknowledge and sets ``snapshot_q`` to the reset status at once, and an
acknowledge that was already crossing can let ``tck`` sample the snapshot as it
changes. The two samples then differ, the copy is skipped, and the next round
brings a fresh one. A round takes at most 8 ``tck`` plus 8 ``clk`` periods.

Physical design
---------------

Each build is laid out whole in the OpenROAD flow on ASAP7 from its own config
and SDC in ``syn/`` (``lb_field.mk`` with ``lb_field.sdc``, ``lb_mfg.mk`` with
``lb_mfg.sdc``). The core is square at 45% utilization with a 2 µm margin, and
placement aims at a density of 0.60. ``make synth`` stops after synthesis and
times the netlist with ``syn/report.tcl``. ``make pnr`` runs the flow through
routing and the final report in ``build/pnr/<build>`` and then checks the
result with ``syn/pnr_report.tcl``, which fails on a missing report, a router
DRC violation, an unrouted net, an unconstrained endpoint, a reset
synchronizer output with no timed path (the false path below was not dropped)
or a negative setup or hold slack at either corner. Its ``NUM_CORES`` defaults
to the cores of the machine.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - clock or ports
     - constraint
   * - ``clk``
     - 1,667 ps (600 MHz)
   * - ``tck`` (``lb_mfg``)
     - 40,000 ps (25 MHz)
   * - every other input and output, on ``clk``
     - maximum delay 30% of the ``clk`` period, minimum delay 0
   * - ``cut_req.clk_en_core``, ``cut_req.clk_en_half``
     - maximum output delay 40% of the period, for the CUT clock-gate insertion delay
   * - ``tms``, ``tdi``, ``trst_n``
     - input delay from the falling edge of ``tck``, on which the tester
       drives them: maximum 10% of the ``tck`` period, minimum 0
   * - ``tdo``, ``tdo_en``
     - maximum output delay 30% of the ``tck`` period, minimum 0

Every input is driven by a ``BUFx2_ASAP7_75t_R`` cell and every output drives
3.9 fF. The clock-enable ports are found by counting the fields of
``cut_req_t`` in ``lb_pkg`` when the SDC is read, so a change of the struct
moves them too, and a field that cannot be found stops the flow. Every timing exception and its
reason:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - exception
     - reason
   * - false path from ``rst_n``
     - The port is asynchronous and reaches only ``lb_rst_sync``.
   * - false path from the output flop of ``lb_rst_sync``, up to placement
     - Until placement buffers it, the synchronized reset is one driver with
       about 3,000 loads. ``syn/reset_timing.tcl`` drops the exception before
       clock tree synthesis, so recovery, removal and the two data loads
       (``pready`` and the APB transfer qualifier) are timed after it.
   * - false path from ``trst_n``
     - ``trst_n`` is released while ``tms`` is high. In Test-Logic-Reset with
       ``tms`` high every ``tck`` flop of the TAP and the bridge loads its
       reset value, except the first stages of the synchronizers, which
       resolve like any other sample. A release near either edge of ``tck``
       is therefore harmless.
   * - ``pmu_gnt``, ``pmu_abort``: input delay 0, maximum delay of one ``clk``
       period from the port, hold cut
     - Both are asynchronous and enter an ``lb_sync`` each, so they get no
       input delay against ``clk``. The abort bound already allows one missed
       edge, and a late sample is inside it.
   * - ``clk`` and ``tck`` asynchronous, every path between them bounded to one
       ``clk`` period without clock latency, hold cut
     - The tester's clock has no phase relation to ``clk``. The crossings are
       the REGACC handshake, the ``clk`` reset report and its echo, and the
       STATUS bits, each into an ``lb_sync`` or a register loaded only after
       the synchronized handshake says that its source is stable, and the
       bound keeps that source settled within the two synchronizer stages. Hold has no meaning between unrelated edges.
   * - clock gating check of 50 ps setup and 10 ps hold on the datapath gate
     - The latch and the AND of ``lb_clk_gate`` are separate cells and can see
       different clock skew. The flow rewrites the SDC after each stage with
       ``write_sdc``, which drops the check, so ``syn/gating_check.tcl`` applies
       it again before every stage that repairs or reports timing.

``make synth`` buffers and sizes the mapped netlist without placement
(``repair_design -pre_placement``) before it times it, because the slew of the
unbuffered reset net otherwise spills into every data path that shares a gate
with it.

APB reads have no wait state, so the read path runs from the clock edge to
``prdata`` in one cycle. ``lb_acc`` registers the access address and its
one-hot word select one cycle ahead (section Register file), which takes the
input delay and the address decode off that path and leaves an AND-OR of
register bits.
