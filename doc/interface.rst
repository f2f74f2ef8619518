Lindsborg-LBIST interface specification
=======================================

Lindsborg-LBIST tests the logic of an implantable neurostimulator chip (the CUT)
with weighted pseudo-random patterns. It loads 32 scan chains of up to 256 cells,
captures with launch-on-capture pulses in two clock domains, compacts the
responses into a 64-bit MISR and compares one signature per interval with a
golden value. It runs only inside a power window that the PMU grants, and the
stimulation outputs are clamped to safe values from the grant until after the
CUT has been reset again.

This page states everything that can be seen at the ports and registers of the
field build (``lb_field``). Every number that a testbench needs is given here,
and where two requests meet on one register or resource the outcome is stated.
Cycle numbers count rising edges of ``clk``. "Cycle t" is the clock period that
begins at edge t, and a flop output that "changes in cycle t" took its new value
at edge t.

Ports
-----

``lb_field`` takes one configuration struct (``CFG`` of type ``lb_cfg_t``) and
the request and response struct types of the APB and CUT interfaces as type
parameters.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - functional clock, also the CUT core-domain clock (600 MHz)
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset of the ``clk`` domain, released synchronously inside
   * - ``apb_req``
     - in
     - struct
     - APB4 request: ``psel``, ``penable``, ``pwrite``, ``pprot``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``
   * - ``apb_rsp``
     - out
     - struct
     - APB4 response: ``prdata[31:0]``, ``pready``, ``pslverr``
   * - ``irq``
     - out
     - 1
     - interrupt, high while ``STATUS.DONE`` and ``CTRL.IRQ_EN`` are both set
   * - ``pmu_req``
     - out
     - 1
     - power window request, a flop output
   * - ``pmu_gnt``
     - in
     - 1
     - power window grant, asynchronous
   * - ``pmu_abort``
     - in
     - 1
     - abort from the PMU, asynchronous
   * - ``cut_req``
     - out
     - struct
     - CUT controls, all flop outputs: ``test_mode``, ``se``, ``clk_en_core``, ``clk_en_half``, ``rst_n``, ``so_gate``, ``si[31:0]``
   * - ``cut_rsp``
     - in
     - struct
     - ``half_phase`` and ``so[31:0]`` from the CUT
   * - ``stim_in``
     - in
     - ``CFG.stim_width``
     - stimulation-driver outputs of the CUT
   * - ``stim_out``
     - out
     - ``CFG.stim_width``
     - ``stim_in``, or ``CFG.stim_safe`` while isolation is on
   * - ``iso_active``
     - out
     - 1
     - isolation is on
   * - ``fail_lock``
     - out
     - 1
     - the fail lock (``STATUS.LOCK``)

``cut_rsp.half_phase`` is a ``clk``-synchronous level that is high in the cycle
that ends on a rising edge of the half-rate clock. It alternates every cycle.

The CUT's clock gates are latch-based. ``cut_req.clk_en_core`` high in cycle t
gives the core domain a rising edge at the end of cycle t (edge t+1).
``cut_req.clk_en_half`` high in a cycle with ``half_phase`` high gives the
half-rate domain a rising edge at the end of that cycle. The block raises the
half enable only in such cycles, and outside test mode the CUT's clock gates
follow their own functional enables. ``cut_req.so_gate`` high blocks the CUT's
flop outputs from its logic (scan-output gating). The stimulation outputs and
isolation are clamped by ``lb_iso_cell`` instances, so ``stim_out`` follows
``iso_active`` within the same cycle.

Configuration
-------------

``lb_cfg_t`` holds the static facts of one chip and the POST program.
``lb_field`` takes ``LB_CFG_DEFAULT`` of ``lb_pkg`` unless the integrator
passes another value, and ``lb_mfg`` takes the same with ``mfg`` set. A build
given the other build's configuration stops (``lb_mfg`` at elaboration,
``lb_field`` at the start of simulation).

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - field
     - meaning
     - ``LB_CFG_DEFAULT``
   * - ``mfg``
     - 1 in the manufacturing build, 0 in the field build
     - 0
   * - ``post_enable``
     - run the POST program at every release of ``rst_n``
     - 1
   * - ``chain_length[c]``
     - length of chain c, 1 to 256 cells
     - 256 for every chain
   * - ``x_source_chains``
     - every chain that can capture an X over the longest capture (4 core pulses, then 4 half pulses)
     - none
   * - ``stim_width``, ``stim_safe``
     - width of the stimulation bus (1 to 32) and its safe value
     - 16, 0
   * - ``idcode``
     - JTAG IDCODE (manufacturing build)
     - 0x1B157A01
   * - ``post``
     - reset values of every program register (``lb_prog_t``)
     - ``LB_PROG_DEFAULT``, given with the registers below

Registers
---------

Registers are 32 bits wide at word addresses. Byte strobes are honoured on APB
writes, and a JTAG write writes all four bytes. Bits not listed in a register
read as zero. The last column gives the reset value with ``LB_CFG_DEFAULT``.

