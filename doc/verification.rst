Lindsborg-LBIST verification
============================

The block is verified against the Lindsborg-LBIST interface specification by
testbenches that were written from it without reading the RTL. Expected values
come from one transaction-level reference model, or from an independent
implementation (the kyupy gate-level flow and its Python fold model, and a
Python model checked against galois). The designers' unit testbenches carry
their own behavioural models of the specification, written apart from the RTL.

Testbench
---------

The field testbench (``dv/tb``) places ``lb_field`` next to the CUT model, a
clock unit, a PMU model and an APB bus-functional model.

- The CUT model (``dv/cut``) is a closed-loop neurostimulator controller of
  7,872 scan cells in 32 chains of 112 to 256 cells, 22 chains in the core
  domain and 10 in the half-rate domain, built from hand-written scan-flop
  wrappers. It has eight sensing channels with filters and an envelope
  detector, a detection state machine, a stimulation sequencer with a 6-to-64
  switch decoder, a host link with 32-bit sync and 24-bit key compares, a
  5-to-32 command decoder, telemetry and housekeeping, real cross-domain
  paths, latch-based clock gates fed by the block's enables, an uninitialized
  waveform RAM that is the only X source (it reaches chain 21 only),
  and a flop-toggle counter.
- The clock unit makes ``clk`` and the half-rate clock from delays in one time
  base, and ``cut_half_phase`` as a flop.
- The PMU model grants after a random delay, holds grant and abort for a random
  time after the request falls, aborts on request of a test (as a pulse or held
  until the request falls), and can leave stale levels behind.
- The reference model (``lb_tb_model_pkg``) predicts the PRPG, weighting, weight
  schedule, hold LFSR and hold decisions, the chain inputs of every shift, the
  cycle of every CUT control event, the MISR fold of the observed unload
  samples with its masks, the interval signatures, the run length and the
  status after a run. Its LFSR, phase-shifter and MISR arithmetic was checked
  line by line against a separate Python and galois implementation.
- The scoreboard compares every CUT control output in every cycle of a run and
  ``si`` at every shift with the model, and each interval signature when the
  design produces it (``u_core.sig_valid``). It has no model of the CUT release
  after a reset or a refused POST, so ``release_cases`` codes the rules of the
  specification for it in the test.
- Concurrent checks (``lb_tb_checks``, ``lb_tb_timing_checks``) hold in every
  test: the launch-to-capture interval is one period of the capturing domain,
  scan enable is steady from the first to the last capture pulse, no CUT clock
  edge meets a change of ``si`` or a sample of ``so``, the first half pulse
  follows the last core pulse by at least the stagger, no enable is high
  outside test mode, isolation is on in test mode, and the stimulation outputs
  equal their safe value from the grant until after the re-reset.

The manufacturing testbench (``dv/mfg``) adds a JTAG bus-functional model with
``tck`` asynchronous to ``clk``, and a tester model that applies channel data at
``chan_strobe`` and compares ``chan_out`` with its own compactor model. A Python
script with galois builds the linear map from the channel inputs of a load to
the chain inputs and solves random test cubes (1 to 3 percent care bits), and
the test checks every care bit in the CUT's scan cells after each load.

Netlist flow
------------

``make netlist`` synthesizes the CUT model with Yosys to a flat gate netlist
(7,872 flops and 65,275 gates, the RAM as a blackbox whose outputs are X) that
kyupy reads. A pattern logger bound into ``lb_field`` writes the loaded chain
inputs of every shift and the RTL's interval signatures. The Python flow loads
each logged pattern into the scan cells, simulates the capture (core pulses,
then half pulses after the stagger), unloads through the length and X masks,
folds into the MISR and compares every signature bit for bit (the document
Netlist signature check in ``dv/netlist`` gives the log format). ``make
xreach`` simulates X from the RAM over every capture up to 4 core and 4 half
pulses and checks that the chains reached are contained in ``x_source_chains``.

Fault grading
-------------

``make faults`` and ``make faults-full`` grade stuck-at and launch-on-capture
transition faults of the CUT netlist on the patterns that the RTL logged. The
simulation is three-valued with the RAM read data X, so a fault effect that
shows only through an X is no detection. Transition faults are graded on every
pair of consecutive pulses within one domain, and a captured effect must reach
an observed cell through the rest of the window. The grader's own document,
Fault grading (in ``dv/fault``), gives the fault models, the cause classes and
the proofs.

The coverage targets are set against the test coverage, which is the detected
faults over the faults that are not proven untestable. The fault coverage over
every fault is given beside it, each figure with its counts. A fault that is
tied by the test-mode constants, blocked from every observed cell or redundant
cannot be detected by any pattern of any generator in this test mode, and test
coverage is the customary figure of a coverage target. A fault leaves the
denominator only by a proof. Simulation that never excites a line proves
nothing, and a proof that stays undecided keeps its fault in the denominator.

Each proof starts from a free state (every flop, the RAM data and the chain
inputs free, the other inputs at their test-mode values), which contains every
state that a capture frame of the run can reach:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - proof
     - what it shows
   * - constant propagation
     - three-valued simulation from the test-mode inputs gives the line a
       constant, equal to the stuck value for a stuck-at fault
   * - structural
     - a stuck-at fault has no path of gates and flops to an observed cell. A
       transition fault has no domain with two or more pulses that can both
       launch it and capture it into a flop with a path to an observed cell,
       with scan enable low as in every capture frame
   * - launch miter
     - two capture frames, with only the flops of one domain updated between
       them, cannot give the line its initial value and then the opposite
       value
   * - propagation miter
     - one frame cannot make the fault change the next state of any flop that
       has a path to an observed cell (for a transition fault, a flop of the
       capturing domain)

The grader's own document, Fault grading (in ``dv/fault``), gives the rules in
full and how the miters are built and checked.

Before adding a capture pulse count per interval to the program, we measured
whether intervals with a single pulse per domain would raise the stuck-at
figure. The loads of a run do not depend on its pulse counts, so the grader
(``--pulses``) can grade the logged POST patterns under another capture. We
graded 4,000 sampled faults of each list (seed 7) with 4 core and 4 half pulses
in every interval, with 1 and 1 in every interval, and with 4 and 4 in the even
intervals and 1 and 1 in the odd ones:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - pulses per interval
     - stuck-at test coverage
     - transition test coverage
   * - 4 and 4 in every interval
     - 92.42% (3,535 of 3,825)
     - 68.32% (2,228 of 3,261)
   * - 1 and 1 in every interval
     - 91.14% (3,486 of 3,825)
     - no pulse pairs
   * - 4 and 4, then 1 and 1, alternating
     - 93.18% (3,564 of 3,825)
     - 65.29% (2,129 of 3,261)

Against 4 and 4 in every interval, single pulses everywhere lose 1.28 points
of stuck-at test coverage (95% interval of the paired difference −1.89 to
−0.67). The alternating program gains 0.76 points of stuck-at test coverage
(+0.37 to +1.14, 43 faults gained and 14 lost), but loses 3.04 points of
transition test coverage (−3.63 to −2.45, 99 faults lost), because half of the
patterns then have no pulse pair. The transition figure is not kept, so no
per-interval pulse count was built. The grades were run as in the grader's
document (one process each, on the POST log of ``make faults-full``).

The X invariant is also checked in 4-state simulation (``dv/xcheck``): Yosys
converts the RTL of ``lb_field`` to a plain netlist, which Icarus runs with the
CUT model for a run of 4 core and 4 half pulses, asserting that the MISR never
holds an X and that the signatures are fully known.

POST program
------------

The POST program is ``post_program()`` of the testbench configuration package.
It runs the default configuration (4,096 patterns in 8 intervals of 512,
L = 256, D = 4, W = 24) with 4 core and 4 half pulses, hold density 13 on every
chain, and the X chain (chain 21) masked in every interval. Four pulses per
domain fit the 24-cycle window because SE_LEAD is 3 and SE_TRAIL is 2, which
makes W_min exactly 24 (STAGGER and SE_SETTLE stay at 4, SO_RELEASE at 2).

The scan stitching of the CUT, the weight sets and the schedule are generated
data. ``dv/program/select_weights.py`` writes the stitching to the CUT's plan
package (``dv/cut/lb_tb_cut_plan_pkg.sv``) and the sets to
``dv/tests/cases/post_weights.svh`` (``POST_WEIGHT_CODES``, one 3-bit code per
chain and set, and ``POST_RUN_LENGTH``), which the configuration package
includes. The CUT model keeps its logic and its register groups. It joins the
groups into one state vector, and the plan places that vector on the chains as
runs of consecutive state bits on consecutive cells, with the chain lengths,
``CHAIN_DOMAIN`` and ``X_SOURCE_CHAINS``.
The script works on the CUT gate netlist of ``make netlist`` and reads the plan
that the netlist was built with, so it knows which state bit each flop holds:

1. The X cells are the flops on a structural path from the RAM read data over
   4 core and then 4 half pulses, with the test-mode constants applied and scan
   enable low. There are 40: the sample, the scaled sample, the amplitude code
   and the upper half of the output register. The other 14 cells of the
   waveform read and output registers (table index, valid flags and electrode
   bits) never see the RAM data and are observed now.
2. 2,048 uniform loads give every line its probability of a one and the line
   values that uniform patterns never reach in the loaded state or after one
   core pulse. Each of these values, except on lines tied by the test-mode
   constants, is traced back to the flops in one frame, as in a multiple
   backtrace: an AND needs both inputs at 1 for a 1 and its likelier input at
   0 for a 0 (an OR the dual), a MUX takes its likelier branch, and an XNOR
   that must be 1 asks both inputs for the likelier common value, 1 on a tie.
   A flop's preferred probability is the share of the demand for a one among
   the demand that reaches it, and 1/2 without demand.
3. Within each domain the cells are sorted by preferred probability and cut
   into chains: 21 core chains of 256, 255 and 254 cells in turn, the X chain
   (chain 21), and 10 half chains of 245 down to 236 cells. The core domain
   has 5,427 cells besides the X cells, 72 more than its other 21 chains hold,
   so the X chain also takes the 72 most neutral input register cells (flops
   whose next state depends on their own value alone), 112 cells in all.
4. A score simulates 512 random loads in kyupy's two-valued logic, each cell a
   one with the weight of its chain on the new stitching and the RAM data at
   zero, and records which line values occur in the loaded state and after one
   core pulse. Set 0 stays uniform, and four such simulations give the line
   values that uniform patterns reach.
5. Sets 1 to 3 are chosen in turn. Starting from uniform, the script tries every
   weight on every chain, once over the chains, and keeps a change when the set
   then reaches more of the line values that no earlier set reached. Every score
   of one set uses the same random draws, so two candidates differ only in
   their weights.
6. The schedule gives each set 128 patterns, so every interval applies all four
   sets and the switch back to set 0 falls on the reseed pattern.

A line value that no pattern reaches is the excitation a stuck-at fault on that
line lacks, which is the grader's "line never at the other value" cause. The
score does not simulate faults, because one undetected fault costs about half
a second over 512 patterns and a set takes 128 scores. With the netlist built,
the data are regenerated by::

  make weights
  make golden

``make weights`` rebuilds the netlist when the plan has changed, so a second
run starts from the new stitching. Its random draws follow the new flop order,
so its sets can differ from the committed ones. Such a rerun has not been made.

The preferred probabilities of the 7,872 cells, from the first run on the
former stitching:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - preferred probability
     - cells
     - of them with demand
   * - below 0.2
     - 905
     - 905
   * - 0.2 to 0.4
     - 262
     - 262
   * - 0.4 to 0.6
     - 4,711
     - 711
   * - 0.6 to 0.8
     - 193
     - 193
   * - 0.8 and above
     - 1,801
     - 1,801

On the new stitching chains 0 to 2 and 22 carry cells that prefer zeros (mean
preferred probability 0.00 to 0.12), chains 16 to 20, 30 and 31 cells that
prefer ones (0.87 to 1.00), and the others mostly neutral cells.

In ``make weights`` the netlist load and the stitching take about 4 minutes and
the search of the three sets about 15 minutes of one core on a loaded machine
(load average above 20). The chosen sets:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - set
     - codes of chains 0 to 31 (0 is 1/8, 1 is 1/4, 2 is 1/2, 3 is 3/4, 4 is 7/8)
   * - 0
     - ``2222222222222222 2222222222222222``
   * - 1
     - ``0000000002204202 4444320022222344``
   * - 2
     - ``2004222223222224 4244320222222432``
   * - 3
     - ``2000322222202303 3242320222222224``

Set 1 puts the chains of cells that prefer zeros at 1/8 and those of cells that
prefer ones at 7/8. The X chain is weighted too, because its cells feed the
logic even though its unload is masked.

Holding runs on every chain at density 13. At density 12 the stitching by
preferred weight gave a toggle ratio of 33.7% against at most 30%, because the
chains of strongly weighted cells toggle little even with holding off, so the
hold-off figure fell more than the hold-on one. We measured the candidates
below on the committed stitching and weight sets and took the one that meets
the four targets with the most margin, where the margin of a candidate is its
smallest distance to one of the targets (toggle ratio, stuck-at test coverage,
weighted-over-uniform gain and hold cost), each in points:

