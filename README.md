# Lindsborg-LBIST

Lindsborg-LBIST is a low-power at-speed logic BIST and scan-compression
controller in SystemVerilog. It tests the logic of an implantable
neurostimulator chip at every wake and on a periodic schedule, inside a power
window that the PMU grants, with the stimulation outputs clamped to safe values
from the grant until the CUT has been reset again.

This is release 1.0. Every feature of both builds is in and tested at the top
level, and no data corruption or hang is known. The targets that are missed
are listed with their best figures under Known issues.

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

## Documents

| document | file | content |
| --- | --- | --- |
| Lindsborg-LBIST interface specification | `doc/interface.rst` | ports, registers, timing of every CUT control output, run length, errors, safety and resets |
| Lindsborg-LBIST design | `doc/design.rst` | units, internal strobes and their timing, physical design and its constraints |
| Lindsborg-LBIST verification | `doc/verification.rst` | testbench, reference model, tests, proofs and measured figures |
| Design review | `doc/design_review.rst` | review findings with their fixes and covering tests |
| register header | `sw/lb_regs.h` | register map for software |

## Build and test

The test command is `make test`. It runs every test of `dv/tests.list` (unit
testbenches, the CUT model self-test, the top-level tests of both builds, the
same PMU, reset and JTAG tests with the synchronizer model on, the X check in
four-state simulation, the netlist checks, the fault grader's check and the
constant check) in parallel and ends with a line
`N passed, N failed`. A test passes when it exits with status zero and prints a
`PASS` line. A missing file, a crash or a time-out is a failure.

