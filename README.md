# Igil-PUF

Release 2.1.1, a revision of release 2.1 with two mends, laid out again. A zeroize
ends after its wipe whatever the sideload traffic, and both power acknowledges are
synchronized on the ungated clock and wake the PUF sequencer, so every acknowledge
edge restarts the off-time, also while the sequencer's clock is stopped.

Release 2.1 added an ECDSA P-256 attestation key pair derived from the root key, a
measurement register and a public-key engine, and registers the reset inside the
block. It follows release 2.0's two-level generalized concatenated code over 3,008 PUF
bits and keystream check, release 1.4's masked Keccak unit and vault, release 1.3's
duplicated decoder in delayed lockstep and release 1.2's anti-aging writes to the PUF
SRAM and ring-oscillator PUF input. From release 2.0 to 2.1: three new commands
(MEASURE, ATTEST_KEY, ATTEST_SIGN), the public-key engine, a reset that the units see
one cycle after the port, and an APB register file whose writes and address decode no
longer pass through its read path.

Igil-PUF is an SRAM-PUF root-key generator and key vault for a 130 nm secure
element, written in SystemVerilog. It turns the power-up state of a 3,008-bit PUF
SRAM, or the frequency comparisons of a ring-oscillator array, into a 256-bit root
key with a code-offset fuzzy extractor, decodes in a fixed
number of cycles, checks the helper record's HMAC tag before any key is released,
derives eight purpose-bound keys that leave the block only on sideload ports, and
signs attestation statements with a key pair that is derived from the root key and
never stored.

```
             APB4                                   AHB-Lite to NVM
               |                                          ^
        +------v-------+    start/done    +---------------+--------------+
        |  igp_regs    |----------------->|  igp_helper  (record, bursts, |
        |  CSRs, queues|                  |  digest stream, tag check)    |
        |  dispatcher  |                  +---------------+--------------+
        +--+--------+--+                                  |
           |        |                                     v
  zeroize, |  +-----v--------+   +-------------+   +--------------+
  alerts   |  | igp_puf_seq  |-->| igp_enroll  |-->|   igp_wram   |  256 x 64
           |  | power, read, |   | counts,     |   | macro, mux,  |  single port
           |  | write-back,  |   | majority,   |   | wipe         |
           |  | RO counts,   |   | classes     |   +------+-------+
           |  | health       |   |             |          |
           |  +--^-------^---+   +------^------+          |
           |     |       |              |                 v
           |  PUF SRAM  RO array  igp_encoder <---- RS(47,39) and binary subcode on
           |  (each with power req/ack) |  \     RM(1,6) blocks, two-pass masked feed
           |                            v   \-----> igp_keccak (SHA3-256, SHAKE256,
  +--------v------+   +---------------------+      HMAC-SHA3-256, two shares)
  | igp_alert_pwr |<--| igp_dec_pair        |           |    ^
  | alerts, clock |   | copy A and copy B,  |           |    | masks
  | gates, zeroize|   | 2 cycles apart,     |           |   igp_keystream
  +---------------+   | each igp_rm_dec +   |           v   (8 x Trivium)
                      | igp_gmd/igp_rs_dec, |      igp_vault --> 4 sideload ports
                      | lockstep compare    |      (root, 8 slots, policy,
                      +---------------------+       keys in two shares, root stream)

    igp_keccak (tail lanes, output lanes) <----->  +------------------------------+
    igp_wram (operands, rows 0 to 255)    <----->  | igp_pka                      |
    igp_regs (steps, M, ATTEST_OUT)       <----->  | P-256 key pair and ECDSA,    |
    entropy port (blinding, nonce)        ------>  | ladder, checks, output reg   |
                                                   +------------------------------+
```

## Features

