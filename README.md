# Ruacana-PKE

Ruacana-PKE is a public-key exponentiation engine for odd moduli of 2 to
4,096 bits, written in SystemVerilog. Firmware posts 64-byte descriptors on
four memory rings and rings a doorbell. The engine fetches each descriptor
over AXI4, loads its big-endian operands into a 32 KiB scratchpad, runs the
job on two 64-bit-word Montgomery multipliers and writes a 16-byte completion
record. One clock (400 MHz target on ASAP7), one synchronous reset.

This is release 1.0. Every feature below runs at the top level under
self-checking tests, every target of the requirements is measured in the
results below, and the known issues at the end hold no data corruption or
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
  and top-word checks, and cleared by `ZEROIZE`, by a failed or aborted load
  and by reset. Decode checks privilege, slot state, type and size before
  any key word is read, and key words reach only the arithmetic units' own
  buffers.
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

## Running

`.ci/run` installs its packages (libssl-dev, ccache and the Python
cryptography package) and then runs the six checks: `make lint`, `make elab`
and `make formal` one after the other, beside `make coverage`, and then
`make mutants`. `make test` is not run on its own there: `make coverage`
runs the same unit benches and the same test list on the coverage build,
and its `RESULT` lines of those stand for `make test`. The run ends with the
wall time, the core count and the count of `RESULT PASS` and `RESULT FAIL`
lines. A target that exits with an error but prints no `RESULT FAIL` line
counts as one failure.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/rpk.f`, and `verible-verilog-format --verify` on every RTL file with the flags of `rtl/verible.flags`. Waivers with their reasons are in `rtl/rpk.vlt`. |
| `make test` | Every unit testbench, then every line of `dv/tests/test_list.txt` on the top-level testbench, `nproc` tests at a time, longest first. The last step compares the cycle counts of all `constant_time` shards of each opcode and size. |
| `make sim T=doc_example` | One test, with a pass/fail line per job. `BITS=` and `SEED=` select the size and seed. |
| `make cycles` | Product times, job cycles and product counts next to the targets. |
| `make coverage` | Line, branch and cover-point coverage of `rtl/` over the unit benches and the test list, at least 90 % of lines and of branches, and every cover point of `dv/cover_points.txt` hit. Exclusions with their reasons are in `dv/coverage_exclusions.txt`. |
| `make elab` | Yosys elaboration, looking for latches, loops, undriven and multiply driven nets. |
| `make formal` | Every task of `dv/formal/*.sby` with SymbiYosys, one `RESULT` line each. `FORMAL_TIMEOUT` (seconds, default 900) bounds each task. |
| `make mutants` | The drawn RTL mutants (deliberate test bugs) of `dv/mutants/table.tsv` against their tests, each on its own copy of the tree. With ccache installed the copies of one bench share their compiled objects. |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner, 400 MHz. Needs `FLOW_HOME`. |
| `make pnr`, `make pnr UNIT=<module>` | Layout of every unit, or of one, with the stock OpenROAD flow on ASAP7 (`syn/pnr/config.mk`, `syn/pnr/rpk_unit.sdc`), one `RESULT` line per check. Needs `FLOW_HOME`. Not part of CI. |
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
| `mont1` clock enable on every zero digit of `MODEXP_PUB` | low | low in every zero-digit step | `make test` (toggle monitor) |

Verification and layout figures. The coverage, proof and mutant rows and
the two-core `.ci/run` figure come from one run of `.ci/run` on a clean
clone of this build, with an empty `HOME`, held to two cores by
`taskset -c 6,7` while layouts and other builds ran on the other six. The
eight-core figure comes from a second run on a clean clone of the same
build with nothing beside it. The layout rows come from `make pnr` on the
RTL of this build:

| Item | Target | Measured | Measured by |
|---|---|---|---|
| Line coverage of `rtl/` | at least 90 % | 99.6 % (2,423 of 2,433), 7 exclusions with reasons | `make coverage` |
| Branch coverage of `rtl/` | at least 90 % | 98.7 % (1,034 of 1,048) | `make coverage` |
| Cover points of `dv/cover_points.txt` | each hit | 146 of 146 | `make coverage` |
| Ring proof: nothing lost, duplicated or reordered, and bounded progress | proved | complete (`abc pdr`, tasks `prove` and `progress`), with the cycle bounds under stated answer bounds of the units and the two address properties bounded at depth 24 | `make formal` |
| Key-slot firewall proofs | proved | 7 of 7 complete or exhaustive | `make formal` |
| Mutants (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 29 killed, 1 proved equivalent (eqy), 2 waived with reasons | `make mutants` |
| `.ci/run`, all six targets | 30 min on 8 cores, 90 min on 2 cores | 892 s (14.9 min) on 8 cores and 3,106 s (51.8 min) on 2 cores, 397 passed and 0 failed in each | `.ci/run` |
| Layout of `rpk_mont_mul64` (block of `rpk_mont`) at 400 MHz | no negative setup slack at WC or hold slack at BC and WC, every net routed, no DRC | setup +119.6 ps, hold +15.6 ps (BC) and +59.3 ps (WC), 0 DRC, 27,291 cells, 8,304 um^2 | `make pnr UNIT=rpk_mont_mul64` |
| Layout of `rpk_addinv` at 400 MHz | the same | setup +593.6 ps, hold +20.0 ps (BC) and +70.9 ps (WC), 0 DRC, 24,616 cells, 10,593 um^2 | `make pnr UNIT=rpk_addinv` |
| Layout of `rpk_dma` at 400 MHz | the same | setup +671.2 ps, hold +15.2 ps (BC) and +39.8 ps (WC), 0 DRC, 17,356 cells, 5,481 um^2 | `make pnr UNIT=rpk_dma` |
| Layout of `rpk_host` at 400 MHz | the same | setup +148.2 ps, hold +14.8 ps (BC) and +35.1 ps (WC), 0 DRC, 12,853 cells, 4,067 um^2 | `make pnr UNIT=rpk_host` |
| Layout of `rpk_spad` at 400 MHz | the same | setup +279.4 ps, hold +0.8 ps (BC) and +51.9 ps (WC), 0 DRC, 11,527 cells, 23,963 um^2 | `make pnr UNIT=rpk_spad` |
| Layout of `rpk_expseq` at 400 MHz | the same | setup +344.6 ps, hold +16.4 ps (BC) and +45.1 ps (WC), 0 DRC, 10,031 cells, 2,981 um^2 | `make pnr UNIT=rpk_expseq` |
| Layout of `rpk_pwr` at 400 MHz | the same | setup +734.4 ps, hold +21.5 ps (BC) and +41.3 ps (WC), 0 DRC, 233 cells, 51 um^2 | `make pnr UNIT=rpk_pwr` |
| Layout of `rpk_mont` (two `rpk_mont_mul64` blocks) at 400 MHz | the same | setup +116.0 ps, hold +2.4 ps (BC) and +55.2 ps (WC), 0 DRC, 30,703 cells, 55,229 um^2 | `make pnr UNIT=rpk_mont` |
| Layout of `rpk_mont_pair` (operand file and pair control, two `rpk_mont` blocks) at 400 MHz | the same | setup +310.4 ps, hold +5.7 ps (BC) and +58.9 ps (WC), 0 DRC, 22,962 cells (17,033 of them tap cells), 290,493 um^2 | `make pnr UNIT=rpk_mont_pair` |
| Gate-level reset from X in Icarus | every control output known and at its reset value | passed | `make gls` (`gls_reset`) |
| Gate-level top-level tests on the `make synth` netlist | `doc_example` and one `rsa_crt_priv` job pass | both passed | `make gls` (`gls_doc_example`, `gls_rsa_crt_priv`) |

Job cycles and multiplier products from `make cycles` (random memory
latency, seed 1, from the descriptor fetch request to the record's AW; the
largest cycle and product counts of the OK jobs of each size), run on the
RTL of this build:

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

Synthesis and timing from `make synth` (Yosys and OpenSTA, ASAP7 slow
corner, 400 MHz, before placement, setup only, ideal clock), run on the
RTL of this build:

| Item | Value |
|---|---|
| Cells | 209,320 |
| Area | 42,064 um^2, macros included |
| Flops | 18,356 |
| Macros | 16 `fakeram_256x64`, 15 `fakeregfile_64x64` |
| Worst setup slack, flop to flop | +693.9 ps |
| Worst setup slack, input to flop | +302.1 ps |
| Worst setup slack, input to output | +276.9 ps |
| Worst setup slack, flop to output | +898.7 ps |
| FIOS carry recurrence (`k_q` to `k_q`) | +775.5 ps |
| Stages with more than one 16x16 multiply | none (`syn/stages.py`) |

OpenSTA reports two unconstrained endpoints: the first flop of the `qreqn`
synchronizer, which is false-pathed, and `m_axi_bready`, which depends only
on `rst_n`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness. A failing test that is listed as a known issue carries
`known=<reason>` in `dv/tests/test_list.txt`.

### Implementation

- The scratchpad, `rpk_mont` and `rpk_mont_pair` layouts meet hold at BC
  by 0.8 ps, 2.4 ps and 5.7 ps only.
- `rpk_expseq.sv` holds 649 lines of logic, above the split guide of about
  600 lines. `rpk_mont.sv` and `rpk_mont_pair.sv` declare several signals
  on one line, and `rpk_addinv` names its flops without the `_q` suffix of
  the other units. No checker is bound to the sequencer's recoder and
  ladder or to the output FIFO of `rpk_mont`.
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
- In the ASAP7 build each vault bank is four SRAM macros, and the scrub
  read after a vault access reaches only the macro of row 1,023. The other
  three keep the last word they read, which can be a key word, on their own
  outputs until their next access. No port or unit reads those outputs,
  because the bank's row select follows the last access.
- The scrub read of a zero row at the end of a working-half sweep is
  skipped in a bank that a port access reaches first, so that bank's
  output then holds the word of that access instead of zero. The clear
  monitor checks every bank's read data at the record of a secret job.
- The TRNG test accepts a timeout after T - 1 or T cycles of starvation.
- The cross-shard constant-time comparison of `make test` compares the
  shards that printed counts and fails on a missing count line, but a shard
  taken out of the test list is not missed.
- Verilator counts the arms of a `case` whose body is only a `return` as
  branch points that are never hit in some functions; they count as misses
  in the branch figure.
- The equivalence route of the mutant runner describes the scratchpad
  without its key port, so a scratchpad row could not use it. No row does.
- The interface note gives no outcome for a `CTRL` write that sets
  `ENABLE` while an aborted job drains, for how soon `trng_ready` falls
  after an abort, for `test_en` in Q_STOPPED, for the record's AW against
  the write responses of an OK store, or for a `KEY_LOAD` or `ZEROIZE`
  aborted before decode. No test checks these (test plan, section Requests
  that meet).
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
