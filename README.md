# Ruacana-PKE

Ruacana-PKE is a public-key exponentiation engine for odd moduli of 2 to
4,096 bits, written in SystemVerilog. Firmware posts 64-byte descriptors on
four memory rings and rings a doorbell. The engine fetches each descriptor
over AXI4, loads its big-endian operands into a 32 KiB scratchpad, runs the
job on two 64-bit-word Montgomery multipliers and writes a 16-byte completion
record. One clock (400 MHz target on ASAP7), one synchronous reset.

The repository also holds the first companion block, an elliptic-curve
engine for P-256, P-384 and Ed25519 (`rpk_ecc_top`), which reuses the
engine's host, DMA, multipliers and power control. It has a section of its
own at the end.

This is release 1.0.1 of the engine. Every feature below runs at the top
level under self-checking tests, every target of the requirements is
measured in the results below, and the known issues hold no data corruption or
hang.

```
            APB4                                       AXI4 (128-bit)
              |                                              ^
      +-------v--------+   commands    +-----------------+   |
      |   rpk_host     |-------------->|     rpk_dma     |---+
      | registers,     |   job         +--------+--------+
      | 4 rings, decode|--------+               | working half only
      | records, irq   |        |      +--------v--------+   key manager
      +-------+--------+        |      |    rpk_spad     |<--- (vault)
              | sweeps          |      | 4 x 1,024 x 64  |
              +-----------------|----->| working | vault |
                                |      +--------^--------+
                        +-------v-------+       |
                        |  rpk_expseq   |-------+  mover, exponent words
                        | micro-program |
                        | MSD recoder   |-------+-------------------+
                        +---------------+       |                   |
                                       +--------v--------+ +--------v------+
                                       | rpk_mont_pair   | |  rpk_addinv   |
                                       | mont0 | mont1   | | add, sub, cmp |
                                       | operand file    | | R^2, n0', GCD |
                                       +-----------------+ +---------------+
```

## Features

- APB4 register file with four descriptor rings, per-ring secure attribute,
  round-robin scheduling, locked ring configuration while a job is open,
  per-ring interrupt status and enable, and per-ring abort with the record's
  AW as the commit point.
- Every opcode of the specification: `MODMUL`, `MODEXP_PUB`, `MODINV`,
  `MODEXP_SEC`, `RSA_CRT_PRIV`, `KEY_LOAD` and `ZEROIZE`, with every decode
  and operand check.
- Eight hardware-only key slots (RSA and EXP layouts with a header word),
  loaded only from the key-manager port with its length, `km_last`, parity
  and top-word checks, and cleared by `ZEROIZE`, by a failed load, by a load
  aborted after `km_req` has risen and by reset. Decode checks privilege,
  slot state, type and size before any key word is read, and key words reach
  only the arithmetic units' own buffers.
- `MODEXP_SEC` on a Montgomery ladder with `mont0` making R0 and `mont1`
  R1, where the exponent bit selects only the B sources. The exponent comes
  from memory or from an EXP slot. `BLIND` on a prime EXP slot adds
  x + r(N-1), and 0^0 still gives 1 through a constant-time select.
- `RSA_CRT_PRIV` with both CRT halves on ladders, p and q in either order,
  Garner recombination, `BLIND` (base blinding by r^e with r^-1 mod n on the
  add/inv unit in parallel with the ladders, and 64-bit exponent blinding of
  each half) and `VERIFY` (s^e mod n against m, `VERIFY_FAULT` and no
  output write on a mismatch).
- TRNG port pulled on demand, with the `ENTROPY_TIMEOUT` register. Every
  secret job and every abort clears every arithmetic unit buffer and the
  working half before its record, and no abort cuts a clear short.
- `MODEXP_PUB` uses Reitwiesner's minimal signed-digit recoding on the fly,
  right to left, with the squaring on `mont0` and the accumulator multiply on
  `mont1` in the same step, and C*D^-1 at the end. It reruns in plain binary
  when D is not invertible.
- FIOS Montgomery multipliers built from 16x16 pieces with a three-stage
  compressor, a separate quotient multiplier, a constant-time final
  subtraction, a result bypass between back-to-back products and a
  plain-product mode.
- Constant-time modular add, subtract, compare, R^2 mod N, n0' by Newton
  iteration and binary extended GCD with a fixed iteration count.
- 128-bit AXI4 manager with up to eight reads and eight writes in flight,
  any byte alignment and length, 4 KiB-safe bursts, error reporting into the
  record, and an abort that drains every transaction, including an AW that
  was never accepted.
- Power control with one clock gate per unit below the host (DMA,
  scratchpad, operand file, `mont0`, `mont1`, add/inv unit, sequencer), and
  the AMBA Q-Channel handshake. The block leaves reset in Q_STOPPED, grants
  quiescence only when no job, AXI transaction, sweep or APB transfer is
  open, and denies it otherwise.

## Documents

