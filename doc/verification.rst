Lindsborg-LBIST verification
============================

The block is verified against the interface specification by testbenches that
were written from it without reading the RTL. Expected values come from one
transaction-level reference model, or from an independent implementation (the
kyupy gate-level flow and its Python fold model, and a Python model checked
against galois). The designers' unit testbenches carry their own behavioural
models of the specification, written apart from the RTL.

Testbench
---------

The field testbench (``dv/tb``) places ``lb_field`` next to the CUT model, a
clock unit, a PMU model and an APB bus-functional model.

- The CUT model (``dv/cut``) is a closed-loop neurostimulator controller of
  7,872 scan cells in 32 chains of 200 to 256 cells, 22 chains in the core
  domain and 10 in the half-rate domain, built from hand-written scan-flop
  wrappers. It has eight sensing channels with filters and an envelope
  detector, a detection state machine, a stimulation sequencer with a 6-to-64
  switch decoder, a host link with 32-bit sync and 24-bit key compares, a
  5-to-32 command decoder, telemetry and housekeeping, real cross-domain
  paths, latch-based clock gates fed by the block's enables, an uninitialized
  waveform RAM that is the only X source (it reaches chains 20 and 21 only),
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
  design produces it (``u_core.sig_valid``).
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
(7,872 flops and 65,021 gates, the RAM as a blackbox whose outputs are X) that
kyupy reads. A pattern logger bound into ``lb_field`` writes the loaded chain
inputs of every shift and the RTL's interval signatures. The Python flow loads
each logged pattern into the scan cells, simulates the capture (core pulses,
then half pulses after the stagger), unloads through the length and X masks,
folds into the MISR and compares every signature bit for bit
(``dv/netlist/README.rst`` gives the log format). ``make xreach`` simulates X
from the RAM over every capture up to 4 core and 4 half pulses and checks that
the chains reached are contained in ``x_source_chains``.

The X invariant is also checked in 4-state simulation (``dv/xcheck``): Yosys
converts the RTL of ``lb_field`` to a plain netlist, which Icarus runs with the
CUT model for a run of 4 core and 4 half pulses, asserting that the MISR never
holds an X and that the signatures are fully known.

POST program
------------

The POST program is ``post_program()`` of the testbench configuration package.
It runs the default configuration (4,096 patterns in 8 intervals of 512,
L = 256, D = 4, W = 24) with 4 core and 4 half pulses, hold density 12 on every
chain, and chains 20 and 21 masked in every interval. Four pulses per domain fit
the 24-cycle window because SE_LEAD is 3 and SE_TRAIL is 2, which makes W_min
exactly 24 (STAGGER and SE_SETTLE stay at 4, SO_RELEASE at 2).

The weight sets and the schedule are generated data. ``dv/program/select_weights.py``
writes them to ``dv/tests/cases/post_weights.svh`` (``POST_WEIGHT_CODES``, one
3-bit code per chain and set, and ``POST_RUN_LENGTH``), which the package
includes. It works on the CUT gate netlist of ``make netlist``:

1. A score simulates 512 random loads in kyupy's two-valued logic, each cell a
   one with the weight of its chain and the RAM data at zero, and records which
   line values occur in the loaded state and after one core pulse.
2. Set 0 stays uniform. Four such simulations give the line values that uniform
   patterns reach.
3. Sets 1 to 3 are chosen in turn. Starting from uniform, the script tries every
   weight on every chain, once over the chains, and keeps a change when the set
   then reaches more of the line values that no earlier set reached. Every score
   of one set uses the same random draws, so two candidates differ only in
   their weights.
4. The schedule gives each set 128 patterns, so every interval applies all four
   sets and the switch back to set 0 falls on the reseed pattern.

A line value that no pattern reaches is the excitation a stuck-at fault on that
line lacks, which is the grader's "line never at the other value" cause. The
score does not simulate faults, because one undetected fault costs about half
a second over 512 patterns and a set takes 128 scores. With the netlist built,
the data are regenerated by::

  make weights
  make golden

The search takes about 7 minutes of one core after a 4-minute netlist load.
The chosen sets:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - set
     - codes of chains 0 to 31 (0 is 1/8, 1 is 1/4, 2 is 1/2, 3 is 3/4, 4 is 7/8)
   * - 0
     - ``2222222222222222 2222222222222222``
   * - 1
     - ``1310000000023420 0042323200220444``
   * - 2
     - ``0022224222022221 3404422242224204``
   * - 3
     - ``3222222222023220 4202324202222234``

Chains 20 and 21 are weighted too, because their cells feed the logic even
though their unload is masked.

Holding stays on every chain at density 12. Leaving the chains with the wide
comparators unheld (1, 22, 24 and 25) at density 14, which still meets the
toggle target, was estimated at 86.5% stuck-at against 87.5% with every chain
held at density 12, and was not taken. That estimate used 400 sampled faults
and 2,048 patterns drawn in Python with the chosen weights and a hold model,
not the RTL's patterns, so it only ranks the two choices.