.. list-table::
   :header-rows: 1
   :widths: 12 14 8 46 20

   * - address
     - name
     - access
     - fields
     - reset value
   * - 0x000
     - CTRL
     - RW
     - [0] START (write 1 to request a run, reads 0), [1] PERIOD_EN, [2] IRQ_EN
     - 0x00000000
   * - 0x004
     - STATUS
     - RO, W1C
     - [0] BUSY, [1] DONE (W1C), [2] PASS, [3] FAIL, [4] ABORTED, [5] TIMEOUT,
       [6] LOCK, [7] MISSED_TICK (W1C), [8] POST_PENDING, [10:9] SOURCE,
       [15:12] ERR, [23:16] FAIL_MAP
     - 0x00000101
   * - 0x008
     - ID
     - RO
     - [31:16] 0x4C42, [15:8] 0x01, [0] manufacturing build
     - 0x4C420100 (0x4C420101 in ``lb_mfg``)
   * - 0x010
     - SHIFT
     - RW
     - [8:0] LEN (L), [20:16] DIV (D)
     - 0x00040100
   * - 0x014
     - WINDOW
     - RW
     - [7:0] LENGTH (W), [9:8] CORE_PULSES (count minus one), [11:10] HALF_PULSES
       (count minus one), [15:12] STAGGER, [19:16] SE_LEAD, [23:20] SE_TRAIL,
       [27:24] SE_SETTLE, [31:28] SO_RELEASE
     - 0x24444518
   * - 0x018
     - COUNT
     - RW
     - [15:0] PATTERNS (P, per interval), [19:16] INTERVALS (I)
     - 0x00080200
   * - 0x01C
     - HOLD
     - RW
     - [3:0] DENSITY (d)
     - 0x00000000
   * - 0x020
     - HOLD_EN
     - RW
     - [31:0] hold enable per chain
     - 0xFFFFFFFF
   * - 0x024
     - SCHED01
     - RW
     - [15:0] RUN0, [31:16] RUN1
     - 0x00000001
   * - 0x028
     - SCHED23
     - RW
     - [15:0] RUN2, [31:16] RUN3
     - 0x00000000
   * - 0x02C
     - EXIT
     - RW
     - [7:0] RERESET, [15:8] ISO_HOLD
     - 0x00001010
   * - 0x030
     - GNT_TIMEOUT
     - RW
     - [23:0] grant timeout in cycles, 0 waits for ever
     - 0x00010000
   * - 0x034
     - RETRY_DELAY
     - RW
     - [23:0] POST retry delay in cycles
     - 0x00010000
   * - 0x038
     - TIMER_PRESCALE
     - RW
     - [15:0] a timer tick every PRESCALE + 1 cycles
     - 0x000003FF
   * - 0x03C
     - TIMER_PERIOD
     - RW
     - [31:0] ticks between periodic starts
     - 0x000003E8
   * - 0x100 + 8k
     - SEED_LO[k]
     - RW
     - PRPG seed of interval k, bits [31:0] (k = 0..7)
     - listed below
   * - 0x104 + 8k
     - SEED_HI[k]
     - RW
     - PRPG seed of interval k, bits [63:32]
     - listed below
   * - 0x140 + 4k
     - HOLD_SEED[k]
     - RW
     - [15:0] hold LFSR seed of interval k
     - listed below
   * - 0x160 + 4k
     - XMASK[k]
     - RW
     - [31:0] X mask of interval k, bit c set masks chain c
     - 0x00000000
   * - 0x180 + 16s + 4b
     - WPLANE[s][b]
     - RW
     - bit b of the weight code of each chain in set s (s = 0..3, b = 0..2), bit c for chain c
     - 0xFFFFFFFF for b = 1, else 0
       (code 2 on every chain)
   * - 0x200 + 8k
     - GOLDEN_LO[k]
     - RW
     - golden signature of interval k, bits [31:0]
     - 0x00000000
   * - 0x204 + 8k
     - GOLDEN_HI[k]
     - RW
     - golden signature of interval k, bits [63:32]
     - 0x00000000

Every RW register resets to its field of ``CFG.post``, so the reset state of
the register file is the POST program. In CTRL, PERIOD_EN resets to
``CFG.post.period_enable`` and IRQ_EN to zero. STATUS resets to zero, except that BUSY
and POST_PENDING reset to ``CFG.post_enable``. The seeds of ``LB_PROG_DEFAULT``
are:

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - k
     - SEED_HI[k], SEED_LO[k]
     - HOLD_SEED[k]
   * - 0
     - 0x5A3C96E1, 0x0F7BD248
     - 0xC65B
   * - 1
     - 0x73C92E0B, 0x94F16AD5
     - 0x3A8D
   * - 2
     - 0x1E84B7A3, 0x5C6DF092
     - 0x71F4
   * - 3
     - 0xA5F03D69, 0xE812C74B
     - 0xE0C9
   * - 4
     - 0x6B90C4E2, 0x7A1F35D8
     - 0x2D6F
   * - 5
     - 0xD36A0F85, 0x1CB7294E
     - 0xB5A2
   * - 6
     - 0x2C47E19A, 0x5B03D8F6
     - 0x4C1B
   * - 7
     - 0x8F1D53C2, 0xA6B47E09
     - 0x9E37

APB behaviour
~~~~~~~~~~~~~

The slave has no wait states. ``pready`` is high in every access phase while
the ``clk`` domain is out of reset and low while it is in reset. ``pslverr`` is
raised, and a write has no effect, for:

- an access to an address that is not listed above, or not word aligned (read
  or write). This includes the fourth word of each weight set
  (0x18C + 16s), and a read returns zero,
- a write to any register other than CTRL while BUSY is set (the register file
  is locked while a run is busy, reads are always allowed),
- a write to CTRL with START set while BUSY is set, POST pending included. The
  other CTRL bits are not written either.

START counts only when ``pstrb[0]`` is set. A CTRL write with START clear is
accepted while busy, so that software can change PERIOD_EN and IRQ_EN at any
time. A write to STATUS clears the W1C bits written with 1 (DONE, MISSED_TICK)
and is refused while BUSY is set. DONE is set only at the end of a run, in a
cycle in which BUSY is still set, and MISSED_TICK only while BUSY is set or in
the cycle of an accepted APB or JTAG start. A clear needs an accepted STATUS
write, so a set and a clear of either bit never meet in one cycle. Writes to
ID, and in the manufacturing build to SIG_LO and SIG_HI, are accepted and have
no effect while BUSY is clear. ``prdata`` is zero outside a read access phase.
PPROT is ignored.