.. list-table::
   :header-rows: 1
   :widths: 22 11 17 17 14 11 8

   * - candidate
     - toggle ratio
     - stuck-at test coverage
     - transition test coverage
     - weighted over uniform
     - hold cost
     - margin
   * - density 12, every chain (the former program)
     - 33.7%
     - 95.94% (1,819, 94.95 to 96.74)
     - 73.70% (1,202, 71.51 to 75.78)
     - +6.28 (+4.98 to +7.58)
     - −0.95 (−1.80 to −0.10)
     - misses 30%
   * - density 13, every chain (shipped)
     - 27.9%
     - 95.57% (1,812, 94.55 to 96.41)
     - 73.39% (1,197, 71.19 to 75.48)
     - +5.91 (+4.58 to +7.23)
     - −0.58 (−1.44 to +0.28)
     - 0.57
   * - density 14, every chain
     - 22.2%
     - 95.20% (1,805, 94.14 to 96.07)
     - 71.98% (1,174, 69.75 to 74.11)
     - +5.54 (+4.21 to +6.87)
     - −0.21 (−1.09 to +0.67)
     - 0.20
   * - density 15, every chain
     - 16.5%
     - 94.57% (1,793, 93.45 to 95.50)
     - 70.14% (1,144, 67.87 to 72.31)
     - +4.91 (+3.52 to +6.29)
     - +0.42 (−0.54 to +1.38)
     - misses 95% and 5 points
   * - density 15, chains 3, 11, 17, 18, 19 and 31 unheld
     - 29.0%
     - 94.46% (1,791, 93.34 to 95.40)
     - 70.45% (1,149, 68.19 to 72.61)
     - +4.80 (+3.40 to +6.20)
     - +0.53 (−0.43 to +1.49)
     - misses 95% and 5 points
   * - cells of each chain in state order, density 12
     - 31.5%
     - not graded
     - not graded
     - not graded
     - not graded
     - misses 30%
   * - cells of each chain in state order, density 13 or above
     - not measured
     - not measured
     - not measured
     - not measured
     - not measured
     -

The toggle ratio is the mean CUT toggles per shift cycle at the candidate's
holding against the same program with holding off (``make toggles``, 256 POST
patterns). The candidates other than the shipped program were run as
``dv/toggle/run.sh +density=D +hold_enable=H``, which measures the same program
with other holding. The fault figures are the 2,000-fault samples of ``make
faults`` (seed 1, so every candidate is graded on the same faults, 1,896 stuck-at
and 1,631 transition faults not proven untestable). The counts are the detected
faults, and the intervals are 95% intervals of the coverage or of the paired
difference. The gain and the hold cost are in points of stuck-at test
coverage, and a negative hold cost means that holding detected more faults.
The uniform log (uniform weights, no holding) and the hold-off log (the POST
weights without holding) do not depend on the holding, so one run of each
served every candidate. They detected 1,700 and 1,801 of the 1,896 stuck-at
faults. The POST log of each candidate came from ``netlist_run +density=D
+hold_enable=H`` or, for densities 14 and 15, from the ``post_default`` run of
``make golden`` with that density in the program. At density 13 both were run,
and their logs are identical byte for byte.
Each grade was run with ``dv/fault/run.sh weighted``, ``uniform`` and ``hold``
and ``KEEP_LOGS=1`` on those logs.

Up to density 14 holding detects more stuck-at faults than the same program
without holding, but the stuck-at figure falls as the density rises (1,819
detected at 12, 1,812 at 13, 1,805 at 14 and 1,793 at 15), while the
transition intervals of all densities overlap. Density 14 has the larger
toggle margin, but its stuck-at figure lies 0.20 points above
95%, against 0.57 points at density 13, so density 13 has the most margin.
Note that the lower end of the stuck-at interval at density 13 lies below 95%,
so the sample does not show the target met with 95% confidence.

With density 13 in the program, ``make golden`` regenerated the golden
signatures, and ``post_default``, ``post_retry``, ``start_collisions_post``,
``reset_cases_post``, ``hold_range``, ``netlist_sig_default``,
``netlist_sig_mixed``, ``fault_grade`` and ``xcheck`` passed. The CUT
self-test (``cut``) does not read the program and was not run again.

For holding chosen per chain, ``make toggles`` prints for every chain how
often neighbouring load bits and neighbouring unload bits differ, with holding
off and at the program's density. With holding off, the load bits of every
chain differ at a rate of 0.36 to 0.50 in those 256 patterns (weight sets 0
and 1), so no chain is without shift activity to hold. We left unheld the six chains with the
lowest sum of the two rates (0.60 to 0.71, against 0.72 to 1.00 for the other
chains) and held the rest at density 15. That candidate meets the toggle
target by 1.0 point only and misses the stuck-at and gain targets, so no
other per-chain selection was tried.

The state-order candidate keeps the chains of the committed stitching but
places the cells of each chain in the order of their state bits. A trial plan
of that kind gave 31.5% at density 12 (29.9% for uniform weights), which is
2.2 points below the committed stitching, less than the 5.8 points that one
density step gives. Its plan changes the netlist and every log, so it was
not built again, and it has neither a grade nor a figure at a higher density,
because the time went to the density and per-chain candidates.

The X masks stay the same in every interval. The X chain (chain 21) must be
masked in every interval (configuration error UNMASKED_X), and no other chain
can capture an X, so a per-interval mask has nothing to open. ``make xreach``
confirms it on the netlist and the ``cut`` test in 4-state simulation. Before
this stitching the waveform read and output registers (54 cells) shared chains
20 and 21 with the 209 core input registers and the 232 cells of the
stimulation program table, so 441 cells that never capture an X were never
observed. Now 72 input register cells remain unobserved on the X chain,
because the 32 chains cannot hold the 5,427 other core cells and the 2,405 half
cells in their own domains otherwise (22 core chains of 256 hold 5,632 cells,
but only 21 are free beside the X chain).

Tests
-----

Every test prints ``PASS`` or ``FAIL`` last and runs from ``make test`` on fixed
seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it covers
   * - ``const``
     - galois confirms that the PRPG, MISR, hold and decompressor polynomials
       are primitive, and the committed constant package matches its generator
   * - ``cut``
     - CUT model stitching and chain lengths, captures in each domain, the
       toggle counter, and the X reach in Icarus
   * - ``occ``
     - ``lb_occ`` on random legal programs against a cycle model of the
       timing, in both modes
   * - ``stim``
     - ``lb_prpg`` and ``lb_hold`` against a model of the stimulus rules in
       both modes, with the rate of ones of every weight code and of holding
       at densities 0 and 15 measured
   * - ``cmp``
     - ``lb_cmp`` on random unloads against a MISR model, and the masked
       samples it gives the compactor, then its Yosys netlist in Icarus with
       X on every masked sample
   * - ``acc``
     - ``lb_acc`` against a register model, with the default configuration, a
       POST program that differs in every field, and that program in the
       manufacturing build (``acc`` and ``tap`` share the register model)
   * - ``seq``
     - ``lb_seq`` in a POST, a manufacturing and a failing-POST build side by
       side
   * - ``pwr``
     - ``lb_pwr`` against a cycle model of the power window, on three seeds
   * - ``tap``
     - the TAP and bridge with ``lb_acc`` and a stand-in for ``lb_seq``,
       ``tck`` asynchronous to ``clk``
   * - ``decomp``
     - compressed scan through ``lb_occ``, ``lb_decomp``, ``lb_hold``,
       ``lb_cmp`` and ``lb_compact``, three chips with different chain
       lengths side by side
   * - ``post_default``
     - the full POST at reset release, 4,096 patterns, every signature, PASS,
       and the run length
   * - ``apb_run``, ``periodic_run``, ``failing_run``, ``abort_run``, ``config_check``, ``reset_run``
     - APB-programmed runs back to back, periodic starts and missed ticks, a
       corrupted golden, aborts, every configuration error, resets in mid-run
   * - ``periodic_ends``
     - periodic starts that end in a grant timeout, a refused program and a
       failing run
   * - ``timing_range``, ``timing_range_short``, ``random_range``, ``random_range_short``
     - D of 2, 3, 4, 5, 8 and 16, L of 1, 2, 255 and 256 (the short builds
       declare short chains), dead cycles at 1 and 15, every pulse combination,
       W at W_min and below, random programs with APB traffic and PMU delays
   * - ``hold_range``, ``corners``
     - density 0 and 15, hold enable, the first shift against the previous
       load, the first load after an abort, so_gate timing, a set switch on a
       reseed, an unmasked X refused
   * - ``abort_sweep``, ``pmu_cases``, ``lock_cases``, ``post_retry``, ``start_collisions``, ``reset_cases``
     - the abort bound over every window cycle and both phases, abort before
       the grant, stale grants, timeouts, the fail lock through an abort, POST
       retry, start collisions, resets in every phase of a run
   * - ``start_collisions_post``, ``reset_cases_post``
     - the same on the build with POST at reset release: the POST start
       against the other sources, and resets during a pending POST
   * - ``lock_cases_refused``
     - the fail lock on a build whose POST program the check refuses
   * - ``release_cases``, ``release_cases_refused``
     - the CUT release after a reset and after a refused POST: EXIT written
       in the CUT reset and in the isolation hold, with the new end before,
       at and after the cycle that follows the write, runs that take the
       release over and then complete, time out or are aborted before the
       grant, and periodic starts in the cycle of a program write
   * - ``xcheck``
     - no X reaches the MISR in 4-state simulation
   * - ``netlist_sig_default``, ``netlist_sig_mixed``, ``xreach``
     - RTL signatures against the kyupy netlist, and the X reach
   * - ``fault_grade``
     - the fault grader grades 300 stuck-at and 300 transition faults on 64
       POST patterns with proofs, its good machine agrees with kyupy's
       four-valued simulation, and its stuck-at verdicts with kyupy's own
       fault injection
   * - ``tap_states``, ``regacc``, ``jtag_start``, ``comp_default``, ``comp_mixed``, ``mode_switch``
     - the manufacturing build over JTAG and the tester channels
   * - ``status_poll``
     - STATUS captured over JTAG across the start and DONE of 64 short runs,
       passing and failing in random order, with the capture swept over one
       scan period from run to run. Every capture must be one of the states the
       model gives for the run, in order, and must show DONE once it is 12
       ``tck`` plus 8 ``clk`` periods old
   * - ``_meta`` tests
     - ``pmu_cases``, ``abort_sweep``, ``abort_run``, ``lock_cases``,
       ``reset_cases``, ``reset_cases_post``, ``tap``, ``tap_states``,
       ``regacc``, ``jtag_start``, ``status_poll`` and ``jtag_stopped_tck``
       again, with the
       metastability model of ``lb_sync`` on (``+lb_sync_random``)
   * - ``jtag_ends``
     - JTAG starts that fail, pass, are aborted, time out and are refused
   * - ``jtag_stopped_tck``
     - REGACC writes, reads and a JTAG start on the build with POST, each with
       ``tck`` stopped low after the edge that leaves Update-DR. APB transfers
       placed from that edge check that every access is served in the first
       ``clk`` cycle without an APB access phase from u + 4 (u + 5 allowed with
       the metastability model on), also with access phases or a setup phase
       in that window, and for a second update after the three Run-Test/Idle
       cycles that let the next capture hold the first result, by a full scan
       and by Capture-DR straight to Update-DR

With the metastability model off, every synchronizer in simulation takes
exactly two edges, and a crossing that is only correct at that latency passes.
Two faults showed up once the model was on. On a copy of the design with the
former STATUS crossing, one synchronizer per bit, ``status_poll`` passes with
the model off and fails with it on (31 captures in 64 runs showed a mix of two
cycles, such as DONE with LOCK but without FAIL). And the unit test ``tap``
fails with its REGACC turnaround cut to one Run-Test/Idle cycle, because one
missed setup on the acknowledge delays the result by one ``tck`` cycle, which
is why the specification asks for two. The field tests with the model on first
stopped on an assertion of ``lb_pwr`` that expected the outputs safe two edges
after the abort was sampled, one edge stricter than ABORT_BOUND. It now checks
that edge only while the model is off, and a second assertion checks the
bound itself with the model on. The APB and JTAG start collision sweep of
``jtag_start`` lets the two winners overlap by one offset with the model on,
because a late first flop can serve the JTAG access one cycle later at one
point of the sweep than at the next.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the units where simulation is weakest: the
kill path, isolation, the capture window, start arbitration and the JTAG
access crossing. Each proof has one harness in ``dv/formal`` that reads the
real RTL through ``read_slang`` (with ``SYNTHESIS`` defined, so the
synchronizers are plain two-flop chains), drives the environment through
assumptions and checks one-expression assertions. The expected behaviour in
each harness is written from the interface specification. Where a harness
needs an event that is not visible at the ports (the periodic tick, the
capture value of REGACC, the accept of a POST start), it reads the RTL net by
its hierarchical name, and the table says so.