The X masks stay the same in every interval. Chains 20 and 21 must be masked
in every interval (configuration error UNMASKED_X), and no other chain can
capture an X, so a per-interval mask has nothing to open. The X-capturing cells
are the waveform read and output registers (54 cells). Chain 20 also holds the
209 input registers, whose next state is their own value, and chain 21 the 232
cells of the stimulation program table. Restitching the table onto a chain of
its own would let the grader observe the table's write logic. It was not done,
so the stitching and every chain length stay as they were.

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
   * - ``occ``, ``stim``, ``cmp``, ``acc``, ``seq``, ``pwr``, ``tap``, ``decomp``
     - unit testbenches, each against its own model, in weighted and
       compressed mode
   * - ``post_default``
     - the full POST at reset release, 4,096 patterns, every signature, PASS,
       and the run length
   * - ``apb_run``, ``periodic_run``, ``failing_run``, ``abort_run``, ``config_check``, ``reset_run``
     - APB-programmed runs back to back, periodic starts and missed ticks, a
       corrupted golden, aborts, every configuration error, resets in mid-run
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
   * - ``xcheck``
     - no X reaches the MISR in 4-state simulation
   * - ``netlist_sig_default``, ``netlist_sig_mixed``, ``xreach``
     - RTL signatures against the kyupy netlist, and the X reach
   * - ``fault_grade``
     - the fault grader runs on a small sample and agrees with kyupy's own
       fault injection
   * - ``tap_states``, ``regacc``, ``jtag_start``, ``comp_default``, ``comp_mixed``, ``mode_switch``
     - the manufacturing build over JTAG and the tester channels

Mutants
-------

``dv/mutants.tsv`` lists 30 deliberate test bugs, one line each, drawn once with
``shuf`` over the unit RTL (15 in control logic and 15 in data), with the test
that must catch each. ``make mutants`` applies each to a copy of the tree and
runs its test. A build error or a wall-clock time-out counts as a survivor.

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
   * - mean CUT toggles per shift cycle, hold on at d = 12 against hold off
     - 28.1% (POST weights), 28.1% (uniform)
     - at most 30%
     - ``make toggles``
   * - same at d = 4, 8 and 15 (POST weights)
     - 76.5%, 52.7%, 9.2%
     -
     - ``make toggles``
   * - CUT response differ rate, hold off
     - 0.38 (POST weights), 0.46 (uniform)
     -
     - ``make toggles``
   * - stuck-at coverage, 4,096 POST patterns
     - 87.90% (86.4 to 89.3)
     - 95%
     - ``dv/fault/run.sh weighted`` (2,000-fault sample)
   * - transition coverage, same patterns
     - 53.20% (51.0 to 55.4)
     - 85%
     - ``dv/fault/run.sh weighted`` (2,000-fault sample)
   * - stuck-at coverage, 4,096 uniform patterns, earlier program
     - 83.30% (81.6 to 84.9)
     - weighted at least 5 points higher
     - ``make coverage`` (2,000-fault sample)
   * - stuck-at cost of holding at d = 12, 1,024 patterns, earlier program
     - −1.0 points (−3.3 to +1.3)
     - at most 2 points
     - ``make coverage`` (2,000-fault sample)

Coverage figures are from a fixed random sample of the collapsed lists (seed 1
of the grader), with 95% confidence intervals. A full stuck-at list takes
about three hours of one core and was not run. The uniform and hold-cost rows
were measured with the earlier POST program (2 core and 2 half pulses,
hand-made weight sets) and were not repeated with the current one, whose
pulse counts the uniform and hold runs of the toggles test also take.

The earlier program gave 87.05% stuck-at (85.5 to 88.5) and 52.40% transition
(50.2 to 54.6) on the same 2,000-fault sample. Of the 242 sampled stuck-at
faults that the current program leaves undetected, 2 have no path to an
observed cell, 111 sit on lines that never take the other value, and 129 are
set but not propagated.

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - stuck-at coverage 87.90% against 95%
     - Best of two programs (hand-made sets 87.05%, generated sets 87.90%,
       within each other's interval). 111 of the 242 undetected sampled faults
       sit on lines that never take the other value. Among them are the
       branches of the CUT reset input, stuck at 1, which the capture holds
       inactive, and lines behind the wide comparators and decoders. We reason,
       without having measured it, that a per-chain weight cannot bias these,
       because one chain carries compare bits of both polarities. The CUT keeps
       these structures, so no test point was added.
   * - transition coverage 53.20% against 85%
     - Best of two programs (hand-made sets 52.40%, generated sets 53.20%).
       838 of the 936 undetected sampled faults are launched but not
       propagated. The grader takes the first two pulses of a domain as launch
       and capture, so the extra pulses of the current program do not count
       yet.
   * - weighted over uniform not measured for the current program
     - The uniform run of the toggles test was not repeated after the change
       of pulse counts. The earlier program gave +3.75 points against 5.
   * - hold cost not measured for the current program, and at 1,024 patterns only
     - The hold runs were not repeated after the change. The netlist test has
       no switch for holding or uniform weights yet.
   * - restitching of the X-source chains not done
     - Chain 21 carries the 232 program-table cells next to the waveform output
       cells, so the table's write logic is not observed.
   * - full fault lists not graded
     - About three hours of one core; only the 2,000-fault samples were run.
   * - coverage and formal targets
     - Line and branch coverage and SymbiYosys proofs are not set up.
   * - ``make pnr``
     - Not set up. ``make synth`` times the synthesized netlist before
       placement only, and the manufacturing build is not synthesized yet.
   * - RAM X in the fault grader
     - The grader is two-valued and holds the RAM outputs at zero, which is
       optimistic for faults that reach the masked chains' logic.