Run control
-----------

Start sources
~~~~~~~~~~~~~

A run is started from one of four sources in fixed priority: POST, JTAG (tied
off in the field build), APB, periodic timer. A start is accepted only when
BUSY is clear, and a lower source that meets a higher one in the same cycle
loses.

- POST is pending from the release of ``rst_n`` when ``CFG.post_enable`` is
  set, and again after an aborted or timed-out POST (see below). BUSY is set
  while POST is pending, so every APB start and periodic tick in that time is
  refused.
- An APB start is a write of CTRL with START set. When it is accepted, BUSY
  reads 1 from the next cycle. When it loses or arrives while busy it gets
  ``pslverr``.
- The periodic timer runs while PERIOD_EN is set. It counts cycles up to
  TIMER_PRESCALE and then gives a tick, and every TIMER_PERIOD ticks it raises
  a periodic start for one cycle. Clearing PERIOD_EN resets the timer, so the
  first periodic start comes (TIMER_PRESCALE + 1) x TIMER_PERIOD cycles after
  PERIOD_EN is set. A periodic start that loses or arrives while busy is
  dropped and sets STATUS.MISSED_TICK. A TIMER_PERIOD of zero gives no start.
  A write to TIMER_PRESCALE or TIMER_PERIOD while the timer runs takes effect
  at its next reload. The timer counts from the first cycle in which PERIOD_EN
  reads 1. A tick is the cycle in which the prescaler has counted
  TIMER_PRESCALE + 1 cycles, and the periodic start that it raises follows in
  the next cycle. The prescaler reloads TIMER_PRESCALE at every tick. The
  period counter reloads TIMER_PERIOD at the tick that raises a periodic
  start, and at every tick while it holds zero. Both reload while PERIOD_EN is
  clear. A TIMER_PRESCALE or TIMER_PERIOD write whose access phase is in cycle
  w is taken by the first reload from cycle w + 1 on.

A periodic start can be accepted in the cycle of an accepted APB write to a
program register, because BUSY is still clear in that cycle. The write takes
effect, and the run is checked and runs with the new value.

STATUS.SOURCE gives the source of the run last accepted. At acceptance, PASS,
FAIL, ABORTED, TIMEOUT, ERR and FAIL_MAP are cleared and DONE is cleared.

Configuration check
~~~~~~~~~~~~~~~~~~~

Every accepted start first runs the configuration check, which takes exactly
``CHECK_CYCLES`` = 16 cycles. The check occupies cycles s + 1 to s + 16, s
being the cycle in which the start was accepted. If it fails, the run ends at
once with STATUS.ERR set to the lowest failing code, so a refused start shows
ERR and DONE, with BUSY clear, from cycle s + 17. No power is requested and
no output moves. A refused POST is not retried, because its program cannot
change while it is pending. It clears POST_PENDING and raises the fail lock,
so the CUT is released from reset but its stimulation outputs stay isolated.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - code
     - name
     - refused when
   * - 1
     - SHIFT_DIV
     - D < 2 or D > 16
   * - 2
     - SHIFT_LEN
     - L = 0 or L > 256
   * - 3
     - SHORT_SHIFT
     - L is less than the largest ``chain_length``
   * - 4
     - COUNT
     - P = 0, I = 0 or I > 8
   * - 5
     - SCHEDULE
     - RUN0 to RUN3 are all zero
   * - 6
     - FIELD
     - STAGGER < 4, SE_LEAD, SE_TRAIL or SE_SETTLE zero, SO_RELEASE zero or
       greater than SE_LEAD, RERESET or ISO_HOLD zero
   * - 7
     - WINDOW
     - W < W_min (below)
   * - 8
     - ODD_WINDOW
     - D = 2 and W odd
   * - 9
     - ZERO_SEED
     - SEED[k] or HOLD_SEED[k] is zero for some k < I
   * - 10
     - UNMASKED_X
     - a chain in ``CFG.x_source_chains`` is clear in XMASK[k] for some k < I
   * - 11
     - MODE
     - compressed mode requested in a build without it, or with D = 2

With NC core pulses and NH half pulses the window must hold

  W_min = SE_LEAD + NC + STAGGER + 2·NH + SE_TRAIL + SE_SETTLE − 1

which counts one cycle of slack for the half-rate phase. At the default
program (SE_LEAD = 4, NC = 2, STAGGER = 4, NH = 2, SE_TRAIL = 4,
SE_SETTLE = 4) W_min is 21.

Power window
~~~~~~~~~~~~

After a passing check the block waits until it has seen the synchronized
``pmu_gnt`` and ``pmu_abort`` both low, then raises ``pmu_req``. This wait counts
as busy, and it keeps a grant or abort left over from an earlier request, a
timeout or a reset from being taken for a new one. With s the cycle in which
the start was accepted (for POST, the first cycle after the release),
``pmu_req`` rises in cycle s + 19 when the synchronized grant and abort are both
low in s + 18, and otherwise in the cycle after the first later cycle in which
both are seen low. The inputs pass two
synchronizer flops, so a level at the pins is seen internally two or three
cycles later.

If the synchronized grant is seen high, isolation turns on in the next cycle
(cycle g) and the kill path is armed. An abort and a grant seen in the same
cycle count as an abort before the grant. Test mode then rises in the first cycle
after g in which ``cut_rsp.half_phase`` is high. That cycle is cycle 0 of the run.
A grant is taken if it is seen in one of the GNT_TIMEOUT cycles that start
with the first cycle of ``pmu_req`` high (cycle r). Otherwise ``pmu_req`` falls
in cycle r + GNT_TIMEOUT + 1, STATUS.TIMEOUT and DONE are set in that cycle,
and BUSY clears. The CUT is
not touched.

