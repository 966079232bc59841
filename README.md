# Ruacana-PKE

Ruacana-PKE is a public-key exponentiation engine for odd moduli of 2 to
4,096 bits, written in SystemVerilog. Firmware posts 64-byte descriptors on
four memory rings and rings a doorbell. The engine fetches each descriptor
over AXI4, loads its big-endian operands into a 32 KiB scratchpad, runs the
job on two 64-bit-word Montgomery multipliers and writes a 16-byte completion
record. One clock (400 MHz target on ASAP7), one synchronous reset.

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
- Opcodes `MODMUL`, `MODEXP_PUB` and `MODINV`, with every decode and operand
  check of the specification.
- `MODEXP_PUB` uses Reitwiesner's minimal signed-digit recoding on the fly,
  right to left, with the squaring on `mont0` and the accumulator multiply on
  `mont1` in the same step, and C*D^-1 at the end. It reruns in plain binary
  when D is not invertible.
- FIOS Montgomery multipliers built from 16x16 pieces with a three-stage
  compressor, an own quotient multiplier, a constant-time final subtraction,
  a result bypass between back-to-back products and a plain-product mode.
- Constant-time modular add, subtract, compare, R^2 mod N, n0' by Newton
  iteration and binary extended GCD with a fixed iteration count.
- 128-bit AXI4 manager with up to eight reads and eight writes in flight,
  any byte alignment and length, 4 KiB-safe bursts, error reporting into the
  record, and an abort that drains every transaction, including an AW that
  was never accepted.

The secret-key operations, the key vault's load port, the TRNG port and
power control are not in this build (see Known issues).

## Documents

- `doc/interface.rst`: ports, registers, descriptor, completion record and
  status codes. This is the specification the tests are written from.
- `doc/design_review.rst`: the review findings with their fixes and tests.
- `doc/host.rst`, `doc/dma.rst`, `doc/spad.rst`, `doc/mont.rst`,
  `doc/addinv.rst`, `doc/expseq.rst`: unit notes.
- `doc/testbench.rst`, `doc/testplan.rst`, `doc/mutants.rst`,
  `doc/synthesis.rst`: verification and implementation notes.
- `sw/rpk_regs.h`: the register header for firmware.

## Running

