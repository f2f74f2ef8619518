Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan. Each finding below is a case they worked
through and showed to fail. The plan was then fixed, and the table gives the
fix and the test or run that covers it now. A second review of the plan added
the rows marked R, and a review of the manufacturing RTL and the constraints
the rows marked V. The rows marked J are faults of the JTAG bridge that its
proofs and its reset cases, worked through by hand, showed after the RTL was
written, and J5 one that was seen at the ports of the built block. The row marked T was found by a test against the
specification. The rows marked S record the changes of the CUT model's scan
stitching, each with the case that it answers.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A periodic run has raised the request and the PMU aborts before
       granting. A kill at that point resets the running CUT while isolation is
       still off, so a stimulation output moves.
     - high
     - Before the grant is taken an abort only withdraws the request and is
       reported. The kill path is armed from the grant.
     - ``pwr`` (abort before the grant), ``pmu_cases``
   * - DR2
     - A run ends and a new start raises the request again within a few cycles.
       The PMU has not yet dropped the old grant, or an old abort is still high,
       and the block takes it as a new grant. The same after a reset or a grant
       timeout.
     - high
     - The request is raised only after the synchronized grant and abort have
       both been seen low, and that wait counts as busy. A grant that falls
       while the kill path is armed is an abort.
     - ``pwr`` (leftover grant and abort), ``pmu_cases`` (stale levels after a
       run, a reset and a timeout), ``apb_run`` (back-to-back runs)
   * - DR3
     - Interval 2 mismatches and the PMU aborts later in the run. Dropping the
       result lets the periodic retry run without a lock, and faulty logic
       drives stimulation.
     - high
     - A mismatch is latched at its compare and raises the fail lock at once. A
       later abort ends the run failed and aborted, with isolation on.
     - ``seq`` (compare against kill), ``lock_cases``
   * - DR4
     - In a failing run the exit waits for the isolation release before
       dropping the request, but the lock keeps isolation on, so the request
       never falls and the sequencer never returns to idle.
     - high
     - Under the lock the exit runs with isolation held. The request falls
       after the CUT release and the sequencer goes idle.
     - ``failing_run``, ``lock_cases``
   * - DR5
     - A failing run under the lock never reaches the event that ends T_exit,
       so the run length is not the formula's.
     - medium
     - DONE is set at a fixed offset after the final unload, the same for
       pass, fail and lock.
     - ``failing_run`` (run length)
   * - DR6
     - An X captured by a RAM-fed chain on core pulse 1 reaches an unmasked
       core chain on pulse 2, or a half-domain chain after the stagger, and the
       MISR absorbs it.
     - high
     - ``x_source_chains`` names every chain that can capture an X over 4 core
       and 4 half pulses, derived for the CUT model by X simulation, and every
       such chain must be masked in every interval before a start is accepted.
     - ``xreach`` (X simulation of the CUT netlist), ``cut`` (4-state X
       reach), ``corners`` and ``config_check`` (unmasked X refused),
       ``xcheck`` (4-state run with 4 and 4 pulses, no X in the MISR)
   * - DR7
     - Chain 5 has 200 cells and L = 256. Unload samples 200 to 255 are bits of
       the next load, so GOLDEN[0] depends on SEED[1], and the final unload has
       no seed of its own.
     - medium
     - Static chain lengths in the configuration, samples beyond a chain's
       length are masked, and the chain inputs are zero during the final
       unload.
     - ``cmp`` (length masks), ``post_default`` (signatures against the
       reference model on unequal chains), ``netlist_sig_default`` and
       ``netlist_sig_mixed`` (signatures against the gate netlist)
   * - DR8
     - A JTAG register write has crossed to ``clk`` and ``rst_n`` pulses. The
       request is still high at reset release, and the write is performed after
       the reset, possibly meeting POST.
     - high
     - After a ``clk``-domain reset the bridge waits for the request to go low
       before it accepts one, and a reset event crosses to ``tck`` so that the
       TAP reports the access as abandoned.
     - ``tap`` (reset at each handshake phase), ``regacc``, proofs
       ``jtag_periodic`` and ``jtag_periodic_24``
   * - DR9
     - An abort misses setup on the first edge, and the half enable may change
       only on half-rate edges, so it drops in cycle 5. Any extra register on
       the kill path does the same.
     - high
     - The synchronizer output feeds the output flops directly, and both
       enables drop whatever the half-rate phase.
     - ``pwr`` (bound swept over arrival time and phase), ``abort_sweep``
   * - DR10
     - With random-like responses the toggle ratio is 62% at d = 12 and 53% at
       d = 15 against the 30% target, because holding quiets only the load
       side.
     - high (target risk)
     - None in the architecture. The CUT model is built as a plausible
       controller before measuring, and the ratio is measured and a miss
       listed.
     - ``make toggles``: 27.9% of the hold-off figure at d = 13 on the
       stitching by preferred weight (S2), where d = 12 gave 33.7%, and 28.1%
       at d = 12 before it
   * - DR11
     - At d = 12 neighbouring bits of one chain differ with probability 0.125,
       so a decoder whose select register sits in consecutive cells almost
       never sees most codes.
     - medium
     - A per-chain hold enable lets chains with such structures be excluded.
     - ``stim`` (hold enable), ``make faults`` (hold cost on a fault sample
       at 4,096 patterns)
   * - DR12
     - Three stuck-at campaigns and one transition campaign on about 100,000
       faults take about 22 minutes, beyond the ten-minute CI tier.
     - medium
     - CI grades a fixed random sample with its confidence interval, and a
       separate make target grades the full lists.
     - ``fault_grade`` and ``make faults`` (samples), ``make faults-full``
       (full lists over several processes). The full lists of the shipped
       program were graded with every proof decided, in about two hours on
       4 processes of a shared machine.
   * - R1
     - The PMU aborts in mid-shift and holds ``pmu_abort`` until ``pmu_req``
       falls. If the exit waits for the abort to fall before dropping the
       request, block and PMU wait for each other. If the release counters run
       regardless, the reset and isolation releases are overridden and both
       fall in one cycle when the abort drops.
     - high
     - The abort is latched, the request falls once the CUT is safe, and the
       re-reset count starts when the abort is seen low. The PMU holds the
       abort until the request falls.
     - ``pwr`` and ``abort_sweep`` (abort held until the request falls)
   * - R2
     - After a failing periodic run the lock keeps isolation on, the request
       falls and the PMU drops the grant. Treating a grant fall under
       isolation as an abort resets the CUT while software reports, and adds a
       false abort.
     - high
     - The kill path and the grant-fall check are armed from the grant until
       the request falls, not whenever isolation is on.
     - ``pwr`` (grant fall after the request), ``lock_cases``
   * - R3
     - Scan enable rises at the end of a minimum window with D = 2, and the
       first shift edge follows within two cycles. Cells that still see scan
       enable low on that slow net capture instead of shifting.
     - high
     - SE_SETTLE dead cycles between the rise of scan enable and the end of
       the window, counted in W_min, and before the first shift of a run.
     - ``occ`` (every cycle against the timing model), ``timing_range``
   * - R4
     - A run is aborted in mid-load while a chain-input register holds 1. On
       the retry the first hold decision of that chain repeats the stale 1 and
       a good chip fails.
     - high
     - The chain-input register is cleared in the entry of every run, so the
       previous bit of a run's first load is zero.
     - ``stim`` (kill then restart), ``hold_range``
   * - R5
     - L = 200 on a CUT with 256-cell chains leaves 56 cells of functional
       state in the first capture, so the signature depends on what the
       implant was doing when the test began.
     - high
     - A start with L below the longest chain is refused with its own error
       code (SHORT_SHIFT).
     - ``seq`` (every error code), ``config_check``
   * - V1
     - A tester polls the TAP's STATUS register at the end of a run. BUSY, DONE,
       PASS, FAIL and LOCK each pass their own synchronizer into ``tck``, so a
       Capture-DR near DONE can take DONE with PASS and FAIL both clear, or
       LOCK without FAIL, and the tester reads a result that the block never
       held.
     - high
     - The STATUS bits cross as one snapshot, loaded in one ``clk`` cycle and
       held while a request and acknowledge pass through ``lb_sync``. ``tck``
       keeps a snapshot only when two samples of it agree. A capture is at most
       12 ``tck`` plus 8 ``clk`` periods old.
     - ``status_poll`` and ``status_poll_meta`` (captures swept across DONE and
       the start of passing and failing runs, against the model's sequence of
       states and the age bound)
   * - V2
     - Every synchronizer in simulation takes exactly two edges, so no test can
       show a fault that appears only when a flop resolves late, such as a
       multi-bit value that crosses bit by bit or a test that counts on the
       nominal latency.
     - medium
     - ``lb_sync`` has a simulation-only model of a late first flop
       (``+lb_sync_random``), and the PMU, reset and JTAG tests also run with
       it on.
     - the ``_meta`` tests of ``dv/tests.list``
   * - V3
     - The SDC names the CUT clock-enable ports by packed bit number
       (``cut_req[35]``, ``cut_req[34]``). A new field of ``cut_req_t`` moves
       them, and the 40% output budget silently lands on two other bits.
     - medium
     - Each build's SDC counts the fields of ``cut_req_t`` in ``lb_pkg`` to
       find the two enable bits, and stops the flow when the struct cannot be
       parsed or a field is missing or wider than one bit.
     - ``make synth`` and ``make pnr`` (both builds read their SDC this way)
   * - J1
     - An Update-DR is taken while the acknowledge of the access before it is
       still high (``clk`` slow or stopped), or just before a short ``clk``
       reset, so its request is not yet up when the reset starts. The reset
       ends before the request rises, and ``clk`` sees an ordinary request and
       performs the access with RESULT 0, although it was in flight at the
       reset.
     - high
     - A ``clk`` reset raises a report that ``clk`` holds until ``tck`` has
       echoed it. ``tck`` abandons the access in flight when it sees the
       report, and every Update-DR until the report has gone, and makes
       RESULT 3 itself. The specification gives the bound after which an
       Update-DR is served again.
     - ``tap`` and ``tap_meta`` (a short reset right after Update-DR, and one
       while an update waits for the old acknowledge with ``clk`` stopped; the
       release swept across an Update-DR), ``regacc`` and ``regacc_meta``
       (release sweep against the new bound)
   * - J2
     - A ``clk`` reset comes less than one ``clk`` period before the ``tck``
       edge that takes a result whose acknowledge has already crossed. The
       reset clears the response registers under that edge, so the capture can
       mix bits of the result and read data with RESULT 3 and zero (RESULT 0
       and 3 can give RESULT 1 or 2).
     - high
     - The response registers have no reset and load only when ``clk``
       finishes an access. RESULT 3 comes from the ``tck`` side.
     - ``tap`` and ``tap_meta`` (the reset swept over the last ``clk`` periods
       before the take, with a check that the response is steady for one
       ``clk`` period before ``tck`` takes it)
   * - J3
     - A TAP reset drops a request that ``clk`` has not yet seen low. ``clk``
       can take it up to its third edge, performs it and raises and drops the
       acknowledge by its seventh edge. A new Update-DR within one ``tck``
       period of that acknowledge raises a request that takes it as its own
       answer. The ``jtag`` proof needs 8 ``clk`` edges between a TAP reset
       and the next Update-DR, where the specification said two cycles.
     - low (a new access needs an IR and a DR scan, about 60 ``tck`` periods)
     - None in the RTL, because a dropped request that has crossed must still
       complete, and its payload must stay until ``clk``'s third edge in any
       design with a two-flop synchronizer. The specification states the
       seven edges and the two ``tck`` periods after them that the next
       Update-DR must wait, because the request now rises at the update
       edge itself.
     - Not covered below the ratio of ten, because ``jtag_any_ratio``, which
       assumes the bound, fails first on the RESULT 3 bound of the ``clk``
       reset report, which assumes the specification's ratio. In ``jtag`` and
       ``jtag_periodic`` the IR scan leaves at least 110 ``clk`` edges.
   * - J4
     - With ``clk`` about as fast as ``tck``, a ``clk`` reset makes the bridge
       answer an access with RESULT 3, and a second reset comes before ``clk``
       has seen the request fall. The bridge answers the old request again,
       and the next access takes that stale RESULT 3 (outside the
       specification's ratio of ten).
     - low
     - Follows from J1: ``clk`` no longer answers a request after a reset, so
       every acknowledge belongs to an access that ``clk`` performed.
     - Not covered: ``jtag_any_ratio`` fails first on the RESULT 3 bound.
   * - J5
     - A REGACC write of GOLDEN_LO[5] is shifted in, and one rising edge of
       ``tck`` takes the TAP from Update-DR into Run-Test/Idle, where ``tck``
       stops. The update edge only moved the bridge into a wait state, and
       the request rose at the next edge even with the old acknowledge low,
       so the write was never performed while ``tck`` stayed stopped. With
       ``tck`` running every access started one ``tck`` period late.
     - high
     - The edge that leaves Update-DR loads the payload and raises the
       request whenever the old acknowledge is seen low and no ``clk`` reset
       report is up. Only an acknowledge still seen high makes the request
       wait, for at most three edges, which the specification gives.
     - ``jtag_stopped_tck`` and ``jtag_stopped_tck_meta`` (writes, reads and
       a JTAG start with ``tck`` stopped after the update edge, served in the
       cycle the specification gives), the assertions
       ``a_request_at_update`` and ``a_wait_for_acknowledge`` of
       ``lb_jtag_bridge``
   * - T1
     - The text on the CUT release after a reset gave no exact cycle for an
       EXIT write during the release, nor for a phase that starts again after
       a run ended before its grant. ``release_cases`` read it one way and the
       block ended both phases one cycle later.
     - low
     - The specification now gives the cycles. An EXIT write in cycle W ends
       the phase in progress in cycle max(P + n, W + 2), where P + n is the
       cycle of the usual rule with the new count, and a phase that starts
       again counts from the cycle after DONE.
     - ``release_cases``, ``release_cases_refused``
   * - S1
     - The waveform read and output cells that capture X from the RAM shared
       chains 20 and 21 with the 209 core input registers and the 232 cells of
       the stimulation program table. Both chains were masked in every
       interval, so 441 cells that never capture an X were never observed, and
       faults in the table's write logic and the input registers' hold paths
       could not be detected.
     - medium (coverage)
     - ``make weights`` finds the X cells on the netlist by a structural reach
       from the RAM read data over 4 core and 4 half pulses (40 cells) and
       stitches them onto chain 21 alone, with the 72 input register cells
       that do not fit on the other 21 core chains. ``x_source_chains`` and
       the POST masks name chain 21 only.
     - ``xreach`` (X simulation of the netlist), ``cut`` (4-state X reach and
       the plan check), ``xcheck``, ``corners`` and ``config_check``
   * - S2
     - A chain carried cells of both preferred polarities, for example compare
       bits of a wide comparator against a constant with ones and zeros, so a
       per-chain weight could bias only some of them and the weighted sets
       gained 3.94 points of stuck-at coverage over uniform patterns.
     - medium (target risk)
     - ``make weights`` finds each cell's preferred probability by tracing the
       line values that uniform patterns never reach back to the flops, sorts
       the cells of each domain by it onto the chains, and chooses the weight
       sets on that stitching. The chains keep their domain, at most 256 cells
       and unequal lengths.
     - ``cut`` (every state bit on exactly one cell of its own domain),
       ``post_default``, ``netlist_sig_default``, ``netlist_sig_mixed``,
       ``make faults``, ``make toggles`` (the toggle ratio rose to 33.7% at
       d = 12, so the POST program now holds at d = 13)

Memory BIST
-----------

The memory BIST's plan was reviewed in the same way before its RTL, by a
reviewer who had only the requirements and the plan, and who worked cases
through ordinary operation, limits, errors, resets and budgets. The budgets
(March C- at 10 and March SS at 22 operations a word, 896 spare-row flops in
the default set, 6 sub-analyzers at 2 and 2 spares and 70 at 4 and 4, the
one-word-a-cycle analysis loop at 600 MHz) came out without a fault. The rows
marked MB are its findings, except MB6 to MB8, which reviews of the RTL found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MB1
     - Memory 0 was repaired with spare row 0 for row 100. A later start with
       no reset tests through the repair, so row 100 passes. A new fault in
       row 200 makes the analysis load a record of row 200 alone, which loses
       row 100, and the verify pass fails. With no new fault an empty record is
       loaded with no verify pass, and row 100 serves faulty data. On memory 1
       an old IO entry shifts the columns under the analysis.
     - high
     - The spare and raw passes see the bare array with no record applied, the
       analysis always writes the whole record (empty when there was no fail),
       and the verify pass applies it.
     - ``mb_repair_random`` (a repair, then a second run with a new fault in
       another row and one without, with functional reads of both rows)
   * - MB2
     - Memory 1 has columns 5 and 10 stuck. With "bits at and above each
       repaired IO move up one", data bit 9 lands on faulty column 10, and
       with {5, 6} bit 5 lands on column 6, so every two-IO repair fails its
       verify pass. A property that only asks for distinct columns does not
       catch it.
     - high
     - Data bit d goes to the (d + 1)-th physical column that the record does
       not name.
     - ``mb_repair_random`` (two-IO repairs with adjacent and distant columns),
       the ``mbist_remap`` proof (no data bit on a named column)
   * - MB3
     - Column 5 stuck at 0 and spare column 32 stuck at 1. An analysis of the
       data bits alone names column 5, bit 31 lands on column 32 and the verify
       pass fails, although naming 5 and 32 repairs. A stuck flop in spare row
       0 is never tested, entry 0 is chosen, the verify pass fails and spare
       row 1 is never tried.
     - medium
     - The analysis takes the fail vector over every physical column and names
       failing spare columns like any other. A spare pass tests the spare-row
       flops before the raw pass, and failing spare rows are taken out of
       allocation.
     - ``mb_repair_random`` (faulty spare IO column, used and unused, and a
       faulty spare row, against the exhaustive repair search), ``mb_bira``
   * - MB4
     - Memory 1 is repaired with IO 5 and its user holds data. A reset of the
       controller alone clears the records while the user runs, so every read
       returns shifted bits and row repairs are dropped, with no error.
     - high
     - Records live in the collars, under the collar's reset, which is the
       reset of the memory's user. A controller reset alone leaves every
       record and all functional traffic untouched.
     - ``mb_reset_cases`` (controller reset in a raw pass and during
       functional traffic on a repaired memory, then functional reads; collar
       resets; an access in the first cycle after each)
   * - MB5
     - Boot code restores a record over APB while POST runs. A write in the
       verify pass's last element, after row 200 was read, leaves row 100 and
       reports repaired. A write in memory 1's raw pass shifts the data under
       the March, and a write in the cycle of the analysis load loses one of
       the two.
     - medium
     - A record write while a run is busy is refused with PSLVERR.
     - ``mb_start_collisions`` (record writes at random points of a run, each
       refused with PSLVERR and the record unchanged)
   * - MB6
     - Memory 2 is under test with an operation on the bus while memories 0
       and 1 serve their users, and ``rst_n`` is asserted asynchronously. The
       bus register's memory number falls from 2 to 0 and ``op_valid`` falls,
       each with its own delay, so collar 0 can see ``mem == 0`` and
       ``op_valid`` together for a few hundred picoseconds. Its
       ``test_valid`` flop catches the glitch or goes metastable, memory 0
       takes a test write over its user's data, and the user's access of that
       cycle loses to it. Hold (which rose at a controller reset with POST)
       and ``own`` change asynchronously into every collar's ``ready`` flop,
       so the user and the collar can disagree on an acceptance. RTL
       simulation cannot show it, because the reset changes every flop at
       once.
     - high
     - The controller registers one ``own``, ``op_valid`` and ``rec_write`` bit
       per memory, so a collar decodes no memory number and a bit that is low
       never moves at a reset. ``ready`` rises, and takes the hold, only
       through an ``lb_sync`` synchronizer, which adds two cycles to every
       release, and the bit it synchronizes is ``free`` (MB7), which falls
       ahead of ``own`` at a take (MB8). The operation fields and the record
       are loaded only under the memory's own bits, and a reset that meets a
       record write leaves that record undefined, as the specification
       states.
     - ``mb_reset_cases`` (controller resets in mid-run, in POST and under
       traffic, each with an access in the first cycle after it and the release
       latency), the collar assertions ``a_ready_released`` and
       ``a_ready_taken`` and ``a_ready_held``, the ``mbist_fn_port`` proof (the
       ``ready`` rule)
   * - MB7
     - The POST has ended, memory m is under an APB run and its user holds
       ``valid`` high, when ``rst_n`` is asserted alone. ``own[m]`` falls and
       the hold rises, each from its own flop with its own delay, and the
       collar forms ``free`` from the two in a gate ahead of its
       synchronizer. If ``own`` falls first, ``free`` is high for the skew, a
       clock edge inside it sets the synchronizer cleanly, and ``ready`` is
       high in c + 3 while the hold is set. The request is accepted, a read
       returns a half-tested March word, and a write lands in a memory that
       the POST overwrites. RTL simulation cannot show it.
     - high
     - The controller registers a ``free`` bit per memory, low while the
       hold or ``own[m]`` is set and in the two cycles before ``own[m]`` is
       set (MB8), and high otherwise, so the cycles of the ``ready`` table
       are kept. It resets to ``!post_enable``, so a reset moves it one way
       only, and the collar's synchronizer takes it alone. A synchronizer for
       each bit with the gate behind them was not taken, because the two can
       resolve in different cycles and give the same pulse.
       ``a_ready_released`` requires the synchronizer output high and
       ``own`` low in the cycle before ``ready`` rises, which every rise
       after a controller reset meets.
     - ``make elab-lb_mbist_top`` (``syn/mbist_sync_inputs.ys``: the D pin of
       the first flop of every collar synchronizer is driven by one flop of
       ``lb_mbist`` through wires only, and fails for such a gate),
       ``mb_take_reset`` (controller resets next to TAKE and GIVE slots with
       assertions on), ``mb_reset_cases``, the ``mbist_fn_port`` proof (the
       ``ready`` rule), the assertions ``a_free`` and ``a_ready_released``
   * - MB8
     - The POST has ended, an APB run takes memory 1 in TAKE slot t, and its
       user holds ``valid`` high. ``own[1]`` reaches the collar in t + 1,
       while the synchronizer still shows the high ``free[1]`` of t − 1 and t
       in t + 1 and t + 2, so ``own[1]`` alone holds the input of ``ready``
       low. ``rst_n`` asserted in t + 1 close to the edge that ends the cycle
       clears ``own[1]``, the input rises inside the setup window, and
       ``ready`` can be metastable in t + 2. The user and the collar's
       accept logic can resolve it differently, so a write that the user
       counts as accepted is dropped, or a read that it counts as accepted is
       never answered. A reset close to the edge that ends t + 2 does the
       same. RTL simulation cannot show it.
     - high
     - The controller registers ``free[m]`` low in the last two slots of START
       or GIVE before the TAKE slot, so ``free[m]`` is low from t − 1 and
       ``own[m]`` high from t + 1, and the synchronizer output is low in
       every cycle in which ``own[m]`` is high. A reset that clears
       ``own[m]`` no longer moves the input of ``ready``, and a reset in
       t − 1 or t moves only ``free[m]``, which the synchronizer takes. An
       abort in t − 2 cancels the early fall, and one in t − 1 comes after
       it and leaves ``free[m]`` low in t − 1 alone. ``ready`` still falls in
       t + 2 and the run length is kept. The outcome of a reset in t − 2 to
       t + 2, and of an abort in t − 1, is stated in the specification.
     - the collar assertion ``a_own_released``, the controller assertions
       ``a_free`` and ``a_free_before_own``, ``mb_take_reset`` and
       ``mb_take_reset_no_post`` (controller reset swept over t − 3 to t + 3
       of a TAKE slot), ``mb_abort_points`` (aborts in t − 2 and t − 1), the
       ``mbist_bus`` and ``mbist_bus_post`` proofs (free low in the two
       cycles before own rises and while it is high, every memory), the
       ``mbist_fn_port`` proof (the ``ready`` rule with that bus),
       ``make elab-lb_mbist_top`` (``syn/mbist_sync_inputs.ys`` checks that
       the ``ready`` flop reads the bus only through ``own[m]`` and its
       synchronizer)

Lockstep comparator
-------------------

The lockstep comparator's plan was reviewed in the same way before its RTL,
by a reviewer who had only the requirements and the plan and who worked cases
through ordinary operation, limits, errors, resets and budgets. The budgets
(alignment of the two compare words in cycle t + N + 1, release in t + N + 3
with a fall-through push, N + 4 queue entries for one request a cycle,
``max_outstanding`` of at least N + 4 plus the response latency, the error
bound, and the compare and release paths at 600 MHz) came out without a
fault. The rows marked LS are its findings, except LS6, a fault of the RTL
that was seen at the ports of the built block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LS1
     - Both core resets are asserted in one cycle. Two cycles later the
       compare holds the main core's last running words against the checker
       in reset, so every core reset flags a mismatch (even of an idle core
       whose sleep output differs from its reset value), contains the block
       and leaves the core stalled or reports a false error.
     - high
     - ``chk_rst_n`` is ``main_rst_n`` delayed by N cycles on both edges, so
       the two words stay aligned through the reset. Requests accepted before
       the reset request are compared and released as usual.
     - ``ls_ls1_core_reset`` (core reset during full-rate traffic and during
       idle with side outputs that differ from their reset values: no flag,
       no error, responses discarded), ``ls_core_reset``
   * - LS2
     - The self-test starts while the main side's delay line still holds
       running words or its reset zeros (a short reset request, or a core
       output such as a boot address that is not zero in reset), so the walk
       fails at once and the cores stay in reset after every power-up.
     - high
     - The self-test starts N + 2 cycles after both cores are in reset, the
       compare is armed and containment cleared when it starts, and the
       specification gives its exact length (W + 5 cycles from the fall of a
       long enough request).
     - ``ls_ls2_selftest_start`` (a one-cycle request, cores with reset
       outputs that are not zero), ``ls_selftest_length`` (exact length after
       ``rst_n`` and after a core reset), the ``lockstep_selftest`` proof
   * - LS3
     - A parity error on queue entry A stops A, but B and C behind it are
       still released, now or after the core reset, so the system sees a
       stimulation enable without the amplitude write before it, and the core
       takes B's response as A's.
     - high
     - On a parity or pointer error nothing from that entry on is ever
       released, and those entries count as never released, so no response
       is awaited for them.
     - ``ls_ls3_queue_upset`` (an upset stored entry with entries behind it
       under backpressure), ``ls_queue``, the ``lockstep_order`` and
       ``lockstep_order_pair`` proofs (the released stream is an in-order
       prefix of the compared stream)
   * - LS4
     - A stuck queue address bit loses two entries and replays two stale
       ones, all with good parity, and nothing is seen. An upset in the
       release register while the system stalls sends a wrong address.
     - high
     - Each entry stores its write pointer with the wrap bit under the
       parity, compared with the read pointer on every read. The release and
       ``sys_side`` registers keep their parity and are checked in every
       cycle, and ``sys_req.valid`` is gated by the check.
     - ``ls_ls4_queue_address`` (a held storage address bit),
       ``ls_ls4_register_upset`` (upsets of the release register and of
       ``sys_side``), ``ls_queue``
   * - LS5
     - ``main_rsp`` passes unregistered to the main core while the checker's
       copy is captured by the delay line, so an input that changes near a
       clock edge (an interrupt from another reset domain) is taken by one
       core and not the other, which gives a false error and a stalled core.
     - medium
     - The response word is registered once at the block's boundary, and
       that register feeds both the main core and the delay line, at one
       cycle more response latency.
     - ``ls_ls5_input_timing`` (interrupts and responses in random cycles
       reach the main core one cycle later and the checker N cycles after
       that), the assertions ``a_main_from_register`` and
       ``a_checker_delayed`` of ``lb_lockstep``
   * - LS6
     - The main core drives bit 58 of an accepted request wrong, and an
       INJECT write on bit 58 flips that bit of the checker's copy in the
       cycle it reaches the compare. The flip cancels the real difference, so
       no flag is raised, and the flipped checker word, which equals the
       faulty request, is pushed and handed to the system. The same happens
       when the checker is the core that differs on the flipped bit.
     - high
     - An injection flips its own copy of the checker word, compared with the
       main word beside the walk's copy, and the group flags are the OR of
       both compares. The injected group is flagged whether or not the cores
       differ on that bit, a real difference elsewhere adds its own group to
       SYNDROME, and the queue takes the walk's copy, which never carries an
       injected flip.
     - ``ls_inject_real`` (an injection on the bit of a real difference from
       either core), the assertion ``a_inject_flagged`` of
       ``lb_lockstep_cmp``