The PMU must hold ``pmu_gnt`` high until ``pmu_req`` falls, and an abort must be
held until ``pmu_req`` falls (an abort that is shorter also works, but it must be
at least three ``clk`` cycles long to be seen).

Run length
~~~~~~~~~~

A run of N = I·P patterns, with L shift periods of D cycles and a window of W
cycles, takes

  T = T_entry + N·(L·D + W) + L·D + T_exit

cycles from cycle 0 (the first cycle with ``cut_req.test_mode`` high) to the
cycle in which STATUS.DONE reads 1, with T_entry = 24 and
T_exit = RERESET + ISO_HOLD + 1. This holds for a passing and a failing run,
with or without the fail lock. At the default program (L = 256, D = 4, W = 24,
N = 4096, RERESET = ISO_HOLD = 16) the pattern term is 4,292,608 cycles and
T = 4,293,689.

Pattern timing
--------------

Cycle numbers in this section count from cycle 0 of the run. Pattern p
(p = 0 .. N−1) starts in cycle T0(p) = 24 + p·(L·D + W), and the final unload
starts in T0(N). Because cycle 0 has ``half_phase`` high and T_entry is even,
``half_phase`` is high in T0(p) when p·(L·D + W) is even.

Entry
~~~~~

In cycles 0 to 23 both clock enables are low, ``si`` is zero, ``so_gate`` is
high and ``rst_n`` is high (it rises in cycle 0 if the CUT was held in reset).
Scan enable is low up to cycle 23 − SE_SETTLE and high from cycle 24 − SE_SETTLE.

Shift
~~~~~

Each load (p = 0 .. N) has L shift periods. Shift period s starts in cycle
Ts = T0(p) + s·D and lasts D cycles.

- ``si`` takes the bit of shift s in cycle Ts and keeps it to the end of the
  period. After the last shift it keeps that value through the window.
- Both clock enables are high in exactly one cycle of the period, the shift
  edge cycle Te, which is Ts when ``half_phase`` is high in Ts and Ts + 1
  otherwise. For D = 2, Te is always Ts.
- ``se`` is high and ``so_gate`` is high.
- The chain-output register samples ``so`` at the end of cycle Ts − 1. That
  sample is unload sample s of pattern p − 1 (the value in the last cell of
  each chain after s shifts of this load). The samples of load 0 are not used.

No CUT clock edge coincides with a change of ``si`` (edge Ts) or a sample of
``so`` (also edge Ts), because Te ≤ Ts + D − 2 in every period.

Capture window
~~~~~~~~~~~~~~

For p < N the window is cycles T0(p) + L·D + w, w = 0 .. W−1. With NC core and
NH half pulses:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - window cycle
     - event
   * - w = 0
     - ``se`` falls
   * - w = SE_LEAD − SO_RELEASE
     - ``so_gate`` falls (release)
   * - w = SE_LEAD .. SE_LEAD + NC − 1
     - ``clk_en_core`` high (launch, then captures)
   * - w_h0 = w_lc + STAGGER, or one more when ``half_phase`` is low there
     - first ``clk_en_half`` pulse, where w_lc = SE_LEAD + NC − 1
   * - w_h0 + 2j, j = 1 .. NH − 1
     - further half pulses, the last at w_lh = w_h0 + 2·(NH − 1)
   * - w = w_lh + 1
     - ``so_gate`` rises (re-engaged)
   * - w = w_lh + SE_TRAIL + 1
     - ``se`` rises

No other enable is high in the window. The core domain's launch-to-capture
interval is one ``clk`` period, and the half domain's is one half-rate period.
The first half edge follows the last core edge by STAGGER or STAGGER + 1
cycles, at least two half-rate periods, so a cross-domain path is never
captured at speed. Scan enable is low from the first to the last pulse of the
window, and at least SE_SETTLE cycles separate its rise from the end of the
window. With one pulse in a domain that domain gets a plain stuck-at capture.

Stimulus
~~~~~~~~

The PRPG is a 64-bit LFSR in Galois form. One step is

  S' = (S << 1) XOR (S[63] ? PRPG_POLY : 0)

with PRPG_POLY from ``lb_const_pkg``. The state used for shift s of pattern p,
where p counts from the first pattern of its interval k, is SEED[k] advanced
p·L + s steps, so every pattern consumes exactly L steps. A phase shifter gives
96 outputs, each the XOR of the three state bits in ``PRPG_TAPS``, and chain c
gets outputs 3c, 3c+1 and 3c+2 as b0, b1 and b2. The weight code of chain c in
the pattern's weight set selects its weighted bit:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - code
     - weight of 1
     - bit
   * - 0
     - 1/8
     - b0 AND b1 AND b2
   * - 1
     - 1/4
     - b0 AND b1
   * - 2
     - 1/2
     - b0
   * - 3
     - 3/4
     - b0 OR b1
   * - 4
     - 7/8
     - b0 OR b1 OR b2
   * - 5 to 7
     - 1/2
     - b0

The hold LFSR is a 16-bit Galois LFSR on HOLD_POLY with the same step rule,
seeded with HOLD_SEED[k] at the first pattern of interval k and advanced once
per shift exactly like the PRPG. Its phase shifter gives 128 outputs from
``HOLD_TAPS``, and chain c reads outputs 4c+3 .. 4c as a 4-bit value v. Chain c
is held on shift s when HOLD_EN[c] is set and v < d. A held chain repeats the
bit it was given on the previous shift, and the first shift of a load repeats
the last bit of the previous load. The previous bit of the first load of a run
is zero, because ``si`` is cleared in the entry. A chain that is not held gets
its weighted bit. The PRPG advances on every shift whether a chain is held or
not. d = 0 holds no chain, and d = 15 holds an enabled chain on 15 of 16 shifts.