- Attestation key pair: ATTEST_KEY derives d on NIST P-256 from the root key in
  the masked Keccak unit and gives Q = dG, and ATTEST_SIGN gives an ECDSA signature
  with SHA3-256 over M || D, where D is a staged digest and M a 256-bit measurement
  register that MEASURE extends (M = SHA3-256(M || label)), LOCK freezes and only
  reset clears. The nonce is hedged with fresh entropy. The public-key engine runs a
  microcoded program from a constant table over a pipelined 32 x 32 multiplier
  with operands in the work RAM: a Montgomery ladder over 320 bits of the blinded
  scalar with complete formulas and randomized projective coordinates, Fermat
  inversions, blinded mod-n arithmetic and a blinded reduction of d. Every command
  takes one constant number of cycles for every root, message and entropy value.
  d and k are derived twice, the executed scalar, the ladder invariant, the base
  point, the result point and both s computations are checked, each check is a
  two-bit code, and a failed check posts `ERR_FAULT` with nothing written to the
  read-only `ATTEST_OUT` registers, which are loaded only from the engine's output
  register after every secret row is wiped.
- Code-offset secure sketch over a two-level generalized concatenated code: 47
  RM(1,6) blocks of 64 bits, whose 6-bit index is protected by RS(47,39) over
  GF(2^6) and whose sign bit by the binary subcode of the same RS code ([47,23],
  d at least 9). Multistage soft decoding: a weighted 64-point FHT gives each
  block's index and margin, five GMD trials (0, 2, 4, 6 and 8 erasures) decode
  level 1, a correlator reads each block's sign at its decoded index, and five more
  trials decode level 2, where a trial passes only on a binary word. Every trial
  runs in full, and a word that no level-2 trial decodes ends with ``ERR_DECODE``.
- Keystream check: a busy Keccak cycle without a seeded generator, or a generator
  step whose 464 used bits are all zero, is a fatal fault with its own alert cause,
  held back to the window's constant end inside a reconstruct.
- Enrollment from 16 power-up readouts with per-bit one-counts, majority with random
  tie bits, and 2-bit reliability classes symmetric about the tie count.
- Response kept in two Boolean shares from the SRAM port to the Keccak unit. The
  decoder only sees the response masked by a random codeword.
- Masked Keccak unit: the state in two 1,600-bit shares, a round folded over six
  cycles, and a domain-oriented chi whose cross terms each take a fresh random bit,
  so a permutation takes 144 cycles. The bits come from eight Trivium instances,
  seeded from the entropy port at the start of every enroll, reconstruct and derive.
  The key and message registers, the root key to the vault and every vault key stay
  in two shares, and the lane registers of the encoder, the enrollment engine and the
  vault take a fresh refresh word into both shares. The shares meet only in the
  sideload acknowledge register, because the port carries a plain key. The
  specification lists the few unmasked points and their reasons.
- Response wipe: once the KDF has absorbed the response, every register copy of it,
  its shares, counts and codewords, and every work RAM row that held them, read zero
  within a bound the specification gives.
- Helper record with header, offset, classes and a 224-bit HMAC-SHA3-256 tag. A
  record that fails its tag gives an error, never a key.
- Key vault with eight slots, per-slot policy (port, exportable, lock), derive by
  SHAKE256 and four round-robin sideload ports. Zeroize clears both shares of every
  key, the Keccak unit and the keystream generator in its first cycle.
- Anti-aging: every PUF word is written back with its complement during the
  readout, and the SRAM stays powered until every cell has held its complement at
  least as long as its power-up value, plus a programmable dwell (`AGE_CTRL`). The
  off-time before the next power-up is kept after every power-down, whatever ended
  it, so a power-up never sees the written complement.
- Ring-oscillator input, selected per command (`RO_CTRL`): 94 groups of 32
  oscillator pairs with their own power switch. A reconstruct compares the two
  counts of each pair once. An enroll sums 16 count differences per pair and takes
  the class from the sum against three thresholds in counts per gate cycle, derived
  from the soft-decision channel model of the reference document (Section 3.2 of
  "Channel Coding for Hardware-Intrinsic Security"), so RO and SRAM classes share
  one weight table. Ties take a fresh entropy bit. Counts are checked against a
  window, and an enroll with too many class 0 bits fails. The record header names
  its source.
