# Lindsborg-LBIST

Lindsborg-LBIST is a low-power at-speed logic BIST and scan-compression
controller in SystemVerilog. It tests the logic of an implantable
neurostimulator chip at every wake and on a periodic schedule, inside a power
window that the PMU grants, with the stimulation outputs clamped to safe values
from the grant until the CUT has been reset again.

The logic BIST is at release 1.0: every feature of both builds is in and
tested at the top level, and no data corruption or hang is known. Its scan
stitching and fault grading have since been reworked (see Measured results).
The repository also holds two companion blocks described below, each usable
alone: the memory BIST and the lockstep comparator, both built and tested end
to end. The targets that are missed are listed with their best figures under
Known issues.

```
          APB4                    JTAG (lb_mfg)
            |                          |
     +------v------+            +------v------+
     |   lb_acc    |<-----------|   lb_tap    |
     |  registers  |  register  |   bridge    |
     +------+------+   access   +------^------+
            | program                  | STATUS bits
     +------v------+                   |
     |   lb_seq    |-------------------+
     |  starts,    |
     |  check,     |   run, end  +-------------+
     |  schedule,  |<----------->|   lb_pwr    |<-- pmu_gnt, pmu_abort
     |  compare    |             |  PMU, kill  |--> pmu_req, iso_active, stim_out
     +--^-------+--+             |  path, CUT  |--> test_mode, rst_n, se,
        |       |                |  controls   |    clk_en_core, clk_en_half
        |       | pattern        +------^------+
        |       | descriptor            | scan enable and clock
        |       |                       | enables, one cycle ahead
        |       |                +------+------+
        |       |                |   lb_occ    |
        |       |                |  pattern    |
        |       |                |  timing     |
        |       |                +------+------+
        |       |                       | strobes to every datapath unit
        |  +----v--------+        +-----v-------+
        |  |   lb_prpg   |------->|   lb_hold   |--> si[31:0], so_gate
        |  |  PRPG and   |        |  holding,   |
        |  |  weighting  |        |  chain in   |<-- lb_decomp <-- chan_in
        |  +-------------+        +-------------+    (lb_mfg)
        | signatures
     +--+----------+
     |   lb_cmp    |<-- so[31:0]
     |  masks and  |
     |  MISR       |--> lb_compact --> chan_out (lb_mfg)
     +-------------+
```

The program registers feed every unit. The pattern descriptor from `lb_seq`
and the strobes from `lb_occ` reach `lb_prpg`, `lb_hold` and `lb_cmp` alike.

## Features

Both builds:

- 32 scan chains of up to 256 cells, with static per-chain lengths. Unload
  samples beyond a chain's length are masked.
- 64-bit PRPG on a primitive polynomial with a phase shifter to three bits per
  chain and AND/OR weighting (1/8, 1/4, 1/2, 3/4, 7/8), registered before the
  chain inputs. Four weight sets with a run-length schedule that switches on
  pattern boundaries, and a reseed for each of up to 8 intervals.
- Shift-toggle suppression with a separate 16-bit hold LFSR, density 0 to 15
  (d/16 per chain per shift) and a per-chain hold enable. Scan-output gating
  released a programmed number of cycles before launch.
- Exact timing with a shift divide of 2 to 16, programmed scan-enable dead
  cycles before the first capture pulse, after the last one and before the
  first shift edge, and 1 to 4 launch-on-capture pulses per domain in a core
  and a half-rate domain, staggered so that no cross-domain path is captured
  at speed. The block drives clock enables only, never a CUT clock. A run
  takes T = 24 + N·(L·D + W) + L·D + RERESET + ISO_HOLD + 1 cycles.
- Per-chain, per-interval X masks, a 64-bit MISR and a golden compare per
  interval, a failing-interval map and a fail lock. A start whose X-source
  chains are not masked is refused.
- PMU request, grant and abort with synchronizers, grant timeout and a kill path
  that resets the CUT and isolates the stimulation outputs within 4 clock
  cycles of an abort.
- POST at reset release with retry, periodic test from a timer, APB start.
- APB4 register file with a C header (`sw/lb_regs.h`). Both builds take one
  configuration struct (`lb_cfg_t`), whose POST program is the reset state of
  the registers.

The manufacturing build `lb_mfg` adds:

- A JTAG TAP, the IEEE 1149.1 state machine with a 4-bit instruction register
  and codes of our own for IDCODE, REGACC, STATUS and BYPASS. `tck` runs at up
  to 25 MHz and at most a tenth of the `clk` rate.
- Register access over JTAG, one access per REGACC scan under the APB rules,
  with a result code. It is served in a cycle without an APB access phase, and
  a JTAG start ranks between POST and APB.
- A STATUS data register that shows the run bits of one `clk` cycle.
- Compressed scan from a tester. A 4-input linear decompressor (a 32-bit ring
  and a phase shifter to the 32 chains, 8 fill periods per load) feeds the
  chain inputs, and a 32-to-4 XOR compactor with a per-chain mask gives
  registered channel outputs.
