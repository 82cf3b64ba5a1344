# Igil-PUF

Release 2.0, with a two-level generalized concatenated code that reconstructs the root
key from 3,008 PUF bits instead of 5,632, and a hardware check of the keystream
generator. It follows release 1.4's masked Keccak unit and vault, release 1.3's
duplicated decoder in delayed lockstep and release 1.2's anti-aging writes to the PUF
SRAM and ring-oscillator PUF input.

Igil-PUF is an SRAM-PUF root-key generator and key vault for a 130 nm secure
element, written in SystemVerilog. It turns the power-up state of a 3,008-bit PUF
SRAM, or the frequency comparisons of a ring-oscillator array, into a 256-bit root
key with a code-offset fuzzy extractor, decodes in a fixed
number of cycles, checks the helper record's HMAC tag before any key is released,
and derives eight purpose-bound keys that leave the block only on sideload ports.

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
                      +---------------------+       keys in two shares)
```

## Features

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
- Power handshake with a synchronizer and timeouts, health tests on every readout,
  AHB burst retry on ERROR, sticky alerts, one-hot FSM checks with duplicated
  dispatcher and vault state.
- APB read data, ready and error driven from registers.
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
make ro-agree   # the RO agreement responses that CI leaves out, about two and a half hours in Verilator (not in CI)
make keccak-leak # first-order leakage test of the Keccak unit with 10,000 runs a group, about 7 minutes (not in CI)
```

CI runs the decoder pair's fault campaign over every register (`pair`, 2,000 runs),
a fixed part of the RO agreement run (`top_ro_agree`, 28 responses) and the Keccak
leakage test with 1,000 runs a group (`keccak_leak`). The campaign over every bit, the
rest of the RO agreement run and the leakage test with 10,000 runs a group are the
three separate targets above.

