Lindsborg memory BIST verification
==================================

The memory BIST is verified at the top level, on ``lb_mbist_top`` with the
default memory set, against a transaction-level reference model. The model and
the tests are written from the Lindsborg memory BIST interface specification
alone. The testbench replaces the RAM wrapper ``lb_mbist_ram`` with a model of
its own that injects faults and logs every access, so the operation stream is
checked cycle for cycle at the pins named in the specification's Ports section.

Testbench
---------

The testbench top is ``lb_mbist_tb_top`` in ``dv/mbist``. It is built twice
by the test runner, once from each file list:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file list
     - build
   * - ``dv/mbist/lb_mbist_tb_post.f``
     - ``LB_MBIST_CFG_DEFAULT`` as it is, with POST at every release of
       ``rst_n``
   * - ``dv/mbist/lb_mbist_tb.f``
     - the same memory set with ``post_enable`` clear, so that a test starts
       its own runs

Both lists name every memory BIST RTL file except ``rtl/lb_mbist_ram.sv``.
A test is chosen with ``+TEST=name`` and seeded with ``+seed=n``. Every
random choice is drawn with ``$urandom`` from that seed, so a run repeats
exactly. A test ends with a line that reads ``PASS`` or ``FAIL`` and with a
matching exit status.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - part
     - job
   * - ``lb_mbist_ram.sv``
     - RAM wrapper with the specification's parameters and ports. Each instance
       registers itself by ``INDEX`` and ``SPARE``, applies the faults that the
       test gives it and logs every access with its cycle.
   * - ``lb_mbist_fault_pkg.sv``
     - the faulty array behind the wrapper, shared by the wrapper and the model
   * - ``lb_mbist_model_pkg.sv``
     - the reference model and the exhaustive repair search
   * - ``lb_mbist_tb_pkg.sv``
     - the functional scoreboard and the operation stream checker
   * - ``lb_mbist_env_pkg.sv``
     - the test environment: expected port state, run tracking, the APB4
       requester (which can place an access phase in a given cycle), resets,
       starts and the register checks after a run
   * - ``lb_mbist_test_pkg.sv``
     - the test classes and the choice of one by name
   * - ``lb_mbist_tb_if.sv``
     - the top's pins as the classes see them
   * - ``lb_mbist_port_checks.sv``
     - concurrent assertions on the port rules
   * - ``lb_mbist_tb_cover.sv``
     - the cover points of the test plan
   * - ``tests/<name>.svh``
     - one test each

Cycle numbers follow the specification. The clock process counts rising edges
before it raises ``clk``, so cycle c starts with edge c. Monitors sample at the
falling edge, inside the cycle that they check, and drivers change their
outputs just after a rising edge. A reset is asserted and released that way
too, so a reset asserted after edge x is asserted in cycle x, and cycle c is
the first cycle after a release that follows edge c.

A test is a class that extends ``lb_mbist_env`` and overrides its ``body``
task. Adding one takes a file under ``dv/mbist/tests``, its include and a case
in ``lb_mbist_test_pkg.sv``, and a line in ``dv/tests.list``. The tests are
classes rather than module tasks because Verilator copies a module task into
every caller, which made the test program grow past 60 MB of C++.

Reference model
---------------

The model (``lb_mbist_run_model``) follows a run slot by slot. At the start
cycle s it decodes the program and places T_START. It then predicts one
selected memory at a time, in index order, as the testbench reaches that
memory's TAKE slot t. In cycle t + 6, after the last functional access and
before the first test operation can reach the pins, the testbench copies the
memory's two faulty arrays and hands the copies to the model. The model then
runs the memory's spare, raw, analysis and verify phases on the copies and
produces:

* every test operation at each wrapper's pins, in cycle k + 2 for slot k, with
  its write data,
* the read data through the faulty arrays, the compare over C or D bits and
  the fail vectors,
* the fail log (first 8 entries, overflow count stopping at 65,535),
  SPARE_FAIL and FAIL_MAP,
* the analysis by the specification's sub-analyzer rule, the repair record
  and the result of the memory,
* the TAKE and GIVE slots and, at the end, the cycle in which ``busy`` falls.

The model's schedule must agree with the run-length formula, which the model
package also computes directly, so the test checks them against each other as
well as against the design. An abort in cycle a is known to the model from the
start. It issues no operation in a slot after a and writes no record or result
after a.

The analysis is checked by an independent search. For the failing cells that
the raw pass saw, over every physical column, it branches on the first cell
that is still uncovered: any repair must replace that cell's row or name its
column. With at most 8 good spare rows and spare IOs this visits every minimal
repair in at most 256 branches. A repair must be found exactly when the search
finds one, it must use as few spares as the search needs, and the record must
cover every failing cell.

Fault model
-----------

Faults are listed per wrapper, by memory index and SPARE, and act from a given
cycle on (a fault can appear in the middle of a run). A word is C bits wide, so
spare IO columns and spare-row flops take faults like any other cell.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - fault
     - behaviour
   * - stuck-at
     - a cell always holds its value
   * - transition
     - a cell cannot rise, or cannot fall
   * - inversion coupling
     - a rising (or falling) aggressor inverts its victim
   * - idempotent coupling
     - a rising (or falling) aggressor sets its victim to a value
   * - state coupling
     - while the aggressor holds a given value, the victim holds a given value
   * - address alias
     - an address reaches the word of another address instead of its own
   * - extra address
     - a write to an address also writes another word
   * - stuck IO
     - a column holds its value in every word
   * - faulty row
     - every cell of a range of words holds a value
   * - retention
     - a cell falls to a value once it has gone a given number of cycles
       without a write

Stuck cells are applied on every write and read. Coupling takes effect on the
write that moves the aggressor, and retention is evaluated when the word is
next accessed, from the cycle of its last write.

Checks
------

The stream checker compares every access logged by a wrapper with the model.
An access in a cycle for which the model expects a test operation must match
it in write enable, address and write data. Any other access must be the oldest
functional request of that memory, placed by the record that the collar holds.
An expected operation that does not appear is an error.

The functional scoreboard takes a request when ``valid`` and ``ready`` are both
high. A read must return, in exactly FN_READ_LAT cycles, the last word written
to that address, with the data bits at and above D reading zero. ``rvalid``
must be low in every other cycle. The scoreboard forgets a memory's contents
when a test takes the memory or a new record moves its words, and the writes
in flight when its collar is reset.