The target prints one line per proof with its result, whether it is full or
bounded, and its run time, then ``N passed, N failed``. It exits non-zero when
a proof fails, errs, is undecided or exceeds its time limit (300 s, set by
``FORMAL_TIMEOUT``). A proof named in ``dv/known_issues.list`` with the kind
``formal`` still runs, but is reported apart and not counted, as in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - proof
     - property
     - harness and configuration
   * - ``pwr_kill``
     - Once the kill path is armed (from the cycle after the grant is taken
       until ``pmu_req`` falls), a synchronized abort or a lost synchronized
       grant makes the CUT controls safe in the next cycle: both enables,
       ``se`` and test mode low, ``cut_req.rst_n`` low and isolation on. With
       the two synchronizer flops this is three edges after the first edge at
       which the pin is sampled high, and one edge of missed setup makes the
       specification's ABORT_BOUND of 4. The harness also checks that
       ``lb_pwr`` arms exactly when the reference arming model does.
     - ``lb_fv_pwr_kill``: ``lb_pwr`` alone, with every input from ``lb_seq``
       and ``lb_occ`` free in every cycle (``se_next`` and both enable strobes
       included), so every capture phase and every half-rate phase is
       covered. GNT_TIMEOUT 0 to 5, RERESET and ISO_HOLD any non-zero value.
   * - ``iso``
     - Isolation is on from the cycle after the grant until the re-reset
       starts, while ``cut_req.rst_n`` is low, and for ISO_HOLD cycles after
       it rises. It is on whenever the fail lock or POST_PENDING is set,
       except in the release cycle of a passing run, which must be followed
       by DONE with PASS and the lock and POST_PENDING clear. POST_PENDING is
       never set in the quiet isolation hold of ``lb_pwr``, read from
       ``u_pwr``.
     - ``lb_fv_seq`` with ISOLATION set: ``lb_seq`` and ``lb_pwr`` as wired in ``lb_core``, with
       free PMU pins, APB and JTAG starts, and ``lb_occ`` strobes. The program
       is free and fixed: L 1 to 3, D 2 to 4, up to 2 intervals of 2
       patterns, RERESET, ISO_HOLD, GNT_TIMEOUT and RETRY_DELAY 0 to 3, timer
       prescale and period 0 to 2, chains of 2 cells. Interval compares come
       two cycles after a sample in test mode, as ``lb_cmp`` gives them,
       and one per interval, counted from the accept read from ``u_seq``.
   * - ``seq``
     - A start is accepted only when BUSY is clear (POST while pending), in
       the order POST, JTAG, APB, timer, and at most one per cycle. The
       accepted source is the one that STATUS.SOURCE shows in the next cycle,
       with BUSY set. ``apb_start_ok`` is low exactly when BUSY is set or a
       JTAG start meets the APB start, so ``lb_acc`` answers ``pslverr``, and
       ``jtag_start_ok`` is low exactly when BUSY is set, so the bridge
       returns RESULT 2. A tick that is not taken sets MISSED_TICK.
       POST_PENDING clears only with DONE on a POST that was not aborted or
       timed out.
     - ``lb_fv_seq`` with ISOLATION clear: the same pair and program as
       ``iso``. The periodic tick and the POST start are read from ``u_seq``.
   * - ``occ``
     - At the CUT pins (the ``lb_occ`` strobes through the output flops of
       ``lb_pwr``): the half enable only in a cycle with ``half_phase`` high,
       shift edges in both domains together, ``se`` never changing at an
       enabled edge, ``se`` low from the first to the last pulse of a window,
       the launch SE_LEAD cycles after ``se`` falls, core pulses one cycle
       apart, half pulses two cycles apart, the first half pulse STAGGER or
       STAGGER + 1 cycles after the last core pulse, no core pulse after a
       half pulse, NC and NH pulses, and ``se`` rising SE_TRAIL + 1 cycles
       after the last half pulse.
     - ``lb_fv_occ``: ``lb_occ`` with a free program that passes the
       configuration check, fixed in a trace: L 1 or 2, D 2 or 3, STAGGER 4
       or 5, SE_LEAD and SE_TRAIL 1 or 2, SE_SETTLE 1, every NC and NH, W of
       W_min or W_min + 1, weighted mode. Runs start on a low ``half_phase``
       as ``lb_pwr`` starts them, and ``kill`` and ``final_load`` are free.
       The induction invariants read the sequencer, its counters and the
       window offsets from ``u_occ``.
   * - ``jtag``
     - Each Update-DR that is taken (the capture would not read BUSY) gives
       at most one access on the ``lb_acc`` port. A result of done or refused
       means the access was performed exactly once. RESULT 3 comes only after
       a ``clk`` reset during the access, or when the Update-DR came during
       one or within the specification's bound after it (below), and an
       access whose request a reset saw high reads RESULT 3 and is never
       performed.
     - ``lb_fv_jtag``: ``lb_jtag_bridge`` with its ``lb_tap``, with ``tck``
       and ``clk`` as two clocks (``multiclock on``), free ``tms``, ``tdi``,
       data, ``trst_n`` and ``rst_n``. The wrapper ``lb_fv_jtag_paced``
       toggles ``clk`` on every solver step and leaves ``tck`` free, with at
       least 10 ``clk`` edges between two ``tck`` edges (the specification's
       ratio) and any pause. Each reset changes only at an edge of its own
       clock. ``lb_acc`` answers within two cycles, an access meets at most
       three ``clk`` resets, and the capture value is read from the bridge.
       The proof starts in Exit1-DR of a REGACC scan (below).
   * - ``jtag_periodic``
     - As ``jtag``.
     - As ``jtag``, with a periodic ``tck``: every ``tck`` period is N
       ``clk`` periods, with N fixed in a trace and free from 10 to 12, and
       each ``tck`` edge falls on a ``clk`` edge or between two, so the
       phase wanders by up to half a ``clk`` period at every edge.
   * - ``jtag_periodic_24``
     - As ``jtag``.
     - As ``jtag_periodic`` with N = 24, the ratio of the specification's
       25 MHz ``tck`` and 600 MHz ``clk``.
   * - ``jtag_any_ratio``
     - As ``jtag``.
     - The same harness without the wrapper, so both clocks are free, with
       any ratio and phase, from the reset of both domains. After a TAP
       reset the next Update-DR comes at the third ``tck`` edge after the
       seventh ``clk`` edge or later, which is the specification's bound of
       more than two ``tck`` periods. It fails and is a known issue (below).

.. list-table::
   :header-rows: 1
   :widths: 14 22 20 44

   * - proof
     - engine
     - reach
     - run time (``make formal``)
   * - ``pwr_kill``
     - abc pdr
     - full
     - 1 s
   * - ``iso``
     - abc pdr
     - full
     - 12 s
   * - ``seq``
     - abc pdr
     - full
     - 2 s
   * - ``occ``
     - smtbmc with Yices, k-induction
     - full (k = 8)
     - 2 s
   * - ``jtag``
     - abc bmc3 after scorr and dretime
     - bounded, depth 220
     - undecided at the 300 s limit (a known issue)
   * - ``jtag_periodic``
     - abc bmc3 after scorr and dretime
     - bounded, depth 264
     - 18 s
   * - ``jtag_periodic_24``
     - abc bmc3 after scorr and dretime
     - bounded, depth 528
     - 30 s
   * - ``jtag_any_ratio``
     - abc bmc3
     - bounded, depth 72
     - 14 s, fails at step 40

The run times are wall-clock times of ``make formal`` in the last two-core
run of ``.ci/run`` (see Continuous integration), which ran the proofs of all
three blocks two at a time in 300 s, the time limit of ``jtag``.

The ``occ`` proof is a k-induction, because PDR did not converge on the
window counters in two runs of about ten minutes each, nor in 300 s with the
invariants below. The harness carries these invariants for the induction,
each an assertion that the proof checks like the rules above, never an
assumption. They state the following:

* The window offsets of ``lb_occ`` equal their values from the program once
  their adder stages have settled, one to four cycles after a reset. A run
  can start in the first cycle after a reset, so the offsets may still be
  settling in its entry, for at most as many cycles as the entry count has
  advanced.
* The sequencer is in one of its four states of weighted mode, with its
  counters in range (entry count 4 to 23, divider and shift counts below D
  and L, window count below W). ``phase_q`` follows ``half_phase``, and the
  scan-enable and span flops agree with the state, the count and the
  half-rate phase.
* ``final_q`` is clear in the entry and in the first four cycles of a load,
  and is seen set in a window only in the one cycle after which the
  sequencer stops.
* With D = 2 every period starts on a half-rate edge. A load that started on
  the other phase would put its last shift edge in its last cycle, so ``se``
  would fall right after an enabled edge.
* The window monitor is clear in the entry. From window count 4 on, it
  shows the window four cycles earlier, because the strobes reach
  the CUT pins four cycles after the sequencer decodes them. The pulse
  counts, the cycles since the last core and half pulse and the cycles with
  ``se`` low then follow from the window count, the program and the phase.

The four strobe stages and the CUT flops need no invariant of their own,
because an induction of eight steps refills them from a sequencer state that
the invariants fix. With k = 7 the induction step still finds a pipeline
content that no run gives.
The proof therefore holds for every window of every run, after any number of
kills and resets, in the configuration of the table above.

A cover run on a copy of the harness (smtbmc with Yices, 48 s) shows that the
checked events are reached from reset. The end of the first window of a run,
where the pulse counts and SE_TRAIL are checked, comes at step 37, the end
of the second window at step 49 (also with L = 1 and D = 3), the first window
of a second run after a kill at step 39 and its second window at step 51.

When a fault breaks a rule only deeper than eight steps, the proof fails in
its induction step and gives no trace from reset. The same harness with
``mode bmc`` and a depth of about 60 then gives one, as it did for the four
planted faults below that failed in the induction step (steps 27 to 36).

The JTAG proofs are bounded because PDR gave no result on them: in 25
minutes on an earlier form of the harness, in 12 minutes on the model of
``jtag_periodic``, and in two shorter runs of 2 and 3 minutes on smaller
models (the TAP replaced by free Update-DR and TAP-reset signals, and the
ratio kept by a saturating count). In each the frame count kept climbing. With ``clk`` toggling on every step, a ``clk`` edge takes two
steps and a ``tck`` period at least 20.

``jtag`` and the two periodic proofs start where the first access after a TAP
reset can start. The TAP is in Exit1-DR of a REGACC scan, both sides of the bridge
are quiet (no access taken, no ``clk`` reset reported, every synchronizer
low), and ``clk`` may reset from its first edge on. The TAP reset and the IR
scan that lead there start no access, and every synchronizer settles during
them, so skipping them only brings the first Update-DR from step 260 to step
40. A ``clk`` reset
that began more than two ``tck`` edges before the first Update-DR is reached
only where the TAP waits in Pause-DR within the depth. Later TAP resets and IR scans run on the real TAP as before.

The reach was measured with reach assertions in a copy of the harness. At 10
``clk`` edges per ``tck`` period the first Update-DR is taken at step 40, its
access reaches the ``lb_acc`` port at step 45, and the result reaches ``tck``
at step 100. An access that was performed and then met a ``clk`` reset
resolves later, because the report of the reset crosses to ``tck`` and back
first. It reads RESULT 3 at step 160 at the earliest, and at step 192 when a
``tck`` period is 12 ``clk`` periods, and at step 384 when it is 24.
``jtag_periodic`` runs to depth 264, ``jtag_periodic_24`` to depth 528 and
``jtag`` to depth 220, which leaves three ``tck`` periods beyond those steps
for a reset that lands late in the access. ABC first merges equivalent flops
(scorr) and retimes the model (dretime). SymbiYosys replays every trace on
the model as read, without these reductions. Retiming can shift the step
count of the reduced model by its retiming lag, so the depth is exact only
within those few steps.

With ``tck`` free the solver must place each ``tck`` edge anywhere after its
tenth ``clk`` edge, which costs far more than the skipped TAP reset saved.
``jtag`` had no result for depth 185 after 900 s (``make formal
PROOFS=jtag FORMAL_TIMEOUT=900``, load average about 16 on 8 cores), and
within the 300 s limit it reached step 152 of 220, so in CI it stops
undecided and is listed as a known issue. On the bridge before its
reset report the same start passed to depth 185 in 100 s of CPU time in one
run, and after a small change of the harness another run was still
undecided after 242 s. There, splitting the four assertions over three
proofs left the slowest part undecided after about 3 minutes, smtbmc with
yices and bmc3 with CaDiCaL were slower than plain bmc3, and letting each
``tck`` period take four or more positions was about as slow as a free
``tck``. ``jtag_periodic`` leaves each ``tck`` edge two positions (on a
``clk`` edge or after it) and decides in about a minute. It covers ratios of
10 to 12 with a wandering phase, and ``jtag_periodic_24`` covers the ratio of
24. One proof of the ratios 12 to 24 reached only step 335 of 528 in 206 s,
and one of 20 to 24 step 459 in 146 s, so both were stopped. A ``tck`` that
pauses or changes its period, and the ratios from 13 to 23 and above 24, are
covered only by ``jtag``, which does not decide.