During the final unload ``si`` is zero on every shift and the state of either
LFSR no longer matters.

Weight schedule
~~~~~~~~~~~~~~~

Patterns use weight set 0 for RUN0 patterns, then set 1 for RUN1 patterns,
set 2 for RUN2 and set 3 for RUN3, and then set 0 again. A run length of zero
skips its set. The schedule counts patterns across the whole run and does not
restart at interval boundaries, so a set switch and a reseed can fall on the
same pattern. Pattern 0 of a run uses the first set with a non-zero run length.
For example RUN0 = 3, RUN1 = 0, RUN2 = 2, RUN3 = 0 gives the sets
0 0 0 2 2 0 0 0 2 2 and so on.

Response
~~~~~~~~

Unload sample s of chain c is masked when XMASK[k][c] is set for the interval k
of the unloaded pattern, or when s ≥ ``chain_length[c]`` (those samples are bits
of the next load that fell through a short chain). Masked samples enter as
zero. The MISR is a 64-bit Galois LFSR on MISR_POLY. It steps once per unload
sample:

  M' = (M << 1) XOR (M[63] ? MISR_POLY : 0) XOR V

where V has the masked sample of chain c at bit 2c and zero at odd bits. The
MISR is cleared before the first unload of every interval. The signature of
interval k is M after the L samples of each of the P unloads of its patterns.
Interval k's signature is therefore complete after the first load of interval
k+1, or after the final unload. It is compared with GOLDEN[k], and a mismatch
sets FAIL_MAP[k] and the fail lock within 8 cycles of the last sample.

Exit
~~~~

The final unload ends at X0 = T0(N) + L·D. In cycle X0 test mode, scan
enable, ``so_gate``, both enables and ``si`` go low and ``cut_req.rst_n`` falls.
``rst_n`` stays low for RERESET cycles and rises in cycle X0 + RERESET.
Isolation turns off in cycle X0 + RERESET + ISO_HOLD, unless the fail lock is
set, in which case it stays on. In cycle X0 + RERESET + ISO_HOLD + 1
``pmu_req`` falls, STATUS.DONE is set and BUSY clears. PASS is set when no
interval mismatched and FAIL when one did. A passing run clears the fail lock.

Safety
------

Isolation
~~~~~~~~~

Isolation is on from the cycle after the grant is taken until the release
described under Exit. While it is on, ``stim_out`` equals ``CFG.stim_safe``.
Isolation is also on while ``rst_n`` is low, while POST is pending and while the
fail lock is set. The exception is the exit of a passing run, which releases
isolation in cycle X0 + RERESET + ISO_HOLD, one cycle before DONE clears an
older lock or, for a passing POST, clears POST_PENDING.

Abort and kill path
~~~~~~~~~~~~~~~~~~~

The kill path is armed from cycle g (isolation on for a run) until ``pmu_req``
falls. While it is armed, a high synchronized ``pmu_abort`` or a low
synchronized ``pmu_gnt`` kills the run. Within ABORT_BOUND = 4 cycles of the
first ``clk`` edge at which ``pmu_abort`` is high (one edge of missed setup, two
synchronizer flops and one output flop), both clock enables are low,
``cut_req.rst_n`` is low, ``se`` and test mode are low and isolation is on. This
holds in every cycle of the run and whatever the half-rate phase. ``pmu_req``
falls, and ``si`` and ``so_gate`` go low, in the cycle after the kill reaches the
outputs.

After the kill the block waits until it sees the synchronized ``pmu_abort`` low.
From that cycle, cycle a, it keeps ``cut_req.rst_n`` low for RERESET cycles and
releases it in cycle a + RERESET, and it releases isolation in cycle
a + RERESET + ISO_HOLD unless the fail lock is set. DONE and ABORTED are set in
the next cycle and BUSY clears. If the abort is seen high again during the
re-reset, the count starts again when it falls. When the kill came from a
lost grant with the abort low, cycle a is the kill cycle itself, the cycle in
which the kill reaches the outputs. The grant's fall after ``pmu_req`` falls
is ignored.

The kill path stays armed in the last cycle of a completed run,
X0 + RERESET + ISO_HOLD. A kill decided in that cycle reaches the outputs in
the next one, in which DONE is set with the completed result and BUSY clears
as usual. The CUT reset and the isolation hold then follow with the timing
above while BUSY is clear, like the release after reset. A run whose check
passes in that time takes them over: the CUT stays in reset until the run's
cycle 0, and isolation stays on into the run. A kill decided in an earlier
cycle ends the run as aborted.

An abort seen before the grant has been taken only withdraws the request. Two
cycles after the first cycle in which the synchronized abort is seen high,
``pmu_req`` falls, ABORTED and DONE are set and BUSY clears, and no CUT control
output or stimulation output moves.

Interval compares are never discarded by an abort. An aborted run sets FAIL
when a mismatch was recorded before the kill. Every interval whose last
unload sample was taken before the kill is compared and recorded, so a
mismatch that is recorded in the same cycle as the abort, or before it, sets
the fail lock. An aborted run never sets PASS.

POST retry
~~~~~~~~~~

A POST that is aborted or times out stays pending with the CUT held in reset
(``cut_req.rst_n`` low and isolation on after the abort sequence), and is
started again, with its configuration check, RETRY_DELAY cycles after its
DONE. ``cut_req.rst_n`` stays low during the abort sequence of a POST as well.
BUSY stays set in that time. A periodic run that is aborted or times
out is not retried until the next periodic start.