- Readable interval signatures (SIG_LO and SIG_HI).

The field build `lb_field` contains none of this logic.

## Memory BIST

The repository also holds the memory BIST, a companion block that tests the
neurostimulator's SRAMs with programmable March algorithms at every wake and on
request, finds a repair from each memory's spare rows and spare IOs while the
test runs, applies it and tests the memory again with the repair in place. It
needs nothing of the logic BIST. `lb_mbist_top` is the reference integration
with the default memory set (2048 × 39 with 2 spare rows, 256 × 32 with 2
spare rows and 2 spare IOs, 64 × 21 with none).

```
          APB4      start          busy, irq
            |         |                ^
     +------v---------v----------------+------------------------------+
     | lb_mbist                                                        |
     |  lb_mbist_regs --> lb_mbist_seq --> lb_mbist_agen               |
     |   registers,       starts, passes,   addresses, backgrounds,    |
     |   records          results, abort    one operation a cycle      |
     |        ^                |  test bus register                    |
     |        |  fail log      v                                       |
     |  lb_mbist_cmp <--- read return        lb_mbist_bira             |
     |   compare ------- failing words ----> sub-analyzers, repair     |
     +-----------------------+-----------------------------------------+
                             | registered test bus (request, response)
           +-----------------+-----------------+
           v                 v                 v
   +---------------+ +---------------+ +---------------+
   |lb_mbist_collar| |lb_mbist_collar| |lb_mbist_collar|   fn_req[m], fn_rsp[m]
   | record, remap | | record, remap | | record, remap |<-> functional users
   | spare rows    | | spare rows    | |               |
   | lb_mbist_ram  | | lb_mbist_ram  | | lb_mbist_ram  |
   +---------------+ +---------------+ +---------------+
```

- One controller for 1 to 8 memories, each with up to 4 spare rows (flops in
  its collar) and 4 spare IOs, one configuration struct (`lb_mbist_cfg_t`).
- An element table of up to 16 March elements (1 to 6 operations, up, down or
  either) and pauses for retention testing, run for each of four backgrounds
  (solid, checkerboard, row and column stripe), row-fast or column-fast. The
  reset program is March C- on the solid background.
- One memory operation a cycle through every element, background and
  direction change, with an exact run length given by the specification's
  formula.
- A spare pass over the spare-row flops, a raw pass over the bare array, and a
  verify pass with the new repair applied.
- Redundancy analysis on the fail stream, one failing word a cycle, with one
  sub-analyzer for every allocation order of the spare rows and spare IOs, so
  a repair is found whenever one exists for the observed fails.
- Repair records kept in the collars under the memory user's reset, written
  by the analysis or restored over APB, applied to every functional access.
- An 8-entry fail log with an overflow count, per-memory results and a done
  interrupt. POST at reset release holds every functional port off until the
  memories are tested and repaired.
- APB4 register file with a C header (`sw/lb_mbist_regs.h`).

## Lockstep comparator

The lockstep comparator runs two copies of the neurostimulator's controller
core, a main core and a checker core, with the checker N cycles behind. It
compares every output of the two cores in every cycle and lets a request of
the main core out to the system only after it has been compared, so a fault in
either core or in the comparator stops at the block, shows on a two-rail error
pair within N + 3 cycles and keeps the cores isolated until they are reset.
Before the cores run, the comparator flips each compare bit in turn and
checks that exactly its group flags it. `lb_lockstep_top` is the reference
integration with a 32-bit data port, 8 interrupts and 8 side-band outputs
(W = 78 compared bits).

```
      main core               checker core, N cycles behind
   req, side   ^ main_rsp       req, side   ^ chk_rsp
       |       |                    |       |
  +----v-------+--------------------v-------+-------------------+
  | lb_lockstep                             |                   |
  |  +--------------------------------+   delay (N) <-- response register
  |  | lb_lockstep_cmp                |                   ^     |
  |  |  main delay (N), flip, grouped |                   |     |
  |  |  XOR, group flags, err, err_n  |------------------------------> err, err_n
  |  +---+-----------------------+----+                   |     |
  |      | flags                 | checker word           |     |
  |  +---v-----------+     +-----v--------------------+   |     |
  |  | lb_lockstep   |---->| lb_lockstep_queue        |   |     |
  |  | _ctrl         |     |  credit ready, FIFO with |   |     |
  |  |  core resets, |<----|  parity and pointers,    |   |     |
  |  |  self-test,   |     |  release and side regs   |   |     |
  |  |  containment  |     +-----+--------------------+   |     |
  |  +---^-------+---+           |                        |     |
  |      |       +---------------------------------------------> main_rst_n, chk_rst_n
  |  lb_lockstep_regs <-- APB4   |                        |     |
  +------------------------------+------------------------+-----+
                                 v sys_req, sys_side      | sys_rsp
                               system --------------------+
```

