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
   * - ``status_poll``
     - STATUS captured over JTAG across the start and DONE of 64 short runs,
       passing and failing in random order, with the capture swept over one
       scan period from run to run. Every capture must be one of the states the
       model gives for the run, in order, and must show DONE once it is 12
       ``tck`` plus 8 ``clk`` periods old
   * - ``_meta`` tests
     - ``pmu_cases``, ``abort_sweep``, ``abort_run``, ``lock_cases``,
       ``reset_cases``, ``reset_cases_post``, ``tap``, ``tap_states``,
       ``regacc``, ``jtag_start`` and ``status_poll`` again, with the
       metastability model of ``lb_sync`` on (``+lb_sync_random``)

With the metastability model off, every synchronizer in simulation takes
exactly two edges, and a crossing that is only correct at that latency passes.
Two faults showed up once the model was on. On a copy of the design with the
former STATUS crossing, one synchronizer per bit, ``status_poll`` passes with
the model off and fails with it on (31 captures in 64 runs showed a mix of two
cycles, such as DONE with LOCK but without FAIL). And the unit test ``tap``
failed at the REGACC turnaround of two Run-Test/Idle cycles, because one
missed setup on the acknowledge delays the result by one ``tck`` cycle, so the
specification now asks for three. The field tests with the model on stop
early on an assertion of ``lb_pwr`` (see the known issues).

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
     - 27.6% (POST weights), 27.7% (uniform)
     - at most 30%
     - ``make toggles``
   * - same at d = 4, 8 and 15 (POST weights)
     - 76.3%, 52.3%, 8.8%
     -
     - ``make toggles``
   * - CUT response differ rate, hold off
     - 0.43 (POST weights), 0.46 (uniform)
     -
     - ``make toggles``
   * - stuck-at coverage, 4,096 POST patterns
     - 87.05% (85.5 to 88.5)
     - 95%
     - ``make coverage`` (2,000-fault sample)
   * - transition coverage, same patterns
     - 52.40% (50.2 to 54.6)
     - 85%
     - ``make coverage`` (2,000-fault sample)
   * - stuck-at coverage, 4,096 uniform patterns
     - 83.30% (81.6 to 84.9)
     - weighted at least 5 points higher
     - ``make coverage`` (2,000-fault sample)
   * - stuck-at cost of holding at d = 12, 1,024 patterns
     - −1.0 points (−3.3 to +1.3)
     - at most 2 points
     - ``make coverage`` (2,000-fault sample)

Coverage figures are from a fixed random sample of 2,000 faults of the
collapsed lists, with 95% confidence intervals. A full stuck-at list takes
about three hours of one core and was not run.

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - stuck-at coverage 87.05% against 95%
     - First measurement. The weight sets are hand-made, and no procedure that
       chooses them for the CUT model exists yet. 113 of the 259 undetected
       sampled faults sit on lines that never take the opposite value in test
       mode.
   * - transition coverage 52.40% against 85%
     - As above, measured with 2 core and 2 half pulses.
   * - weighted over uniform +3.75 points against 5
     - As above.
   * - hold cost measured at 1,024 patterns only
     - The netlist test has no switch for holding or uniform weights yet.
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
   * - REGACC result across a ``clk``-domain reset
     - Found by reasoning, with no test that can show it in two-state
       simulation. The reset clears the bridge's result and read-data
       registers at once, and an acknowledge that was already crossing to
       ``tck`` can let ``tck`` take them as they change, so the capture can mix
       the access's own result with RESULT 3. The STATUS handshake guards the
       same case with a second sample, and the REGACC path does not yet.
   * - ``pmu_cases_meta``, ``abort_sweep_meta``, ``abort_run_meta``, ``lock_cases_meta``, ``reset_cases_meta``, ``reset_cases_post_meta``
     - Each stops within its first abort on ``a_abort_bound`` in ``lb_pwr``,
       which expects the outputs safe two edges after the abort is first
       sampled, as with an ideal synchronizer. The specification's
       ABORT_BOUND of 4 cycles counts one cycle of missed setup, and the model
       uses exactly that cycle, so the assertion is one cycle stricter than
       the specification. The assertion must allow that cycle (or be left out
       while the model is on) before the rest of these tests can show
       anything. The same tests pass with the model off.