When ``CFG.post_enable`` is clear, the CUT is released at reset release with
the exit timing. The release has two phases. The CUT reset is counted from the
first cycle in which the internal reset (``rst_n`` after its two-flop
synchronizer) is released (cycle E), and ``cut_req.rst_n`` rises in cycle
E + RERESET. The isolation hold starts in that cycle, and isolation turns off
ISO_HOLD cycles later. A POST that the configuration check refuses is followed
by the same release, with isolation kept on by the fail lock. That release
starts in the cycle after the one in which DONE is set and BUSY clears, so
with DONE in cycle D, E = D + 1. BUSY is clear during either release, so
software can meet it in two ways:

- RERESET and ISO_HOLD are read in every cycle of the release. EXIT loads at
  the edge that ends the access phase of its write (cycle W), so the new count
  is read from cycle W + 1, and the output of a phase changes one edge after
  the count that ends it is read. A phase that starts in cycle P and has not
  ended by cycle W + 1 therefore ends in cycle max(P + n, W + 2) for a new
  count n, in which ``cut_req.rst_n`` rises or isolation turns off. For
  example, with RERESET 16 a write of RERESET 10 in cycle E + 13 raises
  ``cut_req.rst_n`` in E + 15, and a write of RERESET 20 in the same cycle
  raises it in E + 20.
- A run whose configuration check passes before the release ends takes it
  over. A CUT still in reset stays in reset until cycle 0 of the run, and
  isolation stays on into the run. If the run ends before its grant is taken,
  the phase that it interrupted starts again in cycle D + 1, counted like the
  release after a refused POST. A run started in the CUT reset that times out
  with DONE in cycle D thus raises ``cut_req.rst_n`` in D + 1 + RERESET.

Fail lock
~~~~~~~~~

A mismatch raises the fail lock at its compare. With the lock set the exit
runs as usual except that isolation stays on: the CUT is released from reset so
that software can report, ``pmu_req`` falls and the block returns to idle. The
lock is cleared only by a later passing run or by a reset of the ``clk``
domain.

Resets
------

A reset of the ``clk`` domain forces, asynchronously, ``cut_req.rst_n`` low,
isolation on, test mode, scan enable, ``so_gate``, both enables and ``si`` low,
and ``pmu_req`` low. In the manufacturing build it also forces ``chan_strobe``
and ``chan_out`` low. The reset passes a two-flop synchronizer, so the domain
leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises, and
this edge is what "the release" means below. ``pready`` is low until then, so
no APB transfer completes in reset. After the release every register holds its reset value,
the fail lock is clear, and POST is pending when ``CFG.post_enable`` is set. An
APB access in the first cycle after the release is served normally, and with
POST pending a write in that cycle gets ``pslverr`` because BUSY is set.

Constants
---------

``lb_const_pkg`` is generated with its checker (``make const``) and holds
the polynomials and the phase-shifter taps. Each polynomial is stored without
its leading term (bit i is the coefficient of x^i) and is checked for
primitivity with galois.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - name
     - value
     - polynomial
   * - PRPG_POLY
     - 0x1B
     - x^64 + x^4 + x^3 + x + 1
   * - HOLD_POLY
     - 0x002D
     - x^16 + x^5 + x^3 + x^2 + 1
   * - MISR_POLY
     - 0x0800001041000285
     - x^64 + x^59 + x^36 + x^30 + x^24 + x^9 + x^7 + x^2 + 1
   * - RING_POLY
     - 0x240C0801
     - x^32 + x^29 + x^26 + x^19 + x^18 + x^11 + 1

Each output of a phase shifter is the XOR of three state bits. PRPG_TAPS
(96 outputs), HOLD_TAPS (128 outputs) and DECOMP_TAPS (32 outputs) list those
three bits for every output, and the register header carries the same tables
for software that computes GOLDEN values or compressed patterns.

Manufacturing build
-------------------

``lb_mfg`` has every port and register of ``lb_field`` and adds a JTAG TAP,
compressed scan for a tester, and the interval signature store. It is built
with ``CFG.mfg`` set, and the field build contains none of this logic.

Added ports
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``tck``
     - in
     - 1
     - JTAG test clock, asynchronous to ``clk``
   * - ``trst_n``
     - in
     - 1
     - asynchronous active-low TAP reset
   * - ``tms``, ``tdi``
     - in
     - 1
     - JTAG mode select and data in, sampled on the rising edge of ``tck``
   * - ``tdo``, ``tdo_en``
     - out
     - 1
     - JTAG data out and its output enable, both changing on the falling edge of ``tck``
       (``tdo_en`` is high while the TAP is in Shift-IR or Shift-DR)
   * - ``chan_in``
     - in
     - 4
     - tester channel inputs to the decompressor
   * - ``chan_out``
     - out
     - 4
     - compacted responses to the tester, a flop output
   * - ``chan_strobe``
     - out
     - 1
     - high in the cycle in which ``chan_in`` is sampled and ``chan_out`` is valid,
       low outside compressed runs

Added registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 8 46 20

   * - address
     - name
     - access
     - fields
     - reset value
   * - 0x040
     - MODE
     - RW
     - [0] COMPRESSED
     - ``CFG.post.compressed`` (0x00000000)
   * - 0x044
     - COMP_MASK
     - RW
     - [31:0] compactor mask, bit c set removes chain c from the compactor
     - ``CFG.post.compactor_mask`` (0x00000000)
   * - 0x300 + 8k
     - SIG_LO[k]
     - RO
     - signature of interval k in the last run, bits [31:0] (zero if that run compared no signature k)
     - 0x00000000
   * - 0x304 + 8k
     - SIG_HI[k]
     - RO
     - bits [63:32] of the same
     - 0x00000000

