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
   * - ``xcheck``
     - no X reaches the MISR in 4-state simulation
   * - ``netlist_sig_default``, ``netlist_sig_mixed``, ``xreach``
     - RTL signatures against the kyupy netlist, and the X reach
   * - ``fault_grade``
     - the fault grader runs on a small sample and agrees with kyupy's own
       fault injection
   * - ``tap_states``, ``regacc``, ``jtag_start``, ``comp_default``, ``comp_mixed``, ``mode_switch``
     - the manufacturing build over JTAG and the tester channels
   * - ``jtag_ends``
     - JTAG starts that fail, pass, are aborted, time out and are refused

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
the Verilator coverage data (``--coverage-user``).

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
outputs are safe, as the kill path of the design document describes.

A configuration error is covered once per start source and once per code from
any source. The POST program is a constant of the build, so POST reaches only
the code of a build whose POST is refused (SHIFT_DIV in the field testbench),
and MODE is reached only in the manufacturing build.

The last column names a test of ``dv/tests.list`` that hit the point in a
build with ``--coverage-user``, read with ``verilator_coverage``. A test marked
"expected, not measured" was not run with coverage, and the event is expected
there from the test's own checks.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - cover point
     - event
     - hit by
   * - ``cp_post_pass``
     - a POST run passes
     - ``post_retry`` (expected, not measured)
   * - ``cp_post_fail``
     - a POST run fails
     - ``jtag_start``
   * - ``cp_post_abort``
     - a POST run is aborted
     - ``post_retry`` (expected, not measured)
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
     - ``post_retry`` (expected, not measured)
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

Gate-level tests
----------------

``make gls`` runs two tests on the ``lb_field`` netlist that ``make synth`` writes
(the OpenROAD flow's Yosys output, ``1_2_yosys.v``), with the ASAP7 cell models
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
two sequential cells of the netlist (``DFFASRHQNx1`` and ``DLLx1``) from
behavioural models in ``dv/gls/lb_gls_cells.sv`` and every other cell from the
platform. Icarus runs every cell from the platform's models.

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
   * - ``gls_post`` does not use the library's flop and latch models
     - Verilator 5.052 runs the ASAP7 UDP flop models so that a two-flop chain
       shifts in one edge, so ``DFFASRHQNx1`` and ``DLLx1`` are behavioural
       models in ``gls_post``. Only ``gls_xreset`` (Icarus) runs them.
