# Lindsborg-LBIST

Lindsborg-LBIST is a low-power at-speed logic BIST controller in SystemVerilog
for the logic of an implantable neurostimulator chip. The interface is specified
in `doc/interface.rst` and the units are described in `doc/design.rst`.

## Build and test

The test command is `make test`. It runs every test of `dv/tests.list` (unit
testbenches, the CUT model self-test, the top-level tests and the constant
check) in parallel and ends with a line `N passed, N failed`. A test passes when
it exits with status zero and prints a `PASS` line. A missing file, a crash or a
time-out is a failure.

| target | action |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build, with the waivers and their reasons in `rtl/lb_lint.vlt` |
| `make elab` | Yosys (`read_slang`) elaborates `lb_field`, and `scripts/check_elab.py` fails on a latch outside `lb_clk_gate`, a combinational loop, an undriven or multiply driven net |
| `make test` | builds each testbench once and runs the tests of `dv/tests.list` |
| `make mutants` | runs the mutants of `dv/mutants.tsv` for the units in `dv/mutant_units.list`, each on its own copy of the tree under `build/mutants/` |
| `make mutants-draw` | removes the rows whose line is gone or that no longer build, then draws new rows with `shuf` up to 30 |
| `make const` | regenerates `rtl/lb_const_pkg.sv` with `scripts/gen_const.py` |
| `make format-check` | fails if an `rtl/*.sv` file differs from `verible-verilog-format` output |

A subset of the tests can be run with `make test TESTS="occ stim"`. The number
of parallel jobs follows the cores of the machine, and `LB_JOBS` lowers it. A
test script is given `LB_ROOT` (the tree it runs in), `LB_BUILD_DIR` (a build
folder of its own) and `LB_JOBS` (the build jobs it may use). Everything is
built under `build/`.

The tools are Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with `read_slang`,
slang and Verible. `make venv` makes the Python environment in `build/venv`
with galois from PyPI.

`.ci/run` is the continuous-integration script. It installs the Debian packages
of any tool that is missing and the Python environment, runs `make lint`,
`make test`, `make elab` and `make mutants`, and ends with one line
`N passed, N failed` that counts each lint build, the elaboration, each test and
each mutant. It exits non-zero if any of them failed.