On the current harness we tried the other
engines that sby offers here, one at a time on one core of the shared
machine at a load average of 5 to 9. Each run was stopped at the time given,
and the table gives the last step that it had started. The ABC commands
without sby ran on the AIGER model that sby writes, after the same
``scorr; dc2; dretime; dc2``.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - engine
     - step reached
     - run time
   * - abc ``bmc3`` after ``scorr``, ``dc2`` and ``dretime`` (the proof's engine)
     - 153
     - 300 s
   * - the same with ``bmc3 -g`` (Glucose)
     - 151
     - 160 s
   * - the same with ``bmc3 -s`` (Satoko)
     - 149
     - 160 s
   * - the same with ``&bmcs -g -e`` (ABC only)
     - 146
     - 150 s
   * - btor ``btormc``
     - 106
     - 300 s
   * - smtbmc yices, ``--nopresat``
     - 105
     - 160 s
   * - smtbmc boolector, ``--nopresat``
     - 100
     - 160 s
   * - smtbmc bitwuzla
     - 153
     - 160 s
   * - smtbmc bitwuzla, ``--nopresat``
     - 166
     - 160 s
   * - smtbmc bitwuzla, ``--nopresat --unroll``
     - 171
     - 160 s
   * - smtbmc bitwuzla, ``--nopresat --stbv``
     - 174, 191
     - 160 s, 300 s
   * - abc ``pdr`` (ABC only, unbounded)
     - frame 108, undecided
     - 150 s
   * - abc ``int``, interpolation (ABC only, unbounded)
     - undecided
     - 150 s
   * - abc ``reach``, BDD reachability (ABC only)
     - 5 images
     - 150 s

Bitwuzla gets furthest, but its time per step keeps growing (about 10 s a
step near step 190), so no engine decides depth 220 within 300 s and the
proof keeps bmc3. We also drove ``tck`` as a one-step pulse built from the
pacing count, in place of a free ``tck`` under an assumption. Only rising
edges of ``tck`` reach the checked logic (the falling-edge TDO flops are
unobserved), so this encoding has the same behaviours, but it made no
difference (step 149 in 150 s with bmc3, 166 in 160 s with bitwuzla).

The specification bounds the time in which an Update-DR can still read
RESULT 3 after a ``clk`` reset. ``tck`` sees the report withdrawn at most 8
``tck`` plus 6 ``clk`` periods after ``rst_n`` falls, or 4 ``tck`` plus 6
``clk`` periods after it rises, whichever is later, and an Update-DR one
``tck`` period after that is served. The harness checks exactly this bound,
counted in edges as the specification counts its synchronizer passes. An
Update-DR may read RESULT 3 while ``rst_n`` is low, up to the eighth ``tck``
edge after the sixth ``clk`` edge after ``rst_n`` falls, and up to the fourth
``tck`` edge after the sixth ``clk`` edge after it rises. A ``tck`` edge in
the same solver step as that sixth ``clk`` edge is not counted, because it
does not come after it. Only the global solver step shows this order, so the
edges are counted in ``lb_fv_reset_window``, a small plain Verilog module on
``$global_clock`` (``read_slang`` has no global clock). At a periodic ratio
the edge count gives the same window as the periods.

An earlier form of the harness allowed RESULT 3 up to 5 ``tck`` edges after
the first ``tck`` edge that followed the end of the reset. That rule was
taken from the bridge rather than from the specification. After a short
reset, or with a ``clk`` slower than ``tck``, it was stricter than the bound,
and after a long reset at the ratio of ten it allowed RESULT 3 one or two
``tck`` edges longer. ``jtag_periodic`` and ``jtag_periodic_24`` pass with the
specification's bound as well. We checked that the bound is tight with
delays planted in a copy of the bridge and run with ``jtag_periodic``. The
echo of the report held one ``tck`` edge longer still passes, which is the
slack that the specification leaves for a synchronizer that misses setup.
Held two edges longer, it fails at step 200, on an Update-DR at the fifth
``tck`` edge after the sixth ``clk`` edge after the reset ends.

The harness counts an access that ``lb_acc`` completes on the edge that
starts a ``clk`` reset as served, because the specification lets such an
access read RESULT 3.

After a TAP reset a new access needs an IR scan and a DR scan, at least 11
``tck`` edges, so at the specification's ratio ``clk`` has at least 110 edges
to finish with the dropped request, far beyond the specification's seven.
``jtag`` and the periodic proofs therefore assume no wait after a TAP reset.
``jtag_any_ratio``, in which ``clk`` can be slower than ``tck``, assumes the
specification's bound.

The ``jtag`` harness was checked for vacuity with four faults, each planted
in a copy of ``lb_jtag_bridge`` and run with ``jtag_periodic``, which caught
every one in under 5 s of CPU time. With the ``clk`` side leaving ACK without
waiting for the request to fall, one Update-DR gave two accesses (step 73).
With the ``clk`` side leaving its reset report at once, the same happened
after a ``clk`` reset (step 77). With every Update-DR abandoned,
RESULT 3 came without a reset (step 60, again with the specification's
RESULT 3 bound). With ``tck`` taking the result
without the acknowledge, an access read done but was not performed (step
80). The ``pwr_kill`` harness was checked with the lost-grant term removed
from the kill condition in a copy of ``lb_pwr`` (caught at step 6), and
``iso`` found the bug described below. The ``occ`` proof was checked with
five faults, each planted in a copy of ``lb_occ``: the scan-enable rise
decoded on the wrong half-rate phase, a core span one cycle too long,
the shift edge on the low half-rate phase, the window count not cleared at the
end of a load, and the drop removed from the core enable. The proof failed on
every one, on the long core span in its base case (step 2, on an offset
invariant) and on the others in its induction step. The bounded form of the
proof (bmc3 on the harness without the invariants) caught the first three and
the last at steps 35, 36, 27 and 30 on the rules of the table, but passed the
uncleared window count at depth 56, because it shows only from the second
window of a run.
A sixth fault, the drop removed from the half enable, changes nothing in this
configuration, because the sequencer stops before the half span of a final
window opens. The ``iso`` and ``seq`` harnesses have not been checked for
vacuity.

Every property is also written as a concurrent assertion at the end of its
module, and runs in every testbench that builds the module:
``a_kill_on_abort``, ``a_kill_on_grant_loss``, ``a_isolated_from_grant`` and
``a_isolation_hold`` in ``lb_pwr``, ``a_lock_isolated``, ``a_post_isolated``
and ``a_post_not_in_quiet_hold`` in ``lb_core``, ``a_apb_start_rule``,
``a_jtag_start_rule``, ``a_post_start_rule``, ``a_accepted_source``,
``a_tick_lost`` and ``a_post_kept`` in ``lb_seq``, ``a_window_counts``,
``a_se_low_through_window``, ``a_core_launch_capture`` and
``a_half_launch_capture`` in ``lb_occ`` (one cycle ahead of the pins), and
``a_one_access_per_update`` and ``a_result_matches_access`` in
``lb_jtag_bridge``. The existing ``a_abort_bound``, ``a_half_enable_on_phase``
and ``a_no_enable_on_se_change`` cover the rest.

The ``iso`` proof found that a fail lock raised by the last compare of a
killed run could meet the isolation release. With RERESET = ISO_HOLD = 1, a
grant lost with the abort low in cycle k, and the last sample of a failing
interval taken in cycle k, the compare comes in k + 2 and the lock in k + 3.
Isolation was released in k + 3 and came back in k + 5, so the stimulation
outputs left their safe state for two cycles with the lock set. ``lb_seq``
now holds ``keep_isolation`` in the cycle of a mismatch, ahead of the lock,
and the proof passes.

Cover points
------------

The cover points of the test plan are ``cover property`` statements in bound
modules. Those of ``dv/tb/lb_tb_cover.sv`` are bound into ``lb_seq`` and
``lb_occ`` of either build and read only their ports: the STATUS word, the
pattern descriptor at ``prep``, the run program, and the ``lb_occ`` strobes
with ``kill``. The one of ``dv/mfg/lb_mfg_cover.sv`` is bound into ``lb_tap``.
It follows the TAP state machine and the instruction from ``tck``, ``tms``,
``tdi`` and ``trst_n`` on its own, and reads the REGACC value that Capture-DR
loads. Every name starts with ``cp_``, so the coverage report can find them in
the Verilator coverage data (``--coverage-user``). ``get_coverage()`` returns 0
in Verilator, so ``make coverage`` reads the counts from the merged data,
prints every cover point with its file, line and count, and fails if one has a
count of zero or if none is found. A bin of a covergroup whose name starts with
``cp_`` would be listed the same way (``cp_weights.code.w7_8``).

A run end is the cycle in which STATUS.DONE rises. Its outcome is taken in the
order configuration error, grant timeout, abort, fail, pass, so an aborted run
that had recorded a mismatch counts as an abort. For an abort, ``lb_occ``'s
strobes of the cycle before ``kill`` rises tell what the outputs would have
done in the first killed cycle, and that names the phase: entry (before the
first shift edge of the run), shift, the scan-enable dead cycles before the first
pulse (lead), after the last pulse (trail) and before the first shift edge of
the next load (settle), the n-th core or half pulse, the stagger between the
last core and the first half pulse, the final unload and the exit (after
``unload_done``). This relies on ``kill`` rising in the first cycle in which the
outputs are safe, as the Lindsborg-LBIST design describes in section Kill
path.

A configuration error is covered once per start source and once per code from
any source. The POST program is a constant of the build, so POST reaches only
the code of a build whose POST is refused (SHIFT_DIV in the field testbench),
and MODE is reached only in the manufacturing build.

The last column names a test of ``dv/tests.list`` that hit the point, read
from that test's own coverage data after a full ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - cover point
     - event
     - hit by
   * - ``cp_post_pass``
     - a POST run passes
     - ``post_retry``
   * - ``cp_post_fail``
     - a POST run fails
     - ``jtag_start``
   * - ``cp_post_abort``
     - a POST run is aborted
     - ``post_retry``
   * - ``cp_post_timeout``
     - a POST run ends in a grant timeout
     - ``jtag_start``
   * - ``cp_post_error``
     - a POST run is refused by the configuration check
     - ``lock_cases_refused``
   * - ``cp_jtag_pass``
     - a JTAG run passes
     - ``jtag_ends``
   * - ``cp_jtag_fail``
     - a JTAG run fails
     - ``jtag_ends``
   * - ``cp_jtag_abort``
     - a JTAG run is aborted
     - ``jtag_ends``
   * - ``cp_jtag_timeout``
     - a JTAG run ends in a grant timeout
     - ``jtag_ends``
   * - ``cp_jtag_error``
     - a JTAG run is refused by the configuration check
     - ``jtag_ends``
   * - ``cp_apb_pass``
     - a APB run passes
     - ``apb_run``
   * - ``cp_apb_fail``
     - a APB run fails
     - ``apb_run``
   * - ``cp_apb_abort``
     - a APB run is aborted
     - ``abort_run``
   * - ``cp_apb_timeout``
     - a APB run ends in a grant timeout
     - ``pmu_cases``
   * - ``cp_apb_error``
     - a APB run is refused by the configuration check
     - ``config_check``
   * - ``cp_timer_pass``
     - a periodic run passes
     - ``start_collisions``
   * - ``cp_timer_fail``
     - a periodic run fails
     - ``periodic_run``, ``periodic_ends``
   * - ``cp_timer_abort``
     - a periodic run is aborted
     - ``post_retry``
   * - ``cp_timer_timeout``
     - a periodic run ends in a grant timeout
     - ``periodic_ends``
   * - ``cp_timer_error``
     - a periodic run is refused by the configuration check
     - ``periodic_ends``
   * - ``cp_err_shift_div``
     - a start refused with ERR 1 (SHIFT_DIV)
     - ``config_check``
   * - ``cp_err_shift_len``
     - a start refused with ERR 2 (SHIFT_LEN)
     - ``config_check``
   * - ``cp_err_short_shift``
     - a start refused with ERR 3 (SHORT_SHIFT)
     - ``config_check``
   * - ``cp_err_count``
     - a start refused with ERR 4 (COUNT)
     - ``config_check``
   * - ``cp_err_schedule``
     - a start refused with ERR 5 (SCHEDULE)
     - ``config_check``
   * - ``cp_err_field``
     - a start refused with ERR 6 (FIELD)
     - ``config_check``
   * - ``cp_err_window``
     - a start refused with ERR 7 (WINDOW)
     - ``config_check``
   * - ``cp_err_odd_window``
     - a start refused with ERR 8 (ODD_WINDOW)
     - ``config_check``
   * - ``cp_err_zero_seed``
     - a start refused with ERR 9 (ZERO_SEED)
     - ``config_check``
   * - ``cp_err_unmasked_x``
     - a start refused with ERR 10 (UNMASKED_X)
     - ``config_check``
   * - ``cp_err_mode``
     - a start refused with ERR 11 (MODE)
     - ``comp_mixed``
   * - ``cp_wset_switch_on_reseed``
     - a pattern after the first whose reseed comes with a new weight set
     - ``corners``
   * - ``cp_hold_density_0``
     - a weighted run starts with density 0
     - ``hold_range``
   * - ``cp_hold_density_15``
     - a weighted run starts with density 15 and a chain enabled
     - ``hold_range``
   * - ``cp_abort_entry``
     - an abort cuts short the entry
     - ``abort_run``
   * - ``cp_abort_shift``
     - an abort cuts short a shift
     - ``abort_run``
   * - ``cp_abort_se_lead``
     - an abort cuts short the dead cycles before the first pulse
     - ``abort_sweep``
   * - ``cp_abort_core_pulse_1``
     - an abort cuts short core pulse 1
     - ``abort_sweep``
   * - ``cp_abort_core_pulse_2``
     - an abort cuts short core pulse 2
     - ``abort_sweep``
   * - ``cp_abort_core_pulse_3``
     - an abort cuts short core pulse 3
     - ``abort_sweep``
   * - ``cp_abort_core_pulse_4``
     - an abort cuts short core pulse 4
     - ``abort_sweep``
   * - ``cp_abort_stagger``
     - an abort cuts short the stagger
     - ``abort_sweep``
   * - ``cp_abort_half_pulse_1``
     - an abort cuts short half pulse 1
     - ``abort_sweep``
   * - ``cp_abort_half_pulse_2``
     - an abort cuts short half pulse 2
     - ``abort_sweep``
   * - ``cp_abort_half_pulse_3``
     - an abort cuts short half pulse 3
     - ``abort_sweep``
   * - ``cp_abort_half_pulse_4``
     - an abort cuts short half pulse 4
     - ``abort_sweep``
   * - ``cp_abort_se_trail``
     - an abort cuts short the dead cycles after the last pulse
     - ``abort_sweep``
   * - ``cp_abort_se_settle``
     - an abort cuts short the dead cycles before the next shift
     - ``abort_sweep``
   * - ``cp_abort_final_unload``
     - an abort cuts short the final unload
     - ``abort_sweep``
   * - ``cp_abort_exit``
     - an abort cuts short the exit
     - ``pmu_cases``
   * - ``cp_tap_test_logic_reset``
     - the TAP in Test-Logic-Reset
     - ``tap_states``
   * - ``cp_tap_run_test_idle``
     - the TAP in Run-Test/Idle
     - ``tap_states``
   * - ``cp_tap_select_dr_scan``
     - the TAP in Select-DR-Scan
     - ``tap_states``
   * - ``cp_tap_capture_dr``
     - the TAP in Capture-DR
     - ``tap_states``
   * - ``cp_tap_shift_dr``
     - the TAP in Shift-DR
     - ``tap_states``
   * - ``cp_tap_exit1_dr``
     - the TAP in Exit1-DR
     - ``tap_states``
   * - ``cp_tap_pause_dr``
     - the TAP in Pause-DR
     - ``tap_states``
   * - ``cp_tap_exit2_dr``
     - the TAP in Exit2-DR
     - ``tap_states``
   * - ``cp_tap_update_dr``
     - the TAP in Update-DR
     - ``tap_states``
   * - ``cp_tap_select_ir_scan``
     - the TAP in Select-IR-Scan
     - ``tap_states``
   * - ``cp_tap_capture_ir``
     - the TAP in Capture-IR
     - ``tap_states``
   * - ``cp_tap_shift_ir``
     - the TAP in Shift-IR
     - ``tap_states``
   * - ``cp_tap_exit1_ir``
     - the TAP in Exit1-IR
     - ``tap_states``
   * - ``cp_tap_pause_ir``
     - the TAP in Pause-IR
     - ``tap_states``
   * - ``cp_tap_exit2_ir``
     - the TAP in Exit2-IR
     - ``tap_states``
   * - ``cp_tap_update_ir``
     - the TAP in Update-IR
     - ``tap_states``
   * - ``cp_regacc_done``
     - a REGACC scan captures RESULT 0 (done)
     - ``tap_states``
   * - ``cp_regacc_busy``
     - a REGACC scan captures RESULT 1 (busy)
     - ``regacc``
   * - ``cp_regacc_refused``
     - a REGACC scan captures RESULT 2 (refused)
     - ``regacc``
   * - ``cp_regacc_abandoned``
     - a REGACC scan captures RESULT 3 (abandoned)
     - ``regacc``
   * - ``cp_regacc_busy_read``
     - a REGACC scan captures RESULT 1 for a read
     - ``regacc``
   * - ``cp_regacc_abandoned_read``
     - a REGACC scan captures RESULT 3 for a read
     - ``regacc``

Gate-level tests
----------------

``make gls-field`` (part of ``make gls``) runs two tests on the ``lb_field``
netlist that ``make synth`` writes (the OpenROAD flow's Yosys output,
``1_2_yosys.v``), with the ASAP7 cell models
of the flow's platform, and fails when the netlist or the models are missing. It
runs outside ``make test`` and CI, after ``make synth``. The netlist carries
the configuration it was synthesized with, ``LB_CFG_DEFAULT``, so its POST
program is the default one (8 intervals of 512 patterns, golden signatures of
zero) and POST starts at every reset release.

- ``gls_post`` (Verilator) places the netlist next to the CUT model, the PMU
  model and the APB model, with the field testbench's scoreboard and concurrent
  checks and the reference model for ``LB_CFG_DEFAULT``. Every flop starts at a
  random value. The POST runs cycle for cycle against the model (every CUT
  control output in every cycle, ``si`` at every shift, isolation, the fail
  lock), and each interval signature is compared bit for bit with the model
  when ``lb_cmp`` raises ``sig_valid``, read from the netlist's flops by their
  synthesized names. Because every POST golden is zero, each compared interval
  must also set its FAIL_MAP bit. After the signature of the last interval
  asked for (``+intervals=N``, 2 by default) the PMU aborts the POST, and the
  test checks the abort sequence and STATUS (ABORTED, FAIL, the fail map, POST
  pending again). With ``make gls GLS_ARGS=+intervals=8`` the POST runs to DONE.
- ``gls_xreset`` (Icarus, 4-state) starts the netlist from X with the reset pin
  at X, asserts reset, releases it and lets the POST request be granted. From
  the reset on it checks in every cycle that ``pmu_req``, ``iso_active``,
  ``fail_lock``, ``irq``, every field of ``cut_req``, ``apb_rsp`` and ``stim_out``
  are known (3,000 cycles, the first shifts of the POST included), reads ID
  over APB, and requires the outputs to have shown X before the reset.

Verilator evaluates the library's UDP flop models in zero delay such that a flop
can take the new value of the flop before it: a two-flop chain of
``DFFASRHQNx1_ASAP7_75t_R`` shifts in one edge. ``gls_post`` therefore takes the
three sequential cells of the netlist (``DFFASRHQNx1``, ``DFFHQx4`` and
``DLLx1``) from behavioural models in ``dv/gls/lb_gls_cells.sv`` and every
other cell from the platform. Icarus runs every cell from the platform's models.

The results below are from the netlist of the current RTL that the OpenROAD
flow's synthesis step wrote (3,044 flops), run with ``make gls``.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - test
     - result
     - time
   * - ``gls_post``
     - PASS: two intervals of 512 patterns, 1,076,251 cycles, both signatures
       equal to the model's bit for bit, no scoreboard error or assertion
       failure, the kill on the outputs 2 cycles after the abort edge, STATUS
       0x0003015B after the abort
     - 14 min build, 157 s run
   * - ``gls_post`` with ``GLS_ARGS=+intervals=8``
     - PASS: the whole POST, 4,293,755 cycles from the first edge, all 8
       signatures equal to the model's, DONE with STATUS 0x00FF004A (FAIL, the
       lock and every FAIL_MAP bit, because the goldens are zero)
     - about 10 min run
   * - ``gls_xreset``
     - PASS: outputs X before the reset, none unknown in 3,000 cycles from the
       reset on (2,970 of them in test mode)
     - about 8 min in Icarus