``ready`` is checked every cycle against the rule of the specification's
Functional port section. The environment keeps the free bit of each memory as
the collar sees it at the end of every cycle, and expects ``ready`` high in
cycle n exactly when the collar was out of reset in cycles n − 3 to n and free
was high in cycle n − 3. Free is low from cycle t − 1 to g for TAKE slot t and
GIVE slot g, so ``ready`` is low from t + 2 to g + 3. Free is also low while
the hold is high, which is from the cycle in which ``rst_n`` is asserted to the
cycle before the first idle cycle e of the POST, so with POST enabled
``ready`` is low from c + 3 to e + 2. A controller reset asserted in cycle c
gives free its reset value from cycle c on, so a free bit that was to fall in
cycle c or later never falls. An abort in cycle a = t − 1 cancels the take,
and free is low in cycle a alone. ``busy`` must be high in
cycles s + 1 to s + T only, and ``irq`` must equal DONE and IRQ_EN as the
register writes and run ends set them. The port assertions cover PREADY,
``busy`` in reset, ``irq`` never high while busy, ``ready`` in a collar reset
and in the three cycles after it, and ``rvalid`` only FN_READ_LAT cycles after
an accepted read.

After every run the test reads STATUS, RESULT, SPARE_FAIL, FAIL_MAP,
LOG_COUNT, every log entry and the record of every memory over APB and
compares them with the model.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - what it checks
   * - ``mb_post_default``
     - POST of the reset program after reset on a fault-free memory set: the
       23,994-cycle run, 23,920 operations at the pins cycle for cycle, every
       memory PASS, the reset values of CONFIG, PROG and the element table read
       in POST's start cycle and during the run, functional requests offered
       throughout and refused until cycle e + 3 after the POST, DONE and
       ``irq`` with IRQ_EN, then random traffic on every memory
   * - ``mb_fault_classes``
     - each fault class on memory 2, run by algorithms that detect it in theory
       and by one that misses it: stuck-at, transition (MATS+ misses a cell
       that cannot fall), inversion, idempotent and state coupling (MATS+ and
       March X miss the cases chosen), address decoder, stuck IO, faulty row,
       and retention (found only by a pause longer than the cell holds)
   * - ``mb_repair_random``
     - two-IO repairs with adjacent and distant columns (design review MB2),
       failing spare IO columns used and unused and failing spare rows (MB3),
       repeated runs with and without a new row fault (MB1), then random maps
       on memories 0 and 1 at and beyond the spare counts. Every repaired
       memory then serves random traffic, half of it in its replaced rows.
   * - ``mb_run_length``
     - the length of runs with 1 and 16 elements, pauses from 1 to 5,000
       cycles, 1 to 4 backgrounds, row-fast and column-fast, up and down
       orders, memory subsets, a start from the pin, and a run with one verify
       pass. The address order example of the specification is checked on the
       model first.
   * - ``mb_fail_log``
     - a partly filled log, fails in the spare, raw and verify passes of one
       run (the verify fault appears after the raw pass), and an overflow count
       that stops at 65,535
   * - ``mb_config_errors``
     - every configuration error code, the lowest of several, elements past
       ELEMENTS left unchecked, a refused start leaving RESULT and FAIL_MAP as
       they were
   * - ``mb_start_collisions``
     - APB and pin starts while busy, program and record writes while busy
       (design review MB5, at random points), START with ABORT while idle, pin
       and APB starts in one cycle, a program write in the start cycle, and an
       abort in the last busy cycle
   * - ``mb_abort_random``
     - aborts at random cycles of a two-memory run with and without a verify
       pass, then traffic on the memories given back
   * - ``mb_reset_cases``
     - a controller reset in the raw pass of a repaired memory while the other
       memories serve traffic (design review MB4), with an APB read in the
       first cycle after the release. A one-cycle controller reset while a
       test write of memory 2 is on the test bus and memories 0 and 1 take a
       request in every cycle. Controller resets in the TAKE slot of memory 2
       and in the two cycles after it. Controller and collar resets in
       mid-traffic.
       After every reset of a memory's port, requests are offered in every
       cycle and the first one accepted must be the one in cycle c + 3 (or
       r + 3 after a collar reset). A controller reset in the cycle the
       analysis record of memory 1 is on the test bus, and one in the cycle
       after a commit to memory 0, each followed by a record check bit by bit
       (old, written or zero), traffic on the other memories and a new commit.
       A collar reset of a memory that the run is not testing
   * - ``mb_record_restore``
     - records staged and committed over APB while the memory serves traffic:
       two rows and two IOs, one row named twice, a column at or above C,
       entries past the memory's spares, a row entry with bits above the row
       bits, one column named by both IO entries, and a later run that writes
       an empty record over a restored one
   * - ``mb_traffic_hold``
     - requests on every port in every cycle through runs started from APB and
       from the pin: each memory is taken while the others keep serving, the
       requests accepted before ``ready`` falls complete before the first test
       operation, and nothing is lost or reordered
   * - ``mb_register_map``
     - refused accesses (addresses not listed, partial strobes), writes to
       read-only registers ignored without error, unlisted bits reading zero,
       an abort while idle, and a start pin held high through a controller
       reset that starts nothing at the release
   * - ``mb_abort_points``
     - aborts in both start slots, in TAKE, the spare pass, both ends of the
       spare drain, the raw pass, ANALYSIS before, at and after the record
       slot, the verify pass and its drain, both GIVE slots, the result slot of
       a memory without a verify pass and the first END slot, placed from a
       reference run of the same faults, then a controller reset in
       mid-traffic with an APB read in the first cycle after it. The two start
       slots are t − 2 and t − 1 of memory 0's TAKE slot t, and the two GIVE
       slots of memory 0 are t − 2 and t − 1 of memory 1's. In these four
       cases the memory that would be taken gets a request in every cycle,
       and its ``ready`` is checked in t − 1 to t + 4 against the
       specification's Abort section. It must stay high after an abort in
       t − 2 and be low in t + 2 alone after one in t − 1.
   * - ``mb_take_reset``, ``mb_take_reset_no_post``
     - two-cycle controller resets next to a TAKE slot and where the
       ``ready`` rule gives a short pulse, with a request on every port in
       every cycle, on the POST build and on the build without POST. The reset
       is swept over every cycle from t − 3 to t + 3 of memory 1's TAKE slot t
       right after START (a pin start, so that t − 3 is the start cycle) and of
       memory 2's TAKE slot right after the GIVE slot g of memory 1 (t is
       g + 2, so this also covers g − 1 to g + 5). In each case ``ready`` of
       the memory being taken is checked in t − 1 to t + 6 against the
       outcomes that the specification lists near a TAKE slot, and with POST
       against the hold from c + 3. The reset is then swept over g to g + 5
       after the GIVE slot of memory 2, a + T_PASS + 1 to + 6 after an abort,
       r to r + 4 after a collar release and, with POST, e to e + 4 after the
       POST's end. The reset cycles come from a reference run, and PROG is
       read and every port offers a request in the first cycle after each
       release

Cover points
------------