- `doc/interface.rst`: ports, registers, descriptor, completion record and
  status codes. This is the specification the tests are written from.
- `doc/design_review.rst`: the review findings with their fixes and tests.
- `doc/host.rst`, `doc/dma.rst`, `doc/spad.rst`, `doc/mont.rst`,
  `doc/addinv.rst`, `doc/expseq.rst`, `doc/power.rst`: unit notes.
- `doc/testbench.rst`, `doc/testplan.rst`, `doc/mutants.rst`,
  `doc/synthesis.rst`: verification and implementation notes.
- `sw/rpk_regs.h`: the register header for firmware.
- `doc/ecc_interface.rst`, `doc/ecc_rf.rst`, `doc/ecc_mul.rst`,
  `doc/ecc_alu.rst`, `doc/ecc_seq.rst`, `doc/ecc_rom.rst`,
  `doc/ecc_testbench.rst` and `sw/rpk_ecc_regs.h`: the same for the
  elliptic-curve engine (section below).

## Running

`.ci/run` installs its packages (libssl-dev, ccache and the Python
cryptography package) and then runs the six checks: `make lint`, `make elab`
and `make formal` one after the other, beside `make coverage` and
`make ecc-test`, and then `make mutants`. The engine's part of `make test`
is not run on its own there: `make coverage` runs the same unit benches and
the same test list on the coverage build, and its `RESULT` lines of those
stand for it. The run ends with the
wall time, the core count and the count of `RESULT PASS` and `RESULT FAIL`
lines. A target that exits with an error but prints no `RESULT FAIL` line
counts as one failure.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/rpk.f` and `rtl/rpk_ecc.f`, and `verible-verilog-format --verify` on every RTL file with the flags of `rtl/verible.flags`. Waivers with their reasons are in `rtl/rpk.vlt`. |
| `make test` | Every unit testbench, then every line of `dv/tests/test_list.txt` on the top-level testbench, `nproc` tests at a time, longest first, and the cycle counts of all `constant_time` shards of each opcode and size compared. Then the same for the elliptic-curve engine (`make ecc-test`, `dv/tests/ecc_test_list.txt`). |
| `make sim T=doc_example` | One test, with a pass/fail line per job. `BITS=` and `SEED=` select the size and seed. A test named `ecc_*` runs on the elliptic-curve engine's bench, where `BITS=` picks the curve (256, 384, 255). |
| `make cycles` | Product times, job cycles and product counts next to the targets, for both blocks. |
| `make coverage` | Line, branch and cover-point coverage of `rtl/` over the unit benches and the test list, at least 90 % of lines and of branches, and every cover point of `dv/cover_points.txt` hit. Exclusions with their reasons are in `dv/coverage_exclusions.txt`. |
| `make elab` | Yosys elaboration of both file lists, looking for latches, loops, undriven and multiply driven nets. |
| `make formal` | Every task of `dv/formal/*.sby` with SymbiYosys, one `RESULT` line each. `FORMAL_TIMEOUT` (seconds, default 900) bounds each task. |
| `make mutants` | The drawn RTL mutants (deliberate test bugs) of `dv/mutants/table.tsv` against their tests, each on its own copy of the tree. With ccache installed the copies of one bench share their compiled objects. |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner, 400 MHz, for both blocks in turn, each into its own folder (`build/synth`, `build/synth_rpk_ecc_top`), one `RESULT` line per check (the elliptic-curve engine's end in `_ecc`, as in `make lint` and `make elab`), and a failing exit if any check of either block fails. `SYNTH_TOP=rpk_top` or `SYNTH_TOP=rpk_ecc_top` takes one block. Needs `FLOW_HOME`. |
| `make pnr`, `make pnr UNIT=<module>` | Layout of every unit of both blocks in turn, or of one, with the stock OpenROAD flow on ASAP7 (`syn/pnr/config.mk`, `syn/pnr/rpk_unit.sdc`), one `RESULT` line per check, and a failing exit if any check fails. Units above 40,000 cells are laid out unit by unit, with their largest submodules as blocks (synthesis note, Layout). `UNIT=ecc` takes the elliptic-curve engine's units, and `UNIT=rpk_host:ecc` or `UNIT=rpk_pwr:ecc` a shared unit in that block's parameters. Needs `FLOW_HOME`. Not part of CI. |
| `make equiv` | Proves `rpk_expseq`, `rpk_addinv`, `rpk_host`, `rpk_pwr` and `rpk_mont_pair` equivalent with eqy to their RTL at `EQUIV_REV` (default 7e997f2, release 1.0), in the engine's configuration, one `RESULT` line each. About ten minutes. Not part of CI. |
| `make gls` | The gate-level reset check in Icarus and the gate-level top-level tests in Verilator, on the netlist of `make synth`. Not part of CI. |

Tools: Verilator 5.052, slang, Verible's formatter, Yosys with read_slang,
SymbiYosys with the abc, btor and smtbmc engines and Yices, eqy, OpenSTA,
Icarus Verilog (gate level), the OpenROAD flow (layout), Python 3 with the
cryptography package, and OpenSSL's libcrypto for the reference model.

## Measured results

| Item | Target | Measured | Measured by |
|---|---|---|---|
| Modular product, s = 16 | s^2 + about 40 (296) | 278 | `make cycles` |
| Modular product, s = 32 | 1,064 | 1,046 | `make cycles` |
| Modular product, s = 48 | 2,344 | 2,326 | `make cycles` |
| Modular product, s = 64 | 4,136 | 4,118 | `make cycles` |
| Modular product, s = 1 | s^2 + about 40 (41) | 23 | `make cycles` |
| Accumulator products, 500 random 2,048-bit exponents | mean at most 0.36m | 0.3334m | `make test`, `make cycles` |
| RSA-2048 CRT with BLIND and VERIFY, 100-cycle reads, doorbell to record AW | at most 750,000 cycles | 686,671 (record count 686,669) | `make test` (`rsa2048_cycles`), `make cycles` |
| Constant time, `RSA_CRT_PRIV` at 1,024 bits with BLIND and VERIFY, 200 keys and messages | one cycle count | 151,308 cycles in every job | `make test` (`constant_time`, compared across shards), `make cycles` |
| Constant time, `MODEXP_SEC` at 512 bits, 200 EXP keys and bases | one cycle count | 59,474 cycles in every job | `make test` (`constant_time`, compared across shards), `make cycles` |
| Gated-clock edges from 32 cycles after the last record, after every job type | none | none | `make test` (`idle_all` and the toggle monitor in every test) |
| Host and power-control register toggles in the same window | none | none | `make test` (`idle_all` and the host idle monitor in every test) |
| `mont1` clock enable in every zero-digit step of `MODEXP_PUB` | clock-gated on every zero digit: low from four cycles after `mont1`'s output pass to the end of the step | met in every zero-digit step (682,959 in the `naf_density_part` shards, 638 in `gate_modexp`); `mont1` clocked in at most 8 of the 23 cycles of a step at s = 1, 2,727,000 of 15,708,057 zero-digit cycles in all; at most s + 7 cycles of a step at s = 16, 32 and 64 | `make test` (`gate_modexp`, `naf_density_part` and the toggle monitor in every test) |

The figures of the table above come from `make cycles` and `make test` on
the release 1.0 RTL (commit 7e997f2), except the `mont1` row, which was
measured on this build. Since then the engine's RTL changed
in the scratchpad's scrub and in changes that `make equiv` proves
equivalent, and `make test` still checks every target on this build.

Verification and layout figures. The coverage, proof and mutant rows and
the eight-core figure come from a run of `.ci/run` on a clean clone of the
previous build, whose tests are those of this build, with an empty `HOME`
and nothing beside it. On this build, `.ci/run` on a clean clone of
commit dbd265c with an empty `HOME` passed with the same counts (550
passed, 0 failed, mutants 57 killed, 2 equivalent, 3 waived) in 2,856 s
(47.6 min) on eight cores with nothing beside it: coverage 956 s, ecc-test
1,029 s, formal 587 s and mutants 871 s. The two-core figure was not
measured again. It comes from one run of `.ci/run` on a clean clone of the
same tests held to two cores (`taskset -c 6,7`), with a layout on four
other cores for its first 40 minutes. `make coverage` took 2,429 s with
`make lint`, `make elab` and `make formal` beside it, `make ecc-test` 2,210 s and `make mutants`
1,789 s. The layout rows come from `make pnr`, on the RTL named in each
row. Those marked BC not run predate the setup check at BC and were not
run again, because their RTL and settings are unchanged:

| Item | Target | Measured | Measured by |
|---|---|---|---|
| Line coverage of the engine's files (`rtl/rpk.f`) | at least 90 % | 99.6 % (2,419 of 2,429), 7 exclusions with reasons | `make coverage` |
| Branch coverage of the same files | at least 90 % | 98.5 % (1,040 of 1,056) | `make coverage` |
| Cover points of `dv/cover_points.txt` | each hit | 146 of 146 | `make coverage` |
| Ring proof: nothing lost, duplicated or reordered, and bounded progress | proved | complete (`abc pdr`, tasks `prove` and `progress`), with the cycle bounds under stated answer bounds of the units and the two address properties bounded at depth 24 | `make formal` |
| Key-slot firewall proofs | proved | 7 of 7 complete or exhaustive | `make formal` |
| Mutants (deliberate test bugs), engine | every row killed or proved equivalent, at most two waived | 29 killed, 1 proved equivalent (eqy), 2 waived with reasons | `make mutants` |
| Mutants (deliberate test bugs), elliptic-curve engine | the same | 28 killed, 1 proved equivalent (eqy), 1 waived with its reason | `make mutants` |
| `.ci/run`, all six targets, both blocks | 30 min on 8 cores, 90 min on 2 cores | 2,856 s (47.6 min) on 8 cores on this build; 2,123 s on 8 cores and 7,596 s (127 min) on 2 cores on the previous build; 550 passed and 0 failed in each (all missed) | `.ci/run` |
| Layout of `rpk_mont_mul64` (block of `rpk_mont`) at 400 MHz | no negative setup or hold slack at WC and BC, every net routed, no DRC | setup +119.6 ps (WC) and +925.8 ps (BC), hold +15.6 ps (BC) and +59.3 ps (WC), 0 DRC, 27,291 cells, 8,304 um^2 | `make pnr UNIT=rpk_mont_mul64` on this build's RTL |
| Layout of `rpk_addinv` at 400 MHz | the same | setup +593.6 ps (WC, BC not run), hold +20.0 ps (BC) and +70.9 ps (WC), 0 DRC, 24,616 cells, 10,593 um^2 | `make pnr UNIT=rpk_addinv` on this build's RTL |
| Layout of `rpk_dma` at 400 MHz | the same | setup +671.2 ps (WC) and +817.8 ps (BC), hold +15.2 ps (BC) and +39.8 ps (WC), 0 DRC, 17,356 cells, 5,481 um^2 | `make pnr UNIT=rpk_dma` on this build's RTL |
| Layout of `rpk_host` at 400 MHz | the same | setup +188.0 ps (WC, BC not run), hold +13.7 ps (BC) and +39.5 ps (WC), 0 DRC, 13,049 cells, 4,102 um^2 | `make pnr UNIT=rpk_host` on this build's RTL |
| Layout of `rpk_spad` at 400 MHz | the same | setup +383.7 ps (WC, BC not run), hold +5.8 ps (BC) and +57.2 ps (WC), 0 DRC, 11,670 cells, 23,963 um^2 | `make pnr UNIT=rpk_spad` on this build's RTL |
| Layout of `rpk_expseq` at 400 MHz | the same | setup +427.2 ps (WC, BC not run), hold +12.1 ps (BC) and +39.3 ps (WC), 0 DRC, 10,115 cells, 2,957 um^2 | `make pnr UNIT=rpk_expseq` on this build's RTL |
| Layout of `rpk_pwr` at 400 MHz | the same | setup +734.4 ps (WC, BC not run), hold +21.5 ps (BC) and +41.3 ps (WC), 0 DRC, 233 cells, 51 um^2 | `make pnr UNIT=rpk_pwr` on this build's RTL |
| Layout of `rpk_mont` (two `rpk_mont_mul64` blocks) at 400 MHz | the same | setup +116.0 ps (WC) and +947.8 ps (BC), hold +2.4 ps (BC) and +55.2 ps (WC), 0 DRC, 30,703 cells, 55,229 um^2 | `make pnr UNIT=rpk_mont` on this build's RTL |
| Layout of `rpk_mont_pair` (operand file and pair control, two `rpk_mont` blocks) at 400 MHz | the same | setup +401.2 ps (WC) and +698.8 ps (BC), hold **-1.7 ps** (BC, one endpoint) and +42.5 ps (WC), 0 DRC, 22,876 cells (15,833 of them tap and end cap cells), 290,493 um^2 | `make pnr UNIT=rpk_mont_pair` on this build's RTL |
| Gate-level reset from X in Icarus | every control output known and at its reset value | passed | `make gls` (`gls_reset`) on commit 7e997f2 |
| Gate-level top-level tests on the `make synth` netlist | `doc_example` and one `rsa_crt_priv` job pass | both passed | `make gls` (`gls_doc_example`, `gls_rsa_crt_priv`) on commit 7e997f2 |

Job cycles and multiplier products from `make cycles` (random memory
latency, seed 1, from the descriptor fetch request to the record's AW; the
largest cycle and product counts of the OK jobs of each size), run on the
release 1.0 RTL (commit 7e997f2):

| Opcode | Bits | Jobs | Cycles, largest | `mont0` products | `mont1` products |
|---|---|---|---|---|---|
| `MODMUL` | 1,024 | 4 | 6,714 | 12 | 0 |
| `MODMUL` | 2,048 | 7 | 19,283 | 13 | 0 |
| `MODMUL` | 3,072 | 5 | 36,116 | 12 | 0 |
| `MODMUL` | 4,096 | 5 | 67,948 | 14 | 0 |
| `MODEXP_PUB` | 1,024 | 4 | 71,278 | 80 | 30 |
| `MODEXP_PUB` | 2,048 | 6 | 245,081 | 79 | 15 |
| `MODEXP_PUB` | 3,072 | 4 | 523,828 | 78 | 23 |
| `MODEXP_PUB` | 4,096 | 4 | 921,554 | 81 | 22 |
| `MODINV` | 1,024 | 3 | 45,324 | 0 | 0 |
| `MODINV` | 2,048 | 6 | 156,065 | 0 | 0 |
| `MODINV` | 3,072 | 4 | 332,332 | 0 | 0 |
| `MODINV` | 4,096 | 4 | 574,144 | 0 | 0 |

The `MODEXP_PUB` jobs of the test have exponents of random length, so
their counts vary with the exponent as well as the size.

Synthesis and timing of both blocks from one run of plain `make synth`
(Yosys and OpenSTA, ASAP7 slow corner, 400 MHz, before placement, setup
only, ideal clock) on a clean clone of commit c9b8761, which has the RTL of
this build. Every `RESULT` line of both blocks passed, and the run took
1,800 s on eight cores:

| Item | `rpk_top` | `rpk_ecc_top` |
|---|---|---|
| Cells | 209,194 | 381,279 |
| Area, macros included | 42,058 um^2 | 47,667 um^2 |
| Flops | 18,355 | 32,898 |
| Macros and clock gates | 16 `fakeram_256x64`, 15 `fakeregfile_64x64`, 7 `ICGx1_ASAP7_75t_R` | 4 `fakeregfile_64x64`, 6 `ICGx1_ASAP7_75t_R` |
| Worst setup slack, flop to flop | +716.8 ps | +704.4 ps |
| Worst setup slack, input to a clock gate's enable | +666.4 ps | +744.0 ps |
| Worst setup slack, input to flop | +365.8 ps | +470.1 ps |
| Worst setup slack, input to output | +350.9 ps | +329.1 ps |
| Worst setup slack, flop to output | +972.5 ps | +988.7 ps |
| FIOS carry recurrence (from `k_q`) | +736.3 ps | +831.0 ps |
| Total negative slack | 0 | 0 |
| Stages with more than one 16x16 multiply | none (`syn/stages.py`) | none |

OpenSTA reports two unconstrained endpoints in the engine: the first flop of
the `qreqn` synchronizer, which is false-pathed, and `m_axi_bready`, which
depends only on `rst_n`. The elliptic-curve engine has the same two and bit
0 of its sequencer's state register (synthesis note, Elliptic-curve engine).

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness. A failing test that is listed as a known issue carries
`known=<reason>` in `dv/tests/test_list.txt`.

### Implementation

- The layout of `rpk_mont_pair` misses hold at BC by 1.7 ps on one
  endpoint, the `start` pin of the `mont1` block, so `make pnr` fails on
  it. Setup passes at both corners. Hold is repaired to 20 ps after clock
  tree synthesis and detailed routing takes the rest. A repair after
  global routing, as `rpk_ecc_mul` has, was not run on the pair.
- The scratchpad and `rpk_mont` layouts meet hold at BC by 5.8 ps and
  2.4 ps only.
- `make pnr` now also checks setup at BC. The layouts of `rpk_addinv`,
  `rpk_host`, `rpk_expseq`, `rpk_spad` and `rpk_pwr` were not run again
  since, because their RTL and settings are unchanged, so their setup at
  BC has not been checked. Every unit that was run with the check
  passes setup at BC by at least 523 ps.
- `rpk_mont.sv` and `rpk_mont_pair.sv` declare several signals on one line.
- The figures of `make synth` above are from synthesis only, before
  placement, at the slow corner, setup only, with ideal clocks. Some
  register arrays inside the units are mapped to flops rather than
  register-file macros.
- Payload registers that load together with a valid flag or a state have
  no reset: the DMA's command and burst counters, the pair's step
  configuration, the output-pass registers of `rpk_mont`, the W-channel
  `WLAST` register, the decode results and check flags of
  `rpk_host_decode`, and the scheduler's descriptor, phase, ring attribute
  and record address registers.
  Each is read only while its valid flag, which is reset, is set, but
  `m_axi_wlast` is unknown after reset until the first W beat, which AXI
  allows while `WVALID` is low.
- Each laid-out unit is timed alone, with 30 percent of the period given
  to the far side of every port and the far side clocked like one of the
  unit's own flops. Paths between units are not timed together, because
  there is no layout of the top level.

### Verification

- The ring proof of `make formal` covers rings of 4 and 8 entries with
  bases aligned to 64 KiB, with the host decode cut out. Its progress
  bounds in jobs and free scheduler cycles hold against a free
  environment, but its cycle bounds (a record within 208 cycles of its
  FETCH, a FETCH within 628 counted cycles of the ring becoming ready) hold
  only under small answer bounds assumed for the DMA, sequencer, sweeps and
  key port, and are sums of proven bounds rather than one proven counter.
  Its two address properties are bounded at a depth of 24 cycles, which
  reaches indices 0 to 3 only.
- The scratchpad two-copy proof cuts each bank model to two rows, and no
  proof reads the ASAP7 macro branch of `rpk_ram_sp`. That the APB side
  has no path into the scratchpad was read in `rpk_top`, not proved. That
  the sequencer hands the instruction's endpoint kinds to the mover
  unchanged was read and is checked in simulation, not proved.
- The host idle monitor counts value changes of a hand-written list of
  host and power-control flops; a flop added later is not watched until it
  is added to the list. It excuses two cycles after an APB write and five
  after a `qreqn` change. Some host registers (`desc_addr_q`,
  `record_addr_q`, `irq_q`) load in every cycle and hold their value when
  idle, so they pass the monitor while their flops are clocked.
- The outputs of every SRAM macro of a swept bank are checked in the
  scratchpad bench's ASAP7 build after every kind of sweep (slot, all slots,
  working half), which are the sweeps of `ZEROIZE`, of a failed or aborted
  `KEY_LOAD` and of a secret job. No top-level test runs on the ASAP7
  macro models, because the top-level testbench reads the behavioural
  arrays by name.
- `.ci/run` took 2,123 s (35.4 min) on eight cores on the previous build
  and 2,856 s (47.6 min) on this one, and 7,596 s (127 min) held to two
  cores on the previous build, above the aims of 30 and 90 minutes, and on two cores
  also above the 120-minute limit of a CI run. Nearly all of it is
  simulation (the engine's list on the coverage build, the elliptic-curve
  engine's constant-time groups of 1,200 `EC_MUL` jobs) and the mutant
  builds, each of which links its bench with link-time optimization.
- The TRNG test accepts a timeout after T - 1 or T cycles of starvation.
- The cross-shard constant-time comparison of `make test` compares the
  shards that printed counts and fails on a missing count line, but a shard
  taken out of the test list is not missed.
- Verilator counts the arms of a `case` whose body is only a `return` as
  branch points that are never hit in some functions; they count as misses
  in the branch figure.
- The equivalence route of the mutant runner describes the scratchpad
  without its key port, so a scratchpad row could not use it. No row does.
- The interface note gives no outcome for how soon `trng_ready` falls
  after an abort. No test checks it, nor the note's outcome for a `CTRL`
  write that sets `ENABLE` while an aborted job drains, for the record's AW
  against the write responses of an OK store at the AXI port, or for a
  `KEY_LOAD` or `ZEROIZE` aborted before its descriptor arrives (test plan,
  section Requests that meet). `trng_wait` requires an `ENTROPY_TIMEOUT`
  write during a wait to leave the running job's value alone, while the
  note lets it apply to that job as well.
- `error_stress` accepts each output byte of a store that met a bus error
  as either the fill or the result's byte, because the interface note does
  not say whether the store goes on after the first error response. It
  leaves `DONE` and `ERROR` free within one cycle of a W1C and checks no
  product count of a `BUS_ERROR` record.
- `qch_request_race` accepts either answer for a doorbell two or more
  cycles before Q_REQUEST, because the interface note leaves that order
  free. The output check of `qch_clock_stop` would also pass with the clock
  running in Q_STOPPED, and only the testbench's count of the block's clock
  edges shows that the clock was stopped.
- The rule that the sequencer issues an add/inv command only after the
  previous one is done is asserted in simulation (`rpk_expseq_checker`),
  not proved.

### Behaviour

- After an abort, the 64x64 product registers and the last stages of the
  multipliers' N-side pipeline keep words of the aborted product until the
  unit clear that follows. None of them reaches an output.
- An abort that lands during the final unit clear of a secret job gives an
  `ABORTED` record although the result may already be in the output area,
  as the interface note allows.
- A plain product's low words leave with the output pass after the last
  outer iteration, not as each outer iteration finishes. The results are the
  same.
- Below s = 11 a modular product takes 12s + 11 cycles, because no outer
  iteration is shorter than the 11-cycle quotient chain. At s = 4 to 8 this
  is 3 to 7 cycles above s^2 + 40. `make cycles` measures s = 1, 16, 32, 48
  and 64.
- The record's cycle count adds the DMA's fixed delay from a RECORD command
  to its AWVALID (`RecordAwDelay`). A host checker assertion fails every test
  if the DMA's delay changes.
- The DMA's `record_issued`, which the host reads as the commit point of
  a job, stays high from a record until the next command is accepted. A
  job aborted in the cycle its descriptor fetch is first presented takes no
  command before its `ABORTED` record, so in the cycle that record is
  accepted the flag still shows the previous job's record. The abort is
  already taken then, so nothing changes. Clearing the flag on an abort
  failed the ring-order checker's rule that the flag holds until the next
  command (`doorbell_race`, seed 52), which the ring proof also assumes,
  so it was left as it is.
- An abort that lands after the scheduler picked a job but before its
  descriptor was read still ends the job with an `ABORTED` record, so the
  descriptor counts as consumed without having been read.

## Elliptic-curve engine

`rpk_ecc_top` (file list `rtl/rpk_ecc.f`) multiplies points of P-256,
P-384 and Ed25519 by secret scalars in constant time, adds points and checks
them. It is a block of its own with the engine's programming model: four
descriptor rings, a doorbell, 16-byte completion records and an interrupt,
on the same APB4, AXI4, TRNG and Q-Channel ports, without the key-manager
port. `doc/ecc_interface.rst` is its specification.

```
            APB4                                       AXI4 (128-bit)
              |                                              ^
      +-------v--------+   commands    +-----------------+   |
      |   rpk_host     |-------------->|     rpk_dma     |---+
      | (Ecc = 1)      |               +--------+--------+
      | rings, decode  |  job, clear            | DMA window
      +-------+--------+-------+       +--------v--------+
                               |       |   rpk_ecc_rf    |
                       +-------v-----+ | 32 x 8 words,   |
                       | rpk_ecc_seq | | flops, a port   |
                       | routine and |-| per unit        |
                       | curve table,| +---^--------^----+
                       | scoreboard, |     |        |
                       | scalar, TRNG|-+---+----+ +-+-----------+
                       +-------------+ |rpk_ecc_mul| | rpk_ecc_alu |
                                       |mont0|mont1| | add, sub,   |
                                       +-----------+ | swap, cmp   |
                                                     +-------------+
```

### Features

- `EC_MUL` (k*P, or k*G with `BASE`), `EC_ADD` and `EC_CHECK` on P-256,
  P-384 and Ed25519, with the decode checks (`BAD_OPCODE`, `BAD_FLAGS`,
  `BAD_CURVE`, `BAD_SIZE`, `BAD_ADDRESS`) before any operand is read and
  the point checks (`BAD_POINT` for a coordinate at least p or a point off
  the curve) before any scalar-dependent work.
- A Montgomery ladder over a fixed 8 * (curve bytes) bits, 65 more with
  `BLIND`, with the complete formulas of "Complete addition formulas for
  prime order elliptic curves" (Algorithms 4 and 6) on the NIST curves and
  the extended-coordinate formulas of "Twisted Edwards curves revisited" on
  Ed25519. `mont0` doubles while `mont1` adds, and the scalar bit reaches
  only the ALU's masked swap.
- `BLIND`: k + r*(h*n) with a TRNG word r (bits 63 and 0 set) and the whole
  group order from the curve table, and projective coordinates scaled by a
  second TRNG word. `VERIFY`: both ladder results on the curve, neither
  all-zero, and R0 + P = R1, before the identity decision.
- Z^-1 by Fermat, right to left, with the squaring on `mont0` and the
  multiply on `mont1` issued together. `POINT_INFINITY` is decided after
  the whole ladder, `VERIFY`, the inversion and the export products.
- A hand-written routine table run by an in-order sequencer with a register
  scoreboard that holds a write while an earlier instruction still reads
  its register. A field register file in flops with a port per unit, so no
  multiplier access ever waits. The two `rpk_mont` instances are the
  engine's, each with its own slot generator (`rpk_mont_gen`, shared with
  the engine's pair).
- Every job that passed decode, every abort and every reset clears every
  field register, the scalar register, the ALU's buffers, both multipliers'
  T and T-N stores and the TRNG words before the record or the first fetch.
- Six clock gates (DMA, register file, `mont0`, `mont1`, ALU, sequencer)
  and the engine's Q-Channel handshake.

The engine's units are shared as one source, parameterized where the blocks
differ: `rpk_host` (parameter `Ecc`), `rpk_pwr` (`GateCount`) and
`rpk_mont_pair` (the slot generator moved into `rpk_mont_gen`). Each is
proved equivalent to release 1.0 in the engine's configuration by
`make equiv` (eqy), with `rpk_expseq` and `rpk_addinv`.

### Measured results

| Item | Target | Measured | Measured by |
|---|---|---|---|
| `EC_MUL` P-256 with BLIND and VERIFY, 100-cycle reads, doorbell to record AW | at most 340,000 cycles | 293,528 (4,460 and 4,652 products) | `make cycles` (`ecc_cycles`), `make test` |
| `EC_MUL` P-384, the same | at most 660,000 cycles | 576,465 (6,252 and 6,634 products) | `make cycles` (`ecc_cycles`), `make test` |
| `EC_MUL` Ed25519, the same | at most 230,000 cycles | 191,589 (2,851 and 3,168 products) | `make cycles` (`ecc_cycles`), `make test` |
| Modular product, s = 4 and s = 6, back to back | 12s + 11 (59, 83) | 59 and 83 | `make test` (`dv/unit/ecc_mul`) |
| Constant time, each curve with and without BLIND (VERIFY on), 200 random scalars and points each, fixed memory latency | one cycle count | P-256 293,286 and 237,322 cycles, P-384 576,223 and 497,735, Ed25519 191,347 and 155,971 (with and without BLIND), each in every job, with one product-count pair per group | `make test` (`ecc_constant_time*`, compared across shards) |
| Gated-clock edges from 32 cycles after the last record, after every job type | none | none | `make test` (`ecc_idle` and the idle counter in every test) |
| Synthesis, ASAP7 slow corner, 400 MHz, before placement | no negative setup slack | worst +329.1 ps (input to output), +704.4 ps flop to flop; 381,279 cells, 32,898 flops (table of both blocks above) | `make synth` on commit c9b8761 |
| Layout of `rpk_ecc_mul` (two `rpk_mont` blocks) at 400 MHz | no negative setup or hold slack at WC and BC, every net routed, no DRC | setup +161.0 ps (WC) and +523.9 ps (BC), hold **-30.8 ps** (BC, 155 endpoints) and +17.7 ps (WC), 0 DRC, 6,324 cells | `make pnr UNIT=rpk_ecc_mul` on this build's RTL |
| Layout of `rpk_host` in this block's parameters at 400 MHz | the same | setup +154.4 ps (WC) and +536.0 ps (BC), hold +16.1 ps (BC) and +49.7 ps (WC), 0 DRC, 11,344 cells | `make pnr UNIT=rpk_host:ecc` on this build's RTL |
| Layout of `rpk_pwr` with six gates at 400 MHz | the same | setup +740.0 ps (WC) and +854.8 ps (BC), hold +21.0 ps (BC) and +47.2 ps (WC), 0 DRC, 209 cells | `make pnr UNIT=rpk_pwr:ecc` on this build's RTL |
| Layouts of `rpk_ecc_seq` and `rpk_ecc_alu` at 400 MHz | the same | both met, setup at BC not run (synthesis note) | `make pnr UNIT=rpk_ecc_seq`, `make pnr UNIT=rpk_ecc_alu`, before setup at BC was checked (RTL unchanged since) |
| Layouts of `rpk_ecc_rf_bank` and `rpk_ecc_rf` at 400 MHz | the same | not finished (known issues) | `make pnr UNIT=rpk_ecc_rf_bank` |

### Known issues

- The block has no coverage or gate-level figure, and its one proof in
  `make formal` is `formal_ecc_alu_timing` (the ALU's handshakes and
  register-file requests do not depend on operand data or the swap
  condition). `make coverage`
  counts the engine's file list only.
- The layout of `rpk_ecc_mul` misses hold at BC by 30.8 ps on 155 input
  pins of its `rpk_mont` blocks (total -1,179 ps), so `make pnr` fails on
  it. Setup passes at both corners. Hold is repaired after clock tree
  synthesis and again after global routing, and detailed routing takes up
  to 50 ps back. A larger repair margin stopped on the resizer's buffer
  limit.
- `rpk_ecc_rf_bank` and `rpk_ecc_rf` have no finished layout, so
  `make pnr` fails on them. The bank's first run, at 40 percent
  utilization, still had 9,038 router violations after two iterations and
  was stopped. A second run, placed sparser, reached clock tree synthesis
  with a worst setup slack of +21.3 ps at WC, on the bank's read path from
  address input to data output, which the unit boundary rule gives 40
  percent of the period. It was stopped there to free memory for the
  multiplier unit's layout. `rpk_ecc_rf` places the bank's abstract and
  was not run.
- `rpk_host_checker` is not bound in the block's testbench, because it reads
  the engine decode's slot table. The ring-order checker and the power
  checker are bound.
- `ecc_verify_fault` forces the write data of one multiplier to zero for
  longer than a ladder step, which zeroes R0 or R1 together with that
  step's temporaries, rather than forcing the point's registers alone.
- The inversion multiplies its accumulator in place, so two set bits of
  p - 2 in a row cost s + 2 more cycles each. The count is fixed per curve.
- The order of the ladder bodies was found with a scheduling aid outside
  the project, and the routine table's checker (`dv/unit/ecc_rom`) is an
  instruction-level model of 441 lines of Python.
- The testbench predicts no product counts for a job that passes decode.
  It compares them only across the jobs of a constant-time group and
  against a finite job in `ecc_err_infinity_time`.
- Constant time is measured for `EC_MUL` with `VERIFY` and with `BLIND` and
  `VERIFY` only, not for the other flag sets, `EC_ADD` or `EC_CHECK`, and
  the AXI request sequence is compared within a shard, not across shards.
- The corner scalars (k = 1, 2, n - 1, n + 1, 2^L - 1) run without `BLIND`
  at the top level, so the longest blinded scalar is exercised only by the
  random scalars and by `dv/unit/ecc_rom`.
- `ecc_qch` runs on P-256 only, and `ecc_idle` and `ecc_reset` not on
  P-384. The design clock is never stopped in the block's bench.
- The clear check at each record reads the register file, its read
  registers and the multipliers' T and T-N stores. The ALU buffers and the
  DMA buffers are not read after a clear at the top level; the scalar
  register, random words and swap bit are covered by a sequencer assertion.
- The scalar scoreboard watches only words with 16 to 48 set bits, so
  scalar words such as 1, 2, 3 or all ones are not watched on AXI.
- No top-level abort lands during the operand loads, the TRNG wait or the
  store, and no operand or output crosses a 4 KiB boundary in the block's
  tests.
- The idle counter watches the six gated clocks only, not the host and
  power-control flops.
- Mutant m51 (the pairing flag of the inversion) is waived: without it the
  two products start one step apart, and the squaring's alternating
  registers keep the results equal, so no test can see it.