| target | action |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build, with the waivers and their reasons in `rtl/lb_lint.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates each build, and `scripts/check_elab.py` fails on a latch outside `lb_clk_gate`, a combinational loop, an undriven or multiply driven net |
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
| `make gls` | gate-level tests of the synthesized `lb_field` (after `make synth`): a POST against the reference model in Verilator, and a reset from X in Icarus |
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

| figure | value | target | measured by |
| --- | --- | --- | --- |
| default POST run length (4,096 patterns, L = 256, D = 4, W = 24) | 4,293,689 cycles = 4,292,608 + 24 + 1,024 + 16 + 16 + 1 | formula exactly | `make test TESTS=post_default` |
| interval signatures, RTL against the kyupy netlist and fold model | bit for bit on every interval checked (POST program cut to 2 intervals of 64 patterns, and a mixed run with unequal chains, holding and a set switch on a reseed) | bit for bit | `make test TESTS="netlist_sig_default netlist_sig_mixed"` |
| chains that can capture an X (4 core then 4 half pulses) | 20 and 21, equal to `x_source_chains` | contained | `make xreach` |
| mean CUT toggles per shift cycle, hold on (d = 12) against hold off | 28.1% | at most 30% | `make toggles` |
| stuck-at coverage, 4,096 POST patterns, over every fault of the full collapsed list (set against the target) | 88.17% (322,657 of 365,966) | 95%, missed | `make faults-full` |
| the same without the 16,510 faults proven untestable (15,574 tied by test-mode constants, 936 redundant by SAT) | 92.33% (322,657 of 349,456) | | `make faults-full` |
| transition coverage, same patterns, every consecutive pulse pair of 4 core and 4 half pulses, over every fault of the full collapsed list (set against the target) | 55.37% (277,781 of 501,652) | 85%, missed | `make faults-full` |
| the same without the 41,830 faults tied by test-mode constants (SAT proofs not finished, so a lower bound) | 60.41% (277,781 of 459,822) | | `make faults-full` |
| stuck-at coverage of 4,096 uniform patterns without holding, full list | 84.23% (308,239 of 365,966) | | `make faults-full` |
| weighted over uniform stuck-at, full list | +3.94 points (14,418 faults) | at least 5, missed | `make faults-full` |
| stuck-at cost of holding at d = 12, 4,096 POST patterns, full list | +0.16 points (569 faults) | at most 2 | `make faults-full` |
| `rtl/` line and branch coverage, `lb_field` | 100% of lines (480 of 480), 100% of branches (306 of 306), with the exclusions of `dv/coverage_waivers` | 90% each | `make coverage` |
| `rtl/` line and branch coverage, `lb_mfg` | 100% of lines (602 of 602), 100% of branches (454 of 454), same | 90% each | `make coverage` |
| cover points of the test plan | 70 of 70 hit | every one | `make coverage` |
| formal proofs (SymbiYosys) | kill path, isolation and start arbitration full (PDR), capture window full (k-induction, k = 8, 3 s), JTAG access with a periodic `tck` of 10 to 12 `clk` periods (depth 264) and of 24 (depth 528) passing in 27 and 30 s. JTAG access with a free `tck` is undecided within CI's 300 s, and with both clocks free it fails on the specification's RESULT 3 bound when the clock ratio changes within a reset report (both known issues) | every proof decided and passing | `make formal` |
| deliberate test bugs (mutants) | 30 drawn: 24 killed, 4 proved equivalent by eqy, 2 waived | at most 2 waived | `make mutants` |
| `lb_field` synthesis on ASAP7, 600 MHz, before placement | 19,121 cells, 2,640 µm², worst setup slack +412 ps at the slow corner | no negative slack | `make synth` |
| `lb_mfg` synthesis, same, with `tck` at 25 MHz | 22,794 cells, 3,268 µm², worst setup slack +417 ps at the slow corner | no negative slack | `make synth` |
| `lb_field` layout on ASAP7, 600 MHz, slow (WC) and fast (BC) corners | routed: 19,933 cells, 2,800 µm², every net routed, 0 router DRC violations, worst setup slack +30.4 ps (WC) and +376.6 ps (BC), worst hold slack +61.7 ps (WC) and +27.9 ps (BC), 226 min on 3 cores of a loaded machine | every net routed, no DRC violation, no negative slack | `make pnr` |
| `lb_mfg` layout, same, `tck` 25 MHz | routed: 23,725 cells, 3,463 µm², every net routed, 0 router DRC violations, worst setup slack +15.0 ps (WC) and +364.7 ps (BC), worst hold slack +59.6 ps (WC) and +23.2 ps (BC), 71 min on 4 cores of a loaded machine | every net routed, no DRC violation, no negative slack | `make pnr` |
| synthesized `lb_field`, POST on the CUT model against the reference model | 2 intervals, both signatures bit for bit, every CUT control in every cycle (1,076,251 cycles) | bit for bit | `make gls` |
| synthesized `lb_field` started from X (Icarus) | every control output known from the reset on (3,000 cycles) | known | `make gls` |
| `.ci/run` from a fresh clone with an empty HOME, pinned to 2 cores of the build machine | 3,656 s, 92 passed, 0 failed (test 1,809 s, formal 396 s, mutants 1,415 s) | well inside two hours on two cores, aim half an hour (missed) | `.ci/run` |

## Known issues

Each line is a missed target, a check that is not met or not run, or a
weakness found, with its reason. Lindsborg-LBIST verification, section Known
issues, gives the detail and the cause split of the undetected faults.

- Stuck-at coverage is 88.17% over the full list (`make faults-full`)
  against 95%, after two programs (hand-made weight sets, then sets chosen on
  the netlist by `make weights`). Of the 43,309 undetected faults 15,574 are
  tied by the test-mode constants, and we believe, without having measured
  it, that most of the rest sit behind the wide comparators and decoders,
  which a per-chain weight cannot bias.
- Transition coverage is 55.37% over the full list (`make faults-full`)
  against 85%, after the same two programs and with 4 core and 4 half pulses
  graded pair by pair. 88,621 of the 223,871 undetected faults never made a
  transition and 71,796 were launched but not propagated.
- Weighted patterns beat uniform ones by 3.94 points on the full stuck-at
  list (`make faults-full`) against the 5 required.
- The SAT proofs of the undetected transition faults were not finished.
  `make faults-full` was stopped after the simulation of the full transition
  list, because about 168,000 proofs at 0.23 s each would take about 3.5 hours
  on 3 processes. The transition figure without proven-untestable faults
  therefore removes only the tied faults.
- A fault counts as proven redundant only when no state of one frame lets it
  reach a useful flop, and a transition proof ignores the launch condition.
  The figure without proven-untestable faults is therefore a lower bound of
  the testable coverage.
- The grader observes only the scan cells, so faults on the output gating
  behind the last cell of a chain count as undetected.
- `fault_grade` writes no coverage data, because `dv/fault/run.sh` does not
  pass plusargs to its simulation, and the `pwr` unit test runs three seeds
  into one coverage file, so only the last seed counts.
- The X-source chains were not restitched, so chain 21 also carries 232 cells
  of the stimulation program table whose write logic is never observed.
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
- Two mutants are waived (m05 and m19), each equivalent only inside `lb_core`.
  A miter of two copies of `lb_core` proved m19 in the field build only and
  did not decide m05, within far more than a mutant may take in CI.
- The gate-level POST in Verilator uses behavioural models of the ASAP7 flops
  and latch, because Verilator runs the library's UDP models with a
  race between flops. The Icarus reset test uses the library's own models.
- `.ci/run` takes 3,656 s on two cores, well inside the two-hour limit but
  against an aim of half an hour, and lint, test and elab take 1,815 s of it
  against an aim of ten minutes.