The cover points of the test plan are ``cover property`` statements of
``lb_mbist_tb_cover``, which the testbench top instantiates beside the design.
It reads no RTL signal. The points of resets in mid-run and in mid-traffic and
of the access after them, and the fail map and fail log points, are taken at
the pins: the resets, ``busy``, the functional handshakes and the APB read data
of FAIL_MAP and LOG_COUNT. The others need what only the testbench knows, so
the environment and the tests count them in the interface, and a point is hit
in the cycle after its count moves. The reset cases are counted at the reset or
once the test has checked them, and the events below come from the model of the
run, which the register checks hold equal to the design, and from the fault
lists of the RAM model:

* A fault class is detected when a memory's raw pass fails and every fault of
  its macro is of that class. A fault in a spare IO column is any cell or
  column fault at or above D, and a fault in a spare-row flop is any fault of
  the spare-row array when the spare pass fails.
* A program is matched by its element table against the tables of the
  environment, with any memories and backgrounds. Any program with a pause
  counts as a retention test.
* An abort is placed in the phase that holds its cycle a, walked from the TAKE
  slots of the model with the lengths of the run-length formula. An abort in a
  start cycle does nothing, so the start class is a in s + 1 or s + 2, and the
  end class can only be the first END slot, because busy must still be high in
  a + 1. An abort in cycle t − 1 of a TAKE slot t cancels that take, and it
  also hits a point of its own.
* A controller reset is placed, when it is asserted, against the TAKE slot t
  of each memory that the run in progress has reached or is about to reach,
  from the model's schedule. Every other event is counted when the run
  ends.

A reset is in mid-run when ``busy`` was high in the cycle before its
assertion, and in mid-traffic when a functional request was accepted in that
cycle (on any port for ``rst_n``, with ``busy`` low, and on its own port for
``fn_rst_n``). The access after it is an APB transfer (``psel`` high) in the
first cycle after the release of ``rst_n``, or a valid functional request in
the first cycle after the release of ``fn_rst_n``.

``make coverage`` lists every point whose name starts with ``cp_mb_`` under the
``lb_mbist_top`` build and fails on one that was never hit. The last column
names a test that hits the point, read from its own coverage data.

.. list-table::
   :header-rows: 1
   :widths: 34 44 22

   * - cover point
     - event
     - hit by
   * - ``cp_mb_fault_stuck``
     - a raw fail on a memory whose macro faults are all stuck-at cells
     - ``mb_fault_classes``
   * - ``cp_mb_fault_transition``
     - the same for transition faults
     - ``mb_fault_classes``
   * - ``cp_mb_fault_coupling_inversion``
     - the same for inversion coupling
     - ``mb_fault_classes``
   * - ``cp_mb_fault_coupling_idempotent``
     - the same for idempotent coupling
     - ``mb_fault_classes``
   * - ``cp_mb_fault_coupling_state``
     - the same for state coupling
     - ``mb_fault_classes``
   * - ``cp_mb_fault_address_alias``
     - the same for address aliases
     - ``mb_fault_classes``
   * - ``cp_mb_fault_address_extra``
     - the same for extra address writes
     - ``mb_fault_classes``
   * - ``cp_mb_fault_stuck_io``
     - the same for stuck IOs
     - ``mb_fault_classes``
   * - ``cp_mb_fault_row``
     - the same for faulty rows
     - ``mb_fault_classes``
   * - ``cp_mb_fault_spare_io``
     - a raw fail on a memory whose macro faults all lie in spare IO columns
     - ``mb_repair_random``
   * - ``cp_mb_fault_spare_row``
     - a spare pass fail with faults in the spare-row flops
     - ``mb_fail_log``
   * - ``cp_mb_fault_retention``
     - a raw fail on a memory whose macro faults are all retention faults
     - ``mb_fault_classes``
   * - ``cp_mb_prog_march_c``
     - a March C- run ends without an abort
     - ``mb_repair_random``
   * - ``cp_mb_prog_mats_plus``
     - the same for MATS+
     - ``mb_fault_classes``
   * - ``cp_mb_prog_march_x``
     - the same for March X
     - ``mb_fault_classes``
   * - ``cp_mb_prog_march_ss``
     - the same for March SS
     - ``mb_fault_classes``
   * - ``cp_mb_prog_retention``
     - the same for a program with a pause
     - ``mb_fault_classes``
   * - ``cp_mb_pass_spare_fail``
     - FAIL_MAP reads a spare pass fail
     - ``mb_fail_log``
   * - ``cp_mb_pass_raw_fail``
     - FAIL_MAP reads a raw pass fail
     - ``mb_fault_classes``
   * - ``cp_mb_pass_verify_fail``
     - FAIL_MAP reads a verify pass fail
     - ``mb_fail_log``
   * - ``cp_mb_repair_rows``
     - a memory REPAIRED with spare rows only
     - ``mb_repair_random``
   * - ``cp_mb_repair_ios``
     - a memory REPAIRED with spare IOs only
     - ``mb_repair_random``
   * - ``cp_mb_repair_both``
     - a memory REPAIRED with spare rows and spare IOs
     - ``mb_repair_random``
   * - ``cp_mb_unrepairable_no_repair``
     - a memory UNREPAIRABLE because the analysis found no repair
     - ``mb_fault_classes``
   * - ``cp_mb_unrepairable_verify``
     - a memory UNREPAIRABLE because its verify pass failed
     - ``mb_fail_log``
   * - ``cp_mb_log_overflow``
     - LOG_COUNT reads an overflow count above zero
     - ``mb_fail_log``
   * - ``cp_mb_log_overflow_limit``
     - LOG_COUNT reads the overflow count at 65,535
     - ``mb_fail_log``
   * - ``cp_mb_rst_in_run``
     - ``rst_n`` asserted while busy
     - ``mb_reset_cases``
   * - ``cp_mb_rst_in_traffic``
     - ``rst_n`` asserted while idle, just after a functional request was accepted
     - ``mb_abort_points``
   * - ``cp_mb_fn_rst_in_run``
     - an ``fn_rst_n`` asserted while busy
     - ``mb_reset_cases``
   * - ``cp_mb_fn_rst_in_traffic``
     - an ``fn_rst_n`` asserted just after its memory accepted a request
     - ``mb_reset_cases``
   * - ``cp_mb_rst_in_run_then_access``
     - an APB transfer in the first cycle after a release of ``rst_n`` asserted in mid-run
     - ``mb_reset_cases``
   * - ``cp_mb_rst_in_traffic_then_access``
     - the same after a reset asserted in mid-traffic
     - ``mb_abort_points``
   * - ``cp_mb_fn_rst_in_run_then_access``
     - a functional request in the first cycle after a collar reset asserted in mid-run
     - ``mb_reset_cases``
   * - ``cp_mb_fn_rst_in_traffic_then_access``
     - the same after a collar reset asserted in mid-traffic
     - ``mb_reset_cases``
   * - ``cp_mb_rst_test_write_in_traffic``
     - ``rst_n`` asserted with a test write on the bus while the other memories
       take requests
     - ``mb_reset_cases``
   * - ``cp_mb_rst_analysis_record``
     - ``rst_n`` asserted in the cycle an analysis record is on the test bus
     - ``mb_reset_cases``
   * - ``cp_mb_rst_commit_record``
     - ``rst_n`` asserted in the cycle a committed record is on the test bus
     - ``mb_reset_cases``
   * - ``cp_mb_rst_first_ready_access``
     - the request in cycle c + 3 after a controller reset accepted by the
       memory under test, and none before
     - ``mb_reset_cases``
   * - ``cp_mb_fn_rst_first_ready_access``
     - the request in cycle r + 3 after a collar release accepted, and none
       before
     - ``mb_reset_cases``
   * - ``cp_mb_rst_take_minus_1``
     - ``rst_n`` asserted in cycle t − 1 of a TAKE slot t
     - ``mb_take_reset``
   * - ``cp_mb_rst_take_0``
     - ``rst_n`` asserted in a TAKE slot t
     - ``mb_take_reset``
   * - ``cp_mb_rst_take_plus_1``
     - ``rst_n`` asserted in cycle t + 1 of a TAKE slot t
     - ``mb_take_reset``
   * - ``cp_mb_rst_take_plus_2``
     - ``rst_n`` asserted in cycle t + 2 of a TAKE slot t
     - ``mb_take_reset``
   * - ``cp_mb_abort_start``
     - an abort in a start slot
     - ``mb_abort_points``
   * - ``cp_mb_abort_take``
     - an abort in a TAKE slot
     - ``mb_abort_points``
   * - ``cp_mb_abort_spare``
     - an abort in the spare pass
     - ``mb_abort_points``
   * - ``cp_mb_abort_raw``
     - an abort in the raw pass
     - ``mb_abort_random``
   * - ``cp_mb_abort_analysis``
     - an abort in ANALYSIS
     - ``mb_abort_points``
   * - ``cp_mb_abort_verify``
     - an abort in the verify pass
     - ``mb_abort_points``
   * - ``cp_mb_abort_drain``
     - an abort in the drain after the spare or the verify pass
     - ``mb_abort_points``
   * - ``cp_mb_abort_give``
     - an abort in a GIVE slot
     - ``mb_abort_points``
   * - ``cp_mb_abort_end``
     - an abort in the first END slot, the last in which an abort is taken
     - ``mb_abort_points``
   * - ``cp_mb_abort_take_minus_1``
     - an abort in cycle t − 1 of a TAKE slot t, which cancels the take
     - ``mb_abort_points``

