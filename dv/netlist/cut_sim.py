"""Scan model of the CUT gate netlist in kyupy: load, capture and unload, bit-parallel over patterns."""
import argparse
import os
import pickle
import re
import sys
import time
from pathlib import Path

import numpy as np
from kyupy import verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

ROOT = Path(__file__).resolve().parents[2]
CUT_PLAN = ROOT / "dv" / "cut" / "lb_tb_cut_plan_pkg.sv"
NUM_CHAINS = 32
MAX_PULSES = 4

# Pickling the circuit graph recurses deeply
sys.setrecursionlimit(max(sys.getrecursionlimit(), 100000))

# Yosys internal gate cells. The asynchronous resets become synchronous gates, as in
# kyupy's own libraries, and are held inactive in test mode.
YOSYS_CELLS = TechLib(r"""
$_BUF_     input(A)     output(Y) Y=BUF1(A) ;
$_NOT_     input(A)     output(Y) Y=INV1(A) ;
$_AND_     input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_    input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_      input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_     input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_     input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_    input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_  input(A,B)   output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_   input(A,B)   output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_     input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_   input(C,D)   output(Q) Q=DFF(D,C) ;
$_DFF_PN0_ input(C,D,R) output(Q) DR=AND2(D,R) Q=DFF(DR,C) ;
$_DFF_PN1_ input(C,D,R) output(Q) S=INV1(R) DS=OR2(D,S) Q=DFF(DS,C) ;
""")

# Bits of lb_pkg::cut_req_t, test_mode is the MSB
REQUEST_BITS = {"test_mode": 37, "se": 36, "clk_en_core": 35, "clk_en_half": 34, "rst_n": 33,
                "so_gate": 32}
CORE_CLOCK = "u_core_gate.gated_clk"
HALF_CLOCK = "u_half_gate.gated_clk"
RAM_DATA = "u_wave.u_ram.read_data"

# Four-valued planes of kyupy (bit 0, bit 1): 0 is (0, 0), 1 is (1, 1), X is (1, 0)
ZERO = (0, 0)
ONE = (0xFF, 0xFF)
UNKNOWN = (0xFF, 0)


def pkg_mask(name, path=CUT_PLAN):
    """A 32-bit localparam of the CUT plan package, such as CHAIN_DOMAIN."""
    match = re.search(rf"\b{name}\s*=\s*32'h([0-9A-Fa-f_]+)", path.read_text(encoding="utf-8"))
    if not match:
        raise ValueError(f"{name} not found in {path}")
    return int(match.group(1).replace("_", ""), 16)


def load_circuit(netlist):
    """The netlist with kyupy primitives, cached as a pickle next to it."""
    netlist = Path(netlist)
    cache = netlist.with_suffix(".pkl")
    if cache.is_file() and cache.stat().st_mtime >= netlist.stat().st_mtime:
        with open(cache, "rb") as handle:
            return pickle.load(handle)
    circuit = verilog.load(str(netlist), tlib=YOSYS_CELLS)
    circuit.resolve_tlib_cells(YOSYS_CELLS)
    partial = cache.with_suffix(f".{os.getpid()}.tmp")
    with open(partial, "wb") as handle:
        pickle.dump(circuit, handle)
    partial.replace(cache)
    return circuit


def scan_model(netlist, sims, m=4):
    """ScanModel of the netlist, cached as a pickle, because building kyupy's simulator and
    tracing the chains take minutes."""
    netlist = Path(netlist)
    cache = netlist.with_suffix(f".model{sims}m{m}.pkl")
    source = netlist.with_suffix(".pkl")
    if not source.is_file():
        source = netlist
    if cache.is_file() and cache.stat().st_mtime >= source.stat().st_mtime:
        with open(cache, "rb") as handle:
            return pickle.load(handle)
    model = ScanModel(load_circuit(netlist), sims, m)
    partial = cache.with_suffix(f".{os.getpid()}.tmp")
    with open(partial, "wb") as handle:
        pickle.dump(model, handle)
    partial.replace(cache)
    return model


def pack(bits):
    """Boolean array with patterns on the last axis into kyupy's bit-parallel bytes."""
    return np.packbits(np.asarray(bits, dtype=np.uint8), axis=-1, bitorder="little")