- Duplicated decoder: the RM decoder and the GMD sequencer with its RS decoder run
  in two copies, the second two cycles behind the first on its own delayed inputs.
  Every output is compared between registers, each feed transfer carries its symbol
  index, and any difference sets a lockstep flag held as two complementary bits on
  the ungated clock. Outside a timed window it raises the fatal alert at once.
  Inside one the window runs to its constant end and posts `ERR_FAULT`.
- The timed window is closed by its own cycle count, which sits in the flop
  wrapper. A stage that ends early, late or never gives `ERR_FAULT` at the same
  constant end, so no fault can hang the block, and no fault outside the count
  changes the window's length. An upset of the count itself moves the window's end
  by the flipped bit's value, always with `ERR_FAULT`. The response wipe starts at the
  rebuild's end or at its scheduled count, whichever comes first. The tag match (two
  separate compares), the window fault record and the schedule check are two-bit
  codes, and the root key is promoted only when every code holds its good value.
- Unit status codes are four bits apart by at least two, so one upset of a status
  register always gives a code outside the unit's set. Such a code posts
  `ERR_FAULT` and raises the fatal alert, which zeroizes the vault and refuses
  commands until reset.
- Power handshake with timeouts and an acknowledge synchronizer on the ungated
  clock, which wakes the PUF sequencer for every acknowledge edge, health tests on
  every readout, AHB burst retry on ERROR, sticky alerts, one-hot FSM checks with
  duplicated dispatcher and vault state.
- APB read data, ready and error driven from registers, with the address decode
  registered in the setup phase and each write merged with its own register. The
  reset is registered once per unit inside the block, and no input port reaches an
  output port through logic alone.
- A clock gate per unit, mapped onto the library's integrated clock gate for
  synthesis and layout. The PUF SRAM is powered only during a readout.

The [interface specification](doc/interface.rst) is the reference for ports,
registers and behaviour. The [design guide](doc/design.rst) describes the inside,
the [design review](doc/design_review.rst) keeps the review findings and their
tests, the [verification guide](doc/verification.rst) holds the test plan, cover
points, coverage, formal proofs and mutants, and the
[reliability analysis](doc/reliability.rst) the failure-probability figures.
Synthesis, layout, equivalence and gate-level runs are described in
[syn/README.rst](syn/README.rst). Software uses [sw/igp_regs.h](sw/igp_regs.h).

## Using the repository

```
make lint       # Verilator -Wall and slang on each shipped file list
make elab       # structural read of the whole design: no latch, loop, undriven or multiply driven net
make test       # every unit and top-level test, in the simulator and in Verilator
make coverage   # line, branch and cover-point coverage in Verilator over every test
make formal     # SymbiYosys proofs at small and full sizes
make mutants    # deliberate one-line RTL faults, each against its test
make synth      # synthesis and timing at the slow and fast corners (not in CI)
make pnr        # synthesis and layout of the whole block (not in CI)
make synth-copies # show that the synthesis check refuses a merged decoder copy (not in CI)
make equiv      # synthesized netlist against the RTL, routed against synthesized (not in CI)
make gate       # gate-level simulation of the synthesized netlist (not in CI)
make pair-campaign # flip every flip-flop bit of the decoder pair, about 20,000 runs in Verilator (not in CI)
make ro-agree   # the RO agreement responses that CI leaves out, one long Verilator run (not in CI)
make attest-long # the attest commands that CI leaves out: three roots, keys and signatures (not in CI)
make pka-full   # the public-key engine's full unit test, 66 cases (not in CI)
make keccak-leak # first-order leakage test of the Keccak unit with 10,000 runs a group, about 7 minutes (not in CI)
make share-check # gated share nets in the synthesized, layout and routed netlists, 2 to 4 minutes (not in CI)
make signoff    # synthesis, unit report, layout, equivalence, gate-level runs and share check on one revision (not in CI)
```