`.ci/run` installs the Python packages into `build/venv` and runs lint, elab, test,
coverage, formal and mutants. Its `make test` builds the Verilator models with the
coverage points, so `make coverage` only reads those runs, and each mutant runs in
the simulator first and in Verilator only when the simulator does not catch it. A
whole run on a clean clone of the final release 1.4 RTL took 32 min 22 s on the
otherwise idle 8-core build machine, 2 min 22 s past the half-hour aim (`.ci/run`).
Earlier runs of the same tests took 30 min 15 s with the one-core `make ro-agree`
beside it, 34 min 36 s with a layout run as well, and 36 min 33 s with a one-core
solver run beside `make ro-agree`. The team's own simulator, synthesis, layout and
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
| Reconstruction failure probability at mean p_b 0.15 | at most 1e-9 | 6.5e-20 (no RM symbol error in 20,000 symbols, 95% bound 3/20,000) | `make py-reliability` |
| RO reconstruction failure probability at lambda 0.0378, 16-measurement enroll | at most 1e-9 | 6.5e-20 at e = 12 and at e = 10 (no RM symbol error in 20,000 model symbols, 95% bound); at the stressed lambda 0.8273 (mean bit error 0.228), 2 symbol errors and 1.2e-17, a figure and not a target | `make py-reliability` |
| Timed window, last record beat to posted result | at most 6,000 cycles, constant | 4,487 cycles for every response, record and outcome tried, and for every fault of the decoder pair, window check and status tests, each of which ends at that length with `ERR_FAULT` | `make run-top_window`, `make run-top_pair_fault`, `make run-top_window_done` |
| Window count upset | never `OK` | one upset of each of the 13 count bits, and bits 0 and 12 again early and late: 17 runs, every one `ERR_FAULT`, windows of 391 to 8,583 cycles as the specification gives | `make run-top_window_count` |
| Window of every agreement reconstruct | one length, at most 6,000 cycles | 4,487 cycles in all 750 | `make run-top_agree` |
| Window of RO reconstructs | the SRAM window, one length | 4,487 cycles for the five SRAM and four RO reconstructs of `top_window` (two pass, two end `ERR_TAG`) and for the 28 RO reconstructs of `top_ro_agree` | `make run-top_window`, `make run-top_ro_agree` |
| RO agreement of RTL and model | 500 responses at mean bit error 0.22, 100 at lambda 0.0378 and 100 enrolled at lambda 0.0378 and reconstructed at lambda 1.70, gate e = 10 | in CI, 28 responses from three devices agree on status, key, vault, first passing GMD trial and the 176 compare words of each reconstruct, the 8 noisy ones passing at trials 0 to 2 (3, 1 and 1) or ending `ERR_TAG` (3), as the model says, every window 4,487 cycles. The other 672 run outside CI (on RTL revision `80e697a`, which differs from the final RTL only in assertion antecedents) and all agree on status, key, first passing trial and compare words, every window 4,487 cycles: the 92 noisy ones pass at trials 0 to 3 in 63, 3, 9 and 1 cases and 16 end `ERR_TAG`, and the 580 stressed and nominal ones pass at trial 0, as in release 1.3 | `make run-top_ro_agree` (CI), `make ro-agree` |
| RTL and model agreement | 500 responses at p_b 0.22 | 500 at 0.22 and 250 drifted to mean p_b 0.36, every status and key equal. First pass at GMD trial 0 to 3 in 552, 28, 12 and 6 responses, 152 decodes wrong and ended `ERR_TAG`, as the model says and as in release 1.3 | `make run-top_agree` |
| Keccak unit function | SHA3-256, SHAKE256 and HMAC-SHA3-256 with random shares and seeds | 64 digests, KDFs, HMACs and derives equal to Python's `hashlib`, `hmac` and the `cryptography` package, with random input shares, generator seeds and reseeds; every permutation 144 cycles | `make run-keccak` |
| First-order leakage of the Keccak unit | no (flip-flop, cycle) test past the bound for a family-wise error of 10^-3 | 1,000 fixed and 1,069 random runs, 3,048,576 tests over the 7,369 listed bits in a KDF and an HMAC, bound 6.28, largest |t| 5.77; with 10,000 runs a group, largest |t| 5.82. A copy with one chi random bit tied to zero and one that loads a key share with both shares fail it | `make run-keccak_leak`, `make keccak-leak`, `make mutants` (M67, M68) |
| Second-order leakage of the lane registers | no lane test past the bound for a family-wise error of 10^-3 | encoder: 300 rebuilds a group, 176 tests, bound 4.621, largest |t| 2.79 in the simulator and 2.92 in Verilator; vault: 500 derives, 18 tests, bound 4.102, largest |t| 1.77. An encoder copy without the refresh word and one that keeps it over a block fail the encoder test, and a vault copy with the plain key in lane A fails the vault test. A vault copy without its refresh word passes the vault test, a known weakness, and fails `top_derive_refresh`, whose 21 derives from one stored parent must never repeat a parent key share word at its lane | `make run-encoder_leak`, `make run-top_derive_leak`, `make run-top_derive_refresh`, `make mutants` (M69, M70, M85, M86) |
| Keystream seed draw | before any secret reaches the Keccak unit, never inside the window | 6 seed words in every enroll, reconstruct and derive, in the specification's entropy order, an acknowledge withheld during each draw, and the generator warmed up 18 cycles after the last word | `make run-top_derive_seed`, `make run-keystream` |
| Zeroize and reset in mid-permutation | every share, cross term and generator bit zero within the bound, next reconstruct loads the key | zeroize and one-cycle resets in a KDF and in an HMAC permutation; both state shares and the cross terms also zero after every KDF | `make run-top_mask_zero` |
| Anti-aging stress balance | every cell at its complement at least as long as at its power-up value | 0 of 5,632 cells unbalanced in every readout of an enroll (16 readouts) and of the reconstructs; request high exactly 2H + dwell in every readout (H 551 cycles in a reconstruct, at most 880 in an enroll) | `make run-top_age` |
| Off-time after every power-down | next power-up only after `PWR_OFF` cycles with the acknowledge low | kept after a normal end, a falling-acknowledge timeout, a zeroize in the writes and in the dwell, and resets in the writes; every following reconstruct loads the model's root with the SRAM's retention below `PWR_OFF` | `make run-top_age_abort` |
| Idle flop toggles over 10,000 cycles | under 5% | 0 of 32,485 flop bits, both decoder copies, the Keccak shares and the keystream generator included | `make py-idle_power` |
| Response wipe after the last response lane of the KDF | registers and rows zero within the bounds of the specification | reconstruct: registers zero from cycle 3, rows from cycle 179, the lane share registers included; enroll: 6 and 250. The bounds also hold when the rebuild's done is stopped or delayed | `make run-top_wipe`, `make run-top_window_done` |
| RM decoder throughput | 56 cycles per symbol | 56 cycles, back to back | `make run-rmdec` |
| GMD sequencer, last symbol to done | constant, inside the window | 361 cycles, constant | `make run-gmd` |
| Decoder pair fault campaign | no silent run, every register flipped in CI and every bit in the separate target | CI: 2,000 runs over all 154 registers, 350 detected, 0 silent (Verilator); both decoder clock requests low in all 14,371 idle cycles of its fault-free decodes, and all 600 deposits of copy A's GMD done in the pauses between candidate reads detected within 3 cycles. Separate target, run on release 1.3, whose decoders differ from release 1.4 only in their assertions: 20,000 runs over all 12,514 flip-flop bits in cycles in which each value is still used, 4,781 detected, 15,219 masked, 0 silent. A detected difference sets the lockstep error at most 3 cycles after copy A's output first differs | `make run-pair`, `make pair-campaign` |
| Same bit flipped in both copies in the same cycle | a figure, not a target | 86 of 400 detected (21%), 59 changed a copy A output without a lockstep error (release 1.3) | `make pair-campaign` |
| Lockstep error at the ports | `ERR_FAULT` at the window's end inside it, fatal at once outside | the tested flips of copy A and copy B in a window and a repeated or skipped feed transfer each give `ERR_FAULT` at 4,487 cycles with the `lockstep` cause, an empty vault and refused commands; idle flips of copy B, the last compare stage and the flag raise the fatal alert by the third cycle | `make run-top_pair_fault`, `make run-top_pair_idle` |
| Decision codes, window length check and status codes | never `OK` on a fault, no hang | each tag match, window fault and schedule code bit forced, each window done stopped or delayed, and every bit of both unit status registers flipped at the reconstruct handoffs (one bit at each enroll handoff) gives `ERR_FAULT` | `make run-top_window_code`, `make run-top_window_done`, `make run-top_status_flip` |
| One-cycle reset in mid-operation | ports quiet, access in the first cycle after, next reconstruct loads the key | in the SRAM reads, complement writes and dwell, in an RO gate and count read, in the RM feed, a GMD trial, the candidate reads of the rebuild and a permutation, with every assertion on | `make run-top_reset_mid`, `make run-top_ro_reset_mid`, `make run-top_reset_decode` |
| Line and branch coverage of the RTL | at least 90% each | lines 555 of 566 (98.1%), branches 1,059 of 1,060 (99.9%), 166 of 166 cover points hit, the keystream seed draw of each command, a withheld entropy acknowledge, a zeroize in a seed draw and the response clear at the rebuild's scheduled count included | `make coverage` |
| Formal proofs | every proof passes | 37 proof tasks in 17 proofs pass: constant time of the RM decoder, RS decoder and GMD sequencer (unbounded, small and full size) and of the decoder pair (two pairs, induction, small size), the pair's lockstep flag (never set without a fault, cleared only by reset, induction), the masked chi row (output shares XOR to chi of the input shares for every input and random bit), vault zeroize (both key shares), sideload arbiter, queues, work RAM mux, AHB manager, APB read data with the RO gate bound, helper write data, the power handshake's off-time (induction), the RO measurement rule (induction), the key cone over every register, Keccak shares and generator included (three tasks), and the zeroize wiring checks | `make formal` |
| Mutants | 30 rows, caught or waived (at most two); later draws only add rows | 81 rows, these being deliberate test bugs on copies: 14 drawn over the masked units, the dispatcher's seed states and the window check's rebuild end (7 in control logic) and five directed leakage rows; 80 caught by their tests (79 in the simulator, M66 only in Verilator), M22 waived as equivalent with its reason. M16 left the table with its line | `make mutants` |
| Synthesis, slow corner, before layout | setup not negative | 196,623 cells, setup slack 0.07 ns (layout estimate) and 0.074 ns (ideal clock), 11 clock gates, no latch; Keccak unit 43,302 cells, 5,276 flip-flops, 657,823 um²; keystream generator 15,209 cells, 2,317 flip-flops, 254,931 um²; decoder copies A and B 34,642 cells and 5,657 flip-flops each, none merged across them; the gated key and tag share nets ahead of their XOR in the synthesized, layout and routed netlists, checked by a solver script outside the repository and not by a make target | `make synth` |
| Layout of the whole block, slow and fast corners | all nets routed, no DRC violation, no negative slack | 251,666 nets routed, 0 DRC and 0 antenna violations; setup 1.079 and 1.919 ns, hold 0.540 and 0.116 ns; die grown to 2,477.8 um square at the same 55% utilization | `make pnr` |
| Equivalence of netlists and RTL | proved | synthesized netlist equivalent to the RTL, routed netlist equivalent to the synthesized netlist register by register, both from the RTL in the tree by its digest | `make equiv` |
| Gate-level simulation | one top-level test, known control outputs from X | `top_reconstruct` passes its 606 checks on the synthesized and the routed netlist; every control output known after reset (10,272 checks) | `make gate`, `make gate-routed` |

The block was laid out whole, not at reduced size or unit by unit. `make synth`,
`make pnr`, `make equiv` and `make gate` are not part of CI.

## Known issues

The full list, with reasons, is in [doc/known_issues.rst](doc/known_issues.rst). In
short: `ERR_DECODE` cannot occur with the four GMD trials, the decoder pair does not
cover faults before the feed splits or after copy A's outputs nor faults common to
both copies on the shared clocks and reset, a lockstep error reveals that a fault
was detected, an upset of the window count moves the window's end (always with
`ERR_FAULT`), the PUF write data expose each word's Hamming weight as the health
test's count already does, the RO front end holds counts and sums unmasked, the RO
thresholds rest on a stated frequency scale, the masking is first order in a model
of register toggles without glitches or coupling, the keystream generator's state is
not masked, the vault's second-order lane test does not fail on a copy without the
vault's refresh word, the kit's own DRC and LVS decks are not run on the layout, gate-level
simulation runs without timing annotation, the share mask generator is not a
cryptographic generator, and some proofs run at small sizes only or leave parts out,
as the verification guide says.