- Generic in its request, response and side-band structs, one configuration
  struct (`lb_lockstep_cfg_t`: N from 1 to 4, queue depth from N + 4 to 16,
  compare groups of 8 to 32 bits, up to 255 outstanding requests), each limit
  checked at elaboration.
- One request a cycle sustained with a ready system, released N + 3 cycles
  after its acceptance, and the side-band outputs with the same latency.
- A containment queue whose entries carry byte parity and their write
  pointer, checked on every read, and a release and side-band register
  checked in every cycle, so that nothing from a bad entry on is released.
- The system's response word registered once for both cores, responses of
  requests older than a core reset discarded, and a protocol error for a
  response with none awaited.
- Core resets owned by the block, the checker's released exactly N cycles
  after the main core's, and a self-test of W + 5 cycles after each reset.
- APB4 registers with sticky status, the first mismatch's syndrome, a
  mismatch count, the self-test result and a one-cycle injection for an
  end-to-end test of the reaction path, with a C header
  (`sw/lb_lockstep_regs.h`).

## Documents

| document | file | content |
| --- | --- | --- |
| Lindsborg-LBIST interface specification | `doc/interface.rst` | ports, registers, timing of every CUT control output, run length, errors, safety and resets |
| Lindsborg-LBIST design | `doc/design.rst` | units, internal strobes and their timing, physical design and its constraints |
| Lindsborg-LBIST verification | `doc/verification.rst` | testbench, reference model, tests, proofs and measured figures |
| Design review | `doc/design_review.rst` | review findings of every block with their fixes and covering tests |
| register header | `sw/lb_regs.h` | register map for software |
| Lindsborg memory BIST interface specification | `doc/mbist_interface.rst` | ports, registers, program, run length, analysis and repair, resets, requests that meet |
| Lindsborg memory BIST design | `doc/mbist_design.rst` | units, test bus, signals between units |
| Lindsborg memory BIST verification | `doc/mbist_verification.rst` | testbench, reference model, fault model, tests, proofs, coverage, mutants, layout |
| memory BIST register header | `sw/lb_mbist_regs.h` | register map for software |
| Lindsborg lockstep comparator interface specification | `doc/lockstep_interface.rst` | configuration, port structs, ports, release and flow control, errors, resets, self-test, registers, requests that meet |
| Lindsborg lockstep comparator design | `doc/lockstep_design.rst` | units, their ports and internal names, timing paths, physical design |
| Lindsborg lockstep comparator verification | `doc/lockstep_verification.rst` | testbench, reference model, fault helpers, tests, proofs, gate-level tests |
| lockstep register header | `sw/lb_lockstep_regs.h` | register map for software |

## Build and test

The test command is `make test`. It runs every test of `dv/tests.list` (unit
testbenches, the CUT model self-test, the top-level tests of both logic BIST
builds, the same PMU, reset and JTAG tests with the synchronizer model on, the
X check in four-state simulation, the netlist checks, the fault grader's check,
the constant check, the memory BIST's top-level tests, analysis unit test
and proof twins, and the lockstep comparator's top-level tests on six
configurations, queue unit test and proof twins) in parallel and ends with a line
`N passed, N failed`. A test passes when it exits with status zero and prints a
`PASS` line. A missing file, a crash or a time-out is a failure.