``make gls-mfg`` runs two tests on the ``lb_mfg`` netlist (``GLS_MFG_NETLIST``,
from ``make synth-lb_mfg``). The netlist also carries ``LB_CFG_DEFAULT`` (with
``mfg`` set), so a long POST is requested at every reset release and none of
the manufacturing tests of ``make test`` fits it. ``gls_jtag`` is a test of
the manufacturing testbench for this case. The PMU model never grants, the
scoreboard follows the grant timeouts and retries, and over JTAG the test scans
IDCODE, reads ID, writes every program register (each write must be refused
while the POST is pending) and reads it back over JTAG and APB, reads the
unmapped addresses and tries a start from both sides. The run script renames
the netlist's module, and ``dv/gls/lb_gls_mfg.sv`` wraps it under the name
``lb_mfg`` with the signature strobe of ``lb_cmp`` taken from its flops, as in
``gls_post``. The file list ``dv/gls/lb_gls_mfg.f`` puts the netlist's
configuration in place of the testbench's and leaves out the coverage binds
into RTL. ``gls_mfg_xreset`` starts the netlist from X with both ``rst_n`` and
``trst_n`` at X, asserts them together with ``clk`` and ``tck`` running,
shifts IDCODE out after the release and lets the POST request be granted. It
checks the outputs of ``gls_xreset`` and also ``tdo``, ``tdo_en``,
``chan_out`` and ``chan_strobe``.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - test
     - result
     - time
   * - ``gls_jtag``
     - PASS: 584,899 cycles, 1,170,197 scoreboard checks and 26,667 JTAG checks
       with no error, 74 program registers and 8 unmapped addresses
     - 13 s run
   * - ``gls_mfg_xreset``
     - PASS: outputs X before the reset, none unknown in 3,000 cycles from the
       reset on (2,970 of them in test mode), IDCODE 0x1B157A01 in 32 shifts
     - 33 s in Icarus

Mutants
-------

The mutants are deliberate test bugs. ``dv/mutants.tsv`` lists 30 one-line RTL
faults, drawn with ``shuf`` over the unit RTL (15 in control logic and 15 in
data), each with its old text, its new text and the test that must catch it.
``make mutants`` applies every mutant to its own copy of the tree under
``build/mutants`` and runs that test there, so the product never carries a
switch for it. A mutant is killed when its test fails. A build error or a
wall-clock time-out is no kill.

