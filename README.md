# Lindsborg-LBIST

Lindsborg-LBIST is a low-power at-speed logic BIST and scan-compression
controller in SystemVerilog. It tests the logic of an implantable
neurostimulator chip at every wake and on a periodic schedule, inside a power
window that the PMU grants, with the stimulation outputs clamped to safe values
from the grant until the CUT has been reset again.

```
            APB4           PMU req/gnt/abort          JTAG (lb_mfg)   tester channels (lb_mfg)
              |                  |                         |                  |
        +-----v------+     +-----v------+            +-----v------+     +-----v------+
        |  lb_acc    |<--->|  lb_seq    |            |  lb_tap    |     | lb_decomp  |
        |  registers |     |  start,    |<-----------|  bridge    |     | lb_compact |
        +-----+------+     |  check,    |            +------------+     +--^------+--+
              |            |  schedule, |                                  |      |
              | program    |  compare   |          +------------+          |      |
              +----------->+-----+------+--------->|  lb_pwr    |--> pmu_req, isolation,
                                 | pattern         |  kill path |    test mode, CUT reset
                                 v descriptor      +-----^------+
        +------------+     +------------+     +-----------+            +------------+
        |  lb_occ    |---->|  lb_prpg   |---->|  lb_hold  |--> si[31:0] |  lb_cmp    |
        |  timing    |     |  PRPG and  |     |  hold and |             |  masks and |<-- so[31:0]
        |  strobes   |     |  weighting |     |  chain in |             |  MISR      |
        +-----+------+     +------------+     +-----------+             +------------+
              +--> scan enable, core and half-rate clock enables (through lb_pwr)
```

## Features

- 32 scan chains of up to 256 cells, with static per-chain lengths; unload
  samples beyond a chain's length are masked.
- 64-bit PRPG on a primitive polynomial with a phase shifter to three bits per
  chain and AND/OR weighting (1/8, 1/4, 1/2, 3/4, 7/8), registered before the
  chain inputs. Four weight sets with a run-length schedule that switches on
  pattern boundaries, and a reseed for each of up to 8 intervals.
- Shift-toggle suppression with a separate 16-bit hold LFSR, density 0 to 15
  (d/16 per chain per shift) and a per-chain hold enable. Scan-output gating
  released a programmed number of cycles before launch.
- Exact timing: shift divide 2 to 16, programmed scan-enable dead cycles before
  the first capture pulse, after the last one and before the first shift edge,
  1 to 4 launch-on-capture pulses per domain in a core and a half-rate domain,
  staggered so that no cross-domain path is captured at speed. The block drives
  clock enables only, never a CUT clock. A run takes
  T = 24 + N·(L·D + W) + L·D + RERESET + ISO_HOLD + 1 cycles.
- Per-chain, per-interval X masks, a 64-bit MISR and a golden compare per
  interval, a failing-interval map and a fail lock. A start whose X-source
  chains are not masked is refused.
- PMU request, grant and abort with synchronizers, grant timeout and a kill path
  that resets the CUT and isolates the stimulation outputs within 4 clock
  cycles of an abort.
- POST at reset release with retry, periodic test from a timer, APB start.
- Field build `lb_field` and manufacturing build `lb_mfg` from one
  configuration struct (`lb_cfg_t`).

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | ports, registers, timing of every CUT control output, run length, errors, safety and resets |
| `doc/design.rst` | units, internal strobes and their timing |
| `doc/verification.rst` | testbench, reference model, tests and measured figures |
| `doc/design_review.rst` | review findings with their fixes and covering tests |
| `sw/lb_regs.h` | register header for software |

## Build and test

The test command is `make test`. It runs every test of `dv/tests.list` (unit
testbenches, the CUT model self-test, the top-level tests of both builds, the
same PMU, reset and JTAG tests with the synchronizer model on, the netlist
checks and the constant check) in parallel and ends with a line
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
| `make faults-full` | the full collapsed stuck-at and transition lists, spread over `JOBS` processes (default `nproc`) |
| `make toggles` | mean CUT toggles per shift cycle with holding off and on |
| `make synth` | ASAP7 synthesis of each build in the OpenROAD flow (`build/synth/<build>`) and its timing before placement at 600 MHz |
| `make pnr` | layout of each build whole in the OpenROAD flow (`build/pnr/<build>`), checked by `syn/pnr_report.tcl`; `NUM_CORES` defaults to `nproc` |
| `make gls` | gate-level tests of the synthesized `lb_field` (after `make synth`): a POST against the reference model in Verilator, and a reset from X in Icarus |
| `make format-check` | fails if an `rtl/*.sv` file differs from `verible-verilog-format` output |

A subset of the tests can be run with `make test TESTS="occ stim"`. The number
of parallel jobs follows the cores of the machine, and `LB_JOBS` lowers it.
Everything is built under `build/`. Synthesis, layout, the gate-level tests,
the fault grading and the toggle measurement run outside CI.

The tools are Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with `read_slang`,
slang, Verible, SymbiYosys and eqy, and the OpenROAD flow with its ASAP7
platform. `make venv` makes the Python environment in `build/venv` with galois
from PyPI, and the fault targets add kyupy, numba and python-sat (the SAT
solver of the redundancy proofs).

`.ci/run` is the continuous-integration script. It installs the Debian packages
of any tool that is missing and the Python environment, runs `make lint`,
`make test`, `make elab`, `make coverage`, `make formal` and `make mutants`, in
that order, and ends with one line `N passed, N failed` that counts each lint
build, each test, the elaboration, the coverage check, each proof and each
mutant. It prints the time of each target and the number of cores, and exits
non-zero if any check failed. The known issues of `dv/known_issues.list` run
but are reported apart and not counted.

## Measured results

@@RESULTS@@

## Known issues

@@KNOWN@@
