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
dropping it. Where the old text occurs more than once in the file (``mapped =
1'b1;`` in ``lb_acc``), the row is expected to have moved as far as the nearest
row of that file whose old text is unique. A row whose old text is gone fails the run with a message, and
the next ``make mutants-draw`` removes it. The draw removes only rows that are
gone or do not build, and then adds rows up to 30. A new row must pass the
``-Wall`` lint of ``make lint``, because some unit tests build with ``-Wall``.
m17 was removed this way (it failed the ``-Wall`` build of the seq test) and
m31 was drawn in its place, a data row like m17.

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

A ``make mutants`` run with ``LB_JOBS=2``, on an 8-core machine shared with
other jobs (load average about 30), settled m01 to m29 in 54 minutes: 24
killed, m11 and m23 proved equivalent, m05 and m19 waived, and no other
survivor. The run was then stopped by a signal from outside before m30 and
m31, so the wall time of a full run was not measured. m30 was proved with the
same ``lb_tap.eqy`` in a separate eqy run of 14 minutes on that machine. m31
has not yet been run against ``acc``. The three eqy proofs take about a third
of the run.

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