CI runs the decoder pair's fault campaign over every register (`pair`, 2,000 runs),
a fixed part of the RO agreement run (`top_ro_agree`, 28 responses), the Keccak
leakage test with 1,000 runs a group (`keccak_leak`), nine cases of the public-key
engine's unit test (`pka`) and attest commands of about two million cycles each, one
or two in each of six top-level tests that run in parallel (`top_attest_key`,
`top_attest_sign`, `top_attest_fault`, `top_attest_fault_alu`, `top_attest_reset` and
`top_attest_zeroize`), beside `top_measure`. The campaign over every bit, the rest of
the RO agreement run, the leakage test with 10,000 runs a group, 40 more attest
commands over three roots and all 66 engine cases are the five separate targets above.

`.ci/run` installs the Python packages into `build/venv` and runs lint, elab, test,
coverage, formal and mutants. Its `make test` builds the Verilator models with the
coverage points, so `make coverage` only reads those runs, and each mutant runs in
the simulator first and in Verilator only when the simulator does not catch it. A
whole run on a clean clone of the release 2.1.1 tree with an empty HOME took 19 min
48 s on the 8-core build machine, the last two minutes of a sign-off run beside its
start (`.ci/run`): about 1 min of set-up, lint and elab, 11.5 min of `make test`
(151 runs), 2 min of `make formal` and 6 min of `make mutants`. Release 2.1 took 19
min 37 s and release 2.0 28 min 59 s on the same machine under other loads. The team's own simulator, synthesis, layout and
equivalence tools are reached only through `tools/`, which also lists their
versions ([tools/README.rst](tools/README.rst)). Python packages are listed in
`dv/requirements.txt`.