Code coverage
-------------

``make coverage`` checks ``lb_mbist_top`` as a build of its own, beside the
two logic BIST builds and with the same limits: 90% of the lines and 90% of
the branches of the files of ``rtl/lb_mbist_top.f``, over the data of the tests
whose names start with ``mb_``. ``rtl/lb_mbist_ram.sv`` is excluded as a whole
because the testbench compiles its fault model in its place. The waivers of
the memory BIST in ``dv/coverage_waivers`` are the functions that only set
localparams, which run at elaboration, and three defaults that no encoding
reaches. ``scripts/rtl_coverage.py --builds lb_mbist_top`` checks this build
alone and needs the data of the ``mb_`` tests only.

In the last measurement the 17 ``mb_`` tests ran with coverage as in
``make test``, and the ``lb_mbist_top`` check of ``make coverage`` then found
100% of the lines (562 of 562) and 100% of the branches (362 of 362), with
the waivers above, and every one of the 54 ``cp_mb_`` cover points hit.

Readings of the specification
-----------------------------

Every cycle that the testbench checks is given by the specification. Three
rules are worth naming because they are easy to miss.

* A functional request reaches its wrapper in the cycle after it is accepted,
  and an access accepted in the cycle after a record commit may use either
  record, so the scoreboard keeps both placements for it.
* A memory taken at an abort in cycle a is given back in slot a + T_PASS + 1,
  so its ``ready`` rises in cycle a + T_PASS + 5.
* A controller reset asserted in cycle c raises free during cycle c (without
  POST), and the testbench counts free as high in that cycle, which is the
  specification's reading for simulation. The memory under test is then ready
  again from cycle c + 3, and every cycle is checked, cycle c included. Near a
  TAKE slot t this gives the outcomes that the specification lists. With
  ``rst_n`` asserted in t − 1 or earlier ``ready`` stays high, and with
  ``rst_n`` asserted in t, t + 1 or t + 2 it is low from t + 2 to c + 2 and
  high from c + 3. The memory keeps its contents after a reset in t
  or t + 1, and the scoreboard goes on checking its reads. A test operation
  that is at the wrapper pins in cycle c still reaches the RAM, because the
  collar is not reset. Later operations must not appear.
* A record that a controller reset meets as it loads is checked only for bits
  that neither the old nor the written record has set, and the tests keep
  every request off that memory until the record is committed again.

What is not checked
-------------------

* The extra cycle that the specification allows the collar's synchronizer on
  silicon after a controller reset (``ready`` from c + 4), and the ``ready``
  low in t + 2 alone that a reset in cycle t − 1 of a TAKE slot can give on
  silicon, because simulation always takes the reset in its own cycle.
* Functional accesses to a memory whose record a controller reset met as it
  loaded, until the record is committed again. The specification leaves them
  undefined, so the tests offer none.
* Contents after a collar reset of the memory under test in mid-run, because
  the specification leaves the dropped operations to the collar's pipeline.
* A record commit in the cycle of a pin start, which the specification takes
  before the run's first operation. No test drives that cycle yet.