Each SIG[k] is written when the signature of interval k is compared. All of
them are cleared at the end of the first cycle in which BUSY is set, so they
read zero from the second. A POST retry does not clear them, because it starts
with BUSY already set, so after a retry SIG[k] can hold the signature of an
earlier attempt. MODE and COMP_MASK are locked while BUSY is set
like every program register. In the field build these addresses are unmapped.

TAP
~~~

The TAP is the IEEE 1149.1 state machine on ``tck`` and ``trst_n`` with a
4-bit instruction register. ``tck`` runs at up to 25 MHz, and ``clk`` must run
at least ten times faster than ``tck``. The tester changes ``tms`` and ``tdi``
on the falling edge of ``tck``, and releases ``trst_n`` while ``tms`` is high.
The TAP enters Test-Logic-Reset on ``trst_n`` low or five ``tck`` cycles with
``tms`` high, and selects IDCODE there. Capture-IR loads 0b0101. Instruction codes:

.. list-table::
   :header-rows: 1
   :widths: 12 14 14 60

   * - code
     - name
     - DR length
     - data register
   * - 0b0001
     - IDCODE
     - 32
     - ``CFG.idcode``
   * - 0b0010
     - REGACC
     - 45
     - one register access, below
   * - 0b0011
     - STATUS
     - 8
     - [0] BUSY, [1] DONE, [2] PASS, [3] FAIL, [4] LOCK, [5] POST_PENDING,
       [6] the last JTAG start was refused, [7] an access was abandoned
   * - 0b1111 and every other code
     - BYPASS
     - 1
     - captures 0

Data registers shift least significant bit first. The instruction and a
REGACC update take effect at the rising edge of ``tck`` that leaves Update-IR
or Update-DR. STATUS bit 6 is set by a refused JTAG start and cleared by an
accepted one or a reset of the ``clk`` domain. Bit 7 is set when an access ends
with RESULT 3 and cleared by a TAP reset.

STATUS bits 0 to 6 reach ``tck`` as one snapshot. The ``tck`` side keeps a
request open, the ``clk`` side answers each request with a copy of the seven
bits taken in one ``clk`` cycle and holds the copy until the request falls, and
``tck`` keeps the copy once it sees the acknowledge. Both directions pass
through ``lb_sync``. A capture therefore returns bits 0 to 6 exactly as they
stood together in one ``clk`` cycle. For example, after a weighted run DONE is
never captured without PASS or FAIL, nor together with BUSY, and a capture that
shows PASS never shows LOCK. Bit 7 is ``tck`` state and is captured as it is.

The cycle that a capture returns ends at most 12 ``tck`` periods plus 8 ``clk``
periods before the rising edge of ``tck`` that leaves Capture-DR, so every
capture that comes at least that long after a change of the status shows it.
The bound counts each pass through ``lb_sync`` as taking effect at the second
or third rising edge of the receiving clock after the change (the third when
setup is missed), so one round of the snapshot handshake takes at most 8
``tck`` plus 8 ``clk`` periods, and a copy is kept at most 4 ``tck`` periods
after it was taken.

The snapshot is taken only while the ``clk`` domain is out of reset. During a
reset of the ``clk`` domain, and for up to the same bound after its release, a
capture can still return the last snapshot from before the reset, or the
status as the reset sets it. A snapshot
that a ``clk``-domain reset changes while ``tck`` is keeping it is dropped, and
the next round replaces it. A TAP reset by ``trst_n`` clears the copy on the
``tck`` side, so STATUS captures zero in bits 0 to 6 until the first snapshot
arrives, at most 8 ``tck`` plus 8 ``clk`` periods after ``trst_n`` rises.
Selecting STATUS after Test-Logic-Reset takes an IR scan, so the first capture
comes at the thirteenth rising edge of ``tck`` after the reset at the earliest,
and while ``clk`` runs at least twice as fast as ``tck`` no capture returns the
cleared copy. Test-Logic-Reset entered with ``tms`` does not touch the
snapshot.

REGACC carries [31:0] DATA, [41:32] ADDR (``paddr[11:2]``), [42] WRITE and
[44:43] RESULT. Update-DR starts one access with WRITE, ADDR and DATA, unless
the last access still reads as busy, in which case the update is ignored. The
RESULT bits shifted in are ignored. Capture-DR loads RESULT, the WRITE and ADDR
of the last access, and its read data (zero while busy, when refused or when
abandoned), or the written data for a write, also while busy or when refused.
After a TAP reset the register
captures zero. Every DR scan passes Update-DR, so each REGACC scan returns the
result of the access before it and starts the next one (a read of ID is a
harmless last access).

The rising edge of ``tck`` that leaves Update-DR raises the request of the
access, so the access is performed even when ``tck`` stops in Run-Test/Idle
right after that edge. Below, an Update-DR comes at this edge. The request
waits only while ``tck`` still sees the acknowledge of the access before it
high, and then rises at most three rising edges of ``tck`` after the one that
leaves Update-DR. A tester that stops ``tck`` after a scan whose capture read
BUSY must give those three edges first. After a capture that read another
result, the request rises at the edge that leaves Update-DR, unless the scan
went from Capture-DR through Exit1-DR straight to Update-DR, in which case it
can rise one edge later.

While ``clk`` runs at least ten times faster than ``tck``, the next scan
captures the result when the TAP stays in Run-Test/Idle for two ``tck`` cycles
after Update-DR before it moves to Select-DR-Scan. One cycle is enough only
when the acknowledge meets setup at the first ``tck`` edge after it rises, which
a tester cannot count on.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - RESULT
     - meaning
   * - 0
     - done: the last access completed (also the value after a TAP reset)
   * - 1
     - busy: the access is still in flight
   * - 2
     - refused: an unmapped or locked address, or a start that could not be
       taken, with the same rules as ``pslverr`` on APB
   * - 3
     - abandoned: a reset of the ``clk`` domain ended the access, and it was
       not performed