The RTL file list for simulation is `rtl/igp.f` and the top module is `igp_top`.
The work RAM uses a behavioural model and the clock gate a latch model there.
`rtl/igp_sg13g2.f` selects the IHP SG13G2 256 x 64 SRAM macro and the library's
clock gate for synthesis and layout.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reconstruction failure probability at mean p_b 0.15 | at most 1e-9 | 2.3e-13, the sum of the RS tail bounds (n = 47, t = 4) of both levels, with no wrong level-1 index and no wrong level-2 sign in 20,000 model blocks (95% bound 3/20,000 each); a run of 200,000 blocks gave 11 wrong indices, no wrong sign and 9.6e-15 | `make py-reliability` |
| RO reconstruction failure probability at lambda 0.0378, 16-measurement enroll | at most 1e-9 | 2.3e-13 at e = 12 and at e = 10 (no wrong index or sign in 20,000 model blocks, 95% bound); at the stressed lambda 0.8273 (mean bit error 0.228), 376 wrong indices and 2.7e-3 with the reset thresholds, 2.8e-8 with thresholds recomputed for that noise, figures and not targets | `make py-reliability` |
| Timed window, last record beat to posted result | at most 6,000 cycles, constant | 3,468 cycles for every response, record and outcome tried (`OK`, `ERR_TAG` and `ERR_DECODE`, SRAM and RO), and for every fault of the decoder pair, window check and status tests, each of which ends at that length with `ERR_FAULT` | `make run-top_window`, `make run-top_pair_fault`, `make run-top_window_done` |
| Window count upset | never `OK` | 16 upsets of the 12 count bits spread over the seven stages, every one `ERR_FAULT`, windows of 1,420 to 5,516 cycles as the specification gives | `make run-top_window_count` |
| Window of every agreement reconstruct | one length, at most 6,000 cycles | 3,468 cycles in all 750 of `top_agree` and all 25 of `top_gc_agree` | `make run-top_agree`, `make run-top_gc_agree` |
| Window of RO reconstructs | the SRAM window, one length | 3,468 cycles for the nine reconstructs of `top_window` (SRAM and RO, passing, `ERR_TAG` and `ERR_DECODE`) and for the 28 RO reconstructs of `top_ro_agree` | `make run-top_window`, `make run-top_ro_agree` |
| RO agreement of RTL and model | 500 responses at mean bit error 0.22, 100 at lambda 0.0378 and 100 enrolled at lambda 0.0378 and reconstructed at lambda 1.10, gate e = 10 | in CI, 28 responses from three devices agree on status, key, vault, the pass flags of all ten trials and the compare words of each reconstruct: the 20 at lambda 0.0378 and 0.8273 pass at trial 0, and of the 8 noisy ones 2, 1 and 1 pass at level-1 trials 0, 1 and 3 and 4 end `ERR_TAG` or `ERR_DECODE`, as the model says, every window 3,468 cycles. The other 672, run on release 2.0 (revision `9dbb262`) in 46 min 40 s, agree in all 63,168 compare words: 580 pass at trial 0, and of the 92 noisy ones 63, 8 and 2 pass at level-1 trials 0, 1 and 2 and 19 end `ERR_DECODE` or `ERR_TAG`, every window 3,468 cycles | `make run-top_ro_agree` (CI), `make ro-agree` |
| RTL and model agreement | 500 responses at p_b 0.22 | 500 at 0.22 and 250 drifted to mean p_b 0.30, every status, key and trial pass flag equal. At 0.22 all 500 pass at trial 0 of both levels. Of the drifted 250, level 1 passes at trials 0 to 4 in 85, 8, 9, 5 and 1, 142 decode a wrong level-1 word, 70 of them end `ERR_DECODE` and 72 `ERR_TAG`, and 108 pass, as the model says | `make run-top_agree` |
| Agreement with injected errors | failures at level 1 and level 2 and `ERR_DECODE`, each predicted by the model | 21 SRAM and 4 RO reconstructs from fixed readouts with errors placed at both levels: first passes at level-1 trials 0 to 4 in 9, 1, 1, 3 and 2 and at level-2 trials 0 to 4 in 9, 1, 2, 2 and 2, 2 tau + delta = 8 at every trial of each level, a wrong index corrected at level 1, wrong level-1 words ending `ERR_TAG` and level-2 failures ending `ERR_DECODE`, every status, level and trial as the model says | `make run-top_gc_agree` |
| Keccak unit function | SHA3-256, SHAKE256 and HMAC-SHA3-256 with random shares and seeds | 64 digests, KDFs, HMACs and derives equal to Python's `hashlib`, `hmac` and the `cryptography` package, with random input shares, generator seeds and reseeds; every permutation 144 cycles | `make run-keccak` |
| First-order leakage of the Keccak unit | no (flip-flop, cycle) test past the bound for a family-wise error of 10^-3 | 1,000 fixed and 1,069 random runs, 3,048,576 tests over the 7,371 listed bits in a KDF and an HMAC, bound 6.28, largest \|t\| 5.77 in the simulator and 5.31 in Verilator. A copy with one chi random bit tied to zero and one that loads a key share with both shares fail it | `make run-keccak_leak`, `make mutants` (M67, M68) |
| Second-order leakage of the lane registers | no lane test past the bound for a family-wise error of 10^-3 | encoder: 600 rebuilds, 94 tests, bound 4.480, largest \|t\| 2.32 in the simulator and 2.48 in Verilator, and every rebuild lane checked to carry a refresh word of its own; vault: 500 derives, 18 tests, bound 4.102, largest \|t\| 1.81. Encoder copies without the refresh word or keeping it over a block fail the encoder test, a vault copy with the plain key in lane A fails the vault test, and a vault copy without its refresh word fails `top_derive_refresh`, whose 21 derives from one stored parent must never repeat a parent key share word at its lane | `make run-encoder_leak`, `make run-top_derive_leak`, `make run-top_derive_refresh`, `make mutants` (M69, M70, M85, M86) |
| Keystream seed draw | before any secret reaches the Keccak unit, never inside the window | 6 seed words in every enroll, reconstruct and derive, in the specification's entropy order, an acknowledge withheld during each draw, and the generator warmed up 18 cycles after the last word | `make run-top_derive_seed`, `make run-keystream` |
| Keystream check | a zero generator state or a dropped seeded flag never ends `OK` | in an enroll's KDF and in a derive: `o_alert_fatal` 2 cycles after the deposit, `ALERT_CAUSE` 0x00100000, no result, an empty vault; inside a reconstruct window: `ERR_FAULT` at 3,468 cycles with causes 0x00140000; quiet in an idle block and until the first busy cycle. A fault in a derive's last two busy cycles behaves as the specification's exception says | `make run-top_keystream`, `make run-top_keystream_end` |
| Zeroize and reset in mid-permutation | every share, cross term and generator bit zero within the bound, next reconstruct loads the key | zeroize and one-cycle resets in a KDF and in an HMAC permutation; both state shares and the cross terms also zero after every KDF | `make run-top_mask_zero` |
| Anti-aging stress balance | every cell at its complement at least as long as at its power-up value | 0 of 3,008 cells unbalanced in every readout of an enroll (16 readouts) and of the reconstructs; request high exactly 2H + dwell in every readout | `make run-top_age` |
| Off-time after every power-down | next power-up only after `PWR_OFF` cycles with the acknowledge low | kept after a normal end, a falling-acknowledge timeout, a zeroize in the writes and in the dwell, and resets in the writes; every following reconstruct loads the model's root with the SRAM's retention below `PWR_OFF`. With the clock gates working, acknowledge glitches of 1 to 2,000 cycles in an idle block and acknowledges that come after a rising timeout's off-time, on the SRAM and the RO switch, each followed by a reconstruct: the request rises 259 cycles after the acknowledge falls, against a least of `PWR_OFF` + 2 = 258 behind the two-flop synchronizer, and the testbench checks every request rise of every top-level test against `PWR_OFF` at the ports | `make run-top_age_abort`, `make run-top_ack_glitch`, `make run-top_ack_late` |
| Zeroize under sideload traffic | ends after its wipe, 260 cycles after the `ZEROIZE` write, whatever the traffic | 260 cycles with no traffic and with back-to-back requests on two and on four ports, every acknowledge from cycle 2 on an error, a push accepted under the traffic | `make run-top_zeroize_sideload` |
| Idle flop toggles over 10,000 cycles | under 5% | 0 of 31,455 flop bits, both decoder copies, the Keccak shares, the keystream generator and the public-key engine included | `make py-idle_power` |
| Response wipe after the last response lane of the KDF | registers and rows zero within the bounds of the specification | reconstruct: registers zero from cycle 3, rows 148 to 241 from cycle 97; enroll: registers by cycle 4 and rows 148 to 255 by cycle 112 (bounds 6 and 114). The bounds also hold when the rebuild's done is stopped or delayed | `make run-top_wipe`, `make run-top_window_done` |
| RM decoder throughput | 24 cycles per block at level 1, fixed | 24 cycles per block at level 1 and 4 at level 2, back to back, 48 and 7 cycles from acceptance to result | `make run-rmdec` |
| GMD sequencer, last block to done | constant, inside the window | 401 cycles at each level, constant | `make run-gmd` |
| Attest command, last entropy word to result | at most 2,500,000 cycles, constant | MEASURE 198, ATTEST_KEY 2,003,047 and ATTEST_SIGN 2,163,538 cycles in every command of the CI tests and in all 40 commands of `make attest-long` on release 2.1.1 over three roots, several measurements, digests and entropy values, for `OK` and `ERR_FAULT` alike | `make run-top_attest_key`, `make run-top_attest_sign`, `make run-top_attest_fault`, `make attest-long` |
| Attestation agreement of RTL and model | Q and (r, s) bit for bit, each verified with the `cryptography` package | ATTEST_KEY and ATTEST_SIGN after a reconstruct on digests of zero, all ones and one whose e is at least n and on several measurements: every ATTEST_OUT word, status and M equal to the model, every key and signature verified; MEASURE bit for bit, refused after LOCK, kept over a zeroize and zero after a reset; both commands `ERR_NO_ROOT` with no entropy drawn without a root and `OK` after LOCK. `make attest-long` on release 2.1.1: all 34 attest commands and 6 MEASUREs over three roots equal to the model in both simulators | `make run-top_measure`, `make run-top_attest_key`, `make run-top_attest_sign`, `make attest-long` |
| Public-key engine unit test | every result and check code equal to the model | CI: 9 cases (MEASURE, ATTEST_KEY and ATTEST_SIGN, a zeroize and a clear in the first multiplication, deposits in one copy of d and of k, s = 0 giving `ERR_RETRY`), the instruction step and work RAM address trace equal cycle by cycle for different scalars. `make pka-full`: 66 cases with scalars, blinding values, reduction inputs and e at their edges, r = 0 and s = 0, each check failing alone from its deposit, and the output register's load redirected to a row of d, which brings only a zeroed row | `make run-pka`, `make pka-full` |
| Engine checks at the top level | a failed check never ends `OK` | deposits in the ladder's work RAM rows and ALU registers end with `ERR_FAULT` at the constant count, the fatal alert and `ATTEST_OUT` zero; zeroize and a one-cycle reset in the ladder followed by an APB access and an attest command that gives the model's output | `make run-top_attest_fault`, `make run-top_attest_fault_alu`, `make run-top_attest_zeroize`, `make run-top_attest_reset` |
| Decoder pair fault campaign | no silent run, every register flipped in CI and every bit in the separate target | CI: 2,000 runs over all 182 registers (7,362 bits), 411 detected, 0 silent, a detected difference at most 3 cycles after copy A's output first differs, both decoder clock requests low in all 33,640 idle request checks, all 384 deposits of copy A's GMD done in the pauses between candidate reads detected. Every bit, on release 2.0 (revision `9dbb262`): 20,000 runs over all 7,362 bits, 5,079 detected, 14,921 masked, 0 silent, at most 3 cycles from the first output difference, all 1,140 read-pause deposits detected | `make run-pair`, `make pair-campaign` |
| Same bit flipped in both copies in the same cycle | a figure, not a target | 88 of 300 detected (29%), 29 changed a copy A output without a lockstep error | `make run-pair` |
| Lockstep error at the ports | `ERR_FAULT` at the window's end inside it, fatal at once outside | the tested flips of copy A and copy B in a window, and feed transfers skipped, repeated or moved across the pass boundary and inside level 2, each give `ERR_FAULT` at 3,468 cycles with the `lockstep` cause, an empty vault and refused commands; idle flips of copy B, the last compare stage and the flag raise the fatal alert by the third cycle | `make run-top_pair_fault`, `make run-top_pair_idle` |
| Decision codes, window length check and status codes | never `OK` on a fault, no hang | each tag match, window fault and schedule code bit forced, each window done stopped or delayed, and every bit of both unit status registers flipped at the reconstruct handoffs (one bit at each enroll handoff) gives `ERR_FAULT` | `make run-top_window_code`, `make run-top_window_done`, `make run-top_status_flip` |
| One-cycle reset and zeroize in mid-operation | ports quiet, access in the first cycle after, next reconstruct loads the key | resets in the SRAM reads, complement writes and dwell, in an RO gate and count read, in the RM feed, a GMD trial, the candidate reads of the rebuild and a permutation, and a zeroize and a reset in each of the four decode steps, with every assertion on | `make run-top_reset_mid`, `make run-top_ro_reset_mid`, `make run-top_reset_decode`, `make run-top_decode_abort` |
| Line and branch coverage of the RTL | at least 90% each | lines 1,048 of 1,070 (97.9%), branches 1,406 of 1,408 (99.9%), 219 of 219 cover points hit, among them each attest command's start and results, each engine check failing, a zeroize and a reset in the engine's run and a withheld acknowledge in its draw | `make coverage` |
| Formal proofs | every proof passes | 45 proof tasks pass: the release 2.0 proofs, the two-copy constant-time proof of the public-key engine at full loop counts with its arithmetic unit cut and with it in place (unbounded, k-induction), the engine's zeroize from the flag's second cycle (unbounded), the key cone over the engine's secret registers with ATTEST_OUT's input cone the engine's output register alone, and the zeroize wiring of the engine and ATTEST_OUT, the off-time of both power switches with the handshake behind a clock gate that its own clock request holds open, and the engine's adder equal to the plain sum at each of its widths | `make formal` |
| Mutants | 30 rows, caught or waived (at most two); later draws only add rows | 115 rows, these being deliberate test bugs on copies: 22 drawn over the release 2.1 lines (11 in control logic) and 2 over the release 2.1.1 mends (both in control logic, the only lines the draw could take), 110 caught in the simulator, M97, M114, M122 and M129 proved equivalent by their proofs in every run (M129 under an assumption that simulation asserts, see the known issues), and M22 waived. M31 left the table with its rewritten line | `make mutants` |
| Synthesis, slow corner, before layout | setup not negative; the engine's own paths at least 1.25 ns | 198,760 cells (199,001 in release 2.1), 30,533 flip-flops, setup slack 1.15 ns (layout estimate) and 1.148 ns (ideal clock) at the slow corner, on the dispatcher's one-hot check into the alert controller, and 5.417 ns at the fast corner; with the release 1.4 keep list 0.92 ns and 0.924 ns, on the RO front end's class count, which passes as well; 12 clock gates, no latch, no port-to-port path. Public-key engine 25,078 cells, 3,024 flip-flops and 352,833 um2; its inner paths 2.528 ns by the ideal clock and 1.640 ns by the layout estimate, and 2.289 ns by the ideal clock with the release 1.4 keep list, so it keeps its 1.25 ns; the cells of every unit against release 2.1 are in the synthesis guide | `make synth`, `make synth SYN_UNITS=...`, `make synth-units`, `make signoff-base` |
| Layout of the whole block, slow and fast corners | all nets routed, no DRC violation, no negative slack | met: 248,591 nets routed, 0 DRC and 0 antenna violations; setup 0.819 and 4.615 ns, from an APB input port through delay cells of hold repair into an APB register; hold 0.640 and 0.146 ns, at a byte-mask pin of the RAM macro; no failing endpoint; die 2,446.5 um square | `make pnr` |
| Equivalence of netlists and RTL | proved | synthesized netlist equivalent to the RTL (371 s), routed netlist equivalent to the synthesized netlist register by register (5 s); the marked key and tag share nets (960) proved equal to their RTL nets, zero while their gate is off and the only path into their registers, in the synthesized, layout and routed netlists | `make equiv`, `make share-check` |
| Gate-level simulation | one top-level test, known control outputs from X | `top_reconstruct` passes its 443 checks on the synthesized and the routed netlist, with the record and trial flag peeks of the RTL run skipped; every control output known after reset (10,273 checks) | `make gate`, `make gate-routed` |