The checks run in CI with `make lint test elab mutants`, which is what
`.ci/run` calls after installing its packages (libssl-dev and the Python
cryptography package).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/rpk.f`. Waivers with their reasons are in `rtl/rpk.vlt`. |
| `make test` | Every unit testbench, then every line of `dv/tests/test_list.txt` on the top-level testbench. |
| `make sim T=doc_example` | One test, with a pass/fail line per job. `BITS=` and `SEED=` select the size and seed. |
| `make cycles` | Product times, job cycles and product counts next to the targets. |
| `make elab` | Yosys elaboration, looking for latches, loops, undriven and multiply driven nets. |
| `make mutants` | The drawn RTL mutants (deliberate test bugs) against their tests. |
| `make synth` | Yosys and OpenSTA at the ASAP7 slow corner, 400 MHz. Needs `FLOW_HOME`. |

Tools: Verilator 5.052, slang, Yosys with read_slang, OpenSTA, Python 3 with
the cryptography package, and OpenSSL's libcrypto for the reference model.

## Measured results

| Item | Target | Measured | Measured by |
|---|---|---|---|
| Modular product, s = 16 | s^2 + about 40 (296) | 278 | `make cycles` |
| Modular product, s = 32 | 1,064 | 1,046 | `make cycles` |
| Modular product, s = 48 | 2,344 | 2,326 | `make cycles` |
| Modular product, s = 64 | 4,136 | 4,118 | `make cycles` |
| Modular product, s = 1 | quotient-chain bound | 23 | `make cycles` |
| Accumulator products, 500 random 2,048-bit exponents | mean at most 0.36m | 0.3334m | `make test`, `make cycles` |
| RSA-2048 CRT with BLIND and VERIFY | at most 750,000 cycles | not measured, not in this build | |
| Constant time of the secret operations | one cycle count | not measured, not in this build | |
| Idle toggles after 32 cycles | none | not measured, not in this build | |

Job cycles from `make cycles` (random memory latency, seed 1, doorbell to
record AW as reported in the record):

| Opcode | 1,024 bits | 2,048 bits | 3,072 bits | 4,096 bits |
|---|---|---|---|---|
| `MODMUL` | 6,714 | 19,283 | 36,116 | 67,948 |
| `MODINV` | 45,324 | 156,065 | 332,332 | 574,144 |

Synthesis and timing from `make synth` (Yosys and OpenSTA, ASAP7 slow
corner, 400 MHz, before placement, setup only, ideal clock):

| Item | Value |
|---|---|
| Cells | 198,476 |
| Area | 40,743 um^2, macros included |
| Flops | 17,287 |
| Macros | 16 `fakeram_256x64`, 15 `fakeregfile_64x64` |
| Worst setup slack, flop to flop | +805.5 ps |
| Worst setup slack, input to flop | +479.8 ps |
| Worst setup slack, input to output | +338.0 ps (`paddr` to `prdata`) |
| Worst setup slack, flop to output | +1,003.6 ps |
| FIOS carry recurrence (`k_q` to `k_q`) | +1,005.5 ps |
| Stages with more than one 16x16 multiply | none (`syn/stages.py`) |

OpenSTA reports two unconstrained endpoints: the first flop of the `qreqn`
synchronizer, which is false-pathed, and `m_axi_bready`, which in this build
depends only on `rst_n`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness. None of them is a listed failing test: every test in
`dv/tests/test_list.txt` passes.

- The secret path is not built: `MODEXP_SEC`, `RSA_CRT_PRIV`, `KEY_LOAD` and
  `ZEROIZE`, blinding, verification, the key-slot loading and the TRNG port.
  Decode ends a job that names a slot with `SLOT_EMPTY` and the other secret
  opcodes with `UNSUPPORTED`. `km_req`, `km_ready` and `trng_ready` are held
  low. The RSA-2048 cycle target and the constant-time target are therefore
  not measured, and the key-slot scoreboard has no key words to check.
- Power control is not built. There is no clock gating, so the idle-toggle
  target and the gating of `mont1` on zero digits are not measured. The
  Q-Channel denies every request, `qacceptn` leaves reset high instead of in
  Q_STOPPED, and `qactive` is always high. A reset of the block alone is
  therefore not allowed, and it is not tested.
- The rules that already bind the secret path and the Q-Channel (full-length
  slot exponents, slot state on an aborted `KEY_LOAD` or `ZEROIZE`, p and q
  in either order, a doorbell while the clock is stopped) are in the
  interface note and the review table but have no test yet.
- A plain product's low words leave with the output pass after the last
  outer iteration, not as each outer iteration finishes. The results are the
  same, and no routine of this build uses plain products.
- Below s = 11 a modular product takes 12s + 11 cycles (11 per outer
  iteration), one cycle per iteration above the plan's estimate of 2L + 2.
- The record's cycle count adds the DMA's fixed delay from a RECORD command
  to its AWVALID (`RecordAwDelay`). A host checker assertion fails every test
  if the DMA's delay changes.
- An abort that lands after the scheduler picked a job but before its
  descriptor was read still ends the job with an `ABORTED` record, so the
  descriptor counts as consumed without having been read.
- An abort of the Montgomery pair during its buffer clear would leave the
  buffers partly cleared. The sequencer never does this, and no test covers
  it.
- Timing is from synthesis only, before placement, at the slow corner,
  setup only, with ideal clocks. Hold, the fast corner, `make pnr` and the
  gate-level check have not been run. Some register arrays inside the units
  are mapped to flops rather than register-file macros.
- Coverage and formal proofs are not run yet. The SymbiYosys proofs of ring
  ordering and of the key firewall do not exist.
- `.ci/run` takes about 16 minutes on an idle 8-core machine against the ten
  it aims at. The 30 mutants take about 11 of them, because each rebuilds
  its unit testbench.