def unpack(planes, count):
    """Bit-parallel bytes back into one value per pattern."""
    return np.unpackbits(planes, axis=-1, bitorder="little")[..., :count]


class ScanModel:
    """The netlist, its scan chains traced by simulation, and a capture. Four-valued logic (m=4)
    shows X, two-valued logic (m=2) is faster but reads an X input as one."""

    def __init__(self, circuit, sims, m=4):
        self.circuit = circuit
        self.sims = sims
        self.sim = LogicSim(circuit, sims=sims, m=m)
        nodes = circuit.s_nodes
        self.port = {node.name: index for index, node in enumerate(nodes[:len(circuit.io_nodes)])}
        self.flops = np.array([index for index, node in enumerate(nodes) if node.kind == "DFF"])
        self.ram = [name for name in self.port if name.startswith(RAM_DATA + "[")]
        if not self.ram:
            raise ValueError("the netlist has no RAM read data ports")
        self.domain = np.array([self.clock_domain(nodes[loc]) for loc in self.flops])
        self.chains = self.trace_chains()
        self.lengths = [len(chain) for chain in self.chains]

    def clock_domain(self, node):
        """0 for a core flop, 1 for a half-rate flop, from the port that drives its clock pin."""
        driver = node.ins[1].driver
        while driver.kind == "__fork__" and len(driver.ins) > 0 and driver.ins[0] is not None:
            driver = driver.ins[0].driver
        name = driver.name
        if name == CORE_CLOCK:
            return 0
        if name == HALF_CLOCK:
            return 1
        raise ValueError(f"flop {node.name} is clocked by {name}")

    def bit(self, name, index=None):
        return self.port[name if index is None else f"{name}[{index}]"]

    def set_port(self, name, planes, index=None):
        """Drive an input with (bit 0, bit 1) bytes, broadcast over the patterns."""
        location = self.bit(name, index)
        self.sim.s[0, location, 0] = planes[0]
        self.sim.s[0, location, 1] = planes[1]

    def set_known(self, name, values, index=None):
        """Drive an input with one binary value per pattern."""
        packed = pack(values)
        self.set_port(name, (packed, packed), index)

    def test_inputs(self, scan_enable, ram=UNKNOWN):
        """Test mode on, reset off, clocks and enables low, the RAM read data as given."""
        for node in self.circuit.io_nodes:
            if node.kind == "input":
                self.set_port(node.name, ZERO)
        for name, bit in REQUEST_BITS.items():
            self.set_port("cut_req", ONE if name in ("test_mode", "rst_n") else ZERO, bit)
        self.set_port("cut_req", ONE if scan_enable else ZERO, REQUEST_BITS["se"])
        for name in self.ram:
            self.set_port(name, ram)

    def propagate(self):
        self.sim.s_to_c()
        self.sim.c_prop()
        self.sim.c_to_s()

    def trace_chains(self):
        """Shift once from a random state: every flop must take its predecessor's value."""
        rng = np.random.default_rng(1)
        self.test_inputs(scan_enable=True, ram=ZERO)
        inputs = []
        for c in range(NUM_CHAINS):
            values = rng.integers(0, 2, self.sims)
            self.set_known("cut_req", values, c)
            inputs.append(pack(values).tobytes())
        state = rng.integers(0, 2, (len(self.flops), self.sims))
        self.load_state(pack(state), pack(state))
        self.propagate()
        sources = set(inputs) | {pack(state[i]).tobytes() for i in range(len(self.flops))}
        if len(sources) != len(self.flops) + NUM_CHAINS:
            raise ValueError("random trace values collide, use more simulations")
        successor = {}
        for i, loc in enumerate(self.flops):
            key = self.sim.s[1, loc, 0].tobytes()
            if key not in sources or key in successor:
                raise ValueError(f"flop {self.circuit.s_nodes[loc].name} has no single scan source")
            successor[key] = i
        chains = []
        for c in range(NUM_CHAINS):
            chain = []
            key = inputs[c]
            while key in successor:
                chain.append(successor[key])
                key = pack(state[successor[key]]).tobytes()
            if not chain:
                raise ValueError(f"chain {c} has no cells")
            output = self.sim.s[1, self.bit("cut_so", c), 0].tobytes()
            if output != pack(state[chain[-1]]).tobytes():
                raise ValueError(f"cut_so[{c}] is not the last cell of chain {c}")
            if len(set(self.domain[chain])) != 1:
                raise ValueError(f"chain {c} mixes clock domains")
            chains.append(np.array(chain))
        if sum(len(chain) for chain in chains) != len(self.flops):
            raise ValueError("some flops are in no chain")
        return chains

    def load_state(self, plane0, plane1):
        """Set every flop from (flops, bytes) planes."""
        self.sim.s[0, self.flops, 0] = plane0
        self.sim.s[0, self.flops, 1] = plane1

    def load(self, shifts):
        """Flop values after the loads in shifts (patterns, L, chains): cell i holds shift L-1-i."""
        patterns, length, _ = shifts.shape
        values = np.zeros((len(self.flops), patterns), dtype=np.uint8)
        for c, chain in enumerate(self.chains):
            if len(chain) > length:
                raise ValueError(f"chain {c} has {len(chain)} cells, longer than the shift")
            values[chain] = shifts[:, length - 1 - np.arange(len(chain)), c].T
        return values

    def start_capture(self, values, ram=UNKNOWN):
        """Test inputs for a capture and the loaded binary values (flops, patterns) in the flops."""
        if values.shape[-1] > self.sims:
            raise ValueError("more patterns than simulations")
        padded = np.zeros((len(self.flops), self.sims), dtype=np.uint8)
        padded[:, :values.shape[-1]] = values
        self.test_inputs(scan_enable=False, ram=ram)
        self.load_state(pack(padded), pack(padded))

    def pulse(self, domain):
        """One capture edge: the flops of the domain (0 core, 1 half) take their next state."""
        self.propagate()
        taken = self.flops[self.domain == domain]
        self.sim.s[0, taken, :2] = self.sim.s[1, taken, :2]

    def capture(self, values, core_pulses, half_pulses, ram=UNKNOWN):
        """Core flops take NC pulses while half flops hold, then half flops take NH pulses.
        Returns the (value, unknown) bits of every flop, patterns on the last axis."""
        self.start_capture(values, ram)
        for domain in [0] * core_pulses + [1] * half_pulses:
            self.pulse(domain)
        return self.state(values.shape[-1])

    def state(self, patterns):
        """(value, unknown) of every flop from the assigned planes."""
        plane0 = unpack(self.sim.s[0, self.flops, 0], patterns)
        plane1 = unpack(self.sim.s[0, self.flops, 1], patterns)
        return plane0 & plane1, plane0 ^ plane1

    def unload(self, flop_bits, length):
        """Unload samples (patterns, L, chains): sample s of chain c is cell len-1-s, zero past len."""
        patterns = flop_bits.shape[-1]
        samples = np.zeros((patterns, length, NUM_CHAINS), dtype=np.uint8)
        for c, chain in enumerate(self.chains):
            count = min(len(chain), length)
            samples[:, :count, c] = flop_bits[chain[::-1][:count]].T
        return samples


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    args = parser.parse_args()
    start = time.monotonic()
    circuit = load_circuit(args.netlist)
    loaded = time.monotonic()
    model = ScanModel(circuit, 64)
    stats = circuit.stats
    gates = stats["__comb__"]
    core = int(sum(model.lengths[c] for c in range(NUM_CHAINS) if model.domain[model.chains[c][0]] == 0))
    print(f"netlist {args.netlist}: {stats['DFF']} flops ({core} core, {stats['DFF'] - core} half), "
          f"{gates} kyupy gates, {len(circuit.io_nodes)} port bits")
    print("chains " + " ".join(str(length) for length in model.lengths))
    domains = sum(int(model.domain[chain[0]]) << c for c, chain in enumerate(model.chains))
    if domains != pkg_mask("CHAIN_DOMAIN"):
        print(f"FAIL chain domains {domains:08x}, the CUT package says {pkg_mask('CHAIN_DOMAIN'):08x}")
        return 1
    print(f"loaded in {loaded - start:.1f} s, chains traced in {time.monotonic() - loaded:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