The block was laid out whole, not at reduced size or unit by unit, on the final RTL
(revision `330821b`; later commits add a formal proof and change documents only).
Every step of `make signoff` passed on that revision, so the sign-off of this release
is complete (see the synthesis guide). `make synth`, `make pnr`, `make equiv` and
`make gate` are not part of CI.

## Known issues

The full list, with reasons, is in [doc/known_issues.rst](doc/known_issues.rst). In
short: level 1 of the code carries most of the reliability risk (at p_b 0.15 its
wrong-index rate is about a third of the bound it is measured against), a wrong
level-1 word ends with `ERR_TAG` rather than `ERR_DECODE`, no level-2 word can fail
every trial on the binary check alone, the decoder pair does not
cover faults before the feed splits or after copy A's outputs nor faults common to
both copies on the shared clocks and reset, a lockstep error reveals that a fault
was detected, an upset of the window count moves the window's end (always with
`ERR_FAULT`), the keystream check cannot hold back a derive's last two cycles and
sees only an unseeded generator or an all-zero step, the PUF write data expose each
word's Hamming weight as the health test's count already does, the RO front end
holds counts and sums unmasked, the RO thresholds rest on a stated frequency scale,
the masking is first order in a model of register toggles without glitches or
coupling, the keystream generator's state is not masked, the kit's own DRC and LVS
decks are not run on the layout, gate-level simulation runs without timing
annotation and runs no attest command, the share mask generator is not a
cryptographic generator, the public-key engine holds d, k and the points unmasked and
its checks cannot see a fault that acts on both copies alike, the block keeps less
than a tenth of the period of setup slack before layout (1.148 ns by the ideal clock
in `make synth` and 0.924 ns with the release 1.4 keep list in `make synth
SYN_UNITS=...`), the share check script is longer than the 200 lines aimed at, the
Keccak unit's new output modes are not leakage-tested, and some proofs run at small
sizes only or leave parts out, as the verification guide says.