* The ABORTED and PIN_REFUSED bits after a start that fails the
  configuration check (cleared and kept by the specification's Start section).
  No test reads them there yet.
* Configurations other than the default memory set, such as 8 memories or 4
  spare rows and 4 spare IOs, because both builds use ``LB_MBIST_CFG_DEFAULT``.
  The model and the repair search take any configuration.
* Pauses longer than 5,000 cycles, to keep the suite short.
* Anything only a 4-state simulation shows, because Verilator is 2-state.

Proofs
------

``make formal`` runs seven SymbiYosys proofs of the memory BIST at small sizes
beside the logic BIST's, each written as one-expression assertions in a
harness of ``dv/formal`` and as concurrent assertions that the test
``mb_fv_twins`` runs in Verilator on random stimulus for 200,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - proof
     - what it shows
     - reach
   * - ``mbist_bus``
     - On the sequencer alone with 8 memories and POST disabled, with free
       start pin, APB start, abort, controller reset, program, pass lengths
       and fails. For every memory, ``free`` is low in every cycle in which
       ``own`` is high and in the two cycles before ``own`` rises, ``free``
       is high exactly as the RTL assertion ``a_free`` gives it, and a
       ``free`` that is low with neither ``own`` nor the hold set is followed
       by ``own`` within two cycles unless an abort or a reset came between.
     - full (PDR)
   * - ``mbist_bus_post``
     - The same on the default memory set with POST enabled.
     - full (PDR)
   * - ``mbist_remap``
     - On a collar of 4 rows of 2 words, D = 3, two spare rows and two spare
       IOs, with a free record written over the test bus: every access goes
       to exactly one wrapper (the lowest matching valid row entry, else the
       macro) at the right address, data bit d lands on the (d + 1)-th
       unnamed column with zeros in the others, and read data come back the
       same way, for functional and verify-pass accesses.
     - full (PDR)
   * - ``mbist_fn_port``
     - On the same collar, with the bits of a second memory on the bus:
       ``ready`` is high exactly when the collar was out of reset for the last
       three cycles and ``free`` was high three cycles before, the
       synchronizer output is low in every cycle in which ``own`` is high (the
       collar assertion ``a_own_released``), and ``rvalid`` rises exactly
       when a read was accepted three cycles before with no collar reset
       since.
     - full (PDR)
   * - ``mbist_bira``
     - On the analysis of a memory of 16 words, 2 a row, D = 3, one spare row
       and one spare IO, with one tracked cell: when the result is
       repairable, the record covers every raw-pass failing cell; the bad-row
       map follows the spare-pass fails; no row entry uses a bad spare row; no
       entry lies beyond SR, SIO or C; the record is empty without a raw fail.
     - bounded, depth 32
   * - ``mbist_run_fixed``
     - On the sequencer and address generator with two memories and the
       program either (r0), free start pin, APB start and abort: ``busy`` is
       high exactly in cycles s + 1 to s + T, or to a + T_ABORT after an
       abort.
     - bounded, depth 58, which completes runs without a verify pass
   * - ``mbist_run_range``
     - The same with a free program on memory 0 (1 or 2 elements, counts and
       pauses of 1 or 2, 1 or 2 backgrounds, any order and ROW_FAST): exact
       length, and never longer than T with every verify pass.
     - bounded, depth 36, which completes runs of T up to 34

The bus proofs and ``mbist_fn_port`` split the reset crossing between them. The
bus proofs check the controller's ``own`` and ``free`` as the collars sample
them, reset cycles included, and the collar harness drives the test bus with no
more than that rule. In the harness ``own`` rises only after two cycles of
``free`` low, ``free`` stays low while ``own`` is high, and a controller reset
in any cycle clears ``own`` and leaves ``free`` to the hold (high without POST,
low with it). So whenever a controller reset can clear ``own``, the
synchronizer output is already low and the ``ready`` flop loads low either way.
Note that under this rule a collar whose ``ready`` flop loads the synchronizer
output alone passes ``mbist_fn_port`` as well, because ``own`` is never high
while that output is.

The bus harness keeps the inputs as the register file and the address
generator give them: a start only when it is not blocked, a commit only while
idle, every job taken when offered and fails only while busy. ``job_done`` is
free, so a pass can end in any cycle. The exact ``free`` check reads the
sequencer's own ``taking`` decision, as ``a_free`` does, so it cannot catch a
take that is wrongly announced. The check that a low ``free`` is followed by
``own`` reads nothing of the sequencer but its hold, and it does catch one.

Each proof was checked against a planted fault that it must catch. The
harness faults were: named columns ignored, a test bus that raises ``own``
with ``free`` still high, an answer one cycle early, the IO cover dropped,
one cycle taken off a fixed overhead. On copies of the sequencer, the bus
proofs failed with the abort gate, the GIVE phase or one of the two slots
taken out of ``taking``, and ``mbist_bus_post`` with the hold dropped from
``free``. On a copy of the collar whose ``ready`` flop takes ``free`` past
the synchronizer, ``mbist_fn_port`` failed. The fail timing of the analysis
proof and the run proofs follows the specification's schedule: the first fail
at least 10 cycles after TAKE, raw fails at least 9 cycles after the last
spare fail, and fails only for reads, READ_LAT + 1 cycles after them. POST is
not covered by the run proofs.

Structural checks
-----------------

``make elab`` reads ``lb_mbist_top`` whole with Yosys and fails on a latch, a
combinational loop, or an undriven or multiply driven net. It then runs
``syn/mbist_sync_inputs.ys`` on the default memory set, which checks the
collar flops that a controller reset can reach:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - flop
     - rule
   * - first flop of each ``lb_sync``
     - one in each of the three collars, each on a net of its own, driven
       straight by a flop of ``lb_mbist``, and that net is ``free[m]`` of the
       collar's own memory
   * - ``ready`` of each collar
     - the gates in front of its D pin are fed by exactly two flops, the
       collar's synchronizer output and the controller's ``own`` register,
       of which they read the one bit ``own[m]``, and by no input port, so no
       other bus bit and no decode of the memory number reaches it

The script finds the bits of ``own`` and ``free`` by their place in the
170-bit bus of the default set and checks that place first, so a change of
the bus layout stops it instead of passing it. It was run on copies of the
collar with a planted ``ready`` input, and it failed on each of these: a
compare of the whole ``own`` field with the memory's one-hot code, ``own`` of
the next memory, the OR of every ``own`` bit, ``op_valid[m]`` added to the
input, ``free[m]`` added past the synchronizer, and a bit of the functional
request. A multiplexer in place of the AND gate, which reads the same two
bits, passes.

Analysis unit test
------------------

``mb_bira`` drives four analysis units, together every pair of spare rows and
spare IOs from 0 to 4 (the default set's 2 and 0, 2 and 2, 0 and 0, and the 4
and 4 limit of 70 sub-analyzers), 250 analyses each on three geometries. Spare
passes mark random spare rows bad, raw fails come back to back or with short
gaps in up, down and shuffled order with repeats, at and beyond the spare
counts and in spare IO columns, and verify fails and controller resets come
after the result. Every result is compared with the test's own model of the
sub-analyzers (the exact record, with the fewest-spares and lowest-order
rules) and with an independent exhaustive repair search, and the record must
cover every failing cell.

Note that Verilator 5.052 lets the earlier of two non-blocking assignments to
one signal in the same time step win. The test used to lower ``fail_valid``
after every fail and raise it again for the next one in the same step, so
every back-to-back fail was lost and the test reported analysis errors that the
unit did not make. It now lowers ``fail_valid`` only when the stimulus goes
idle.

Mutants
-------

The memory BIST has its own 30 rows in ``dv/mutants.tsv``, m37 to m66, after
the 30 rows of the logic BIST. They are deliberate test bugs. Each is a
one-line change of the RTL, with its old text, its new text and the test that
must catch it. ``make mutants`` applies every mutant to its own copy of the
tree and runs that test there, so the product never carries a switch for it.
A mutant is killed when its test fails, and a stop by the testbench's cycle
watchdog is a failure. A build error or a wall-clock time-out is no kill.
These rows are deliberate test bugs, never switches in the product.

The draw treats each block on its own. It takes 30 lines with ``shuf`` from
the memory BIST units, 15 in control logic and 15 in data, and numbers them
after the last row of the table. A unit is named by its file (``lb_mbist_seq``
is ``mbist_seq``), and ``lb_mbist_bira_sub`` counts under ``mbist_bira``. The
wiring tops ``lb_mbist`` and ``lb_mbist_top`` and the RAM wrapper
``lb_mbist_ram`` hold no unit logic and get no rows. The rows fell on the
units as follows: 11 in ``mbist_bira``, 5 each in ``mbist_seq`` and
``mbist_collar``, 4 in ``mbist_cmp``, 3 in ``mbist_agen`` and 2 in
``mbist_regs``.

A unit's rows join ``make mutants`` when the unit is listed in
``dv/mutant_units.list``, once its own tests pass.

.. list-table::
   :header-rows: 1
   :widths: 6 12 8 30 30 14 14

   * - id
     - unit
     - kind
     - old
     - new
     - test
     - result
   * - m37
     - ``mbist_bira``
     - data
     - ``spares_seen = '0;``
     - ``spares_seen = '1;``
     - ``mb_bira``
     - killed
   * - m38
     - ``mbist_collar``
     - data
     - ``read_shift <= '0;``
     - ``read_shift <= '1;``
     - ``mb_repair_random``
     - killed
   * - m39
     - ``mbist_collar``
     - control
     - ``if (d + s < int'(COLUMNS) && read_shift[d] == SHIFT_W'(s)) begin``
     - ``if (d - s < int'(COLUMNS) && read_shift[d] == SHIFT_W'(s)) begin``
     - ``mb_repair_random``
     - equivalent (eqy)
   * - m40
     - ``mbist_agen``
     - control
     - ``pause_q          <= element.pause;``
     - ``pause_q          <= '1;``
     - ``mb_run_length``
     - killed
   * - m41
     - ``mbist_seq``
     - control
     - ``assign bira_clear = take_first;``
     - ``assign bira_clear = '0;``
     - ``mb_repair_random``
     - killed
   * - m42
     - ``mbist_collar``
     - data
     - ``test_spare <= bus_req.op_spare;``
     - ``test_spare <= '0;``
     - ``mb_post_default``
     - killed
   * - m43
     - ``mbist_bira``
     - data
     - ``bad_rows <= '0;``
     - ``bad_rows <= '1;``
     - ``mb_bira``
     - killed
   * - m44
     - ``mbist_bira``
     - control
     - ``assign spare_fail = fail_valid && fail_tag.pass == PASS_SPARE && !bira_clear;``
     - ``assign spare_fail = fail_valid && fail_tag.pass != PASS_SPARE && !bira_clear;``
     - ``mb_bira``
     - killed
   * - m45
     - ``mbist_collar``
     - data
     - ``test_write <= 1'b0;``
     - ``test_write <= 1'b1;``
     - ``mb_repair_random``
     - equivalent (eqy)
   * - m46
     - ``mbist_agen``
     - control
     - ``if (op_last_q) begin``
     - ``if (!(op_last_q)) begin``
     - ``mb_run_length``
     - killed
   * - m47
     - ``mbist_bira``
     - data
     - ``rank[i+1][j] = rank[i][j] || (rank[i][j-1] && uncovered[i]);``
     - ``rank[i+1][j] = rank[i][j] || (rank[i][j-1] || uncovered[i]);``
     - ``mb_bira``
     - killed
   * - m48
     - ``mbist_bira``
     - data
     - ``bira_repairable <= repairable;``
     - ``bira_repairable <= '1;``
     - ``mb_bira``
     - killed
   * - m49
     - ``mbist_seq``
     - control
     - ``if (result_code == RESULT_UNREPAIRABLE) run_fail_q <= 1'b1;``
     - ``if (result_code != RESULT_UNREPAIRABLE) run_fail_q <= 1'b1;``
     - ``mb_post_default``
     - killed
   * - m50
     - ``mbist_cmp``
     - control
     - ``end else if (fail_valid) begin``
     - ``end else if (!(fail_valid)) begin``
     - ``mb_fail_log``
     - killed
   * - m51
     - ``mbist_bira``
     - control
     - ``pre_valid <= raw_fail;``
     - ``pre_valid <= '1;``
     - ``mb_bira``
     - killed
   * - m52
     - ``mbist_seq``
     - control
     - ``job_last_next = (element_next == last_element) && (bgs_above(prog.backgrounds, bg_next) == '0);``
     - ``job_last_next = (element_next != last_element) && (bgs_above(prog.backgrounds, bg_next) == '0);``
     - ``mb_run_length``
     - killed
   * - m53
     - ``mbist_seq``
     - control
     - ``pass_follows = (pass_q == PASS_SPARE);``
     - ``pass_follows = (pass_q != PASS_SPARE);``
     - ``mb_run_length``
     - killed
   * - m54
     - ``mbist_bira``
     - data
     - ``pre_row   <= fail_row;``
     - ``pre_row   <= '1;``
     - ``mb_bira``
     - killed
   * - m55
     - ``mbist_bira``
     - control
     - ``word_col_valid <= pre_total[LIST-1:0];``
     - ``word_col_valid <= '1;``
     - ``mb_bira``
     - killed
   * - m56
     - ``mbist_seq``
     - control
     - ``if (abort_take) begin``
     - ``if (!(abort_take)) begin``
     - ``mb_run_length``
     - killed
   * - m57
     - ``mbist_regs``
     - control
     - ``irq_enable_q <= pwdata[CTRL_IRQ_EN];``
     - ``irq_enable_q <= '0;``
     - ``mb_post_default``
     - killed
   * - m58
     - ``mbist_bira``
     - data
     - ``slot_good <= good_next;``
     - ``slot_good <= '0;``
     - ``mb_bira``
     - killed
   * - m59
     - ``mbist_regs``
     - control
     - ``apb_rsp.pready  = rst_n;``
     - ``apb_rsp.pready  = '0;``
     - ``mb_post_default``
     - killed
   * - m60
     - ``mbist_bira``
     - control
     - ``active = n < orders(CFG.mem[m]);``
     - ``active = '0;``
     - ``mb_bira``
     - killed
   * - m61
     - ``mbist_agen``
     - data
     - ``level_mask_q     <= new_mask;``
     - ``level_mask_q     <= '1;``
     - ``mb_repair_random``
     - waived
   * - m62
     - ``mbist_cmp``
     - data
     - ``read_tag[0]      <= '0;``
     - ``read_tag[0]      <= '1;``
     - ``mb_fail_log``
     - waived
   * - m63
     - ``mbist_cmp``
     - data
     - ``compare_data              <= '0;``
     - ``compare_data              <= '1;``
     - ``mb_fail_log``
     - equivalent (eqy)
   * - m64
     - ``mbist_bira``
     - data
     - ``slot_rank <= '0;``
     - ``slot_rank <= '1;``
     - ``mb_bira``
     - equivalent (eqy)
   * - m65
     - ``mbist_collar``
     - data
     - ``row_hit   = 1'b1;``
     - ``row_hit   = 1'b0;``
     - ``mb_repair_random``
     - killed
   * - m66
     - ``mbist_cmp``
     - data
     - ``entries  <= '0;``
     - ``entries  <= '1;``
     - ``mb_fail_log``
     - killed

A mutant that no test can catch is settled in ``dv/mutant_notes.list``, either
by an eqy proof that ``make mutants`` runs in the mutant's copy or by a waiver
with its reason, two at most for the memory BIST. The configs leave the state
that the mutant touches unmatched, together with the valid flags that gate it,
so that PDR proves the reachable states instead of cutting them. The collar
config reads the collar of memory 0 with its RAM wrappers as black boxes, so
the wrapper pins are compared in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - mutant
     - settled by
     - reason
   * - m39
     - eqy, ``lb_mbist_collar.eqy``
     - The read remap takes data bits below D and shifts of at most
       SPARE_IOS, so ``d + s`` never reaches C and both conditions are always
       true.
   * - m45
     - eqy, ``lb_mbist_collar.eqy``
     - The test copy of the write enable is read only while ``test_valid`` is
       set, and every operation that sets ``test_valid`` also loads it.
   * - m63
     - eqy, ``lb_mbist_cmp_compare.eqy``
     - The compare register is loaded by every read that reaches the compare
       stage, and the fail flag and vector read it only in the next cycle.
   * - m64
     - eqy, ``lb_mbist_bira.eqy``
     - The slot ranks are loaded in every cycle, and in the first cycle after
       reset no spare row slot is good and no order is chosen, so the reset
       value never reaches the record.

The configs of m63 and m64 give each matched signal a partition of its own
(``group * \1``), so the unmatched state of the unit enters only the
partitions that read it. In the run below the proofs took 25 s and 28 s for
m39 and m45, 17 s for m63 and 88 s for m64, wall clock. The collar config and
the compare config before its split were each run on a mutant that is not
equivalent (m65 and m66), and so was the split config of the analysis unit
(m58), and eqy reported each.

All 30 rows were run with ``python3 scripts/mutants.py run --jobs 2`` and
the ids m37 to m66, which is the run that ``make mutants`` makes of them, on a
machine shared with other jobs. Every catching test passed on the clean
tree first. 24 rows were killed, m39, m45, m63 and m64 were proved equivalent,
and m61 and m62 are waived. No row had moved, so every mutant was applied at
the line of the table. The run took 14 minutes and 2,866 s of CPU, each
``mb_bira`` mutant 69 to 81 s and each top-level one 38 to 53 s.

Of the killed ``mbist_bira`` rows, m37 stops on the unit's assertion
``a_chosen_when_repairable`` and m44 on ``a_spare_row_present``, because raw
fails are taken as spare-row fails. m43 fails the bad-row check, m48 and m60
fail the comparison with the repair search (a repair claimed where none
exists, and none found where one exists), and m47, m51, m54, m55 and m58 fail
the record checks.

m62 sets the reset value of the first tag stage of the read pipeline, which
every read that the stage marks valid overwrites and which the later stages
copy only with that valid bit, so it cannot reach a compare. Its eqy proof did
not finish within 20 minutes, and it is the block's second waiver.

Note that m43 changes the clear branch of the bad-row map (``bira_clear``),
not its reset value, so every analysis starts with all spare rows marked bad
and the bad-row compare of ``mb_bira`` fails on the first analysis. The reset
value itself is on no row of the table, and the sequencer reads the map only
after a clear. ``mb_bira`` now also checks the unit right after the first reset
and after every reset in a raw pass: until the next TAKE no spare row may be
marked bad and no raw fail may be seen, because only the spare and raw passes
after a TAKE mark them. That check passed on the clean design, and it was not
run against a mutated reset value.

Layout
------

The memory BIST is laid out as ``lb_mbist_top`` with its default memory set on
ASAP7 at 600 MHz (1,667 ps). The three SRAMs are the platform's
``fakeram7_2048x39``, ``fakeram7_256x34`` and ``fakeram7_64x21`` macros, and the
spare rows of memories 0 and 1 are flops in their collars. The macros come with
a typical library only, so both timing corners use the same macro timing
(clock to ``rd_out`` 218 ps, setup and hold 50 ps).

Synthesis
~~~~~~~~~

``make synth-lb_mbist_top`` maps the design at the slow corner and times it
before placement, after buffering without placement. The macros are counted in
the cell count and the area (3,772 µm² of the total).

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells (three macros included)
     - 23,724
   * - area
     - 7,100 µm²
   * - worst setup slack at WC
     - +410 ps (``apb_req`` PWRITE to ``apb_rsp`` PRDATA)
   * - worst hold slack at BC
     - +12.7 ps

Hold is only indicative before clock tree synthesis. The only unconstrained endpoint is PREADY
(``apb_rsp[1]``), which follows ``rst_n`` and is timed once the reset paths are
(see below).

Constraints
~~~~~~~~~~~

Every neighbour of the block is a flop of the ``clk`` domain: the APB master,
the power manager's ``start`` and each memory's functional user. Every input
except ``clk`` and every output gets a maximum delay of 30% of the period
(500 ps). The outputs have a minimum delay of zero. The inputs have a minimum
delay of 150 ps, because the neighbours hang on the same clock tree as our
flops and launch with about our own insertion delay (270 to 350 ps at the fast
corner); the budget credits less than half of it, so hold repair still pads
any input path that skew could expose. With zero input minimum delays every
data input needed a full insertion delay of padding, and hold repair stalled
at −274 ps after clock tree synthesis. The inputs are driven by ``BUFx2_ASAP7_75t_R`` and every output drives
3.9 fF. A query of the constrained netlist confirms a separate minimum and
maximum delay on all 539 data ports.

There is one timing exception besides that budget. ``rst_n`` and ``fn_rst_n`` are asserted
asynchronously and released synchronously by the integrator's synchronizers.
Their nets reach about 2,300 and several hundred asynchronous pins and are
unbuffered until placement, so the paths from these ports are cut up to clock
tree synthesis. ``mbist_reset_timing.tcl`` removes the exception before clock
tree synthesis, and from then on recovery, removal and the combinational path
from ``rst_n`` to PREADY and PRDATA are timed with the same port budgets as the
data inputs. There are no multicycle paths.

Floorplan
~~~~~~~~~

The 2048 × 39 macro is 166.6 µm tall and 20.3 µm wide, and every fakeram7 macro
has all its pins on its left edge. The core is sized at 40% utilization with
twice the height of its width (94 µm × 188 µm), and the macros are placed by
``mbist_macro_place.tcl`` with a halo of 2 µm:

.. list-table::
   :header-rows: 1

   * - macro
     - position
     - orientation
   * - ``fakeram7_2048x39`` (memory 0)
     - right edge, bottom
     - R0, pins facing the core
   * - ``fakeram7_64x21`` (memory 2)
     - right edge, above memory 0
     - R0
   * - ``fakeram7_256x34`` (memory 1)
     - left edge, halfway up
     - MY, pins facing the core

The flow's automatic macro placer ran for over 20 minutes on three macros
without a result, which is why they are placed by hand.

The reset nets need care. Left to the placement resizer, ``rst_n`` was buffered
as one chain of 14 buffers (1.9 ns from the port), and recovery failed by
755 ps at placement. ``mbist_buffer_trees.tcl`` therefore buffers the ports
and builds gain-based fanout trees right after the floorplan, the same buffering
that the synthesis figures use, and global placement runs without its own
timing-driven buffering so that the trees are kept. Before placement this tree
has four levels on ``rst_n``.

Layout status
~~~~~~~~~~~~~

``make pnr-lb_mbist_top`` routes the block clean at both corners on the final
RTL, with the free bit of the test bus falling two cycles ahead of own. ``syn/pnr_report.tcl`` reads the routed
result with the extracted parasitics and finds no unconstrained endpoint.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - standard cells, area (macros apart)
     - 27,337, 3,628.5 µm²
   * - hold buffers added after clock tree synthesis
     - 564
   * - worst setup slack
     - +57.2 ps at WC, +352.8 ps at BC
   * - worst hold slack
     - +28.7 ps at WC, +17.0 ps at BC
   * - router DRC violations, unrouted nets
     - 0, 0
   * - cores, wall time
     - 4, 68 min (detailed routing 41 min, from 6,259 violations after its
       first iteration to none after its fifth), on a machine shared with
       simulations

Earlier attempts were stopped for time in detailed routing, on a machine
shared with the fault grading and CI runs, after meeting setup and hold after
clock tree synthesis and setup after global routing.

The first attempt placed the three macros and the cells and reached clock tree
synthesis, where setup repair reached +3 ps at WC with the reset chain as the
critical path. It was stopped there for the reset tree fix above. The second
attempt, with the fix, met setup after detailed placement (``rst_n`` recovery
+858 ps through four tree levels, ``rst_n`` to PRDATA +48 ps) and after clock
tree synthesis, but its hold repair stalled at −274 ps on the input paths with
zero minimum delay, and it was stopped. The third attempt has the input
minimum delays above.

Gate-level tests
~~~~~~~~~~~~~~~~

``make gls-mbist`` (part of ``make gls``) runs two tests on the synthesized
netlist with the platform's standard-cell models and our own behavioural models
of the three macros (``lb_gls_fakeram.sv``). A macro model reads into a register
one cycle after the access, corrupts its whole array on an access with an
unknown enable, write enable or address, and leaves its output unknown after a
write, so that the collar would be caught if it sampled anything but the cycle
after a read. It also holds stuck-at cells that the testbench sets.

The first test injects stuck-at-1 cells into memory 1 (word 20 column 5, word
132 column 5 and word 160 columns 0 to 2), releases both resets and lets the
POST run. Its expected values come from the specification's rules: the run
length from the formula (26,562 cycles with the verify pass of memory 1),
RESULT (memories 0 and 2 PASS, memory 1 REPAIRED), FAIL_MAP, the nine failing
reads of the raw pass in the fail log (eight entries and an overflow of one),
and the record (spare row 0 for row 40, spare IO 0 for column 5). Every
functional port is then written in full and given 3,000 cycles of random reads
and writes. Every read must return the written word in exactly the third cycle
after acceptance, and the macro contents must follow the record's column
placement, with row 40 left untouched in the macro. It runs in Verilator with
the flops starting at random values, because Icarus takes over an hour for the
POST on this netlist.

The second test starts Icarus from X with both resets unknown, applies and
releases them and runs 1,000 cycles into the POST with an APB read. Every
control output (``busy``, ``irq``, ``apb_rsp`` and each port's ``ready`` and
``rvalid``) must be known in every cycle from the reset on.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - POST with repair and traffic (Verilator)
     - pass, 7,220 writes and 4,698 reads checked
   * - reset from X (Icarus)
     - pass, 1,005 cycles checked, none with an unknown control output

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - testbench variables with more than one writer
     - A search of the testbenches for variables written by more than one
       process found none in which two writes can meet in one time step, but
       13 memory BIST variables keep two writers. In ``lb_tb_fv_twins`` an
       initial block sets five stimulus signals before the first clock edge
       and an always block drives them afterwards. In ``lb_mbist_env`` the
       run tracker and the test thread both write the expected flags, the
       hold windows and the record copies (8 variables), the tracker at clock
       edges and only while its epoch is current, the test thread 1 ns after a
       rising edge. The expected free window (``free_low_from`` and
       ``free_low_until``) came after that search. Its writers were read, and
       they are the two of the own window (``own_from`` and ``own_until``), at
       the same points of the cycle.
   * - m61 waived
     - It changes only the bits from D up to C of a verify-pass operation,
       which the collar drops on writes and the compare masks on reads. An eqy
       proof would span the address generator, the bus registers, every collar
       and the compare, and was not made.
   * - bounded proofs
     - ``mbist_bira`` (depth 32), ``mbist_run_fixed`` (depth 58, runs without
       a verify pass complete) and ``mbist_run_range`` (depth 36) are bounded,
       because PDR did not finish on them and the harnesses hold no internal
       invariants.
   * - reset-domain crossing
     - The collars take a controller reset only through their own bus bits
       and a synchronizer (Lindsborg memory BIST design, section Reset
       crossing). The bus proofs, ``mbist_fn_port`` and the structural checks
       show on the cycle model and the netlist that a reset that clears
       ``own`` never moves the input of a ``ready`` flop. Metastability itself
       is not simulated, and there is no reset-domain crossing check of the
       two resets by a tool. No memory BIST test runs with the metastability
       model of ``lb_sync``, which also delays changes launched by a clock
       edge and so would break the two-cycle lead of free over own that
       silicon keeps.
