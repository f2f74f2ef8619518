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
       by DONE with PASS and the lock and POST_PENDING clear.
     - ``lb_fv_iso``: ``lb_seq`` and ``lb_pwr`` as wired in ``lb_core``, with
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
     - ``lb_fv_seq``: the same pair and program as ``iso``. The periodic tick
       and the POST start are read from ``u_seq``.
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
   * - ``jtag``
     - Each Update-DR that is taken (the capture would not read BUSY) gives
       at most one access on the ``lb_acc`` port. A result of done or refused
       means the access was performed exactly once. RESULT 3 comes only after
       a ``clk`` reset during the access, or when the access began in one or
       within three ``clk`` edges of its end, and an access whose request a
       reset saw high reads RESULT 3 and is never performed.
     - ``lb_fv_jtag``: ``lb_jtag_bridge`` with its ``lb_tap``, with ``tck``
       and ``clk`` as two free clocks (``multiclock on``), free ``tms``,
       ``tdi``, ``trst_n`` and ``rst_n``. ``clk`` gives at least 10 edges
       between two ``tck`` edges, the ratio at which the specification times
       the result. Each reset changes only at an edge of its own clock.
       ``lb_acc`` answers within two cycles, a new access after a TAP reset
       waits for 8 ``clk`` edges, an access meets at most three ``clk``
       resets, and the capture value is read from the bridge. ``tdi`` is
       low outside Shift-IR and the read data is zero, so every access is a
       read of CTRL, because no control decision of the bridge looks at the
       data.
   * - ``jtag_any_ratio``
     - As ``jtag``.
     - The same harness with any ratio and phase of the two clocks and free
       data. It fails and is a known issue (below).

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
     - 8 s
   * - ``iso``
     - abc pdr
     - full
     - 117 s
   * - ``seq``
     - abc pdr
     - full
     - 12 s
   * - ``occ``
     - abc bmc3
     - bounded, depth 56
     - 112 s
   * - ``jtag``
     - abc pdr
     - undecided
     - over 25 minutes, stopped
   * - ``jtag_any_ratio``
     - abc bmc3
     - bounded, depth 72
     - 69 s, fails at step 49

The run times are wall-clock times of one run on the shared build machine
at a load average of about 35 on 8 cores. The CPU time is far lower (62 s
for ``occ`` in one run of 304 s).

The ``occ`` proof is bounded because PDR did not converge on the window
counters in two runs of about ten minutes each. Depth 56 reaches the end of
the first capture window of a run started in the first cycle after reset,
for the longest window of the configuration (20 entry cycles after the
look-ahead, at most 6 shift cycles, W up to 22 and the strobe pipeline).
L·D takes odd and even values, so the first window meets both half-rate
alignments. Later windows of a run and a second run after a kill are not
reached.

The harnesses were checked against a planted fault only for ``pwr_kill``
(the lost-grant term removed from the kill condition in a copy of
``lb_pwr``, caught at step 6), and ``iso`` found the bug described below.
The other harnesses have not been checked for vacuity.

Every property is also written as a concurrent assertion at the end of its
module, and runs in every testbench that builds the module:
``a_kill_on_abort``, ``a_kill_on_grant_loss``, ``a_isolated_from_grant`` and
``a_isolation_hold`` in ``lb_pwr``, ``a_lock_isolated`` and
``a_post_isolated`` in ``lb_core``, ``a_apb_start_rule``,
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
   * - coverage target
     - Line and branch coverage are not set up.
   * - ``occ`` proof bounded
     - PDR did not converge on the window counters, so the capture window is
       proved to depth 56, the first window of a run in the small
       configuration (see Formal proofs).
   * - isolation and POST_PENDING
     - The specification keeps isolation on while POST is pending, and names
       only the fail lock as an exception. A passing POST releases isolation
       in cycle X0 + RERESET + ISO_HOLD and clears POST_PENDING with DONE one
       cycle later, as it does for the lock. The ``iso`` proof checks that
       exception, and either the specification or the RTL must change.
   * - JTAG access in flight at a ``clk`` reset
     - The specification says such an access captures RESULT 3 and is never
       performed. An Update-DR taken while the acknowledge of the previous
       access is still high raises its request only after that acknowledge
       falls, which a ``clk`` reset can make happen after the reset ends. The
       access is then performed once with a normal result. The ``jtag`` proof
       checks RESULT 3 only for a request that the reset saw high.
   * - ``jtag`` undecided
     - PDR ran for 25 minutes on the shared machine, with and without the
       data held at zero, and gave no result. ``make formal`` stops it at its
       time limit and reports it as failed. The bridge's assertion twins ran
       in the ``tap`` unit test and held.
   * - ``jtag_any_ratio`` fails
     - With ``clk`` about as fast as ``tck``, an access is in flight, a
       ``clk`` reset makes the bridge answer it with RESULT 3, and a second
       ``clk`` reset comes before ``clk`` has seen the request fall. After the
       second reset the bridge answers the old request again. The next access
       raises its request while this stale acknowledge is high and captures
       RESULT 3 although no reset touched it (BMC step 49). In a PDR run of
       the same harness the next access was then still performed while it
       read RESULT 3 (step 70). Each access should get its own acknowledge.
       The bridge is unchanged, and ``jtag`` proves the access rules at the
       10:1 clock ratio.
   * - JTAG access after a TAP reset
     - The specification relies on ``clk`` taking a dropped request in its
       next two cycles. The ``jtag`` proof needs 8 ``clk`` edges between a TAP
       reset and the next Update-DR. With 3 it finds a dropped access that
       ``clk`` performs, and acknowledges, after the next Update-DR has raised
       its request, so the two can be confused when ``clk`` is much slower
       than ``tck``.
   * - ``make pnr``
     - Not set up. ``make synth`` times the synthesized netlist before
       placement only, and the manufacturing build is not synthesized yet.
   * - RAM X in the fault grader
     - The grader is two-valued and holds the RAM outputs at zero, which is
       optimistic for faults that reach the masked chains' logic.