| target | action |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`lb_field`, `lb_mfg`, `lb_mbist_top`, `lb_lockstep_top`), with the waivers and their reasons in `rtl/lb_lint.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates each build, and `scripts/check_elab.py` fails on a latch outside `lb_clk_gate` (the memory BIST and the lockstep comparator have none), a combinational loop, an undriven or multiply driven net |
| `make test` | builds each testbench once, with line, branch and cover-point coverage of `rtl/`, and runs the tests of `dv/tests.list` |
| `make coverage` | after `make test`, merges the coverage data of every test with `verilator_coverage`, fails below 90% of the `rtl/` lines or branches of a build, and fails on a `cp_` cover point that was never hit (exclusions and their reasons in `dv/coverage_waivers`) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, one line each with full or bounded and its depth |
| `make mutants` | runs the deliberate test bugs of `dv/mutants.tsv`, each on its own copy of the tree under `build/mutants/`, and the eqy proofs and waivers of `dv/mutant_notes.list` |
| `make mutants-draw` | removes the rows whose line is gone or that no longer build, then draws new rows with `shuf` up to 30 |
| `make const` | regenerates `rtl/lb_const_pkg.sv` with `scripts/gen_const.py` (galois checks every polynomial) |
| `make golden` | regenerates the POST golden signatures from the reference model |
| `make weights` | regenerates the POST weight sets and schedule (`dv/tests/cases/post_weights.svh`) from the CUT netlist with `dv/program/select_weights.py` |
| `make netlist`, `make netlist-check`, `make xreach` | the CUT gate netlist in kyupy: signatures and X reach |
| `make faults` | stuck-at and transition fault grading of the CUT netlist on a fixed 2,000-fault sample, weighted against uniform patterns and hold off against hold on, at 4,096 patterns |
| `make faults-full` | the full collapsed stuck-at and transition lists of the POST program, and the full stuck-at list of the uniform and hold-off runs, spread over `JOBS` processes (default `nproc`) |
| `make toggles` | mean CUT toggles per shift cycle with holding off and on |
| `make synth` | ASAP7 synthesis of each build in the OpenROAD flow (`build/synth/<build>`) and its timing before placement at 600 MHz |
| `make pnr` | layout of each build whole in the OpenROAD flow (`build/pnr/<build>`), checked by `syn/pnr_report.tcl`, with `NUM_CORES` defaulting to `nproc` |
| `make gls` | gate-level tests of the synthesized builds (after `make synth`). `gls-field`: a POST of `lb_field` against the reference model in Verilator, and a reset from X in Icarus. `gls-mfg`: JTAG register access on `lb_mfg` in the manufacturing testbench (Verilator), and a reset from X with an IDCODE scan in Icarus. `gls-mbist`: a POST of `lb_mbist_top` with a repairable fault map and then functional traffic in Verilator, and a reset from X in Icarus. `gls-lockstep`: the self-test, traffic and a mismatch with its containment on `lb_lockstep_top` in Verilator, and a reset from X in Icarus |
| `make format-check` | fails if an `rtl/*.sv` file differs from `verible-verilog-format` output |

A subset of the tests can be run with `make test TESTS="occ stim"`. The number
of parallel jobs follows the cores of the machine, and `LB_JOBS` lowers it.
Everything is built under `build/`. Synthesis, layout, the gate-level tests,
the fault grading and the toggle measurement run outside CI.

The tools are Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with `read_slang`,
slang, Verible, SymbiYosys with Yices 2.7 (the solver of the `occ` proof), eqy,
and the OpenROAD flow with its ASAP7 platform. `make venv` makes the Python
environment in `build/venv` with galois from PyPI, and the fault targets add
kyupy, numba and python-sat (the SAT solver of the redundancy proofs).

`.ci/run` is the continuous-integration script. It installs the Debian packages
of any tool that is missing and the Python environment, runs `make lint`,
`make test`, `make elab`, `make coverage`, `make formal` and `make mutants`, in
that order, and ends with one line `N passed, N failed` that counts each lint
build, each test, the elaboration, the coverage check, the formal run as a
whole and each mutant that is killed or proved equivalent (a waived mutant is
not counted). It prints the time of each target and the number of cores, and
exits non-zero if any check failed. The known issues of `dv/known_issues.list` run
but are reported apart and not counted.

## Measured results

Fault figures are given as test coverage (detected faults over the faults not
proven untestable), which is set against the targets, and as fault coverage
over every fault beside it. The grader's document and Lindsborg-LBIST
verification, section Fault grading, define both and list the proofs.

The CUT's scan chains are now stitched by preferred weight, with the cells
that can capture an X on chain 21 alone, and the POST program holds every
chain at density 13. The targets are met on the full fault lists of this
shipped program (`make faults-full`), except the transition target. The
sampled figures (`make faults`, 2,000 faults of each list, 95% Wilson
interval) and the full lists of the former stitching are given beside them.
Lindsborg-LBIST
verification, section POST program, compares the hold densities and the other
candidates that were measured.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| default POST run length (4,096 patterns, L = 256, D = 4, W = 24) | 4,293,689 cycles = 4,292,608 + 24 + 1,024 + 16 + 16 + 1 | formula exactly | `make test TESTS=post_default` |
| interval signatures, RTL against the kyupy netlist and fold model | bit for bit on every interval checked (POST program cut to 2 intervals of 64 patterns, and a mixed run with unequal chains, holding and a set switch on a reseed) | bit for bit | `make test TESTS="netlist_sig_default netlist_sig_mixed"` |
| chains that can capture an X (4 core then 4 half pulses) | 21, equal to `x_source_chains` | contained | `make xreach` |
| mean CUT toggles per shift cycle, hold on (d = 13) against hold off | 27.9% (33.7% at d = 12) | at most 30% | `make toggles` |
| stuck-at, 4,096 POST patterns, shipped program, full collapsed list | test coverage 95.12% (334,057 of 351,184), fault coverage 90.90% (334,057 of 367,498) | 95% test coverage | `make faults-full` |
| transition, same, every consecutive pulse pair of 4 core and 4 half pulses, full list | test coverage 71.21% (291,396 of 409,201), fault coverage 57.80% (291,396 of 504,184) | 85%, missed | `make faults-full` |
| weighted over uniform stuck-at, shipped program, full list | +5.39 points of test coverage (uniform 89.73%, 18,924 faults), +5.15 of fault coverage | at least 5 | `make faults-full` |
| stuck-at cost of holding at d = 13, shipped program, full list | −0.37 points of test coverage (hold off 94.76%, holding detected 1,285 more faults), −0.35 of fault coverage | at most 2 | `make faults-full` |
| proven untestable, shipped program, full list | stuck-at 16,314 (15,552 tied, 261 without a structural path, 501 by the propagation miter), transition 94,983 (41,696 tied, 21,038 cross-domain only, 262 without a path, 24,048 more by the structural rules, 7,148 by the launch miter, 791 by the propagation miter), none undecided | every proof decided | `make faults-full` |
| stuck-at, 4,096 POST patterns, shipped program, sample | test coverage 95.57% (1,812 of 1,896, 94.55 to 96.41), fault coverage 90.60% (1,812 of 2,000) | 95% test coverage | `make faults` |
| transition, same, every consecutive pulse pair of 4 core and 4 half pulses, sample | test coverage 73.39% (1,197 of 1,631, 71.19 to 75.48), fault coverage 59.85% (1,197 of 2,000) | 85%, missed | `make faults` |
| weighted over uniform stuck-at, sample | +5.91 points of test coverage (+4.58 to +7.23), +5.60 of fault coverage (141 faults detected only by the weighted patterns, 29 only by the uniform ones) | at least 5 | `make faults` |
| stuck-at cost of holding at d = 13, sample | −0.58 points of test coverage (−1.44 to +0.28), −0.55 of fault coverage | at most 2 | `make faults` |
| stuck-at, 4,096 POST patterns, former stitching, full collapsed list | test coverage 92.33% (322,657 of 349,453), fault coverage 88.17% (322,657 of 365,966) | 95%, missed | `make faults-full` |
| transition, same, full list | test coverage 68.43% (277,781 of 405,945), fault coverage 55.37% (277,781 of 501,652) | 85%, missed | `make faults-full` |
| weighted over uniform stuck-at, former stitching, full list | +4.13 points of test coverage, +3.94 of fault coverage (14,418 faults) | at least 5, missed | `make faults-full` |
| stuck-at cost of holding at d = 12, former stitching, full list | +0.16 points (569 faults) | at most 2 | `make faults-full` |
| proven untestable, former stitching, full list | stuck-at 16,513 (15,574 tied, 383 without a structural path, 556 by the propagation miter), transition 95,707 (41,830 tied, 428 without a path, 21,196 cross-domain only, the rest by the structural rules, the launch miter and the propagation miter), none undecided | every proof decided | `make faults-full` |
| `rtl/` line and branch coverage, `lb_field` | 100% of lines (480 of 480), 100% of branches (306 of 306), with the exclusions of `dv/coverage_waivers` | 90% each | `make coverage` |
| `rtl/` line and branch coverage, `lb_mfg` | 100% of lines (609 of 609), 100% of branches (455 of 455), same | 90% each | `make coverage` |
| cover points of the logic BIST test plan | 70 of 70 hit | every one | `make coverage` |
| logic BIST formal proofs (SymbiYosys) | kill path, isolation and start arbitration full (PDR), capture window full (k-induction, k = 8), JTAG access with a periodic `tck` of 10 to 12 `clk` periods (depth 264) and of 24 (depth 528). JTAG access with a free `tck` is undecided within CI's 300 s, and with both clocks free it fails on the specification's RESULT 3 bound when the clock ratio changes within a reset report (both known issues) | every proof decided and passing | `make formal` |
| logic BIST deliberate test bugs (mutants) | 30 drawn: 24 killed, 4 proved equivalent by eqy, 2 waived; 1 reported row (r01) killed by `tap` (`python3 scripts/mutants.py run r01`), which `regacc` also fails on | at most 2 waived | `make mutants` |
| `lb_field` synthesis on ASAP7, 600 MHz, before placement | 19,121 cells, 2,640 µm², worst setup slack +412 ps at the slow corner | no negative slack | `make synth` |
| `lb_mfg` synthesis, same, with `tck` at 25 MHz | 22,931 cells, 3,277 µm², worst setup slack +404 ps at the slow corner | no negative slack | `make synth` |
| `lb_field` layout on ASAP7, 600 MHz, slow (WC) and fast (BC) corners | routed: 19,933 cells, 2,800 µm², every net routed, 0 router DRC violations, worst setup slack +30.4 ps (WC) and +376.6 ps (BC), worst hold slack +61.7 ps (WC) and +27.9 ps (BC) | every net routed, no DRC violation, no negative slack | `make pnr` |
| `lb_mfg` layout, same, `tck` 25 MHz | routed: 23,823 cells, 3,472 µm², every net routed, 0 router DRC violations, worst setup slack +11.1 ps (WC) and +368.5 ps (BC), worst hold slack +65.9 ps (WC) and +28.1 ps (BC) | every net routed, no DRC violation, no negative slack | `make pnr` |
| synthesized `lb_field`, POST on the CUT model against the reference model | 2 intervals, both signatures bit for bit, every CUT control in every cycle (1,076,251 cycles) | bit for bit | `make gls` |
| synthesized `lb_field` started from X (Icarus) | every control output known from the reset on (3,000 cycles) | known | `make gls` |
| memory BIST default run after reset (March C-, solid, three memories, no fail) | 23,994 cycles, equal to the formula, and 23,920 operations matched at the RAM pins cycle for cycle against the reference model | formula exactly | `make test TESTS=mb_post_default` |
| memory BIST repair | a repair found exactly when the exhaustive search of the observed fails finds one, on every directed and random fault map of `mb_repair_random`, and on 1,000 analyses of every spare count from 0 to 4 in `mb_bira` | exact | `make test TESTS="mb_repair_random mb_bira"` |
| `rtl/` line and branch coverage, `lb_mbist_top` | 100% of lines (562 of 562), 100% of branches (362 of 362), with the exclusions of `dv/coverage_waivers` | 90% each | `make coverage` |
| cover points of the memory BIST test plan | 54 of 54 hit | every one | `make coverage` |
| memory BIST formal proofs | the proofs of the remap, the functional port and the test bus's free bit ahead of own (without and with POST) are full (PDR). The proof that the analysis covers its fails is bounded at depth 32, and the run-length proofs at depth 58 (fixed program) and 36 (free program) | every proof decided and passing | `make formal` |
| memory BIST deliberate test bugs (mutants) | 30 drawn for the block, all joined: 24 killed, 4 proved equivalent by eqy (m39, m45, m63, m64), 2 waived (m61, m62), all in the last `.ci/run` | at most 2 waived | `make mutants` |
| `lb_mbist_top` synthesis on ASAP7, 600 MHz, before placement | 23,724 cells (three macros included), 7,100 µm² (3,772 of them macros), worst setup slack +410 ps at the slow corner | no negative slack | `make synth` |
| `lb_mbist_top` layout, slow and fast corners | routed: 27,337 standard cells and the three macros, 3,629 µm² of standard cells, every net routed, 0 router DRC violations, worst setup slack +57.2 ps (WC) and +352.8 ps (BC), worst hold slack +28.7 ps (WC) and +17.0 ps (BC) | every net routed, no DRC violation, no negative slack | `make pnr` |
| synthesized `lb_mbist_top`, POST with a repairable fault map, then functional traffic | repaired and verified (memory 1: spare row 0 for row 40, spare IO 0 for column 5), 26,562 cycles as the formula gives, 7,220 writes and 4,698 reads all correct | correct | `make gls` |
| synthesized `lb_mbist_top` started from X (Icarus) | every control output known from the reset on (1,005 cycles) | known | `make gls` |
| lockstep release latency and throughput, default configuration | every request released N + 3 = 5 cycles after its acceptance with an empty queue, one request a cycle sustained with a ready system, also at N = 1 and N = 4, 8- and 32-bit groups and the smallest queue (Q = 6) | exactly | `make test TESTS="ls_full_rate ls_n1_full_rate ls_n4_full_rate ls_g8_full_rate ls_g32_full_rate ls_q6_full_rate"` |
| lockstep self-test length | `main_rst_n` high W + 5 = 83 cycles after the fall of a core reset request and N + W + 5 = 85 cycles after the release of `rst_n`, a one-cycle request as the specification's start rule gives | exactly | `make test TESTS="ls_selftest_length ls_ls2_selftest_start"` |
| lockstep error bound and containment | a mismatch of main cycle t on the error pair in cycle t + N + 3 in every group, from either core, with no mismatching request ever handed to the system, on every configuration built | within N + 3 cycles | `make test TESTS="ls_mismatch ls_fault_inject ls_inject"` |
| `rtl/` line and branch coverage, `lb_lockstep_top` | 100% of lines (214 of 214), 100% of branches (124 of 124), with the exclusions of `dv/coverage_waivers` | 90% each | `make coverage` |
| cover points of the lockstep test plan | 37 of 37 hit | every one | `make coverage` |
| lockstep formal proofs | release only after the checker's equal request, in-order release of a chosen request, credit and open counts within Q and `max_outstanding`, error pair in cycle t + N + 3 and rails complementary, cores released only after a passed walk: full (PDR). No overtaking of a pair of requests: bounded at depth 25. Each with its concurrent twin (`ls_fv_twins`) | every proof decided and passing | `make formal` |
| lockstep deliberate test bugs (mutants) | 30 drawn, all joined: 28 killed, 1 proved equivalent by eqy (m88), 1 waived (m75) | at most 2 waived | `make mutants` |
| `lb_lockstep_top` synthesis on ASAP7, 600 MHz, before placement | 6,524 cells (1,646 flops), 1,096.6 µm², worst setup slack +264.3 ps at the slow corner | no negative slack | `make synth` |
| `lb_lockstep_top` layout, slow and fast corners | routed: 8,838 cells (1,412 of them hold buffers), 1,281 µm², every net routed, 0 router DRC violations, worst setup slack +69.0 ps (WC) and +407.4 ps (BC), worst hold slack +30.9 ps (WC) and +19.7 ps (BC) | every net routed, no DRC violation, no negative slack | `make pnr` |
| synthesized `lb_lockstep_top`, self-test, traffic and a mismatch (Verilator) | `main_rst_n` at r + 85, 400 full-rate requests each handed over in 5 cycles, a mismatch on the pair in t + 5 with the 4 requests from it on dropped, STATUS, SYNDROME and COUNT as specified (3,867 cycles, 27,590 checks) | correct | `make gls` |
| synthesized `lb_lockstep_top` started from X (Icarus) | every control output known from the reset on (3,003 cycles, 2 core releases) | known | `make gls` |
| `.ci/run` from a fresh clone with an empty HOME, pinned to two cores | 5,633 s: 204 passed, 0 failed (lint 1 to 2 s a build, test 3,010 s with 112 tests, elab 10 s, coverage 2 s, formal 337 s, mutants 2,242 s with 85 counted and 5 waived), 11,077 s of CPU | inside two hours on two cores, aim half an hour (missed), ten minutes for lint, test and elab (missed) | `.ci/run` |

## Known issues

Each line is a missed target, a check that is not met or not run, or a
weakness found, with its reason. Lindsborg-LBIST verification and Lindsborg
memory BIST verification, sections Known issues, give the detail and the cause
split of the undetected faults.

- No test checks the captured DATA of a refused JTAG write, which the
  specification gives as the written data, and the write held in `rst_n` in
  `regacc` accepts RESULT 1 or 3 in reset where the read beside it checks
  RESULT 1 alone.
- The example of the JTAG reset paragraph of the interface specification (an
  Update-DR taken while `rst_n` is held low reads RESULT 3) gives the result
  after the release, which the sentence does not say, while the capture in
  reset reads RESULT 1.
- Transition test coverage is 71.21% on the full list of the shipped program
  (`make faults-full`, 73.39% on its 2,000-fault sample) against 85%, after
  three rounds of levers, and no further attempt was made. Of the 117,805
  undetected faults that are not proven untestable, 49,138 never make a
  transition and 68,667 are launched but not propagated.
- The stuck-at test coverage of the shipped program meets its target by 0.12
  points on the full list (95.12%), and its sample's interval reached below
  95% (94.55 to 96.41).
- `make toggles` runs 256 POST patterns, which apply only weight sets 0 and 1
  of the schedule (128 patterns each), so sets 2 and 3 are not in the toggle
  ratio.
- The hold densities were compared on 2,000-fault samples, whose intervals
  overlap between neighbouring densities. Cells of each chain in state order
  were measured only at density 12 in an earlier trial (31.5%), and not with
  a higher density.
- Chain 21, the X chain, also carries 72 core input-register cells that stay
  unobserved, because the other core cells fill the 21 other core chains.
- Every proof starts from a free state, and the launch and propagation miters
  are separate, so a fault that the run can never test stays in the
  denominator, and the test coverage is a lower bound.
- The grader observes only the scan cells, so faults on the output gating
  behind the last cell of a chain count as undetected.
- The `jtag` proof, with `tck` free, is undecided within the 300 s that CI
  gives a proof (no result for depth 185 after 900 s in
  `make formal PROOFS=jtag FORMAL_TIMEOUT=900`), so CI reports it apart.
  `jtag_periodic` and `jtag_periodic_24` check the same rules with a periodic
  `tck` of 10 to 12 and of 24 `clk` periods and pass, so a pausing `tck` and
  the other ratios are unchecked.
- `jtag_any_ratio`, with both clocks free, fails in `make formal` on the
  specification's RESULT 3 bound, which its harness checks exactly. When `clk`
  runs fast and then slower than `tck` within one reset report, RESULT 3 comes
  one `tck` edge past the bound. This lies outside the specification's `clk`
  of at least ten times `tck`, so other ratios are unchecked.
- The JTAG proofs check that no access is lost or performed twice and the
  RESULT bounds, but not the `tck` edge at which a request rises. That edge is
  checked by the bridge's assertion `a_request_at_update` and by
  `jtag_stopped_tck`, which stops `tck` low only, never high.
- Two logic BIST mutants are waived (m05 and m19), each equivalent only inside
  `lb_core`. A miter of two copies of `lb_core` proved m19 in the field build
  only and did not decide m05.
- The lockstep comparator's pair proof (`lockstep_order_pair`) is bounded at
  depth 25, about 10 cycles of traffic without a core reset, and its credit
  proof runs at N = 1, because PDR closed neither within 400 and 600 s. The
  proofs keep APB idle and plant no upset, so injection, the status clears and
  the parity and pointer paths are checked by simulation only.
- One lockstep mutant is waived (m75, the reset value of a queue entry's stale
  bit, which is read only after the entry was written). An eqy proof with the
  stale bits unmatched did not succeed.
- The lockstep test of a held queue address bit (`ls_ls4_queue_address`) needs
  a queue depth that is a power of two, so it runs on the default build only,
  and no lockstep test runs with the synchronizer's metastability model, under
  which the exact release cycles do not hold.
- After a parity error of the lockstep block's `sys_side` register, the
  register keeps the flipped value until the self-test after the next core
  reset clears containment and the register is loaded again, or until
  `rst_n`. The error pair and
  QUEUE_ERROR report it, as the specification says. In the same way, a
  compare path that fails the self-test on a side-band bit can load
  `sys_side` with the flipped reset word in the cycle in which the walk
  fails, and the error pair rises in that cycle.
- The lockstep gate-level tests run on the netlist before placement in zero
  delay, in the default configuration, without a core reset in the Verilator
  test and without parity, protocol or self-test errors.
- The gate-level POSTs in Verilator use behavioural models of the ASAP7 flops
  and latch, because Verilator runs the library's UDP models with a race
  between flops. The Icarus reset tests use the library's own models.
- The lockstep block's input minimum delays credit none of the neighbours'
  clock insertion delay, so hold repair adds 1,412 buffers (16% of its routed
  cells).
- The memory BIST's analysis and run-length proofs are bounded (depths 32,
  58 and 36), and the run-length proof with a fixed program completes only
  runs without a verify pass within its depth.
- Apart from the elaboration checks that every collar synchronizer takes one
  controller flop output and that each collar's `ready` flop reads the bus
  only through its own bit and its synchronizer, the memory BIST's two resets
  have no reset-domain crossing check by a tool. No memory BIST test runs
  with the synchronizer's metastability model, because that model also
  delays changes launched by a clock edge, which breaks the two-cycle lead of
  the free bit over the own bit that silicon keeps.
- Verilator 5.052 lets the earlier of two non-blocking assignments to one
  signal in the same time step win, and the analysis unit testbench lost every
  back-to-back fail that way until it was changed. A search of every testbench
  for variables written by more than one process (always and initial blocks,
  fork branches, and tasks and class methods through their callers) listed
  403 names. After dropping constructors, blocking counters, start-up values
  set before the first clock edge and writers in the forks of different tests,
  106 were left, and their write sites were read. Eleven of them were names
  that the search had merged (a generate-local variable of `dv/cut`, and a task
  name that the pattern log and the scoreboard of `dv/tb` share). None of the
  other 95 can take two writes in one time step with an order-dependent
  result, but each still has more than one writer: 22 in `dv/tb`, 10 in
  `dv/mfg`, 3 in `dv/gls`, 13 in the memory BIST testbenches and 47 in
  `dv/unit` (21 of them the reference model state of the `lb_pwr` testbench,
  which its reset block and its clock block both clear). Most are scoreboard
  and model state that the test thread and a monitor write at different
  phases of the cycle, or start-up values written just after time zero.
  The tests added since (`jtag_stopped_tck`, `mb_take_reset`, the lockstep
  `inject_real` tests and the changed `tap` sweep) write 107 variables, whose
  writers were read in the same way. None uses a non-blocking assignment, and
  the multi-writer ones are increments or writes at different phases of the
  cycle. The first TAP reset of each group in the `tap` unit test's sweep
  lowers `trst_n` in the time step of the `tck` edge that leaves Update-DR, a
  race with the design that the test tolerates, because it accepts either
  outcome. The files of the `lb_mfg` gate-level test came after both searches
  and were not searched. The memory BIST environment's expected free window
  (`free_low_from` and `free_low_until`) and the changed `mb_take_reset` and
  `mb_abort_points` also came after both searches, and their writers were
  read in the same way. The free window has the same two writers as the own
  window (`own_from` and `own_until`), the run tracker and a controller
  reset, at the same points of the cycle, and the two tests add no variable
  with a second writer.
- The `lb_mfg` gate-level test (`make gls-mfg`) runs while the default POST
  waits for a grant that never comes, so every register write over JTAG is
  refused. It checks the TAP, JTAG reads and the refusals on gates, but not a
  performed JTAG write.
- `.ci/run` took 5,633 s on two cores in its last measurement, inside two
  hours, but it misses the aims of half an hour in all and ten minutes for
  lint, test and elab (about 51 minutes). An earlier measurement of nearly the
  same tree took 2,980 s, and the logic BIST tests, which did not change in
  between, took about twice the CPU time in the last one. The longest tests are the exact-cycle POST runs and the
  builds of the field and manufacturing testbenches, and `make formal` spends
  300 s on the undecided `jtag` proof.