An access crosses to ``clk`` by a four-phase handshake through ``lb_sync``
flops. It is served in the first ``clk`` cycle without an APB access phase from
u + 4, where u is the ``clk`` cycle of the rising edge of ``tck`` that raises
the request. On silicon the synchronizer can add one cycle to u + 4. For
example, a request raised in cycle 100 is served in cycle 104, or in cycle 105
when cycle 104 is an APB access phase. A JTAG write of CTRL with START set is a
JTAG start, which ranks below POST and above APB. APB and JTAG accesses that
meet in one ``clk`` cycle are served APB first, and the JTAG access completes in
a later cycle. A JTAG access is only served in a cycle without an APB access
phase, so an APB start and a JTAG start never reach the start arbitration
together: when they meet, the APB start is taken and the JTAG start is then
refused (RESULT 2).

A reset of the ``clk`` domain raises a report, which passes through ``lb_sync``
to ``tck`` and stays up until ``tck`` has answered it through ``lb_sync`` and
the ``clk`` side, out of reset again, sees the request low. The ``clk`` side
serves no request while its report is up. The access in flight when ``tck``
sees the report ends with RESULT 3 and is never performed. An Update-DR is
ignored while the last access reads as busy, an abandoned one included.
Otherwise an Update-DR that comes before ``tck`` has seen the report withdrawn,
or at the edge at which it sees that, starts an access that ends with RESULT 3
and is never performed. Both read as busy until ``tck`` has seen the report
withdrawn. ``tck`` sees the report withdrawn at most 8 ``tck`` periods
plus 6 ``clk`` periods after ``rst_n`` falls, or 4 ``tck`` periods plus 6
``clk`` periods after it rises, whichever is later, and an Update-DR that comes
at least one ``tck`` period after that is served as usual. For example, an
Update-DR taken while ``rst_n`` is held low reads RESULT 3, and one taken 5
``tck`` periods plus 6 ``clk`` periods after ``rst_n`` rises is served. An
access that was performed but whose result had not yet reached ``tck`` can
capture RESULT 3 as well, and the reset has undone its effect.

A reset of the TAP alone drops the request, which leaves an access that has
already crossed to ``clk`` to complete, or drops one that has not, but never
performs part of one. This relies on ``clk`` running. ``clk`` can still take a
dropped request, and its payload, up to its third rising edge after the drop.
It then performs the access and raises and drops the acknowledge by its seventh
rising edge (one cycle later when that cycle is an APB access phase). The next Update-DR must come more than two ``tck`` periods after that
edge, or the new request can take this acknowledge as its own. A new access
after a TAP reset needs an IR scan and a DR scan, about 60 ``tck`` periods, so
at the ratio of ten the bound is far exceeded.

Compressed scan
~~~~~~~~~~~~~~~

With MODE.COMPRESSED set a run loads deterministic patterns from the tester
instead of the PRPG. Weighting, holding, the MISR and the golden compare are
bypassed, and a completed run sets DONE but neither PASS nor FAIL. All timing
comes from the weighted mode, except that every load (the final unload
included) starts with P_INIT = 8 fill periods of D cycles, in which the
decompressor is filled and no shift edge is given. The pattern period is
(L + P_INIT)·D + W, the final unload takes (L + P_INIT)·D cycles, and the run
length is

  T = T_entry + N·((L + P_INIT)·D + W) + (L + P_INIT)·D + T_exit

Compressed mode needs D ≥ 3, and the configuration check refuses it with
D = 2 (MODE, code 11). The unmasked-X check uses COMP_MASK alone in place of the
X masks, so a chain in ``CFG.x_source_chains`` that is clear in COMP_MASK is
refused with UNMASKED_X. The zero-seed check still applies.

Periods of a load are numbered j = 0 .. P_INIT + L − 1 from the load's first
cycle T0, and period j starts in Tj = T0 + j·D. Periods j ≥ P_INIT are the
shift periods s = j − P_INIT, with every event of the weighted mode.
``chan_strobe`` is high in cycle Tj − 2 of every period, and in the final
unload also in cycle X0 − 2.

The decompressor is a 32-bit ring, a Galois LFSR on RING_POLY, cleared before
every load. At each strobe it steps and takes the channel inputs sampled at the
end of the strobe cycle:

  R' = (R << 1) XOR (R[31] ? RING_POLY : 0) XOR V

where V has ``chan_in[i]`` at bit 8i. In shift period s the chain-input
register takes, for chain c, the XOR of the three ring bits ``DECOMP_TAPS[c]``
of the ring after that period's strobe. The chain inputs keep their value
through the fill periods.

The chain inputs follow the decompressor on every shift of every load, the
final unload included, so a tester drives zero channel data there if it wants
zeros shifted in. The MISR neither absorbs nor clears in compressed mode, no
interval signature is produced, and a completed compressed run never clears
the fail lock.

The compactor XORs the chain-output register, masked by COMP_MASK and by the
chain lengths, into four channels (chain c into channel c mod 4), and
registers the result. At the strobe of period j ≥ P_INIT + 1, ``chan_out`` holds
the compacted unload sample of period j − 1. At the strobe of period 0 it holds
the last sample of the previous load (in the first load of a run, whatever it
held before, because the samples of load 0 come from the CUT's functional
state), and at the extra strobe of the final
unload the last sample of that unload. At the strobes of periods 1 to P_INIT it
is zero.