The tool finds a row by its old text, taking the occurrence nearest to the
recorded line, so that an edit elsewhere in the file moves the row instead of
dropping it. Where the old text occurs more than once in the file (``chan_out
<= '0;`` in ``lb_compact``), the row is expected to have moved as far as the
nearest row of that file whose old text is unique. A row whose old text is gone
fails the run with a message, and the next ``make mutants-draw`` removes it.
The draw removes only rows that are gone or do not build, and then adds rows up
to 30. A new row must pass the ``-Wall`` lint of ``make lint``, because some
unit tests build with ``-Wall``. m17 was removed this way (it failed the
``-Wall`` build of the seq test) and m31 was drawn in its place, a data row
like m17. When the read view of ``lb_acc`` was rewritten as a registered word
select, the old texts of m15, m24, m26, m28 and m31 were gone, and the draw
replaced those five data rows with m32 to m36.

Rows named r are one-line faults that were reported rather than drawn. The
draw neither counts them among a block's 30 nor replaces them, and ``make
mutants`` runs them with the drawn rows. r01 makes the update of a REGACC read
load ones into the read data of the bridge instead of zero, which a capture
shows while the read is busy and after it is abandoned. Its row runs ``tap``,
which catches it in the busy read and in reads through the ``clk`` reset
phases, and ``regacc`` catches it at the ``lb_mfg`` ports.

``make mutants`` runs the rows of the units listed in
``dv/mutant_units.list``, each added once its own tests passed. The draw takes
lines from every unit, so ``compact`` and ``decomp`` were added when m35 was
drawn in ``lb_compact``. Their test, ``decomp``, passes.

A mutant that no test can catch is settled in ``dv/mutant_notes.list``. Either
eqy proves it equivalent to the clean RTL as part of ``make mutants`` (configs
in ``dv/eqy``), or it is waived with its reason, two at most. ``make mutants``
prints every waiver and fails on any other survivor. The eqy configs leave the
state that the mutant touches unmatched, so that PDR proves the reachable states
and does not cut them. Each config was also run on a mutant that is not
equivalent, and eqy reported it.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - mutant
     - settled by
     - reason
   * - m02, m22
     - ``acc`` (JTAG accesses around APB transfers)
     - A JTAG access raised in every cycle offset from an APB transfer must
       never share the APB access phase, and the field build must never serve it.
   * - m03
     - ``tap`` (refused start flag)
     - STATUS bit 6 must keep its value through other accesses, accepted or
       refused, and through a read of CTRL with bit 0 set.
   * - r01
     - ``tap``, also ``regacc`` (read data of a busy and an abandoned read)
     - A REGACC capture must give zero data for a read while it is busy and
       after it is abandoned, as for a refused read.
   * - m11
     - eqy, ``lb_occ.eqy``
     - The window counter is read only in the window state, which is entered
       through the end of a load that clears it.
   * - m23
     - eqy, ``lb_jtag_bridge.eqy``
     - The read data is seen only while the payload is valid, and the update
       that sets the valid flag also clears the read data.
   * - m30
     - eqy, ``lb_tap.eqy``
     - Test-Logic-Reset reloads IDCODE at every ``tck`` edge, and ``trst_n``
       leaves the TAP there, so the reset value of the instruction is never used.
   * - m32
     - eqy, ``lb_tap.eqy``
     - Every Shift-DR follows a Capture-DR under the same instruction, and the
       capture clears the bits above that instruction's length, so the default
       of the shift only ever keeps zeros there.
   * - m05
     - waived
     - ``next_final_q`` is read only at ``prep``. ``lb_occ`` gives no ``prep``
       from reset until ``run_start``, which clears the flag. This holds in
       ``lb_core`` but not at the ``lb_seq`` ports, and no proof of the pair
       was made.
   * - m19
     - waived
     - ``lb_acc`` raises ``apb_start`` only with ``apb_start_ok``, which
       ``lb_seq`` asserts (``a_apb_start_allowed``), so the dropped term never
       matters in ``lb_core``. No proof of the pair was made.

In the last two-core run of ``.ci/run`` (section Continuous integration),
``make mutants`` ran the rows of all three blocks in 2,242 s. Of the logic
BIST's 30 it killed 24, proved m11, m23, m30 and m32 equivalent and printed
the two waivers.

m35 gives ``chan_out`` a reset value of ones, which the specification had left
open, and it first survived ``decomp``. The specification now says that a
``clk``-domain reset forces ``chan_out`` low, ``decomp`` checks that in reset
and in a reset after its last run, and m35 is killed.

For m05 and m19 a miter of two copies of ``lb_core``, one mutated, was tried
in SymbiYosys (signal correspondence, then PDR). It proved m19 in the field
build, but in the manufacturing build it merged only 186 of about 16,000
registers and PDR had not finished after several minutes, and for m05 it did
not decide either. Neither run fits the time a mutant may take in CI, so the
miter is not part of ``make mutants`` and both rows stay waived.

Code coverage
-------------

Every Verilator testbench of ``make test`` is built with line, expression and
user coverage (``--coverage-line --coverage-expr --coverage-user``), and
``dv/coverage.vlt`` turns line and expression coverage off for every file under
``dv/``. The points therefore come from ``rtl/`` only, and the CUT model and the
testbench code run without counters. Each test writes its data into its own
folder under ``build/tests/``, as ``coverage.dat`` or, when the test runs
several simulations, as one ``coverage*.dat`` file for each (``pwr`` writes
``coverage_seed1.dat`` to ``coverage_seed3.dat``). A test that is started
again first loses its old files.

``make coverage`` merges the files of every test in ``dv/tests.list`` with
``verilator_coverage`` and fails if a test has none, so it reads the last
``make test`` and must follow a full run. A line counts once however many
instances hold it, and it is hit when any instance executed it in any test.
Branches are the arms of ``if`` and ``case`` statements, the empty ``else`` of
an ``if`` included. A module counts for every build whose file list contains
it, so the unit testbenches add to both builds. Each build must reach 90% of
its lines and 90% of its branches. Expression coverage is printed but has no
limit. The memory BIST (``lb_mbist_top``) is a third build, checked over its
own tests and cover points as the Lindsborg memory BIST verification describes
in section Code coverage. The uncovered lines and branches go to ``build/coverage/holes.txt`` and
the annotated sources to ``build/coverage/annotated``.

Exclusions are kept in ``dv/coverage_waivers``, each with its reason, and
``make coverage`` prints them. There are four kinds:

- ``section``: the lines from one exact source line to the next line that
  reads a given text. The assertion section at the end of every module, from
  ```ifndef SYNTHESIS`` to ```endif``, is one. It is not synthesized, and
  Verilator gives property declarations line points that never count.
- ``file``: every point of one ``rtl/`` file, which then leaves the figures of
  its build, for a file that a testbench replaces with a model of its own.
- ``test``: a test of the list that writes no coverage data, because it runs
  Python, Icarus or kyupy only, or builds no ``rtl/`` module (the CUT model
  self-test).
- ``line``: the points that start on one source line, given by file, line
  number and a piece of its text. ``make coverage`` fails if the line no longer
  reads that text, so a waiver never moves to another line unnoticed.

The figures below are from ``make coverage`` in the ``.ci/run`` of the final
tree described in section Continuous integration, after its full ``make test``
(59 tests). Every cover point was hit (70 of 70) and no line or branch of
``rtl/`` is left uncovered outside the waivers.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - module or build
     - lines
     - branches
     - expressions
   * - ``lb_acc``
     - 122 of 122 (100.0%)
     - 52 of 52 (100.0%)
     - 83 of 83 (100.0%)
   * - ``lb_clk_gate``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
     - 7 of 8 (87.5%)
   * - ``lb_cmp``
     - 24 of 24 (100.0%)
     - 19 of 19 (100.0%)
     - 31 of 31 (100.0%)
   * - ``lb_compact``
     - 11 of 11 (100.0%)
     - 6 of 6 (100.0%)
     - 11 of 11 (100.0%)
   * - ``lb_core``
     - none
     - none
     - 6 of 6 (100.0%)
   * - ``lb_decomp``
     - 14 of 14 (100.0%)
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - ``lb_hold``
     - 28 of 28 (100.0%)
     - 22 of 22 (100.0%)
     - 36 of 36 (100.0%)
   * - ``lb_iso_cell``
     - none
     - 2 of 2 (100.0%)
     - 2 of 2 (100.0%)
   * - ``lb_jtag_bridge``
     - 59 of 59 (100.0%)
     - 66 of 66 (100.0%)
     - 58 of 58 (100.0%)
   * - ``lb_occ``
     - 77 of 77 (100.0%)
     - 45 of 45 (100.0%)
     - 117 of 118 (99.2%)
   * - ``lb_prpg``
     - 27 of 27 (100.0%)
     - 14 of 14 (100.0%)
     - 29 of 29 (100.0%)
   * - ``lb_pwr``
     - 66 of 66 (100.0%)
     - 49 of 49 (100.0%)
     - 61 of 61 (100.0%)
   * - ``lb_rst_sync``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
     - 2 of 2 (100.0%)
   * - ``lb_seq``
     - 69 of 69 (100.0%)
     - 57 of 57 (100.0%)
     - 96 of 96 (100.0%)
   * - ``lb_seq_check``
     - 11 of 11 (100.0%)
     - 10 of 10 (100.0%)
     - 49 of 49 (100.0%)
   * - ``lb_seq_sched``
     - 38 of 38 (100.0%)
     - 19 of 19 (100.0%)
     - 15 of 15 (100.0%)
   * - ``lb_seq_timer``
     - 13 of 13 (100.0%)
     - 11 of 11 (100.0%)
     - 20 of 20 (100.0%)
   * - ``lb_sync``
     - 3 of 3 (100.0%)
     - 2 of 2 (100.0%)
     - 2 of 2 (100.0%)
   * - ``lb_tap``
     - 45 of 45 (100.0%)
     - 73 of 73 (100.0%)
     - 48 of 48 (100.0%)
   * - ``lb_field``
     - 480 of 480 (100.0%)
     - 306 of 306 (100.0%)
     - 556 of 558 (99.6%)
   * - ``lb_mfg``
     - 609 of 609 (100.0%)
     - 455 of 455 (100.0%)
     - 679 of 681 (99.7%)

An earlier full run, before the read view of ``lb_acc`` became a registered
word select, left four holes. Three were ``else`` arms of the former read
decode (an unaligned address, and MODE and COMP_MASK in the field build). The
new read view (Lindsborg-LBIST design, section Register file) has no such arms,
and those reads are still checked by ``acc``, which reads every word address
below 0x1000 and 64 unaligned ones in two field configurations and a
manufacturing one against the register table. The functions that give each read
word its address and its presence in a build (``read_address`` and
``read_present``) are evaluated at elaboration only, and Verilator still gives
their lines points that never count, so ``dv/coverage_waivers`` excludes them
like the constant function of ``lb_seq_check``.

The fourth, ``lb_pwr`` lines 231 to 235, is excluded in ``dv/coverage_waivers``
because ``lb_core`` cannot reach it. It is the arm of ``ST_ISO_HOLD`` taken when
``hold_reset`` (POST_PENDING) is set during a quiet isolation hold, one that
gives no ``pwr_end`` (after a reset, an idle release, or a kill in the end
cycle of a run). POST_PENDING is set only by the reset, which also puts
``lb_pwr`` in ``ST_RERESET``, and afterwards it only falls. ``lb_pwr`` enters
the quiet hold from ``ST_IDLE`` or from a quiet ``ST_RERESET``, and in both a
set ``hold_reset`` wins and leads to ``ST_IDLE``, so the quiet hold is only
entered with POST_PENDING already clear. The ``iso`` proof asserts this, and
``a_post_not_in_quiet_hold`` in ``lb_core`` checks it in every top-level test.
In a copy of the harness, the same assertion without ``hold_reset`` failed at
step 20, so the quiet hold itself is reached there.

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make test``, ``make elab``, ``make coverage``,
``make formal`` and ``make mutants`` in that order and prints the time of each
and the number of cores. A run must end well inside two hours on a machine of
two cores.

``make test`` builds each testbench once per run and all its tests share that
build. The field testbench is built in four variants (plain, POST at reset
release, one-cell chains and a refused POST program) and the manufacturing
testbench in two, because each variant sets a configuration parameter of the
block. ``tap`` and ``tap_meta`` share the build of the JTAG unit testbench. The
runner runs one test per core and starts the first test of each shared
testbench ahead of the others, so that their builds overlap. The run scripts of
the top-level testbenches print the time of each build (``build field: 551 s``)
in the test log.

The C++ of a top-level testbench is split into files of about 20,000
statements (``--output-split``, ``--output-split-cfuncs``) and compiled one
file per compiler (``--output-groups 0``), which also lets ccache reuse every
unchanged file. Two variants that differ only in a few constants (plain and
one-cell chains, or POST and refused POST) differ in five or six of the 62
compiled files, so the second of each pair takes most of its objects from
ccache. The test program of the field testbench is one coroutine of about
15 MB, because Verilator inlines every task of the test program into the
``initial`` block that calls it, and it cannot be split. Every file over 4 MB
is compiled at ``-O0`` and every other file at ``-O1``. The precompiled header
is made at ``-O1``, so only the files at ``-O1`` include it and the large file
parses the plain header.

The unit testbenches are verilated from the repository root with relative
paths. Verilator writes the source paths into the C++ it generates, so this
keeps the C++ the same in every copy of the tree. ``make mutants`` first runs
each catching test on an unmutated copy, and those builds then come from the
ccache that ``make test`` filled. A mutant itself changes the generated C++ of
most files, so its own build gets little from ccache (5 hits in 45 compiles
when two ``acc`` mutants were built one after the other in the same folder).
``make mutants`` runs one mutant per core, because Verilator's own pass, the
link, the lint and the simulation of a mutant run on one core and would
otherwise leave the second core idle while its compilers wait.

The memory BIST's and the lockstep comparator's testbenches are compiled by
the runner with ``OPT_FAST`` and ``OPT_GLOBAL`` at ``-O1`` and the slow files at
``-O0``, because their tests run for seconds and an ``-O2`` build cost more
than it saved. The analysis unit testbench is built at ``-O1`` and the queue
unit testbench at ``-O0``, both from the repository root. The eqy proofs of
equivalent mutants split the miter into one partition per matched signal
(``group * \1``), so the unmatched state of a unit only enters the partitions
that read it. ``make formal`` runs one proof per core, and ``make mutants``
starts the eqy proofs and the mutants with the longest tests first. Both
runners print the CPU time (user and system) of each test, build, mutant and
proof.

The table gives the last run of ``.ci/run``, from a fresh clone with an empty
HOME, pinned to two cores of the 8-core build machine with ``taskset``, so that
``nproc`` and the runners saw two, while the other cores finished a layout
and ran simulations. The run ended with 204 passed and
0 failed in 5,633 s, and used 11,077 s of CPU (user and system, from
``time``).

.. list-table::
   :header-rows: 1
   :widths: 50 24 26

   * - step
     - 2 cores
     - measured by
   * - ``make lint``, each build
     - 0 to 1 s
     - ``.ci/run``
   * - ``make test``
     - 3,010 s (112 tests, 5,905 s of CPU)
     - ``.ci/run``
   * - ``make elab``, ``make coverage``
     - 10 s, 2 s
     - ``.ci/run``
   * - ``make formal``
     - 337 s (21 proofs, two of them known issues)
     - ``.ci/run``
   * - ``make mutants`` (90 mutants, 9 eqy proofs)
     - 2,242 s
     - ``.ci/run``
   * - whole run, with the installs
     - 5,633 s
     - ``.ci/run``

The run ends inside the two hours that a run may take on two cores, with
26 minutes to spare, but it misses the aims of half an hour in all and ten
minutes for lint, test and elab. ``make test`` and ``make mutants`` take most
of the time. The longest tests (``post_retry``, ``netlist_sig_default``,
``cut``, ``post_default``, ``regacc`` and ``mb_bira``) took 320 to 713 s of
CPU each in this run, against 140 to 320 s in an earlier two-core run of
nearly the same tree (2,980 s in all), although the logic BIST's RTL and
tests did not change in between. Every mutant builds and runs its unit test
again. ``make
formal`` is set by the ``jtag`` proof, which always runs to its 300 s limit.

The build changes were measured on the shared 8-core machine with
``LB_JOBS=3`` and an empty ccache, before and after, while other work kept the
load average between 12 and 34. At that load a wall-clock time varies by tens
of percent between runs, so the table also gives CPU time (user and system,
from ``/usr/bin/time``). The two header settings were also compared on one
verilated field testbench, built both ways at the same time.

.. list-table::
   :header-rows: 1
   :widths: 36 20 20 24

   * - step
     - before
     - after
     - measured by
   * - ``make test``, wall clock
     - 2,443 s, 59 passed (load 12 to 28)
     - 2,180 s, 58 passed (load 15 to 31)
     - ``LB_JOBS=3 /usr/bin/time -v make test``
   * - ``make test``, CPU time
     - 5,079 s
     - 4,938 s
     - the same
   * - plain field testbench, C++ build from an empty ccache, CPU time
     - 414 s
     - 342 s
     - ``make -j 2`` in the Verilator output, load 25
   * - one-cell-chain testbench after it (57 of 62 compiles from ccache), CPU time
     - 124 s
     - 114 s
     - the same
   * - ``tap_meta``
     - 39 s, a build of its own
     - 18 s, the build of ``tap``
     - the ``make test`` logs
   * - catching tests on the unmutated copy in ``make mutants`` (``acc``, ``tap``,
       ``decomp``, ``seq``, ``stim``, ``occ``, ``pwr``)
     - 186, 223, 118, 110, 91, 41 and 17 s, each built cold (their times in ``make test``)
     - 72, 56, 15, 12, 12, 8 and 3 s, built from ccache
     - ``LB_JOBS=3 make mutants``
   * - ``make mutants``
     - 1,415 s on two cores at load 3 to 7 (the run above), not repeated here
     - 2,130 s and 3,229 s of CPU at load 28 to 34, 28 passed, 0 failed
     - ``LB_JOBS=3 /usr/bin/time -v make mutants``

The before column of the unmutated copy gives the times of the same tests in
``make test``, because the copy lay at another path and its C++ named the
sources by that path, so no build of it could come from ccache. In the run
after the changes ``netlist_sig_default`` timed out at its limit of
900 s. It was the first test to need the plain field testbench, so it carried
the CUT synthesis, that build (551 s at a load of 26) and the kyupy check in
turn. Run again alone, with the builds in place, it passed in 122 s. Its
limit is now 1,500 s, like that of ``post_retry``.

In that run of ``make mutants`` the nine ``acc`` mutants took 81 to 217 s each
and the other test runs 22 to 166 s. The eqy proofs of m30 and m32 on
``lb_tap`` took 1,282 and 1,271 s, and the run ended with them. Every mutant
already runs against the smallest testbench that holds its module. The other
testbenches that hold ``lb_acc``, ``lb_hold`` or ``lb_occ`` (``tap`` and
``decomp``) took longer in ``make test``, so the test column of the mutant
table is unchanged.

The CPU time of ``make test`` fell by 141 s (3%), part of which is the kyupy
check that the time-out cut short, so the gain is small and well short of the
aims. Most of that time goes to work that no build option removes: six builds
of the top-level testbenches, each with a test program coroutine that takes
about 70 s of CPU at ``-O0`` alone, the Icarus run of ``cut`` (423 s at a load
of 25), the synthesis and kyupy checks of the netlist tests, and the long
simulations (``post_default``, ``post_retry``, ``timing_range`` and ``regacc``
run for several minutes each). Sharing one build among the variants would need
the testbench to take the POST program and the chain lengths at run time
instead of as configuration parameters. A smaller coroutine would need the
test tasks in a class, because Verilator 5.052 keeps a module task out of line
(``-fno-inline-funcs``) only when it touches no module variable.

A mutant run needs only the verdict of its test, so ``make mutants`` builds
every catching test without coverage instrumentation. The runner leaves out the
``--coverage-*`` options of the testbenches that it verilates itself and sets
``LB_NO_COVERAGE=1`` for the run scripts, which then leave them out too. ``make
test`` and ``make coverage`` build with coverage as before. The memory BIST's
analysis unit testbench (``mb_bira``, 11 mutant rows) gives the largest gain,
because coverage more than doubles its C++ (66 MB in 117 files against 31 MB in
50). A lower C++ optimization was tried as well and dropped. At ``-O0`` the
build of ``mb_bira`` took 110 s of CPU instead of 212 s, but its simulation had
used 61 s of CPU (18 s at ``-Os``) when it was stopped after 120 s of wall
clock, against the test's limit of 60 s. Note that the simulation at the usual
``-Os`` took 47 s of wall clock at that load, close to the limit. ccache served
30 of the 62 compiles of the three-row run in the table. Verilator compiles
``mb_bira`` and the runner's testbenches in two groups of files, so a mutant
recompiles every group that includes a changed file. The run scripts of
``mb_bira``, ``cmp`` and the ``fv_twins`` and ``queue`` units pass absolute
source paths, which Verilator writes into the C++ (14 of the 50 files of
``mb_bira``), so those files never share a ccache entry between copies of the
tree, whatever ``CCACHE_BASEDIR`` says. We left them as they are. The builds
were made one compiler each (``-j 1``) on the shared 8-core machine at a load
average of 18 to 28, one after the other within 25 minutes, so the figures of a
pair are comparable.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - step
     - with coverage
     - without coverage
     - measured by
   * - ``mb_bira`` build, wall clock and CPU
     - 706 s, 652 s
     - 216 s, 212 s
     - ``verilator -j 1`` with the options of its run script
   * - ``lb_ls_tb_top`` build, wall clock and CPU
     - 193 s, 144 s
     - 161 s, 97 s
     - ``verilator -j 1`` with the runner's options
   * - rows m43, m72 and m01, base runs included, from an empty ccache
     -
     - 526 s, 3 killed (m43 145 s, m72 16 s, m01 17 s)
     - ``scripts/mutants.py run --jobs 1 m43 m72 m01``, the command of
       ``make mutants``

Earlier measurements of single steps:

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - step
     - time
     - measured by
   * - the test program coroutine of the field testbench alone, ``-O0``
     - 90 s
     - one compiler, load 13
   * - the same, in a later tree (15 MB of C++)
     - 73 s of CPU, 1.9 GB of memory
     - one compiler, load 16
   * - the precompiled header of the field testbench, parsed as a plain header
     - 2.3 s of CPU for each file that includes it
     - one compiler, load 16
   * - the same at ``-O1``
     - over 10 min, stopped
     - one compiler, load 25
   * - ``occ`` unit test, simulation without and with coverage
     - 4.7 and 6.3 s of CPU
     - three runs each


Measured figures
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 16 24

   * - figure
     - value
     - target
     - measured by
   * - POST run length, default program
     - 4,293,689 cycles
     - formula exactly
     - ``post_default``
   * - mean CUT toggles per shift cycle, hold on at d = 13 against hold off
     - 27.9% (POST weights), 26.0% (uniform)
     - at most 30%
     - ``make toggles``
   * - same at d = 4, 8, 12 and 15 (POST weights)
     - 78.1%, 56.0%, 33.7%, 16.5%
     -
     - ``make toggles``
   * - CUT response differ rate, hold off
     - 0.39 (POST weights), 0.47 (uniform)
     -
     - ``make toggles``
   * - stuck-at test coverage, 4,096 POST patterns, shipped program
     - 95.12% (334,057 of 351,184)
     - 95%
     - ``make faults-full``
   * - stuck-at fault coverage, same patterns, every fault
     - 90.90% (334,057 of 367,498)
     -
     - ``make faults-full``
   * - transition test coverage, same patterns, every consecutive pulse pair
     - 71.21% (291,396 of 409,201)
     - 85%
     - ``make faults-full``
   * - transition fault coverage, same patterns, every fault
     - 57.80% (291,396 of 504,184)
     -
     - ``make faults-full``
   * - stuck-at test coverage, 4,096 uniform patterns without holding, shipped program
     - 89.73% (315,133 of 351,184), fault coverage 85.75% (315,133 of 367,498)
     -
     - ``make faults-full``
   * - weighted over uniform stuck-at, shipped program, test coverage
     - +5.39 points (18,924 faults), fault coverage +5.15 points
     - at least 5 points
     - ``make faults-full``
   * - stuck-at cost of holding at d = 13, shipped program, test coverage
     - −0.37 points (hold-off log 94.76%, 332,772, so holding detected 1,285 more faults), fault coverage −0.35 points
     - at most 2 points
     - ``make faults-full``
   * - stuck-at test coverage, 4,096 POST patterns, former stitching
     - 92.33% (322,657 of 349,453)
     - 95%
     - ``make faults-full``
   * - stuck-at fault coverage, same patterns, every fault
     - 88.17% (322,657 of 365,966)
     -
     - ``make faults-full``
   * - transition test coverage, same patterns, every consecutive pulse pair
     - 68.43% (277,781 of 405,945)
     - 85%
     - ``make faults-full``
   * - transition fault coverage, same patterns, every fault
     - 55.37% (277,781 of 501,652)
     -
     - ``make faults-full``
   * - stuck-at test coverage, 4,096 uniform patterns without holding
     - 88.21% (308,239 of 349,453)
     -
     - ``make faults-full``
   * - stuck-at fault coverage, same uniform patterns, every fault
     - 84.23% (308,239 of 365,966)
     -
     - ``make faults-full``
   * - weighted over uniform stuck-at, test coverage
     - +4.13 points (14,418 faults)
     - at least 5 points
     - ``make faults-full``
   * - weighted over uniform stuck-at, fault coverage
     - +3.94 points
     -
     - ``make faults-full``
   * - stuck-at test coverage, 4,096 POST patterns with holding off
     - 92.49% (323,226 of 349,453)
     -
     - ``make faults-full``
   * - stuck-at cost of holding at d = 12, test coverage
     - +0.16 points (569 faults)
     - at most 2 points
     - ``make faults-full``
   * - stuck-at cost of holding at d = 12, fault coverage
     - +0.16 points
     -
     - ``make faults-full``

The toggle figures are of the stitching by preferred weight (the former
stitching gave 28.1% for both weightings, and 76.5%, 52.7% and 9.2% at d = 4, 8
and 15). The ``make faults-full`` figures above are of the former stitching and
its netlist. On the stitching by preferred weight ``make faults`` grades the
same 2,000-fault sample size on the new netlist (367,498 collapsed stuck-at
and 504,184 transition faults), so the two samples hold different faults:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - 4,096 patterns, ``make faults``
     - former stitching, d = 12
     - preferred weight, d = 12
     - preferred weight, d = 13 (shipped)
   * - stuck-at, every fault
     - 87.90% (86.4 to 89.3)
     - 90.95% (1,819 of 2,000, 89.6 to 92.1)
     - 90.60% (1,812 of 2,000, 89.2 to 91.8)
   * - stuck-at, without proven-untestable faults
     - 92.58% (91.3 to 93.7)
     - 95.94% (1,819 of 1,896, 95.0 to 96.7)
     - 95.57% (1,812 of 1,896, 94.6 to 96.4)
   * - transition, every fault
     - 55.95% (53.8 to 58.1)
     - 60.10% (1,202 of 2,000, 57.9 to 62.2)
     - 59.85% (1,197 of 2,000, 57.7 to 62.0)
   * - transition, without proven-untestable faults
     - 64.35% (62.1 to 66.6)
     - 73.70% (1,202 of 1,631, 71.5 to 75.8)
     - 73.39% (1,197 of 1,631, 71.2 to 75.5)
   * - stuck-at, uniform without holding
     - 84.00% (82.3 to 85.5)
     - 85.00% (1,700 of 2,000, 83.4 to 86.5)
     - the same log
   * - weighted over uniform, fault coverage
     - +3.90 points (+2.7 to +5.1)
     - +5.95 points (+4.72 to +7.18)
     - +5.60 points (+4.35 to +6.85)
   * - weighted over uniform, test coverage
     - not graded
     - +6.28 points (+4.98 to +7.58)
     - +5.91 points (+4.58 to +7.23)
   * - hold cost, fault coverage
     - +0.20 points (−0.56 to +0.96)
     - −0.90 points (−1.71 to −0.09)
     - −0.55 points (−1.36 to +0.26)
   * - hold cost, test coverage
     - not graded
     - −0.95 points (−1.80 to −0.10)
     - −0.58 points (−1.44 to +0.28)

The two columns of the stitching by preferred weight were graded by the grader
of this tree on the logs of the candidates of section POST program
(``dv/fault/run.sh weighted``, ``uniform`` and ``hold`` with ``KEEP_LOGS=1``).
At density 12 an earlier grade of the same program gave the same detected
counts, but left more transition faults unproven (1,743, so 68.96%), and the
former-stitching column comes from grades of that time. The full lists of the
shipped program were graded once, as given below.

The shipped program (stitching by preferred weight, d = 13) was graded over
the full collapsed lists of its netlist (367,498 stuck-at and 504,184
transition faults) with::

  make faults-full JOBS=4

on a copy of the tree, on the 8-core machine shared with two layout runs, the
mutant runs and a CI run, at a load average of 12 to 25. The RTL logs were
made from scratch. The POST grade took 3,859 s: the stuck-at simulation 2,088 s
on 4 processes and its proofs 233 s (9,691 faults sent to the miters, 501
proven), and the transition simulation 1,046 s and its proofs 414 s (115,686
faults sent to the miters, 7,939 proven). The uniform and hold-off stuck-at
grades, over the same proofs, took 1,213 s and 638 s. No proof was left
undecided. The proven-untestable stuck-at faults are 16,314 (15,552 tied by
the test-mode constants, 261 without a structural path, 501 by the
propagation miter), and the transition faults 94,983 (41,696 tied, 21,038
cross-domain only and 262 without a path by the structural rules, 24,048 more
by the structural rules, 7,148 by the launch miter, 791 by the propagation
miter). Of the 117,805 transition faults that are neither detected nor proven
untestable, 49,138 never make a transition and 68,667 are launched but not
propagated. Of the 17,127 such stuck-at faults, 1,270 are never excited and
15,857 are excited but not propagated.

The coverage figures of ``make faults-full`` are over the full collapsed lists
(365,966 stuck-at and 501,652 transition faults on the former stitching,
367,498 and 504,184 on the current one), so they carry no sampling
interval. The targets are set against the test coverage (section Fault
grading). The weighted-over-uniform figure is the coverage of the POST log
minus that of the uniform log, and the hold cost is the coverage of the
hold-off log minus that of the POST log, so a negative cost means that holding
detected more faults. Both are taken on the same full stuck-at list and the
same proofs, so they are exact too.

The full lists were graded with::

  KEEP_LOGS=1 make faults-full JOBS=3

on the 8-core machine, shared with layout runs, formal proofs and other
simulations at a load average of 18 to 28. The three RTL logs were copied from
a run of the same program on a copy of the tree. On 3 processes the stuck-at
simulation took 2,737 s and its proofs 434 s, with 14,654 faults sent to the
miters. The transition simulation took 1,836 s and its proofs 1,498 s, with
128,064 faults sent to the miters. The whole POST grade, setup and proofs
included, took 6,521 s.

The proofs of the earlier grader took 1,162 s for 15,037 stuck-at miters on 3
processes at a load average of 11 to 17, and its transition proofs were
stopped after an estimate of about 3.5 hours. The grader now builds each
miter from the cone of one line on variables of its own, proves the launch
before the propagation, and spares the launch miters that random two-frame
simulation shows to be satisfiable (Fault grading, in ``dv/fault``).

The uniform and hold-off logs are graded after the POST log with its proof
list. That part of the run had not finished when these figures were written, so
their detected counts above are those of the earlier ``make faults-full`` on
logs of the same programs, over the denominator of the current proofs. The
proofs hold for both logs, because they observe the same chains and pulse the
same domains as the POST log.

The sampled figures agree with the full lists. Every full-list fault coverage
lies inside the 95% interval of the 2,000-fault sample of ``make faults``,
which was last run with the earlier proofs, so its test coverage is not
compared here:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - 4,096 patterns
     - ``make faults`` (2,000-fault sample)
     - ``make faults-full``
   * - stuck-at fault coverage
     - 87.90% (86.4 to 89.3)
     - 88.17%
   * - transition fault coverage
     - 55.95% (53.8 to 58.1)
     - 55.37%
   * - stuck-at fault coverage, uniform without holding
     - 84.00% (82.3 to 85.5)
     - 84.23%
   * - weighted over uniform, fault coverage
     - +3.90 points (+2.7 to +5.1)
     - +3.94 points
   * - hold cost, fault coverage
     - +0.20 points (−0.56 to +0.96)
     - +0.16 points

The ``fault_grade`` test of ``make test`` grades 300 sampled faults of each
list on the first 64 POST patterns only. An earlier check graded the full
lists on its log without proofs, after ``make test TESTS=fault_grade``::

  build/venv/bin/python dv/fault/fault_grade.py \
    build/tests/fault_grade/ci.patterns --model stuck transition --sample 0 --jobs 3

Both full-list fault coverages lie inside the test's intervals. The test
coverage of the full lists on this log was not measured with the current
proofs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - 64 POST patterns
     - ``fault_grade`` (300-fault sample)
     - full list
   * - stuck-at fault coverage
     - 80.00% (75.1 to 84.1)
     - 78.98% (289,024 of 365,966)
   * - stuck-at test coverage
     - 83.33% (78.6 to 87.2)
     - not measured
   * - transition fault coverage
     - 28.00% (23.2 to 33.3)
     - 31.42% (157,607 of 501,652)
   * - transition test coverage
     - 34.43% (28.8 to 40.6)
     - not measured

``make test TESTS=fault_grade`` took 182 s with ``LB_JOBS=2`` and passed, and
its RTL run wrote its own coverage data.

The undetected faults of the 4,096 POST patterns split as follows (full lists,
``make faults-full``). The classes say why simulation missed a fault, and the
proof columns how many of them are proven untestable:

.. list-table::
   :header-rows: 1
   :widths: 28 12 24 12 24

   * - class
     - stuck-at
     - proven
     - transition
     - proven
   * - tied by test-mode constants
     - 15,574
     - all, by constant propagation
     - 41,830
     - all, by constant propagation
   * - no structural path to an observed cell
     - 383
     - all, structural
     - 428
     - all, structural
   * - cross-domain only
     - 0
     -
     - 21,196
     - all, structural
   * - never excited
     - 2,494
     - none
     - 88,621
     - 20,463: 13,173 structural, 7,232 by the launch miter, 58 by the
       propagation miter
   * - excited but not propagated
     - 24,858
     - 556 by the propagation miter
     - 71,796
     - 11,790: 10,945 structural, 845 by the propagation miter
   * - undetected in all
     - 43,309
     - 16,513
     - 223,871
     - 95,707

No stuck-at proof is left undecided. Three miters hit the first budget of
20,000 conflicts and were proven with the second of 1,000,000. No transition
proof is left undecided either. Five miters hit the first budget and were
decided with the second. Of the 26,796 undetected stuck-at faults that are not
proven, 12,698 showed a one-frame test in simulation (their effect reached a
useful flop but not an observed cell by the end of the window) and 14,098 have
one by SAT, so they are random-pattern resistant rather than redundant. Of the
128,164 undetected transition faults that are not proven, 8,235 showed a
one-frame test in simulation and 119,929 have both a launch and a propagation
frame by SAT. The program is the POST program of the testbench: generated
weight sets, a schedule of 128 patterns per set, 4 core and 4 half pulses,
density 12 on every chain and chains 20 and 21 masked.

The cross-domain-only faults are proven by the structural rule. Between the two
pulses of a pair only the flops of the pulsed domain change, so a line outside
the fanout of those flops (and of the RAM data, the chain inputs and the clock
lines read as data) keeps its value and launches nothing. At the capture pulse
only the flops of that domain take the effect, so a line whose fanout reaches
no such flop with a path to an observed cell cannot be captured. A
cross-domain-only line fails one of the two in every domain that has a pulse
pair, so no pattern of any generator detects it under launch-on-capture with
the stagger. These figures were measured on the former stitching,
before the X chain and the stitching by preferred weight of the POST program
section.

Layout
------

``make synth`` synthesizes each build in the OpenROAD flow on ASAP7 and times
the buffered netlist before placement (``syn/report.tcl``). ``make pnr`` lays
each build out whole (the constraints are described in the Lindsborg-LBIST
design, section Physical design) and ``syn/pnr_report.tcl`` reads the routed
result. Slack after routing is taken with the extracted parasitics, at the slow
(WC) and fast (BC) corners, with ``clk`` at 600 MHz and ``tck`` at 25 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - ``lb_field``
     - ``lb_mfg``
   * - cells, area after synthesis (``make synth``)
     - 19,121, 2,640 µm²
     - 22,931, 3,277 µm²
   * - worst setup slack before placement, WC (``make synth``)
     - +412 ps
     - +404 ps
   * - layout stage reached (``make pnr``)
     - routed, ``syn/pnr_report.tcl`` passes
     - routed, ``syn/pnr_report.tcl`` passes
   * - cells, area
     - 19,933, 2,800 µm²
     - 23,823, 3,472 µm²
   * - worst setup slack
     - +30.4 ps at WC, +376.6 ps at BC
     - +11.1 ps at WC, +368.5 ps at BC
   * - worst hold slack
     - +61.7 ps at WC, +27.9 ps at BC
     - +65.9 ps at WC, +28.1 ps at BC
   * - router DRC violations, unrouted nets
     - 0, 0
     - 0, 0
   * - cores, wall time
     - 3 cores, 226 min
     - 3 cores, 74 min

Both layouts were run on the final RTL, each from a fresh copy of the tree.
The ``lb_field`` layout ran side by side with CI runs and other simulations on
the 8-core machine at a load average of 7 to 19, which explains its wall time,
and the ``lb_mfg`` layout beside two other layout runs and simulations at a
load average of 8 to 20. Hold repair in the ``lb_mfg`` layout added 604
buffers, and detailed routing went from 9,355 violations after its first
iteration to none after its seventh. The ``lb_field``
layout is the third of that build. The first reached global routing at
−9.1 ps on the APB read path, and the second, with the APB address registered
one cycle ahead, routed clean at +13.4 ps.

The ``lb_mfg`` layout is the third of that build. The first reached clock tree
synthesis at −3.6 ps on the same path, because the clock insertion delay
(about 290 ps) counts against the output port budget. ``lb_acc`` now registers
a one-hot word select with the address (Lindsborg-LBIST design, section
Register file), which leaves an AND-OR of register bits on that path, and the
second layout closed setup with +15.5 ps. It missed hold at the fast corner by
0.97 ps on four paths from the ``tms`` and ``tdi`` ports into the TAP, because
the SDC then timed these inputs from the rising edge of ``tck`` with a minimum
delay of zero. The tester drives them on the falling edge, as IEEE 1149.1
requires, so the SDC now times them from that edge (Lindsborg-LBIST design,
section Physical design), and the third layout was clean at both corners. The
figures above are of a fourth layout, made after the JTAG bridge was changed
to raise a REGACC request at the edge that leaves Update-DR, with the same
configuration and SDC.

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - stuck-at target met by a small margin
     - The shipped program (stitching by preferred weight, density 13) reaches
       95.12% on the full list (334,057 of 351,184, ``make faults-full``),
       0.12 points above the target. Of its 17,127 undetected faults that are
       not proven untestable, 1,270 are never excited and 15,857 are excited
       but not propagated. Most sit behind the wide comparators and decoders
       of the CUT. The former stitching missed the target after two programs
       (92.33%).
   * - transition test coverage 71.21% against 85%
     - The shipped program gives 71.21% on the full list (291,396 of 409,201,
       fault coverage 57.80% of 504,184, ``make faults-full``). Of the 117,805
       undetected faults that are not proven untestable, 49,138 never make a
       transition and 68,667 are launched but not propagated. The former
       stitching gave 68.43%. After three rounds of levers no further attempt
       was made.
   * - two mutants waived (m05, m19)
     - Each is equivalent only inside ``lb_core``, and a miter of two copies of
       ``lb_core`` did not decide within the time a mutant may take (see
       Mutants).
   * - CI aims missed on two cores
     - ``.ci/run`` took 5,633 s on two cores in its last measurement, inside
       two hours, but misses the aims of half an hour in all and ten minutes
       for lint, test and elab, which took about 51 minutes (see Continuous
       integration).
   * - request edge of the JTAG bridge not proven
     - The JTAG proofs check that no access is lost or performed twice and
       the RESULT bounds, but not the ``tck`` edge at which a request rises.
       The assertion ``a_request_at_update`` and ``jtag_stopped_tck`` check
       that edge, and the test stops ``tck`` low only.
   * - proofs from a free state
     - Every proof starts from a free state, and a transition fault is proven
       only when each domain is closed by its launch miter or by its
       propagation miter alone. A fault that the run can never test, because
       it needs a state the run never reaches or a launch and a propagation
       that no single state gives together, stays in the denominator. The test
       coverage is therefore a lower bound of the coverage of the faults that
       the run could test.
   * - chain outputs not observed by the grader
     - Only the scan cells are observed, so faults on the output gating behind
       the last cell of a chain count as undetected.
   * - ``jtag`` undecided
     - With ``tck`` free (any pause, at least 10 ``clk`` edges a period) the
       bounded proof had no result for depth 185 after 900 s (``make formal
       PROOFS=jtag FORMAL_TIMEOUT=900``), beyond the 300 s that ``make formal``
       gives each proof, so CI stops it undecided
       and reports it apart. ``jtag_periodic`` and ``jtag_periodic_24`` check
       the same rules with a periodic ``tck`` and pass.
   * - periodic JTAG proofs cover ratios of 10 to 12 and 24 only
     - The deciding JTAG proofs have a periodic ``tck`` of 10 to 12 or of 24
       ``clk`` periods. A ``tck`` that pauses or changes its period, and the
       ratios from 13 to 23 and above 24, are left to ``jtag``.
   * - ``jtag_any_ratio`` fails
     - The proof fails in ``make formal`` on the specification's RESULT 3
       bound at BMC step 40.
       Both clocks are free, so their ratio can change within one reset
       report. In the counterexample ``clk`` gives four edges after ``rst_n``
       rises before ``tck`` echoes the report (a TAP reset holds the echo low
       until then), and then runs slower than ``tck``. The six ``clk``
       periods of the bound are spent before ``tck`` has echoed the report,
       the report is withdrawn at the fourth
       ``tck`` edge after the sixth ``clk`` edge and its echo at the fifth,
       and an Update-DR at that fifth edge reads RESULT 3 where the bound says
       it is served. A copy of the harness with ``trst_n`` held high after the
       start fails the same way at step 40. The specification requires
       ``clk`` to run at least ten times faster than ``tck``, and a handshake
       that waits for ``clk`` edges cannot meet a bound in edges when ``clk``
       may stall after the edges it counts, so this is not a fault against
       the specification. The proof therefore checks nothing about the bridge
       at other ratios, the bound after a TAP reset included.
   * - toggle ratio measured on weight sets 0 and 1 only
     - ``make toggles`` runs 256 POST patterns, and the schedule gives each set
       128, so sets 2 and 3 are not in the ratio of 27.9% at density 13.
   * - hold densities compared on samples
     - The candidates of section POST program were graded on 2,000-fault
       samples, and the stuck-at intervals of densities 13 and 14 overlap.
       The cells of each chain in state order were measured at density 12 only
       (31.5%, an earlier trial plan), not with a higher density, and not
       graded.
   * - 72 input register cells on the X chain
     - The 32 chains cannot hold every core cell outside the X chain in the
       core domain, so the X chain also carries 72 core input register cells
       (see POST program). Their hold paths are not observed.
   * - ``gls_post`` does not use the library's flop and latch models
     - Verilator 5.052 runs the ASAP7 UDP flop models so that a two-flop chain
       shifts in one edge, so ``DFFASRHQNx1``, ``DFFHQx4`` and ``DLLx1`` are
       behavioural models in ``gls_post``. Only ``gls_xreset`` (Icarus) runs them.
   * - ``gls_jtag`` performs no JTAG write
     - The ``lb_mfg`` netlist starts the default POST at reset release, and
       the test keeps the grant low, so every register write over JTAG is
       refused. The TAP, JTAG reads and the refusals are checked on gates,
       a performed JTAG write is not.
